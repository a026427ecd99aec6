// =============================================================================
// arn_cpu_tx.sv : CPU transmit FIFO and stream gearbox
// =============================================================================

module arn_cpu_tx
  import arn_pkg::*;
#(
  parameter int META_DEPTH = 8,
  parameter int META_LW    = $clog2(META_DEPTH + 1)
) (
  input  logic                core_clk,
  input  logic                core_rst_n,
  input  logic                edit_mgmt_cpu_valid,
  // CPU frames carry no timestamp request and start after the previous last
  /* verilator lint_off UNUSEDSIGNAL */
  input  tx_word_t            edit_tx_word,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [5:0]          mgmt_bm_cpu_free,
  input  logic                qm_mgmt_cpu_meta_valid,
  input  cpu_meta_t           qm_mgmt_cpu_meta,
  output logic [META_LW-1:0]  tx_dequeue_meta_level,
  output logic [63:0]         m_axis_cpu_tdata,
  output logic [ 7:0]         m_axis_cpu_tkeep,
  output logic                m_axis_cpu_tlast,
  output cpu_out_user_t       m_axis_cpu_tuser,
  output logic                m_axis_cpu_tvalid,
  input  logic                m_axis_cpu_tready
);

  localparam int DEPTH      = CPU_TX_FIFO_DEPTH;
  localparam int PTR_W      = $clog2(DEPTH);
  localparam int RAM_BANKS  = 4;
  localparam int RAM_BANK_W = $clog2(RAM_BANKS);
  localparam int BANK_DEPTH = DEPTH / RAM_BANKS;
  localparam int COUNT_W    = $clog2(DEPTH + 1);
  localparam int BEAT_BYTES = 8;
  localparam int BEATS      = WORD_BYTES / BEAT_BYTES;
  localparam int BEAT_W     = $clog2(BEATS);

  typedef struct packed {
    logic        last;
    word_bytes_t bytes;
    word_data_t  data;
  } cpu_word_t;

  localparam int WORD_ENTRY_W = $bits(cpu_word_t);

  // ---------------------------------------------------------------------------
  // Transmit FIFO in RAM banks
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0]   wr_ptr_q;
  logic [PTR_W-1:0]   rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [5:0]         free_q;
  logic               read_issue;
  logic               read_inflight_q;
  cpu_word_t          ram_rdata;
  cpu_word_t          write_entry;
  logic [1:0]         hold_level;
  // ready flags of the inner FIFOs are checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic               hold_ready;
  logic               meta_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               hold_valid;
  logic               hold_pop;
  cpu_word_t          hold_word;
  logic [COUNT_W-1:0] count_next;

  assign write_entry.last  = edit_tx_word.last;
  assign write_entry.bytes = edit_tx_word.bytes;
  assign write_entry.data  = edit_tx_word.data;

  // Consecutive words go to consecutive one-port banks, each small enough for
  // flops. A write cannot wait, so a read to the bank being written waits a
  // cycle, after which the two pointers are in different banks.
  logic [RAM_BANK_W-1:0] wr_bank;
  logic [RAM_BANK_W-1:0] rd_bank;
  logic [RAM_BANK_W-1:0] rd_bank_q;
  logic                  bank_clash;

  assign wr_bank    = wr_ptr_q[RAM_BANK_W-1:0];
  assign rd_bank    = rd_ptr_q[RAM_BANK_W-1:0];
  assign bank_clash = edit_mgmt_cpu_valid && (wr_bank == rd_bank);

  // two words of look-ahead, counting the read in flight
  assign read_issue = (count_q != '0) && (32'(hold_level) + 32'(read_inflight_q) < 2) && !bank_clash;
  assign count_next = count_q + COUNT_W'(edit_mgmt_cpu_valid) - COUNT_W'(read_issue);

  cpu_word_t [RAM_BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < RAM_BANKS; b++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = edit_mgmt_cpu_valid && (wr_bank == RAM_BANK_W'(b));
    assign bank_read  = read_issue && (rd_bank == RAM_BANK_W'(b));

    arn_ram_1rw #(
      .WIDTH (WORD_ENTRY_W),
      .DEPTH (BANK_DEPTH)
    ) u_ram (
      .clk   (core_clk),
      .en    (bank_write || bank_read),
      .we    (bank_write),
      .addr  (bank_write ? wr_ptr_q[PTR_W-1:RAM_BANK_W] : rd_ptr_q[PTR_W-1:RAM_BANK_W]),
      .wdata (write_entry),
      .rdata (bank_rdata[b])
    );
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_bank_q <= '0;
    end else if (read_issue) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign ram_rdata = bank_rdata[rd_bank_q];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      count_q         <= '0;
      free_q          <= 6'(DEPTH);
      read_inflight_q <= 1'b0;
    end else begin
      if (edit_mgmt_cpu_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q         <= count_next;
      free_q          <= 6'(DEPTH) - 6'(count_next);
      read_inflight_q <= read_issue;
    end
  end

  assign mgmt_bm_cpu_free = free_q;

  arn_fifo #(
    .WIDTH (WORD_ENTRY_W),
    .DEPTH (2)
  ) u_hold_fifo (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .wr_valid (read_inflight_q),
    .wr_ready (hold_ready),
    .wr_data  (ram_rdata),
    .rd_valid (hold_valid),
    .rd_ready (hold_pop),
    .rd_data  (hold_word),
    .level    (hold_level)
  );

  // ---------------------------------------------------------------------------
  // Metadata, one entry per frame in dequeue order
  // ---------------------------------------------------------------------------
  logic      meta_valid;
  logic      meta_pop;
  cpu_meta_t meta_head;

  arn_fifo #(
    .WIDTH (($bits(cpu_meta_t))),
    .DEPTH (META_DEPTH)
  ) u_meta_fifo (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .wr_valid (qm_mgmt_cpu_meta_valid),
    .wr_ready (meta_ready),
    .wr_data  (qm_mgmt_cpu_meta),
    .rd_valid (meta_valid),
    .rd_ready (meta_pop),
    .rd_data  (meta_head),
    .level    (tx_dequeue_meta_level)
  );

  // ---------------------------------------------------------------------------
  // Beat gearbox
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] beat_q;
  logic              out_valid_q;
  logic [63:0]       out_data_q;
  logic [ 7:0]       out_keep_q;
  logic              out_last_q;
  cpu_out_user_t     out_user_q;
  logic              load;
  logic [6:0]        beat_end;
  logic              word_done;
  logic [7:0]        keep;
  cpu_out_user_t     user;

  assign beat_end  = 7'(BEAT_BYTES) * (7'(beat_q) + 7'd1);
  assign word_done = beat_end >= 7'(hold_word.bytes);
  assign load      = hold_valid && meta_valid && (!out_valid_q || m_axis_cpu_tready);
  assign hold_pop  = load && word_done;
  assign meta_pop  = load && word_done && hold_word.last;

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      keep[i] = (7'(BEAT_BYTES) * 7'(beat_q) + 7'(i)) < 7'(hold_word.bytes);
    end
    user              = '0;
    user.sec          = meta_head.timestamp.sec;
    user.ns           = 32'(meta_head.timestamp.ns);
    user.trap_reason  = meta_head.trap_reason;
    user.ingress_port = 4'(meta_head.ingress_port);
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_q      <= '0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (load) begin
        beat_q     <= word_done ? '0 : beat_q + 1'b1;
        out_last_q <= word_done && hold_word.last;
      end
      if (load) begin
        out_valid_q <= 1'b1;
      end else if (m_axis_cpu_tready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (load) begin
      out_data_q <= hold_word.data[64*beat_q+:64];
      out_keep_q <= keep;
      out_user_q <= user;
    end
  end

  assign m_axis_cpu_tvalid = out_valid_q;
  assign m_axis_cpu_tdata  = out_data_q;
  assign m_axis_cpu_tkeep  = out_keep_q;
  assign m_axis_cpu_tlast  = out_last_q;
  assign m_axis_cpu_tuser  = out_user_q;

endmodule
