// =============================================================================
// tb_mac.sv : port MAC unit testbench
// =============================================================================

// Models are updated with blocking assignments inside clocked blocks. Queue
// variables of the monitors are kept at module level, because locals of an
// inlined task would be built again in every cycle.
/* verilator lint_off BLKSEQ */
/* verilator lint_off ZERODLY */
module tb_mac;
  import arn_pkg::*;


  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int          PORT          = 3;
  localparam real         CORE_HALF_PS  = 1111.0;
  localparam real         XGMII_HALF_PS = 3200.0;
  localparam real         PPM_OFFSET    = 100.0;
  localparam int          SEED          = 7;
  localparam longint      WATCHDOG      = 64'd24_000_000;
  localparam longint      CORE_PERIOD_PS = 2222;
  // Port MAC section 2.5: a receive stamp holds the time of a core edge 5.42
  // to 7.64 ns after the first byte after the SFD crosses the pins, where the
  // byte in lane i of a word crosses 0.8 ns x i after the edge of the word.
  localparam longint      LANE_PS           = 800;
  localparam longint      RX_STAMP_MIN_PS   = 5_420;
  localparam longint      RX_STAMP_MAX_PS   = 7_646;
  // Transmit: start word leaving the FIFO to the edge that launches the SFD
  // word, one XGMII cycle for a lane-0 start and two for lane 4, and the
  // capture 2 to 3 core cycles after the start word left, half a word later
  // for lane 4. Section 3.4: a stamp holds the time of a core edge 8.36 to
  // 10.58 ns before the first byte after the SFD leaves.
  localparam longint      XGMII_PERIOD_PS   = 6400;
  localparam longint      TX_CAPTURE_MIN_PS = 4_400;
  localparam longint      TX_CAPTURE_MAX_PS = 6_700;
  localparam longint      TX_STAMP_MIN_PS   = 8_352;
  localparam longint      TX_STAMP_MAX_PS   = 10_582;
  localparam logic [31:0] CRC_POLY      = 32'hEDB8_8320;
  // Port MAC section 4: a TX_THRESHOLD above 12 acts as 12.
  localparam int          TX_THRESHOLD_MAX = 12;
  localparam int          TX_RESERVE_MAX   = 3;
  localparam int          THRESHOLD_PROBES [5] = '{14, 15, 16, 17, 31};
  localparam int          TX_DEPTH         = 16;
  // Interface Specification section 4: a frame whose start arrives more than
  // 40 ns after the end of the initialisation sweep is received.
  localparam longint      SWEEP_ACCEPT_PS  = 40_000;
  localparam int          SWEEP_ACCEPT_CYCLES = 18;
  // The joint reset reaches the decode within this time of a core reset.
  localparam longint      RESET_REFUSE_PS  = 100_000;

  localparam logic [REG_AW-1:0] ADDR_CONTROL       = 'h00;
  localparam logic [REG_AW-1:0] ADDR_MAX_FRAME     = 'h04;
  localparam logic [REG_AW-1:0] ADDR_TX_THRESHOLD  = 'h08;
  localparam logic [REG_AW-1:0] ADDR_STATUS        = 'h0C;
  localparam logic [REG_AW-1:0] ADDR_RX_PORT_DROPS = 'h10;
  localparam logic [REG_AW-1:0] ADDR_TX_UNDERRUNS  = 'h3C;

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------
  // Clocks and DUT
  // ---------------------------------------------------------------------------
  logic core_clk;
  logic xgmii_clk;
  logic core_rst_n;
  logic xgmii_rst_n;
  real  xgmii_half_ps;

  logic       [63:0]     xgmii_rxd;
  logic       [ 7:0]     xgmii_rxc;
  logic       [63:0]     xgmii_txd;
  logic       [ 7:0]     xgmii_txc;
  logic       [1:0]      mac_fwd_valid;
  chan_word_t [1:0]      mac_fwd_word;
  timestamp_t [1:0]      mac_fwd_ts;
  logic       [1:0]      fwd_mac_ready;
  logic       [1:0]      edit_mac_valid;
  tx_word_t              edit_mac_word;
  logic       [1:0][5:0] mac_bm_tx_free;
  timestamp_t            tb_mac_rx_time;
  timestamp_t            tb_mac_tx_time;
  tx_ts_t                mac_mgmt_tx_ts;
  logic                  mgmt_mac_tx_ts_ready;
  logic                  mac_mgmt_rx_overflow;
  reg_req_t              mgmt_mac_req;
  reg_rsp_t              mac_mgmt_rsp;

  arn_port_mac #(
    .PORT (PORT)
  ) u_dut (
    .xgmii_clk            (xgmii_clk),
    .xgmii_rst_n          (xgmii_rst_n),
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_n),
    .init_done            (init_done),
    .xgmii_rxd            (xgmii_rxd),
    .xgmii_rxc            (xgmii_rxc),
    .xgmii_txd            (xgmii_txd),
    .xgmii_txc            (xgmii_txc),
    .mac_fwd_valid        (mac_fwd_valid),
    .mac_fwd_word         (mac_fwd_word),
    .mac_fwd_ts           (mac_fwd_ts),
    .fwd_mac_ready        (fwd_mac_ready),
    .edit_mac_valid       (edit_mac_valid),
    .edit_mac_word        (edit_mac_word),
    .mac_bm_tx_free       (mac_bm_tx_free),
    .tb_mac_rx_time       (tb_mac_rx_time),
    .tb_mac_tx_time       (tb_mac_tx_time),
    .mac_mgmt_tx_ts       (mac_mgmt_tx_ts),
    .mgmt_mac_tx_ts_ready (mgmt_mac_tx_ts_ready),
    .mac_mgmt_rx_overflow (mac_mgmt_rx_overflow),
    .sch_mac_hold           (1'b0),
    .mac_sch_preempt_active (),
    .mac_sch_pmac_busy      (),
    .mac_sch_pmac_sent      (),
    .bm_mac_stop            (1'b0),
    .mgmt_mac_req         (mgmt_mac_req),
    .mac_mgmt_rsp         (mac_mgmt_rsp)
  );

  initial begin
    core_clk      = 1'b0;
    xgmii_clk     = 1'b0;
    xgmii_half_ps = XGMII_HALF_PS;
    xgmii_edge_ps = 0.0;
  end

  // Times are in picoseconds. The XGMII edges follow a real-valued schedule,
  // so an offset of 100 ppm is kept on average.
  real xgmii_edge_ps;

  always #(int'(CORE_HALF_PS)) core_clk = !core_clk;

  always begin
    xgmii_edge_ps = xgmii_edge_ps + xgmii_half_ps;
    #(longint'(xgmii_edge_ps) - longint'($time));
    xgmii_clk = !xgmii_clk;
  end

  // ---------------------------------------------------------------------------
  // Initialisation sweep
  // ---------------------------------------------------------------------------
  // The core units sweep their tables for sweep_cycles after a core reset.
  // The forwarder takes no receive word until the sweep is done.
  logic   init_done;
  int     sweep_cycles;
  int     sweep_count;
  longint sweep_end_ps;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      init_done   <= 1'b0;
      sweep_count <= 0;
    end else if (!init_done) begin
      if (sweep_count >= sweep_cycles) begin
        init_done    <= 1'b1;
        sweep_end_ps  = $time;
      end else begin
        sweep_count <= sweep_count + 1;
      end
    end
  end

  // core cycle count, also the time base seen by the MAC
  longint cycle;
  bit     trace_on;

  initial begin
    trace_on = $test$plusargs("trace");
  end

  always @(posedge core_clk) begin
    cycle = cycle + 1;
    if (trace_on && (cycle % 20000) == 0) begin
      $display("[%0d] rx queue %0d order %0d tx words %0d/%0d order %0d/%0d", cycle, rx_lanes.size(),
               rx_order.size(), tx_words[0].size(), tx_words[1].size(), tx_order[0].size(),
               tx_order[1].size());
      $fflush();
    end
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d core cycles", cycle);
    end
  end

  // The port times carry the time of the previous core edge in picoseconds,
  // as the time base shows T(n-1) in cycle n. A captured value is therefore
  // the ideal time base delay away from the SFD time.
  always @(posedge core_clk) begin
    tb_mac_rx_time <= 78'($time);
    tb_mac_tx_time <= 78'($time);
  end

  // ---------------------------------------------------------------------------
  // Reference CRC, one bit at a time
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] ref_fcs(bytes_t data, int count);
    /*verilator no_inline_task*/
    logic [31:0] crc;
    logic        feedback;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < 8; b++) begin
        feedback = crc[0] ^ data[i][b];
        crc      = crc >> 1;
        if (feedback) begin
          crc = crc ^ CRC_POLY;
        end
      end
    end
    return ~crc;
  endfunction

  int unsigned loss_epoch;
  bit          loss_active;

  function automatic void fail(string message);
    $fatal(1, "[%0d] %s", cycle, message);
  endfunction

  // ===========================================================================
  // Receive driver
  // ===========================================================================
  typedef struct {
    bytes_t      frame_bytes;   // payload and FCS as sent
    int          payload_len;
    rx_error_t   error;
    int          max_len;
    bit          optional;
    int unsigned epoch;
    longint      sfd_ps;
    int          start_lane;
  } rx_expect_t;

  rx_expect_t  rx_expect [int];
  int          rx_order [$];
  int          rx_next_id;
  logic [8:0]  rx_lanes [$];       // {control, byte}
  int          rx_tags [$];        // frame id at SFD and last byte, else -1
  longint      rx_position;        // stream position of the next pushed byte
  int          rx_max_len;

  localparam int TAG_NONE = -1;
  localparam int TAG_END  = 1 << 30;

  task automatic rx_push(logic control, byte unsigned value, int tag);
    rx_lanes.push_back({control, value});
    rx_tags.push_back(tag);
    rx_position++;
  endtask

  // Sends one frame. kind: 0 good, 1 bad FCS, 2 coding error at error_at,
  // 3 cut by a new start after cut_at bytes.
  task automatic rx_send(bytes_t payload, int kind, int lane, int gap, int error_at);
    rx_expect_t expect_entry;
    logic [31:0] fcs;
    bytes_t      frame_bytes;
    int          id;
    int          total;
    id = rx_next_id++;
    frame_bytes = payload;
    fcs = ref_fcs(payload, payload.size());
    if (kind == 1) begin
      fcs = fcs ^ 32'h0000_0100;
    end
    for (int i = 0; i < 4; i++) begin
      frame_bytes.push_back(fcs[8*i +: 8]);
    end
    total = frame_bytes.size();

    expect_entry.frame_bytes        = frame_bytes;
    expect_entry.payload_len = payload.size();
    expect_entry.max_len     = rx_max_len;
    expect_entry.optional    = 1'b0;
    expect_entry.epoch       = loss_epoch;
    expect_entry.sfd_ps      = -1;
    if (kind == 2 || kind == 3) begin
      expect_entry.error = RX_CODING;
    end else if (total > rx_max_len) begin
      expect_entry.error = RX_OVERSIZE;
    end else if (total < MIN_FRAME_BYTES) begin
      expect_entry.error = RX_RUNT;
    end else if (kind == 1) begin
      expect_entry.error = RX_FCS;
    end else begin
      expect_entry.error = RX_OK;
    end
    rx_expect[id] = expect_entry;
    rx_order.push_back(id);

    // alignment: at least gap idles, then to the chosen lane
    for (int i = 0; i < gap; i++) begin
      rx_push(1'b1, 8'h07, TAG_NONE);
    end
    if (lane < 0) begin
      lane = int'(rx_position % 8);
    end
    while ((rx_position % 8) != longint'(lane)) begin
      rx_push(1'b1, 8'h07, TAG_NONE);
    end
    rx_lane_starts[lane / 4]++;
    rx_expect[id].start_lane = lane;
    rx_push(1'b1, 8'hFB, TAG_NONE);
    for (int i = 0; i < 6; i++) begin
      rx_push(1'b0, 8'h55, TAG_NONE);
    end
    rx_push(1'b0, 8'hD5, id);
    for (int i = 0; i < total; i++) begin
      if ((kind == 2) && (i == error_at)) begin
        rx_push(1'b1, 8'hFE, TAG_NONE);
      end else if ((kind == 3) && (i == error_at)) begin
        while ((rx_position % 4) != 0) begin
          rx_push(1'b0, 8'hAA, TAG_NONE);
        end
        return;
      end else begin
        rx_push(1'b0, frame_bytes[i], (i == total - 1) ? (TAG_END + id) : TAG_NONE);
      end
    end
    rx_push(1'b1, 8'hFD, TAG_NONE);
  endtask

  // A short queue is padded with idles, which moves the stream position on.
  int     rx_sfd_pending;
  bit     rx_sfd_logging;
  longint rx_sfd_log [$];

  always @(posedge xgmii_clk) begin
    logic [63:0] data;
    logic [ 7:0] control;
    logic [8:0] lane_value;
    int         tag;
    // the word driven at the last edge is sampled by the MAC at this one
    if (rx_sfd_pending >= 0) begin
      if (rx_expect.exists(rx_sfd_pending)) begin
        rx_expect[rx_sfd_pending].sfd_ps = $time;
      end
      if (rx_sfd_logging) begin
        rx_sfd_log.push_back($time);
      end
      rx_sfd_pending = -1;
    end
    if (rx_lanes.size() < 8) begin
      while ((rx_position % 8) != 0) begin
        rx_push(1'b1, 8'h07, TAG_NONE);
      end
      if (rx_lanes.size() == 0) begin
        for (int i = 0; i < 8; i++) begin
          rx_push(1'b1, 8'h07, TAG_NONE);
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      lane_value        = rx_lanes.pop_front();
      tag               = rx_tags.pop_front();
      control[i]        = lane_value[8];
      data[8*i +: 8]    = lane_value[7:0];
      if (tag >= TAG_END) begin
        if (loss_active || (rx_expect[tag - TAG_END].epoch != loss_epoch)) begin
          rx_expect[tag - TAG_END].optional = 1'b1;
        end
      end else if (tag >= 0) begin
        rx_sfd_pending = tag;
        if (loss_active) begin
          rx_expect[tag].optional = 1'b1;
        end
        rx_expect[tag].epoch = loss_epoch;
      end
    end
    xgmii_rxd <= data;
    xgmii_rxc <= control;
  end

  // ===========================================================================
  // Receive monitor at the core side
  // ===========================================================================
  int          rx_ready_percent;
  bytes_t      rx_frame;
  bit          rx_open;
  longint      rx_frame_ts;   // picoseconds
  int          rx_received;
  int          rx_good;
  int          rx_skipped;
  int          rx_cut;
  int          rx_abort_cut;
  int          rx_overflow_pulses;
  int          rx_abort_words;
  longint      rx_delay_min;
  longint      rx_delay_max;
  longint      rx_delay_sum;
  longint      rx_delay_count;
  int          rx_lane_starts [2];

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      fwd_mac_ready[0] <= init_done && ($urandom_range(99) < rx_ready_percent);
    end
    fwd_mac_ready[1] <= 1'($urandom_range(1));
  end

  always @(posedge core_clk) begin
    if (mac_fwd_valid[1]) begin
      fail("preemptable receive channel presented a word");
    end
    if (core_rst_n && mac_mgmt_rx_overflow) begin
      rx_overflow_pulses++;
    end
    if (!core_rst_n) begin
      rx_open = 1'b0;
      rx_frame.delete();
    end else if (mac_fwd_valid[0] && fwd_mac_ready[0]) begin
      chan_word_t word;
      word = mac_fwd_word[0];
      if (word.bytes == 0 || word.bytes > 32) begin
        fail($sformatf("word with %0d bytes", word.bytes));
      end
      if (word.start) begin
        if (rx_open) begin
          fail("start word inside an open frame");
        end
        rx_open     = 1'b1;
        rx_frame_ts = longint'(mac_fwd_ts[0]);
        rx_frame.delete();
      end else if (!rx_open) begin
        fail("word outside a frame");
      end
      if (!word.last && word.bytes != 32) begin
        fail("short word before the last");
      end
      for (int i = 0; i < int'(word.bytes); i++) begin
        rx_frame.push_back(word.data[8*i +: 8]);
      end
      if (word.last) begin
        rx_open = 1'b0;
        if (word.error == RX_ABORT) begin
          rx_abort_words++;
        end
        rx_check(word.error);
      end
    end
  end

  function automatic int frame_id(bytes_t data);
    /*verilator no_inline_task*/
    return {data[3], data[2], data[1], data[0]};
  endfunction

  rx_expect_t rx_check_entry;

  task automatic rx_check(rx_error_t error);
    int          id;
    longint      delay;
    bit          match;
    rx_received++;
    forever begin
      if (rx_order.size() == 0) begin
        fail($sformatf("phantom frame of %0d bytes, error %0d", rx_frame.size(), error));
      end
      id           = rx_order[0];
      rx_check_entry = rx_expect[id];
      match = (rx_frame.size() >= 4) && (rx_check_entry.payload_len >= 4) &&
              (frame_id(rx_frame) == frame_id(rx_check_entry.frame_bytes));
      if (match || !rx_check_entry.optional || (rx_frame.size() < 4)) begin
        break;
      end
      rx_skipped++;
      void'(rx_order.pop_front());
      rx_expect.delete(id);
    end
    void'(rx_order.pop_front());
    rx_expect.delete(id);

    // Interface Specification section 4: frames that start before the end of
    // the initialisation sweep are dropped.
    if (rx_check_entry.sfd_ps < sweep_end_ps) begin
      fail($sformatf("frame %0d started %0d ns before the end of the initialisation sweep", id,
                     (sweep_end_ps - rx_check_entry.sfd_ps) / 1000));
    end

    if (error == RX_OK) begin
      if (rx_check_entry.error != RX_OK) begin
        fail($sformatf("frame %0d accepted as good, expected error %0d", id, rx_check_entry.error));
      end
      if (rx_frame.size() != rx_check_entry.payload_len) begin
        fail($sformatf("frame %0d has %0d bytes, expected %0d", id, rx_frame.size(),
                       rx_check_entry.payload_len));
      end
      rx_good++;
    end else if (error == RX_OVERFLOW && rx_check_entry.optional) begin
      rx_cut++;
    end else if (error == RX_ABORT && rx_check_entry.optional) begin
      rx_abort_cut++;
    end else if (error != rx_check_entry.error) begin
      fail($sformatf("frame %0d error %0d, expected %0d", id, error, rx_check_entry.error));
    end
    if (error == RX_OVERSIZE && rx_frame.size() > rx_check_entry.max_len) begin
      fail($sformatf("oversized frame %0d wrote %0d bytes", id, rx_frame.size()));
    end
    // The closing word of a cut frame carries one byte of no value, and so
    // does the only word of an errored frame that ended within 5 bytes.
    if (error == RX_ABORT || error == RX_OVERFLOW || (error != RX_OK && rx_frame.size() == 1)) begin
      void'(rx_frame.pop_back());
    end
    begin
      for (int i = 0; i < rx_frame.size(); i++) begin
        if (i >= rx_check_entry.frame_bytes.size() || rx_frame[i] != rx_check_entry.frame_bytes[i]) begin
          if (!(error != RX_OK && rx_check_entry.payload_len < 4)) begin
            fail($sformatf("frame %0d byte %0d differs: error %0d, expected %0d, %0d of %0d bytes",
                           id, i, error, rx_check_entry.error, rx_frame.size(),
                           rx_check_entry.frame_bytes.size()));
          end
        end
      end
    end

    // timestamp pairing, against the byte after the SFD
    delay = rx_frame_ts - rx_check_entry.sfd_ps -
            LANE_PS * longint'((rx_check_entry.start_lane + 7) % 8 + 1);
    if (delay < RX_STAMP_MIN_PS || delay > RX_STAMP_MAX_PS) begin
      fail($sformatf("frame %0d from lane %0d stamped %0d ps after its timestamp point", id,
                     rx_check_entry.start_lane, delay));
    end
    if (delay < rx_delay_min) rx_delay_min = delay;
    if (delay > rx_delay_max) rx_delay_max = delay;
    rx_delay_sum += delay;
    rx_delay_count++;
  endtask

  // ===========================================================================
  // Transmit driver at the core side
  // ===========================================================================
  typedef struct {
    bytes_t      payload;
    bit          ts_request;
    logic [7:0]  tag;
    bit          optional;
  } tx_expect_t;

  tx_expect_t  tx_expect [int];
  int          tx_order [2][$];
  int          tx_next_id;
  tx_word_t    tx_words [2][$];
  int          tx_word_ids [2][$];
  int          tx_write_percent;
  int          tx_reserve;

  task automatic tx_queue(int channel, int length, bit ts_request);
    tx_expect_t expect_entry;
    tx_word_t   word;
    int         id;
    id = tx_next_id++;
    expect_entry.payload.delete();
    for (int i = 0; i < length; i++) begin
      expect_entry.payload.push_back(8'($urandom));
    end
    {expect_entry.payload[3], expect_entry.payload[2], expect_entry.payload[1],
     expect_entry.payload[0]} = id;
    expect_entry.payload[4]  = 8'(channel);
    expect_entry.ts_request  = ts_request;
    expect_entry.tag         = 8'(id);
    expect_entry.optional    = loss_active;
    tx_expect[id] = expect_entry;
    tx_order[channel].push_back(id);
    for (int offset = 0; offset < length; offset += 32) begin
      word            = '0;
      word.start      = (offset == 0);
      word.last       = (offset + 32 >= length);
      word.bytes      = word_bytes_t'((length - offset > 32) ? 32 : length - offset);
      word.ts_request = word.start && ts_request;
      word.ts_tag     = word.start ? 8'(id) : 8'h00;
      for (int i = 0; i < int'(word.bytes); i++) begin
        word.data[8*i +: 8] = expect_entry.payload[offset + i];
      end
      tx_words[channel].push_back(word);
      tx_word_ids[channel].push_back(id);
    end
  endtask

  // The free count may not yet include the write of the previous cycle, so
  // that write is counted here as the buffer manager counts words in flight.
  // tx_reserve words are left free, as the reader may leave up to three.
  function automatic bit tx_room(int channel);
    return int'(mac_bm_tx_free[channel]) > int'(edit_mac_valid[channel]) + tx_reserve;
  endfunction

  // Words presented so far of each frame, by channel and start tag. The MAC
  // sees them later than this count, so a start below the threshold by this
  // count is a start below the threshold in the MAC as well.
  int         tx_written_words [2][256];
  bit         tx_written_last [2][256];
  logic [7:0] tx_write_tag [2];
  tx_word_t   tx_write_word;
  int         tx_start_threshold;

  function automatic void tx_note_written(int channel, tx_word_t word);
    if (word.start) begin
      tx_write_tag[channel]                  = word.ts_tag;
      tx_written_words[channel][word.ts_tag] = 0;
    end
    tx_written_words[channel][tx_write_tag[channel]]++;
    tx_written_last[channel][tx_write_tag[channel]] = word.last;
  endfunction

  // Paced writes
  // With tx_pace_cycles set, the first four words of every frame are written
  // at least that many core cycles apart on their channel, and the rest at
  // the write percentage.
  int     tx_pace_cycles;
  longint tx_last_write_cycle [2];

  function automatic bit tx_held(int channel);
    int index;
    if (tx_pace_cycles == 0 || tx_words[channel].size() == 0) begin
      return 1'b0;
    end
    index = tx_words[channel][0].start ? 0 : tx_written_words[channel][tx_write_tag[channel]];
    return (index < 4) && (cycle - tx_last_write_cycle[channel] < longint'(tx_pace_cycles));
  endfunction

  function automatic bit tx_can_write(int channel);
    return tx_words[channel].size() != 0 && tx_room(channel) && !tx_held(channel);
  endfunction

  always @(posedge core_clk) begin
    int channel;
    if (core_rst_n && ($urandom_range(99) < tx_write_percent)) begin
      channel = $urandom_range(1);
      if (!tx_can_write(channel)) begin
        channel = 1 - channel;
      end
      edit_mac_valid <= '0;
      if (tx_can_write(channel)) begin
        tx_write_word            = tx_words[channel].pop_front();
        edit_mac_valid[channel] <= 1'b1;
        edit_mac_word           <= tx_write_word;
        tx_note_written(channel, tx_write_word);
        tx_last_write_cycle[channel] = cycle;
        if (loss_active) begin
          tx_expect[tx_word_ids[channel][0]].optional = 1'b1;
        end
        void'(tx_word_ids[channel].pop_front());
      end
    end else begin
      edit_mac_valid <= '0;
    end
  end

  // ===========================================================================
  // Transmit monitor at XGMII
  // ===========================================================================
  typedef struct {
    logic [7:0] tag;
    longint     start_cycle;
    longint     pop_ps;
    longint     sfd_ps;
    int         lane;
    bit         optional;
  } tx_stamp_expect_t;

  // Start words taken for the line, from the express FIFO read side and the
  // head of the preemptable word queue. Each start on the line belongs to the
  // oldest of them.
  typedef struct {
    bit         ts_request;
    logic [7:0] tag;
    longint     pop_ps;
  } tx_pop_t;

  tx_pop_t tx_popped [$];
  tx_pop_t tx_line_pop;

  // Port MAC section 3.2: a frame starts only once TX_THRESHOLD of its words
  // or its last word are in its FIFO.
  function automatic void tx_check_start(int channel, logic [7:0] tag);
    if (!tx_written_last[channel][tag] && tx_written_words[channel][tag] < tx_start_threshold) begin
      fail($sformatf("frame with tag %0d started on channel %0d with %0d of its words written, threshold %0d",
                     tag, channel, tx_written_words[channel][tag], tx_start_threshold));
    end
  endfunction

  longint tx_stamp_pop_ps [2];

  always @(posedge xgmii_clk) begin
    if (xgmii_rst_n && u_dut.u_tx.pop_start) begin
      tx_check_start(0, u_dut.tx_fifo_rd_data[0].ts_tag);
      tx_popped.push_back('{ts_request: u_dut.tx_fifo_rd_data[0].ts_request,
                            tag: u_dut.tx_fifo_rd_data[0].ts_tag, pop_ps: $time});
      if (u_dut.tx_fifo_rd_data[0].ts_request) begin
        tx_stamp_pop_ps[0] = $time;
      end
    end
    if (xgmii_rst_n && u_dut.u_tx.pm_start) begin
      tx_check_start(1, u_dut.u_tx.queue_head_word.ts_tag);
      tx_popped.push_back('{ts_request: u_dut.u_tx.queue_head_word.ts_request,
                            tag: u_dut.u_tx.queue_head_word.ts_tag, pop_ps: $time});
      if (u_dut.u_tx.queue_head_word.ts_request) begin
        tx_stamp_pop_ps[1] = $time;
      end
    end
  end

  // A stamp toggle may change only when a start word with ts_request leaves
  // its FIFO, or while the core side is held in the joint reset. Any other
  // change would reach the core as a stamp without a frame.
  logic [1:0] tx_toggle_last;
  int         tx_toggle_clears;

  always @(u_dut.tx_core_stamp_toggle) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (u_dut.tx_core_stamp_toggle[ch] !== tx_toggle_last[ch] && cycle > 10) begin
        if (!u_dut.tx_core_joint_rst_n[ch]) begin
          tx_toggle_clears++;
        end else if (tx_stamp_pop_ps[ch] != $time) begin
          fail($sformatf("stamp toggle %0d changed without a start word", ch));
        end
      end
    end
    tx_toggle_last = u_dut.tx_core_stamp_toggle;
  end

  // The lane-4 toggle follows its start word by half a word.
  logic [1:0] tx_lane4_toggle_last;

  always @(u_dut.tx_core_lane4_toggle) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (u_dut.tx_core_lane4_toggle[ch] !== tx_lane4_toggle_last[ch] && cycle > 10) begin
        if (!u_dut.tx_core_joint_rst_n[ch]) begin
          tx_toggle_clears++;
        end else if (tx_stamp_pop_ps[ch] + XGMII_PERIOD_PS / 2 != $time) begin
          fail($sformatf("lane-4 stamp toggle %0d changed without a start word", ch));
        end
      end
    end
    tx_lane4_toggle_last = u_dut.tx_core_lane4_toggle;
  end

  bytes_t           tx_frame;
  bit               tx_in_frame;
  int               tx_preamble_count;
  longint           tx_byte_position;
  longint           tx_end_position;
  longint           tx_start_cycle;
  bit               tx_after_end;
  bit               tx_after_error;
  int               tx_good;
  int               tx_aborted;
  int               tx_skipped;
  int               tx_gap_min;
  bit               tx_gap_measure;
  int               tx_gap_count;
  longint           tx_gap_sum;
  int               tx_gap_max;
  int               tx_lane_starts [2];
  tx_stamp_expect_t tx_stamp_expect [$];
  int               tx_stamps;
  longint           tx_delay_min [2];
  longint           tx_delay_max [2];
  longint           tx_delay_sum [2];
  longint           tx_delay_count [2];
  longint           tx_sfd_ps;
  int               tx_start_lane;
  longint           xgmii_last_edge_ps;

  tx_expect_t tx_done_entry;
  bytes_t     tx_done_payload;

  task automatic tx_frame_done();
    int         id;
    int         channel;
    logic [31:0] fcs;
    if (tx_frame.size() < 8) begin
      fail("transmitted frame shorter than its FCS");
    end
    tx_done_payload = tx_frame[0 : tx_frame.size() - 5];
    fcs = {tx_frame[tx_frame.size() - 1], tx_frame[tx_frame.size() - 2],
           tx_frame[tx_frame.size() - 3], tx_frame[tx_frame.size() - 4]};
    if (fcs != ref_fcs(tx_done_payload, tx_done_payload.size())) begin
      fail("transmitted FCS wrong");
    end
    id      = frame_id(tx_done_payload);
    channel = int'(tx_done_payload[4]);
    if (channel > 1) begin
      fail("transmitted frame with an unknown channel");
    end
    forever begin
      if (tx_order[channel].size() == 0) begin
        fail($sformatf("phantom transmit frame %0d", id));
      end
      if (tx_order[channel][0] == id || !tx_expect[tx_order[channel][0]].optional) begin
        break;
      end
      tx_skip(channel);
    end
    if (tx_order[channel][0] != id) begin
      fail($sformatf("transmit frame %0d out of order, expected %0d", id, tx_order[channel][0]));
    end
    void'(tx_order[channel].pop_front());
    tx_done_entry = tx_expect[id];
    tx_expect.delete(id);
    if (tx_done_payload.size() != tx_done_entry.payload.size()) begin
      fail($sformatf("transmit frame %0d has %0d bytes, expected %0d", id, tx_done_payload.size(),
                     tx_done_entry.payload.size()));
    end
    foreach (tx_done_payload[i]) begin
      if (tx_done_payload[i] != tx_done_entry.payload[i]) begin
        fail($sformatf("transmit frame %0d byte %0d differs", id, i));
      end
    end
    if (trace_on) begin
      $display("[%0d] frame %0d channel %0d tag %0d stamp %0d optional %0d start %0d", cycle, id,
               channel, tx_done_entry.tag, tx_done_entry.ts_request, tx_done_entry.optional,
               tx_start_cycle);
    end
    if (tx_line_pop.ts_request != tx_done_entry.ts_request ||
        (tx_done_entry.ts_request && tx_line_pop.tag != tx_done_entry.tag)) begin
      fail($sformatf("transmit frame %0d left the FIFO with request %0d tag %0d", id,
                     tx_line_pop.ts_request, tx_line_pop.tag));
    end
    if (tx_done_entry.ts_request) begin
      tx_stamp_expect.push_back('{tag: tx_done_entry.tag, start_cycle: tx_start_cycle,
                                  pop_ps: tx_line_pop.pop_ps, sfd_ps: tx_sfd_ps,
                                  lane: tx_start_lane, optional: tx_done_entry.optional});
      tx_stamp_match();
    end
    tx_good++;
  endtask

  // The line is sampled at the rising edge, before the MAC updates it.
  always @(posedge xgmii_clk) begin
    logic [7:0] value;
    logic       control;
    if (!xgmii_rst_n || cycle < 10) begin
      tx_in_frame  = 1'b0;
      tx_after_end = 1'b0;
    end else for (int lane = 0; lane < 8; lane++) begin
      value   = xgmii_txd[8*lane +: 8];
      control = xgmii_txc[lane];
      if (!tx_in_frame) begin
        if (control && value == 8'hFB) begin
          if (lane != 0 && lane != 4) begin
            fail("start outside lanes 0 and 4");
          end
          tx_lane_starts[lane / 4]++;
          if (tx_after_end) begin
            int gap;
            gap = int'(tx_byte_position - tx_end_position);
            if (gap < tx_gap_min) tx_gap_min = gap;
            if (gap < 9) begin
              fail($sformatf("inter-packet gap of %0d bytes", gap));
            end
            if (tx_gap_measure) begin
              tx_gap_count++;
              tx_gap_sum += longint'(gap);
              if (gap > tx_gap_max) tx_gap_max = gap;
            end
          end
          if (tx_popped.size() == 0) begin
            fail("start character without a start word taken from a FIFO");
          end
          tx_line_pop       = tx_popped.pop_front();
          tx_in_frame       = 1'b1;
          tx_preamble_count = 0;
          tx_start_cycle    = cycle;
          tx_start_lane     = lane;
          tx_frame.delete();
        end else if (tx_after_error && control && value == 8'hFD) begin
          tx_after_error = 1'b0;
        end else if (!(control && value == 8'h07)) begin
          fail($sformatf("unexpected character %h outside a frame", value));
        end else begin
          tx_after_error = 1'b0;
        end
      end else if (tx_preamble_count < 7) begin
        if (control || value != ((tx_preamble_count == 6) ? 8'hD5 : 8'h55)) begin
          fail("bad preamble or SFD");
        end
        // the word sampled here was launched at the previous edge
        if (tx_preamble_count == 6) begin
          tx_sfd_ps = xgmii_last_edge_ps;
        end
        tx_preamble_count++;
      end else if (!control) begin
        tx_frame.push_back(value);
      end else if (value == 8'hFD) begin
        tx_in_frame     = 1'b0;
        tx_after_end    = 1'b1;
        tx_end_position = tx_byte_position;
        tx_frame_done();
      end else if (value == 8'hFE) begin
        tx_note_cut();
        tx_in_frame     = 1'b0;
        tx_after_end    = 1'b0;
        tx_after_error  = 1'b1;
        tx_aborted++;
        if (tx_stamp_expect.size() != 0 && tx_stamp_expect[$].start_cycle == tx_start_cycle) begin
          tx_stamp_expect[$].optional = 1'b1;
        end
      end else begin
        fail($sformatf("control character %h inside a frame", value));
      end
      tx_byte_position++;
    end
    xgmii_last_edge_ps = $time;
  end

  // A port reset cuts the line, and start words already taken from a FIFO
  // never reach it.
  always @(negedge xgmii_rst_n) begin
    if (tx_in_frame) begin
      tx_note_cut();
    end
    foreach (tx_popped[i]) begin
      if (tx_popped[i].ts_request) begin
        tx_cut_tags[int'(tx_popped[i].tag)] = 1;
      end
    end
    tx_popped.delete();
    tx_in_frame  = 1'b0;
    tx_after_end = 1'b0;
  end

  // A frame cut by a reset after its start word left the FIFO may still be
  // stamped. Its tag is known from the FIFO read side. No other frame may
  // ever be stamped.
  int tx_cut_stamps;
  int tx_cut_tags [int];

  function automatic void tx_skip(int channel);
    int id;
    id = tx_order[channel].pop_front();
    tx_skipped++;
    tx_expect.delete(id);
    tx_stamp_match();
  endfunction

  function automatic bit cut_frame_stamp(logic [7:0] tag);
    if (tx_stamp_expect.size() != 0 && tx_stamp_expect[0].tag == tag) begin
      return 1'b0;
    end
    if (tx_cut_tags.exists(int'(tag))) begin
      tx_cut_tags.delete(int'(tag));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void tx_note_cut();
    if (tx_line_pop.ts_request) begin
      tx_cut_tags[int'(tx_line_pop.tag)] = 1;
    end
  endfunction

  // Stamps and finished frames meet in order. A stamp may come before its
  // frame has left the line.
  typedef struct {
    logic [7:0] tag;
    longint     time_ps;
  } tx_stamp_got_t;

  tx_stamp_got_t tx_stamp_got [$];

  function automatic void tx_stamp_match();
    longint capture;
    longint pipe;
    longint delay;
    int     lane;
    while (tx_stamp_got.size() > 0) begin
      if (tx_stamp_expect.size() > 0 && tx_stamp_expect[0].tag == tx_stamp_got[0].tag) begin
        lane    = tx_stamp_expect[0].lane / 4;
        capture = tx_stamp_got[0].time_ps + CORE_PERIOD_PS - tx_stamp_expect[0].pop_ps -
                  longint'(lane) * XGMII_PERIOD_PS / 2;
        pipe    = tx_stamp_expect[0].sfd_ps - tx_stamp_expect[0].pop_ps;
        delay   = tx_stamp_expect[0].sfd_ps - tx_stamp_got[0].time_ps +
                  LANE_PS * longint'((tx_stamp_expect[0].lane + 7) % 8 + 1);
        if (capture < TX_CAPTURE_MIN_PS || capture > TX_CAPTURE_MAX_PS) begin
          fail($sformatf("transmit time captured %0d ps after the start word left", capture));
        end
        if (delay < TX_STAMP_MIN_PS || delay > TX_STAMP_MAX_PS) begin
          fail($sformatf("lane-%0d transmit stamp %0d ps before its timestamp point", 4 * lane,
                         delay));
        end
        if (pipe < XGMII_PERIOD_PS * (longint'(lane) + 1) - 2 ||
            pipe > XGMII_PERIOD_PS * (longint'(lane) + 1) + 2) begin
          fail($sformatf("SFD of a lane-%0d start launched %0d ps after the start word left",
                         4 * lane, pipe));
        end
        if (delay < tx_delay_min[lane]) tx_delay_min[lane] = delay;
        if (delay > tx_delay_max[lane]) tx_delay_max[lane] = delay;
        tx_delay_sum[lane] += delay;
        tx_delay_count[lane]++;
        void'(tx_stamp_expect.pop_front());
        void'(tx_stamp_got.pop_front());
        tx_stamps++;
      end else if (cut_frame_stamp(tx_stamp_got[0].tag)) begin
        void'(tx_stamp_got.pop_front());
        tx_cut_stamps++;
      end else if (tx_stamp_expect.size() > 0 && tx_stamp_expect[0].optional) begin
        void'(tx_stamp_expect.pop_front());
      end else if (tx_stamp_expect.size() == 0) begin
        break;
      end else begin
        fail($sformatf("transmit timestamp tag %0d, expected %0d", tx_stamp_got[0].tag,
                       tx_stamp_expect[0].tag));
      end
    end
  endfunction

  always @(posedge core_clk) begin
    mgmt_mac_tx_ts_ready <= 1'($urandom_range(1));
    if (core_rst_n && mac_mgmt_tx_ts.valid && mgmt_mac_tx_ts_ready) begin
      if (mac_mgmt_tx_ts.port != port_t'(PORT)) begin
        fail("transmit timestamp with the wrong port");
      end
      if (trace_on) begin
        $display("[%0d] stamp tag %0d time %0d loss %0d expect %0d", cycle, mac_mgmt_tx_ts.tag,
                 mac_mgmt_tx_ts.timestamp.ns, loss_active,
                 (tx_stamp_expect.size() != 0) ? int'(tx_stamp_expect[0].tag) : -1);
      end
      tx_stamp_got.push_back('{tag: mac_mgmt_tx_ts.tag,
                               time_ps: longint'(mac_mgmt_tx_ts.timestamp)});
      tx_stamp_match();
    end
  end

  // ---------------------------------------------------------------------------
  // Loss windows
  // ---------------------------------------------------------------------------
  // Frames that overlap a reset or a full-FIFO stretch may be lost or cut.
  // Every other frame must arrive whole and in order.
  task automatic loss_begin();
    loss_active = 1'b1;
    loss_epoch++;
    foreach (rx_order[i]) begin
      rx_expect[rx_order[i]].optional = 1'b1;
    end
    for (int ch = 0; ch < 2; ch++) begin
      foreach (tx_order[ch][i]) begin
        tx_expect[tx_order[ch][i]].optional = 1'b1;
      end
    end
    foreach (tx_stamp_expect[i]) begin
      tx_stamp_expect[i].optional = 1'b1;
    end
  endtask

  task automatic loss_end();
    loss_active = 1'b0;
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic reg_access(bit write, logic [REG_AW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    mgmt_mac_req.valid <= 1'b1;
    mgmt_mac_req.write <= write;
    mgmt_mac_req.addr  <= addr;
    mgmt_mac_req.wdata <= wdata;
    do begin
      @(posedge core_clk);
    end while (!mac_mgmt_rsp.ready);
    rdata = mac_mgmt_rsp.rdata;
    error = mac_mgmt_rsp.error;
    mgmt_mac_req.valid <= 1'b0;
    @(posedge core_clk);
  endtask

  task automatic reg_write(logic [REG_AW-1:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) begin
      fail($sformatf("register write to %h refused", addr));
    end
  endtask

  task automatic reg_expect(logic [REG_AW-1:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error || rdata != expected) begin
      fail($sformatf("register %h reads %h error %0d, expected %h", addr, rdata, error, expected));
    end
  endtask

  task automatic reg_read(logic [REG_AW-1:0] addr, output logic [31:0] rdata);
    logic error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error) begin
      fail($sformatf("register read of %h refused", addr));
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  function automatic bytes_t make_payload(int length);
    bytes_t payload;
    for (int i = 0; i < length; i++) begin
      payload.push_back(8'($urandom));
    end
    if (length >= 4) begin
      {payload[3], payload[2], payload[1], payload[0]} = rx_next_id;
    end
    return payload;
  endfunction

  task automatic rx_send_good(int total, int gap);
    rx_send(make_payload(total - 4), 0, 4 * $urandom_range(1), gap, 0);
  endtask

  task automatic wait_core(int cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic wait_rx_drained();
    int guard;
    guard = 0;
    while (rx_lanes.size() > 0) begin
      @(posedge core_clk);
    end
    while (rx_order.size() > 0) begin
      @(posedge core_clk);
      guard++;
      if (guard > 200_000) begin
        fail($sformatf("%0d receive frames never arrived, first id %0d", rx_order.size(),
                       rx_order[0]));
      end
      if (rx_order.size() > 0 && rx_expect[rx_order[0]].optional && rx_lanes.size() == 0 &&
          guard > 5000) begin
        rx_skipped++;
        rx_expect.delete(rx_order[0]);
        void'(rx_order.pop_front());
      end
    end
  endtask

  task automatic wait_tx_drained(int limit = 400_000);
    int guard;
    guard = 0;
    while (tx_order[0].size() + tx_order[1].size() > 0) begin
      @(posedge core_clk);
      guard++;
      if (guard > limit) begin
        fail($sformatf("%0d and %0d transmit frames never left", tx_order[0].size(),
                       tx_order[1].size()));
      end
      if (guard > 20_000 && tx_words[0].size() + tx_words[1].size() == 0) begin
        for (int ch = 0; ch < 2; ch++) begin
          if (tx_order[ch].size() > 0 && tx_expect[tx_order[ch][0]].optional) begin
            tx_skip(ch);
          end
        end
      end
    end
    // every stamp still to come has arrived by now
    wait_core(200);
    tx_stamp_match();
    tx_cut_tags.delete();
  endtask

  task automatic tx_random(int frames, int max_length);
    for (int i = 0; i < frames; i++) begin
      tx_queue($urandom_range(1), $urandom_range(max_length, 60), ($urandom_range(3) == 0));
    end
  endtask

  task automatic core_reset_pulse(int cycles);
    core_rst_n = 1'b0;
    wait_core(cycles);
    @(posedge core_clk);
    #1;
    core_rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    int          pulses_before;
    int          skipped_before;
    int          cut_before;
    int          abort_before;
    int          drops_before;
    int          length_step;
    int          good_before;
    int          sent_before;

    void'($urandom(SEED));
    // +short steps through the lengths for debugging only
    length_step = $test$plusargs("short") ? 97 : 1;
    // Resets start high so that their first fall is an edge. Assertions wait
    // for the first reset to reach every flop, because a derived reset that
    // powers up low gives no edge and takes hold only at the first clock.
    $assertoff;
    cycle                = 0;
    core_rst_n           = 1'b1;
    xgmii_rst_n          = 1'b1;
    xgmii_rxd            = {8{8'h07}};
    xgmii_rxc            = '1;
    fwd_mac_ready        = '0;
    edit_mac_valid       = '0;
    edit_mac_word        = '0;
    mgmt_mac_req         = '0;
    mgmt_mac_tx_ts_ready = 1'b0;
    rx_ready_percent     = 100;
    rx_sfd_pending       = -1;
    tx_write_percent     = 80;
    tx_pace_cycles       = 0;
    tx_start_threshold   = 4;
    tx_reserve           = 0;
    sweep_cycles         = 20;
    sweep_end_ps         = 0;
    rx_sfd_logging       = 1'b0;
    rx_max_len           = MAX_FRAME_BYTES;
    rx_delay_min         = 64'd1 << 40;
    rx_delay_max         = -(64'd1 << 40);
    tx_delay_min         = '{2{64'd1 << 40}};
    tx_delay_max         = '{2{-(64'd1 << 40)}};
    tx_gap_min           = 1 << 30;
    rx_position          = 0;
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
    // Registers after reset
    // -------------------------------------------------------------------------
    reg_expect(ADDR_CONTROL, 32'h3);
    reg_expect(ADDR_MAX_FRAME, 32'd9216);
    reg_expect(ADDR_TX_THRESHOLD, 32'd4);
    reg_expect(ADDR_STATUS, 32'h0);
    begin
      logic error;
      reg_access(1'b0, 16'h0100, '0, value, error);
      if (!error) begin
        fail("unmapped register answered without error");
      end
    end
    $display("case registers: done");

    // -------------------------------------------------------------------------
    // Receive errors
    // -------------------------------------------------------------------------
    for (int i = 0; i < 60; i++) begin
      rx_send(make_payload($urandom_range(1500, 60)), 1, 4 * $urandom_range(1), 12, 0);
    end
    for (int total = 5; total < MIN_FRAME_BYTES; total++) begin
      rx_send(make_payload(total - 4), 0, 4 * $urandom_range(1), $urandom_range(12, 5), 0);
      rx_send(make_payload(total - 4), 1, 4 * $urandom_range(1), $urandom_range(12, 5), 0);
    end
    for (int total = MAX_FRAME_BYTES + 1; total < MAX_FRAME_BYTES + 40; total++) begin
      rx_send(make_payload(total - 4), 0, 4 * $urandom_range(1), 12, 0);
    end
    rx_send(make_payload(16000), 0, 0, 12, 0);
    for (int i = 0; i < 80; i++) begin
      int length;
      length = $urandom_range(1000, 60);
      rx_send(make_payload(length), 2, 4 * $urandom_range(1), 12, $urandom_range(length, 4));
    end
    for (int i = 0; i < 40; i++) begin
      int length;
      length = $urandom_range(400, 60);
      rx_send(make_payload(length), 3, 4 * $urandom_range(1), 12, $urandom_range(length, 4));
      rx_send(make_payload($urandom_range(400, 60)), 0, -1, 0, 0);
    end
    for (int i = 0; i < 50; i++) begin
      rx_send_good($urandom_range(200, 64), 12);
    end
    wait_rx_drained();
    $display("case rx_errors: done");

    // -------------------------------------------------------------------------
    // Minimum gaps and lane changes
    // -------------------------------------------------------------------------
    for (int i = 0; i < 400; i++) begin
      rx_send(make_payload($urandom_range(80, 60)), 0, 4 * $urandom_range(1), 5, 0);
    end
    wait_rx_drained();
    $display("case rx_min_gap: done");

    // -------------------------------------------------------------------------
    // Maximum length register
    // -------------------------------------------------------------------------
    reg_write(ADDR_CONTROL, 32'h2);
    reg_write(ADDR_MAX_FRAME, 32'd1518);
    reg_write(ADDR_CONTROL, 32'h3);
    reg_expect(ADDR_MAX_FRAME, 32'd1518);
    wait_core(20);
    rx_max_len = 1518;
    for (int total = 1510; total < 1530; total++) begin
      rx_send_good(total, 12);
    end
    wait_rx_drained();
    reg_write(ADDR_CONTROL, 32'h2);
    reg_write(ADDR_MAX_FRAME, 32'd9216);
    reg_write(ADDR_CONTROL, 32'h3);
    wait_core(20);
    rx_max_len = MAX_FRAME_BYTES;
    $display("case max_length_register: done");

    // -------------------------------------------------------------------------
    // Receive FIFO full
    // -------------------------------------------------------------------------
    // Forwarding stalls for long stretches. Frames may be refused or cut, each
    // one counted by one overflow pulse, and no cut frame may look good.
    pulses_before  = rx_overflow_pulses;
    skipped_before = rx_skipped;
    cut_before     = rx_cut;
    abort_before   = rx_abort_cut;
    loss_begin();
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          rx_send_good($urandom_range(2000, 64), $urandom_range(12, 5));
        end
      end
      begin
        repeat (30) begin
          rx_ready_percent = 0;
          wait_core($urandom_range(3000, 200));
          rx_ready_percent = $urandom_range(100, 5);
          wait_core($urandom_range(3000, 200));
        end
      end
    join
    rx_ready_percent = 100;
    wait_rx_drained();
    loss_end();
    wait_core(50);
    // Only frames refused whole give a pulse. Cut frames carry RX_OVERFLOW.
    if (rx_overflow_pulses - pulses_before != rx_skipped - skipped_before) begin
      fail($sformatf("overflow pulses %0d, frames refused %0d, cut %0d",
                     rx_overflow_pulses - pulses_before, rx_skipped - skipped_before,
                     rx_cut - cut_before));
    end
    if (rx_abort_cut != abort_before) begin
      fail("frame ended with RX_ABORT without a reset");
    end
    if (rx_skipped - skipped_before == 0 || rx_cut - cut_before == 0) begin
      fail("FIFO full case neither refused nor cut a frame");
    end
    $display("case rx_fifo_full: %0d refused, %0d cut, %0d pulses", rx_skipped - skipped_before,
             rx_cut - cut_before, rx_overflow_pulses - pulses_before);

    // -------------------------------------------------------------------------
    // Transmit gap at full load
    // -------------------------------------------------------------------------
    tx_write_percent = 100;
    tx_random(40, 300);
    wait_core(400);
    tx_gap_measure = 1'b1;
    tx_random(300, 300);
    while (tx_words[0].size() + tx_words[1].size() > 0) begin
      @(posedge core_clk);
    end
    tx_gap_measure = 1'b0;
    wait_tx_drained();
    if (tx_gap_count < 250 ||
        tx_gap_sum > 64'(12 * tx_gap_count + 3) || tx_gap_sum < 64'(12 * tx_gap_count - 3)) begin
      fail($sformatf("%0d gaps sum to %0d bytes", tx_gap_count, tx_gap_sum));
    end
    if (tx_gap_max > 15) begin
      fail($sformatf("gap of %0d bytes at full load", tx_gap_max));
    end
    $display("case tx_gap: %0d gaps, average %0d/%0d bytes, minimum %0d", tx_gap_count,
             tx_gap_sum, tx_gap_count, tx_gap_min);

    // -------------------------------------------------------------------------
    // Transmit start threshold
    // -------------------------------------------------------------------------
    reg_write(ADDR_CONTROL, 32'h1);
    reg_write(ADDR_TX_THRESHOLD, 32'd12);
    reg_write(ADDR_CONTROL, 32'h3);
    tx_start_threshold = 12;
    tx_write_percent = 30;
    tx_random(40, 2000);
    wait_tx_drained();
    tx_start_threshold = 4;
    reg_write(ADDR_CONTROL, 32'h1);
    reg_write(ADDR_TX_THRESHOLD, 32'd4);
    reg_write(ADDR_CONTROL, 32'h3);
    tx_write_percent = 80;
    $display("case tx_threshold: done");

    // -------------------------------------------------------------------------
    // Threshold floor
    // -------------------------------------------------------------------------
    // Port MAC section 4: TX_THRESHOLD 0 to 3 acts as 4. The first four words
    // of every frame arrive 40 core cycles apart, long enough for each to
    // cross, so a frame that starts on fewer words is seen starting.
    tx_pace_cycles   = 40;
    tx_write_percent = 100;
    tx_start_threshold = 4;
    for (int value = 0; value < 4; value++) begin
      good_before = tx_good;
      reg_write(ADDR_CONTROL, 32'h1);
      reg_write(ADDR_TX_THRESHOLD, value);
      reg_write(ADDR_CONTROL, 32'h3);
      tx_queue(0, 1000, 1'b0);
      tx_queue(1, 1000, 1'b0);
      tx_random(16, 2000);
      wait_tx_drained(200_000);
      if (tx_good != good_before + 18) begin
        fail($sformatf("TX_THRESHOLD %0d: %0d of 18 paced frames sent good", value, tx_good - good_before));
      end
    end
    tx_pace_cycles = 0;
    reg_write(ADDR_CONTROL, 32'h1);
    reg_write(ADDR_TX_THRESHOLD, 32'd4);
    reg_write(ADDR_CONTROL, 32'h3);
    tx_write_percent = 80;
    $display("case tx_threshold_floor: done");

    // -------------------------------------------------------------------------
    // Threshold saturation
    // -------------------------------------------------------------------------
    // The writer leaves three words free, as the reader may, so a frame longer
    // than its FIFO reaches 13 words there before it starts. Every threshold
    // must still start it, alone and among mixed sizes at full load.
    tx_reserve       = TX_RESERVE_MAX;
    tx_write_percent = 100;
    foreach (THRESHOLD_PROBES[i]) begin
      reg_write(ADDR_CONTROL, 32'h1);
      reg_write(ADDR_TX_THRESHOLD, THRESHOLD_PROBES[i]);
      reg_write(ADDR_CONTROL, 32'h3);
      tx_start_threshold = (THRESHOLD_PROBES[i] > TX_THRESHOLD_MAX) ? TX_THRESHOLD_MAX :
                                                                      THRESHOLD_PROBES[i];
      tx_queue(0, 1000, 1'b0);
      tx_queue(1, 1000, 1'b0);
      wait_tx_drained(20_000);
      tx_random(8, 2000);
      wait_tx_drained(100_000);
    end
    tx_reserve         = 0;
    tx_start_threshold = 4;
    reg_write(ADDR_CONTROL, 32'h1);
    reg_write(ADDR_TX_THRESHOLD, 32'd4);
    reg_write(ADDR_CONTROL, 32'h3);
    tx_write_percent = 80;
    $display("case tx_threshold_saturation: done");

    // -------------------------------------------------------------------------
    // Transmit underrun
    // -------------------------------------------------------------------------
    // The writer stops inside a frame once the start threshold is met. The
    // frame must end with an error character, its late words must be dropped,
    // and the next frame must be sent whole. The checker's no-underrun
    // assertion states the reader's guarantee, so it is turned off around
    // this deliberate underrun only.
    for (int ch = 0; ch < 2; ch++) begin
      tx_word_t    held_words [$];
      int          held_ids [$];
      int          starved_id;
      int          aborted_before;
      int          good_before;
      int          guard;
      logic [31:0] underruns_before;
      logic [31:0] underruns_after;
      reg_read(ADDR_TX_UNDERRUNS, underruns_before);
      held_words.delete();
      held_ids.delete();
      $assertoff(0, u_dut.u_tx.u_tx_checker.a_no_underrun);
      aborted_before = tx_aborted;
      good_before    = tx_good;
      starved_id     = tx_next_id;
      tx_queue(ch, 600, 1'b0);
      while (tx_words[ch].size() > 8) begin
        held_words.push_front(tx_words[ch].pop_back());
        held_ids.push_front(tx_word_ids[ch].pop_back());
      end
      guard = 0;
      while (tx_aborted == aborted_before) begin
        @(posedge core_clk);
        guard++;
        if (guard > 20_000) begin
          fail($sformatf("starved frame %0d on channel %0d never ended with an error character",
                         starved_id, ch));
        end
      end
      if (tx_good != good_before) begin
        fail($sformatf("starved frame %0d on channel %0d ended good", starved_id, ch));
      end
      tx_expect[starved_id].optional = 1'b1;
      wait_core(200);
      $asserton(0, u_dut.u_tx.u_tx_checker.a_no_underrun);
      tx_words[ch]    = {tx_words[ch], held_words};
      tx_word_ids[ch] = {tx_word_ids[ch], held_ids};
      tx_queue(ch, 300, 1'b0);
      wait_tx_drained();
      if (tx_good != good_before + 1 || tx_aborted != aborted_before + 1) begin
        fail($sformatf("after the underrun on channel %0d: %0d good, %0d aborted, expected 1 and 1",
                       ch, tx_good - good_before, tx_aborted - aborted_before));
      end
      // one underrun counted for the one frame seen aborted at the pins
      reg_read(ADDR_TX_UNDERRUNS, underruns_after);
      if (underruns_after[15:0] != underruns_before[15:0] + 16'(tx_aborted - aborted_before) ||
          underruns_after[31:16] != '0) begin
        fail($sformatf("TX_UNDERRUNS went from %0d to %0d on channel %0d, expected %0d more",
                       underruns_before, underruns_after, ch, tx_aborted - aborted_before));
      end
    end
    $display("case tx_underrun: frame cut with an error character, counted in TX_UNDERRUNS, and the next sent whole on both channels");

    // -------------------------------------------------------------------------
    // Port reset alone, mid-frame in both directions
    // -------------------------------------------------------------------------
    for (int round = 0; round < 6; round++) begin
      rx_ready_percent = 90;
      fork
        begin
          for (int i = 0; i < 30; i++) begin
            rx_send_good($urandom_range(3000, 64), $urandom_range(12, 5));
          end
        end
        begin
          tx_random(30, 3000);
        end
        begin
          wait_core($urandom_range(9000, 2000));
          loss_begin();
          if (trace_on) $display("[%0d] port reset", cycle);
          xgmii_rst_n = 1'b0;
          wait_core($urandom_range(100, 3));
          xgmii_rst_n = 1'b1;
          wait_core(300);
          loss_end();
          reg_expect(ADDR_STATUS, 32'h0);
        end
      join
      wait_rx_drained();
      wait_tx_drained();
    end
    rx_ready_percent = 100;
    if (rx_abort_cut == 0) begin
      fail("no receive frame was closed with RX_ABORT by a port reset");
    end
    $display("case port_reset: %0d receive frames aborted, %0d cut, %0d skipped, %0d transmit frames skipped",
             rx_abort_cut, rx_cut, rx_skipped, tx_skipped);

    // -------------------------------------------------------------------------
    // Core reset alone, mid-frame in both directions
    // -------------------------------------------------------------------------
    for (int round = 0; round < 6; round++) begin
      if (trace_on) $display("[%0d] core reset round %0d", cycle, round);
      reg_read(ADDR_RX_PORT_DROPS, value);
      drops_before = int'(value);
      fork
        begin
          for (int i = 0; i < 120; i++) begin
            rx_send_good($urandom_range(300, 64), 12);
          end
        end
        begin
          tx_random(30, 6000);
        end
      join_none
      wait_core($urandom_range(6000, 3000));
      loss_begin();
      for (int ch = 0; ch < 2; ch++) begin
        tx_words[ch].delete();
        tx_word_ids[ch].delete();
        foreach (tx_order[ch][i]) begin
          tx_expect[tx_order[ch][i]].optional = 1'b1;
        end
      end
      core_reset_pulse(1500);
      if (trace_on) $display("[%0d] core reset done", cycle);
      reg_expect(ADDR_MAX_FRAME, 32'd9216);
      wait_core(300);
      loss_end();
      wait fork;
      if (trace_on) $display("[%0d] core reset senders done", cycle);
      wait_rx_drained();
      if (trace_on) $display("[%0d] core reset receive drained", cycle);
      wait_tx_drained();
      if (trace_on) $display("[%0d] core reset transmit drained", cycle);
      reg_read(ADDR_RX_PORT_DROPS, value);
      if (trace_on) $display("[%0d] core reset drops %0d", cycle, value);
      if (int'(value) - drops_before < 2) begin
        fail($sformatf("only %0d frames counted as dropped during the core reset",
                       int'(value) - drops_before));
      end
    end
    if (tx_aborted == 0) begin
      fail("no transmit frame ended with an error character");
    end
    $display("case core_reset: %0d transmit frames ended with an error character", tx_aborted);

    // -------------------------------------------------------------------------
    // Core reset alone returns the port to the reset values
    // -------------------------------------------------------------------------
    // MAX_FRAME and TX_THRESHOLD are changed with their enables, then a core
    // reset alone runs with no traffic. The reset values must be in use after
    // it: frames up to 9,216 bytes are good, and an express frame whose FIFO
    // the writer keeps at 8 words starts at the threshold of 4.
    reg_write(ADDR_CONTROL, 32'h1);
    reg_write(ADDR_TX_THRESHOLD, 32'd12);
    reg_write(ADDR_CONTROL, 32'h3);
    reg_write(ADDR_CONTROL, 32'h2);
    reg_write(ADDR_MAX_FRAME, 32'd1518);
    reg_write(ADDR_CONTROL, 32'h3);
    wait_core(20);
    rx_max_len = 1518;
    rx_send_good(2000, 12);
    wait_rx_drained();
    core_reset_pulse(40);
    wait (init_done);
    wait_core(SWEEP_ACCEPT_CYCLES);
    reg_expect(ADDR_CONTROL, 32'h3);
    reg_expect(ADDR_MAX_FRAME, 32'd9216);
    reg_expect(ADDR_TX_THRESHOLD, 32'd4);
    rx_max_len = MAX_FRAME_BYTES;
    good_before = rx_good;
    rx_send_good(2000, 12);
    rx_send_good(4004, 12);
    rx_send_good(9216, 12);
    wait_rx_drained();
    if (rx_good != good_before + 3) begin
      fail($sformatf("%0d of 3 frames good after the core reset", rx_good - good_before));
    end
    tx_start_threshold = 4;
    tx_reserve         = TX_DEPTH - 8;
    tx_write_percent   = 100;
    tx_queue(0, 1000, 1'b0);
    tx_queue(1, 1000, 1'b0);
    wait_tx_drained(20_000);
    tx_reserve       = 0;
    tx_write_percent = 80;
    $display("case core_reset_registers: done");

    // -------------------------------------------------------------------------
    // Core reset with frames arriving through the sweep
    // -------------------------------------------------------------------------
    // Frames of 64 to 700 bytes arrive back to back across a core reset and
    // a sweep of 3,000 cycles. A frame that started before the end of the
    // sweep must never reach the core (checked in rx_check), later ones must,
    // and RX_PORT_DROPS must count the frames refused in between.
    begin
      longint reset_ps;
      int     drops_least;
      int     drops_most;
      reg_read(ADDR_RX_PORT_DROPS, value);
      drops_before = int'(value);
      rx_sfd_log.delete();
      rx_sfd_logging = 1'b1;
      sweep_cycles   = 3000;
      fork
        begin
          for (int i = 0; i < 50; i++) begin
            rx_send_good($urandom_range(700, 64), 12);
          end
        end
        begin
          wait_core(1500);
          loss_begin();
          reset_ps = $time;
          core_reset_pulse(30);
          wait (init_done);
          wait_core(SWEEP_ACCEPT_CYCLES);
          loss_end();
        end
      join
      wait_rx_drained();
      rx_sfd_logging = 1'b0;
      sweep_cycles   = 20;
      drops_least    = 0;
      drops_most     = 0;
      foreach (rx_sfd_log[i]) begin
        if (rx_sfd_log[i] >= reset_ps + RESET_REFUSE_PS && rx_sfd_log[i] < sweep_end_ps) begin
          drops_least++;
        end
        if (rx_sfd_log[i] >= reset_ps && rx_sfd_log[i] <= sweep_end_ps + SWEEP_ACCEPT_PS) begin
          drops_most++;
        end
      end
      reg_read(ADDR_RX_PORT_DROPS, value);
      if (int'(value) - drops_before < drops_least || int'(value) - drops_before > drops_most ||
          drops_least < 5) begin
        fail($sformatf("RX_PORT_DROPS rose by %0d over the sweep, expected %0d to %0d",
                       int'(value) - drops_before, drops_least, drops_most));
      end
      $display("case core_reset_sweep: %0d frames dropped, %0d to %0d expected",
               int'(value) - drops_before, drops_least, drops_most);
    end

    // -------------------------------------------------------------------------
    // Clean traffic after the resets
    // -------------------------------------------------------------------------
    fork
      for (int i = 0; i < 200; i++) begin
        rx_send_good($urandom_range(1600, 64), $urandom_range(12, 5));
      end
      tx_random(200, 1600);
    join
    wait_rx_drained();
    wait_tx_drained();
    $display("case clean_traffic: done");

    // -------------------------------------------------------------------------
    // Every length, both directions
    // -------------------------------------------------------------------------
    // Receive lengths run from 64 to 9,216 bytes with random gaps of 5 to 12
    // bytes, while random transmit traffic runs on both channels.
    // This case takes nearly all of the run, so it is placed last to let a
    // fault that a shorter case catches stop the test early.
    good_before = rx_good;
    sent_before = tx_good;
    fork
      begin
        for (int total = MIN_FRAME_BYTES; total <= MAX_FRAME_BYTES; total += length_step) begin
          if (total == 4700) begin
            xgmii_half_ps = XGMII_HALF_PS * (1.0 - PPM_OFFSET * 1.0e-6);
          end
          rx_send_good(total, $urandom_range(12, 5));
          // sleep while the queue drains, waking once rather than every cycle
          if (rx_lanes.size() > 20000) begin
            #((longint'(rx_lanes.size()) - 12000) / 8 * 6400);
          end
        end
      end
      begin
        for (int i = 0; i < 1500 / length_step; i++) begin
          tx_queue($urandom_range(1), $urandom_range(1200, 60), ($urandom_range(3) == 0));
          while (tx_words[0].size() + tx_words[1].size() > 64) begin
            @(posedge core_clk);
          end
        end
      end
    join
    wait_rx_drained();
    wait_tx_drained();
    xgmii_half_ps = XGMII_HALF_PS;
    $display("case every_length: %0d receive frames good, %0d transmit frames",
             rx_good - good_before, tx_good - sent_before);

    if (u_dut.u_rx.g_chan[0].u_core.ts_level != 0) begin
      fail("receive timestamps left without frames");
    end
    foreach (tx_stamp_expect[i]) begin
      if (!tx_stamp_expect[i].optional) begin
        fail($sformatf("transmit timestamp for tag %0d missing", tx_stamp_expect[i].tag));
      end
    end
    if (tx_stamp_got.size() != 0) begin
      fail($sformatf("%0d transmit timestamps without a frame", tx_stamp_got.size()));
    end
    $display("receive: %0d frames, %0d good, starts lane 0/4 %0d/%0d", rx_received, rx_good,
             rx_lane_starts[0], rx_lane_starts[1]);
    $display("receive stamp less timestamp point: %0d to %0d ps, mean %0d ps over %0d frames",
             rx_delay_min, rx_delay_max, rx_delay_sum / rx_delay_count, rx_delay_count);
    $display("transmit: %0d frames, %0d stamps, starts lane 0/4 %0d/%0d", tx_good, tx_stamps,
             tx_lane_starts[0], tx_lane_starts[1]);
    for (int lane = 0; lane < 2; lane++) begin
      $display("transmit timestamp point less stamp, lane %0d: %0d to %0d ps, mean %0d ps over %0d stamps",
               4 * lane, tx_delay_min[lane], tx_delay_max[lane],
               tx_delay_sum[lane] / tx_delay_count[lane], tx_delay_count[lane]);
    end
    $display("PASS");
    $finish;
  end

endmodule
