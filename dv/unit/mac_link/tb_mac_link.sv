// =============================================================================
// tb_mac_link.sv : two port MACs back to back through the MAC merge sublayer
// =============================================================================

// Port MAC A sends express and preemptable frames to port MAC B under random
// hold, and B's receive channels must deliver every frame intact and in order
// per class. Both ends verify each other before preemption is used. Models
// are updated with blocking assignments inside clocked blocks.
/* verilator lint_off BLKSEQ */
module tb_mac_link;
  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int     CORE_HALF_PS  = 1111;
  localparam int     XGMII_HALF_PS = 3200;
  localparam int     SEED          = 23;
  localparam longint WATCHDOG      = 64'd4_000_000;

  localparam logic [REG_AW-1:0] ADDR_MM_CONTROL  = 'h18;
  localparam logic [REG_AW-1:0] ADDR_MM_VERIFY   = 'h1C;
  localparam logic [REG_AW-1:0] ADDR_MM_STATUS   = 'h20;
  localparam logic [REG_AW-1:0] ADDR_MM_FRAG_TX  = 'h24;
  localparam logic [REG_AW-1:0] ADDR_MM_ASS_OK   = 'h34;
  localparam logic [REG_AW-1:0] ADDR_MM_FRAG_RX  = 'h38;
  localparam int                STATUS_SUCCEEDED = 3;

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------
  // Clocks and DUTs
  // ---------------------------------------------------------------------------
  logic core_clk;
  logic xgmii_clk;
  logic core_rst_n;
  logic xgmii_rst_n;

  logic       [1:0][63:0]     txd;
  logic       [1:0][ 7:0]     txc;
  logic       [1:0][1:0]      fwd_valid;
  chan_word_t [1:0][1:0]      fwd_word;
  logic       [1:0][1:0]      edit_valid;
  tx_word_t   [1:0]           edit_word;
  logic       [1:0][1:0][5:0] tx_free;
  logic       [1:0]           hold;
  logic       [1:0]           preempt_active;
  reg_req_t   [1:0]           reg_req;
  reg_rsp_t   [1:0]           reg_rsp;

  for (genvar side = 0; side < 2; side++) begin : g_side
    // The tag, stamp and busy outputs are not checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    timestamp_t [1:0] fwd_ts;
    tx_ts_t           tx_ts;
    logic             rx_overflow;
    logic             pmac_busy;
    frame_len_t       pmac_sent;
    /* verilator lint_on UNUSEDSIGNAL */

    arn_port_mac #(
      .PORT (side)
    ) u_mac (
      .xgmii_clk              (xgmii_clk),
      .xgmii_rst_n            (xgmii_rst_n),
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .init_done              (1'b1),
      .xgmii_rxd              (txd[1-side]),
      .xgmii_rxc              (txc[1-side]),
      .xgmii_txd              (txd[side]),
      .xgmii_txc              (txc[side]),
      .mac_fwd_valid          (fwd_valid[side]),
      .mac_fwd_word           (fwd_word[side]),
      .mac_fwd_ts             (fwd_ts),
      .fwd_mac_ready          (2'b11),
      .edit_mac_valid         (edit_valid[side]),
      .edit_mac_word          (edit_word[side]),
      .mac_bm_tx_free         (tx_free[side]),
      .tb_mac_rx_time         ('0),
      .tb_mac_tx_time         ('0),
      .mac_mgmt_tx_ts         (tx_ts),
      .mgmt_mac_tx_ts_ready   (1'b1),
      .mac_mgmt_rx_overflow   (rx_overflow),
      .sch_mac_hold           (hold[side]),
      .mac_sch_preempt_active (preempt_active[side]),
      .mac_sch_pmac_busy      (pmac_busy),
      .mac_sch_pmac_sent      (pmac_sent),
      .bm_mac_stop            (1'b0),
      .mgmt_mac_req           (reg_req[side]),
      .mac_mgmt_rsp           (reg_rsp[side])
    );
  end

  initial begin
    core_clk  = 1'b0;
    xgmii_clk = 1'b0;
  end

  always #(CORE_HALF_PS) core_clk = !core_clk;
  always #(XGMII_HALF_PS) xgmii_clk = !xgmii_clk;

  longint cycle;

  always @(posedge core_clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d core cycles", cycle);
    end
  end

  function automatic void fail(string message);
    $fatal(1, "[%0d] %s", cycle, message);
  endfunction

  // ===========================================================================
  // Transmit driver of side A
  // ===========================================================================
  bytes_t   expect_frames [2][$];
  tx_word_t tx_words [2][$];
  int       next_id;
  logic [1:0] wrote_q;

  task automatic queue_frame(int channel, int length);
    bytes_t   payload;
    tx_word_t word;
    for (int i = 0; i < length; i++) begin
      payload.push_back(8'($urandom));
    end
    {payload[3], payload[2], payload[1], payload[0]} = next_id++;
    payload[4] = 8'(channel);
    expect_frames[channel].push_back(payload);
    for (int offset = 0; offset < length; offset += 32) begin
      word       = '0;
      word.start = (offset == 0);
      word.last  = (offset + 32 >= length);
      word.bytes = word_bytes_t'((length - offset > 32) ? 32 : length - offset);
      for (int i = 0; i < int'(word.bytes); i++) begin
        word.data[8*i +: 8] = payload[offset + i];
      end
      tx_words[channel].push_back(word);
    end
  endtask

  function automatic bit room(int channel);
    return int'(tx_free[0][channel]) > int'(wrote_q[channel]);
  endfunction

  always @(posedge core_clk) begin
    int         channel;
    logic [1:0] wrote;
    edit_valid <= '0;
    wrote       = '0;
    if (core_rst_n) begin
      channel = $urandom_range(1);
      if (tx_words[channel].size() == 0 || !room(channel)) begin
        channel = 1 - channel;
      end
      if (tx_words[channel].size() != 0 && room(channel)) begin
        edit_valid[0][channel] <= 1'b1;
        edit_word[0]           <= tx_words[channel].pop_front();
        wrote[channel]          = 1'b1;
      end
    end
    wrote_q = wrote;
  end

  // ===========================================================================
  // Receive monitor of side B
  // ===========================================================================
  bytes_t rx_frame [2];
  int     delivered [2];

  always @(posedge core_clk) begin
    bytes_t expected;
    for (int ch = 0; ch < 2; ch++) begin
      if (core_rst_n && fwd_valid[1][ch]) begin
        if (fwd_word[1][ch].start) begin
          rx_frame[ch].delete();
        end
        for (int i = 0; i < int'(fwd_word[1][ch].bytes); i++) begin
          rx_frame[ch].push_back(fwd_word[1][ch].data[8*i +: 8]);
        end
        if (fwd_word[1][ch].last) begin
          if (fwd_word[1][ch].error != RX_OK) begin
            fail($sformatf("channel %0d frame received with error %0d", ch, fwd_word[1][ch].error));
          end
          if (expect_frames[ch].size() == 0) begin
            fail($sformatf("phantom frame on channel %0d", ch));
          end
          expected = expect_frames[ch].pop_front();
          if (expected.size() != rx_frame[ch].size()) begin
            fail($sformatf("channel %0d frame of %0d bytes, expected %0d", ch, rx_frame[ch].size(),
                           expected.size()));
          end
          foreach (expected[i]) begin
            if (expected[i] != rx_frame[ch][i]) begin
              fail($sformatf("channel %0d frame byte %0d differs", ch, i));
            end
          end
          delivered[ch]++;
        end
      end
    end
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic reg_access(int side, bit write, logic [REG_AW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    reg_req[side].valid <= 1'b1;
    reg_req[side].write <= write;
    reg_req[side].addr  <= addr;
    reg_req[side].wdata <= wdata;
    do begin
      @(posedge core_clk);
    end while (!reg_rsp[side].ready);
    rdata = reg_rsp[side].rdata;
    if (reg_rsp[side].error) begin
      fail($sformatf("register access to %h refused", addr));
    end
    reg_req[side].valid <= 1'b0;
    @(posedge core_clk);
  endtask

  task automatic reg_write(int side, logic [REG_AW-1:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    reg_access(side, 1'b1, addr, wdata, rdata);
  endtask

  task automatic reg_read(int side, logic [REG_AW-1:0] addr, output logic [31:0] rdata);
    reg_access(side, 1'b0, addr, '0, rdata);
  endtask

  task automatic wait_core(int cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    logic [31:0] frag_tx;
    logic [31:0] frag_rx;
    logic [31:0] ass_ok;
    int          guard;

    void'($urandom(SEED));
    $assertoff;
    cycle       = 0;
    core_rst_n  = 1'b1;
    xgmii_rst_n = 1'b1;
    edit_valid  = '0;
    edit_word   = '0;
    reg_req     = '0;
    hold        = '0;
    #1;
    core_rst_n  = 1'b0;
    xgmii_rst_n = 1'b0;
    #20000;
    $asserton;
    xgmii_rst_n = 1'b1;
    #10000;
    @(posedge core_clk);
    #1;
    core_rst_n = 1'b1;
    wait_core(40);

    // -------------------------------------------------------------------------
    // Verification in both directions
    // -------------------------------------------------------------------------
    for (int side = 0; side < 2; side++) begin
      reg_write(side, ADDR_MM_VERIFY, 32'h301);
      reg_write(side, ADDR_MM_CONTROL, 32'h1);
    end
    wait_core(4000);
    for (int side = 0; side < 2; side++) begin
      reg_read(side, ADDR_MM_STATUS, value);
      if (value[2:0] != 3'(STATUS_SUCCEEDED) || !preempt_active[side]) begin
        fail($sformatf("side %0d verify status %0d after the partner's respond", side, value[2:0]));
      end
    end
    $display("case link_verify: both ends SUCCEEDED on the partner's respond");

    // -------------------------------------------------------------------------
    // Mixed traffic with random hold
    // -------------------------------------------------------------------------
    for (int i = 0; i < 60; i++) begin
      queue_frame(1, ($urandom_range(5) == 0) ? $urandom_range(9212, 1600) : $urandom_range(1500, 60));
      for (int e = $urandom_range(3); e > 0; e--) begin
        queue_frame(0, $urandom_range(300, 60));
      end
    end
    guard = 0;
    while (expect_frames[0].size() + expect_frames[1].size() > 0) begin
      wait_core($urandom_range(2000, 100));
      hold[0] = 1'b1;
      wait_core($urandom_range(300, 20));
      hold[0] = 1'b0;
      guard++;
      if (guard > 2000) fail("frames never arrived at the partner");
    end
    wait_core(200);
    reg_read(0, ADDR_MM_FRAG_TX, frag_tx);
    reg_read(1, ADDR_MM_FRAG_RX, frag_rx);
    reg_read(1, ADDR_MM_ASS_OK, ass_ok);
    if (frag_tx == 0) fail("no frame was preempted");
    if (frag_rx != frag_tx) fail($sformatf("%0d fragments sent, %0d received", frag_tx, frag_rx));
    $display("case link_traffic: %0d express and %0d preemptable frames delivered, %0d continuation fragments, %0d reassembled",
             delivered[0], delivered[1], frag_tx, ass_ok);
    $display("PASS");
    $finish;
  end

endmodule
