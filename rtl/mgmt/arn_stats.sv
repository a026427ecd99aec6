// =============================================================================
// arn_stats.sv : statistics counters and their read window
// =============================================================================

module arn_stats
  import arn_pkg::*;
(
  input  logic                      core_clk,
  input  logic                      core_rst_n,
  output logic                      stats_init_done,
  input  reg_req_t                  decode_stats_req,
  output reg_rsp_t                  stats_decode_rsp,
  input  rx_stat_t                  fwd_mgmt_rx_stat,
  input  queue_drop_stat_t          bm_mgmt_drop_stat,
  input  tx_stat_t                  edit_mgmt_tx_stat,
  input  logic     [NUM_PORTS-1:0]  mac_mgmt_rx_overflow,
  input  logic     [NUM_PORTS-1:0]  sch_mgmt_sdu_drop
);

  // ---------------------------------------------------------------------------
  // Counter map
  // ---------------------------------------------------------------------------
  // Counter index is port x 64 + id. Receive kinds share one bank, and the
  // single-bit events of every port share the merged bank.
  localparam int ID_W            = 6;
  localparam int RX_KIND_W       = 4;
  localparam int MISC_KIND_W     = 4;
  localparam int ID_RX_FRAMES    = 0;
  localparam int ID_RX_BYTES     = 1;
  localparam int ID_TX_FRAMES    = 2;
  localparam int ID_TX_BYTES     = 3;
  localparam int ID_RX_DROP      = 4;    // 4 to 15, receive kind 1 to 12
  localparam int ID_RX_OVERFLOW  = 16;
  localparam int ID_SDU_DROP     = 17;
  localparam int ID_CLASS_FRAMES = 32;
  localparam int ID_CLASS_BYTES  = 40;
  localparam int ID_QUEUE_DROP   = 48;
  localparam int RX_KINDS        = 16;
  localparam int MISC_KINDS      = 16;
  localparam int MISC_OVERFLOW   = 8;
  localparam int MISC_SDU        = 9;
  localparam int BYTES_W         = LEN_W + 1;

  localparam int BANK_RX          = 0;
  localparam int BANK_RX_BYTES    = 1;
  localparam int BANK_TX          = 2;
  localparam int BANK_TX_BYTES    = 3;
  localparam int BANK_CLASS       = 4;
  localparam int BANK_CLASS_BYTES = 5;
  localparam int BANK_MISC        = 6;
  localparam int NUM_BANKS_STATS  = 7;
  localparam int STATS_BANK_W     = 3;

  localparam int RX_AW    = PORT_W + RX_KIND_W;
  localparam int PORT_AW  = PORT_W;
  localparam int CLASS_AW = PORT_W + CLASS_W;
  localparam int MISC_AW  = PORT_W + MISC_KIND_W;

  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------
  rx_stat_t             rx_stat_q;
  tx_stat_t             tx_stat_q;
  // queue drops are counted in frames, so the byte count is not kept
  /* verilator lint_off UNUSEDSIGNAL */
  queue_drop_stat_t     drop_stat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] overflow_q;
  logic [NUM_PORTS-1:0] sdu_drop_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rx_stat_q   <= '0;
      tx_stat_q   <= '0;
      drop_stat_q <= '0;
      overflow_q  <= '0;
      sdu_drop_q  <= '0;
    end else begin
      rx_stat_q   <= fwd_mgmt_rx_stat;
      tx_stat_q   <= edit_mgmt_tx_stat;
      drop_stat_q <= bm_mgmt_drop_stat;
      overflow_q  <= mac_mgmt_rx_overflow;
      sdu_drop_q  <= sch_mgmt_sdu_drop;
    end
  end

  // receive kind
  logic [RX_KIND_W-1:0] rx_kind;

  always_comb begin
    unique case (rx_stat_q.drop_reason)
      DROP_NONE:       rx_kind = 4'd0;
      DROP_RX_ERROR: begin
        unique case (rx_stat_q.rx_error)
          RX_FCS:      rx_kind = 4'd1;
          RX_RUNT:     rx_kind = 4'd2;
          RX_OVERSIZE: rx_kind = 4'd3;
          RX_CODING:   rx_kind = 4'd4;
          RX_ABORT:    rx_kind = 4'd5;
          default:     rx_kind = 4'd6;
        endcase
      end
      DROP_VLAN:       rx_kind = 4'd7;
      DROP_NO_DEST:    rx_kind = 4'd8;
      DROP_FILTER:     rx_kind = 4'd9;
      DROP_SDU:        rx_kind = 4'd10;
      DROP_DUPLICATE:  rx_kind = 4'd11;
      default:         rx_kind = 4'd12;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Pending counts of the single-bit events
  // ---------------------------------------------------------------------------
  // Each source adds at most one a cycle. The drain stops for a clear sweep
  // of the merged bank and gives up a slot to each window read, and then
  // visits every source within NUM_SOURCES slots, so a count stays well below
  // 2 x (NUM_SOURCES + sweep length) and PEND_W bits never wrap.
  localparam int NUM_QUEUE_SOURCES = NUM_DEST * NUM_CLASSES;
  localparam int NUM_SOURCES       = NUM_QUEUE_SOURCES + 2 * NUM_PORTS;
  localparam int SOURCE_W          = $clog2(NUM_SOURCES);
  localparam int PEND_W            = $clog2(2 * (NUM_SOURCES + NUM_DEST * MISC_KINDS) + 2);

  logic [NUM_SOURCES-1:0][PEND_W-1:0] pend_q;
  logic [NUM_SOURCES-1:0]             source_event;
  logic [SOURCE_W-1:0]                next_source_q;
  logic                               drain_valid;
  logic [SOURCE_W-1:0]                drain_source;
  logic [MISC_AW-1:0]                 drain_index;
  logic [PEND_W-1:0]                  drain_count;
  logic                               drain_take;
  logic                               clear_start;

  // only the merged bank refuses events, the others never do
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BANKS_STATS-1:0]        bank_event_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (s < NUM_QUEUE_SOURCES) begin
        source_event[s] = drop_stat_q.valid && drop_stat_q.drop_mask[s / NUM_CLASSES]
                          && (drop_stat_q.tclass == tclass_t'(s % NUM_CLASSES));
      end else if (s < NUM_QUEUE_SOURCES + NUM_PORTS) begin
        source_event[s] = overflow_q[(s - NUM_QUEUE_SOURCES) % NUM_PORTS];
      end else begin
        source_event[s] = sdu_drop_q[(s - NUM_QUEUE_SOURCES - NUM_PORTS) % NUM_PORTS];
      end
    end
  end

  always_comb begin
    drain_valid  = 1'b0;
    drain_source = '0;
    for (int k = 2 * NUM_SOURCES - 1; k >= 0; k--) begin
      if (pend_q[k % NUM_SOURCES] != '0 && (k >= NUM_SOURCES || SOURCE_W'(k) >= next_source_q)) begin
        drain_valid  = 1'b1;
        drain_source = SOURCE_W'(k % NUM_SOURCES);
      end
    end
  end

  always_comb begin
    drain_index = '0;
    drain_count = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (drain_source == SOURCE_W'(s)) begin
        drain_count = pend_q[s];
        if (s < NUM_QUEUE_SOURCES) begin
          drain_index = {PORT_W'(s / NUM_CLASSES), MISC_KIND_W'(s % NUM_CLASSES)};
        end else if (s < NUM_QUEUE_SOURCES + NUM_PORTS) begin
          drain_index = {PORT_W'(s - NUM_QUEUE_SOURCES), MISC_KIND_W'(MISC_OVERFLOW)};
        end else begin
          drain_index = {PORT_W'(s - NUM_QUEUE_SOURCES - NUM_PORTS), MISC_KIND_W'(MISC_SDU)};
        end
      end
    end
  end

  assign drain_take = drain_valid && bank_event_ready[BANK_MISC];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      next_source_q <= '0;
    end else if (drain_take) begin
      next_source_q <= (drain_source == SOURCE_W'(NUM_SOURCES - 1)) ? '0 : drain_source + 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_pend
    logic drained;

    assign drained = drain_take && (drain_source == SOURCE_W'(s));

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        pend_q[s] <= '0;
      end else if (drained || source_event[s] || clear_start) begin
        pend_q[s] <= ((drained || clear_start) ? '0 : pend_q[s]) + PEND_W'(source_event[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter banks
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS_STATS-1:0]        bank_read_request;
  logic [NUM_BANKS_STATS-1:0]        bank_read_grant;
  logic [NUM_BANKS_STATS-1:0]        bank_clear_busy;
  logic [NUM_BANKS_STATS-1:0][63:0]  bank_read_data;
  logic [MISC_AW-1:0]                window_entry;

  arn_stats_bank #(
    .DEPTH (NUM_DEST * RX_KINDS),
    .INC_W (1),
    .AW    (RX_AW)
  ) u_rx (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .event_valid     (rx_stat_q.valid),
    .event_ready     (bank_event_ready[BANK_RX]),
    .event_index     ({rx_stat_q.port, rx_kind}),
    .event_increment (1'b1),
    .read_request    (bank_read_request[BANK_RX]),
    .read_index      (RX_AW'(window_entry)),
    .read_grant      (bank_read_grant[BANK_RX]),
    .read_data       (bank_read_data[BANK_RX]),
    .clear_start     (clear_start),
    .clear_busy      (bank_clear_busy[BANK_RX])
  );

  arn_stats_bank #(
    .DEPTH (NUM_DEST),
    .INC_W (BYTES_W),
    .AW    (PORT_AW)
  ) u_rx_bytes (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .event_valid     (rx_stat_q.valid && rx_kind == '0),
    .event_ready     (bank_event_ready[BANK_RX_BYTES]),
    .event_index     (rx_stat_q.port),
    .event_increment (BYTES_W'(rx_stat_q.bytes)),
    .read_request    (bank_read_request[BANK_RX_BYTES]),
    .read_index      (PORT_AW'(window_entry)),
    .read_grant      (bank_read_grant[BANK_RX_BYTES]),
    .read_data       (bank_read_data[BANK_RX_BYTES]),
    .clear_start     (clear_start),
    .clear_busy      (bank_clear_busy[BANK_RX_BYTES])
  );

  arn_stats_bank #(
    .DEPTH (NUM_DEST),
    .INC_W (1),
    .AW    (PORT_AW)
  ) u_tx (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .event_valid     (tx_stat_q.valid),
    .event_ready     (bank_event_ready[BANK_TX]),
    .event_index     (tx_stat_q.port),
    .event_increment (1'b1),
    .read_request    (bank_read_request[BANK_TX]),
    .read_index      (PORT_AW'(window_entry)),
    .read_grant      (bank_read_grant[BANK_TX]),
    .read_data       (bank_read_data[BANK_TX]),
    .clear_start     (clear_start),
    .clear_busy      (bank_clear_busy[BANK_TX])
  );

  arn_stats_bank #(
    .DEPTH (NUM_DEST),
    .INC_W (LEN_W),
    .AW    (PORT_AW)
  ) u_tx_bytes (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .event_valid     (tx_stat_q.valid),
    .event_ready     (bank_event_ready[BANK_TX_BYTES]),
    .event_index     (tx_stat_q.port),
    .event_increment (tx_stat_q.bytes),
    .read_request    (bank_read_request[BANK_TX_BYTES]),
    .read_index      (PORT_AW'(window_entry)),
    .read_grant      (bank_read_grant[BANK_TX_BYTES]),
    .read_data       (bank_read_data[BANK_TX_BYTES]),
    .clear_start     (clear_start),
    .clear_busy      (bank_clear_busy[BANK_TX_BYTES])
  );

  arn_stats_bank #(
    .DEPTH (NUM_DEST * NUM_CLASSES),
    .INC_W (1),
    .AW    (CLASS_AW)
  ) u_class (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .event_valid     (tx_stat_q.valid),
    .event_ready     (bank_event_ready[BANK_CLASS]),
    .event_index     ({tx_stat_q.port, tx_stat_q.tclass}),
    .event_increment (1'b1),
    .read_request    (bank_read_request[BANK_CLASS]),
    .read_index      (CLASS_AW'(window_entry)),
    .read_grant      (bank_read_grant[BANK_CLASS]),
    .read_data       (bank_read_data[BANK_CLASS]),
    .clear_start     (clear_start),
    .clear_busy      (bank_clear_busy[BANK_CLASS])
  );

  arn_stats_bank #(
    .DEPTH (NUM_DEST * NUM_CLASSES),
    .INC_W (LEN_W),
    .AW    (CLASS_AW)
  ) u_class_bytes (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .event_valid     (tx_stat_q.valid),
    .event_ready     (bank_event_ready[BANK_CLASS_BYTES]),
    .event_index     ({tx_stat_q.port, tx_stat_q.tclass}),
    .event_increment (tx_stat_q.bytes),
    .read_request    (bank_read_request[BANK_CLASS_BYTES]),
    .read_index      (CLASS_AW'(window_entry)),
    .read_grant      (bank_read_grant[BANK_CLASS_BYTES]),
    .read_data       (bank_read_data[BANK_CLASS_BYTES]),
    .clear_start     (clear_start),
    .clear_busy      (bank_clear_busy[BANK_CLASS_BYTES])
  );

  arn_stats_bank #(
    .DEPTH (NUM_DEST * MISC_KINDS),
    .INC_W      (PEND_W),
    .READ_FIRST (1'b1),
    .AW         (MISC_AW)
  ) u_misc (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .event_valid     (drain_valid),
    .event_ready     (bank_event_ready[BANK_MISC]),
    .event_index     (drain_index),
    .event_increment (drain_count),
    .read_request    (bank_read_request[BANK_MISC]),
    .read_index      (window_entry),
    .read_grant      (bank_read_grant[BANK_MISC]),
    .read_data       (bank_read_data[BANK_MISC]),
    .clear_start     (clear_start),
    .clear_busy      (bank_clear_busy[BANK_MISC])
  );

  // ---------------------------------------------------------------------------
  // Window registers
  // ---------------------------------------------------------------------------
  localparam logic [REG_AW-1:0] INDEX_OFFSET    = 16'h0000;
  localparam logic [REG_AW-1:0] VALUE_LO_OFFSET = 16'h0004;
  localparam logic [REG_AW-1:0] VALUE_HI_OFFSET = 16'h0008;
  localparam logic [REG_AW-1:0] CONTROL_OFFSET  = 16'h000C;

  logic [15:0]        index_q;
  logic [31:0]        high_q;
  logic               reading_q;
  logic               granted_q;
  logic [STATS_BANK_W-1:0]  read_bank_q;
  logic               init_done_q;
  logic               rsp_ready_q;
  logic               rsp_error_q;
  logic [31:0]        rsp_rdata_q;
  logic               access;
  logic               write;
  logic [REG_AW-1:0]  offset;
  logic               hit;
  logic [ID_W-1:0]    window_id;
  logic [PORT_W-1:0]  window_port;
  logic               window_mapped;
  logic [STATS_BANK_W-1:0]  window_bank;
  logic [63:0]        read_value;
  logic               read_done;

  assign access      = decode_stats_req.valid && !rsp_ready_q && !reading_q;
  assign write       = decode_stats_req.write;
  assign offset      = decode_stats_req.addr;
  assign window_id   = index_q[ID_W-1:0];
  assign window_port = index_q[ID_W+:PORT_W];

  // index decode
  always_comb begin
    window_mapped = (index_q[15:ID_W] < (16 - ID_W)'(NUM_DEST));
    window_bank   = STATS_BANK_W'(BANK_MISC);
    window_entry  = {window_port, MISC_KIND_W'(window_id[2:0])};
    if (window_id == ID_W'(ID_RX_FRAMES)) begin
      window_bank  = STATS_BANK_W'(BANK_RX);
      window_entry = {window_port, RX_KIND_W'(0)};
    end else if (window_id == ID_W'(ID_RX_BYTES)) begin
      window_bank  = STATS_BANK_W'(BANK_RX_BYTES);
      window_entry = MISC_AW'(window_port);
    end else if (window_id == ID_W'(ID_TX_FRAMES)) begin
      window_bank  = STATS_BANK_W'(BANK_TX);
      window_entry = MISC_AW'(window_port);
    end else if (window_id == ID_W'(ID_TX_BYTES)) begin
      window_bank  = STATS_BANK_W'(BANK_TX_BYTES);
      window_entry = MISC_AW'(window_port);
    end else if (window_id < ID_W'(ID_RX_OVERFLOW)) begin
      window_bank  = STATS_BANK_W'(BANK_RX);
      window_entry = {window_port, RX_KIND_W'(window_id - ID_W'(ID_RX_DROP - 1))};
    end else if (window_id == ID_W'(ID_RX_OVERFLOW)) begin
      window_entry = {window_port, MISC_KIND_W'(MISC_OVERFLOW)};
    end else if (window_id == ID_W'(ID_SDU_DROP)) begin
      window_entry = {window_port, MISC_KIND_W'(MISC_SDU)};
    end else if (window_id >= ID_W'(ID_CLASS_FRAMES) && window_id < ID_W'(ID_CLASS_BYTES)) begin
      window_bank  = STATS_BANK_W'(BANK_CLASS);
      window_entry = MISC_AW'({window_port, window_id[2:0]});
    end else if (window_id >= ID_W'(ID_CLASS_BYTES) && window_id < ID_W'(ID_QUEUE_DROP)) begin
      window_bank  = STATS_BANK_W'(BANK_CLASS_BYTES);
      window_entry = MISC_AW'({window_port, window_id[2:0]});
    end else if (window_id >= ID_W'(ID_QUEUE_DROP) && window_id < ID_W'(ID_QUEUE_DROP + 8)) begin
      window_bank  = STATS_BANK_W'(BANK_MISC);
    end else begin
      window_mapped = 1'b0;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS_STATS; b++) begin
      bank_read_request[b] = reading_q && !granted_q && (read_bank_q == STATS_BANK_W'(b));
    end
    read_value = bank_read_data[0];
    for (int b = 1; b < NUM_BANKS_STATS; b++) begin
      if (read_bank_q == STATS_BANK_W'(b)) begin
        read_value = bank_read_data[b];
      end
    end
  end

  assign read_done   = reading_q && granted_q;
  assign clear_start = access && write && (offset == CONTROL_OFFSET) && decode_stats_req.wdata[0];

  always_comb begin
    unique case (offset)
      INDEX_OFFSET, VALUE_LO_OFFSET, VALUE_HI_OFFSET, CONTROL_OFFSET: hit = 1'b1;
      default:                                                         hit = 1'b0;
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      index_q     <= '0;
      reading_q   <= 1'b0;
      granted_q   <= 1'b0;
      read_bank_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      if (access && write && offset == INDEX_OFFSET) begin
        index_q <= decode_stats_req.wdata[15:0];
      end
      if (access && !write && offset == VALUE_LO_OFFSET && window_mapped) begin
        reading_q   <= 1'b1;
        granted_q   <= 1'b0;
        read_bank_q <= window_bank;
      end else if (read_done) begin
        reading_q <= 1'b0;
      end else if (reading_q && |bank_read_grant) begin
        granted_q <= 1'b1;
      end
      if (bank_clear_busy == '0) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // response, read data one cycle after the bank grant
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
      high_q      <= '0;
    end else begin
      rsp_ready_q <= 1'b0;
      if (read_done) begin
        rsp_ready_q <= 1'b1;
        rsp_error_q <= 1'b0;
        rsp_rdata_q <= read_value[31:0];
        high_q      <= read_value[63:32];
      end else if (access && !(offset == VALUE_LO_OFFSET && !write && window_mapped)) begin
        rsp_ready_q <= 1'b1;
        rsp_error_q <= !hit;
        rsp_rdata_q <= '0;
        if (!write) begin
          unique case (offset)
            INDEX_OFFSET:    rsp_rdata_q <= {16'd0, index_q};
            VALUE_HI_OFFSET: rsp_rdata_q <= high_q;
            CONTROL_OFFSET:  rsp_rdata_q <= {31'd0, bank_clear_busy != '0};
            default:         rsp_rdata_q <= '0;
          endcase
        end
        if (!write && offset == VALUE_LO_OFFSET) begin
          high_q <= '0;
        end
      end
    end
  end

  assign stats_decode_rsp.ready = rsp_ready_q;
  assign stats_decode_rsp.error = rsp_error_q;
  assign stats_decode_rsp.rdata = rsp_rdata_q;
  assign stats_init_done        = init_done_q;

endmodule
