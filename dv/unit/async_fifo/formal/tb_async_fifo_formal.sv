// =============================================================================
// tb_async_fifo_formal.sv : proof harness for the async FIFO reset handshake
// =============================================================================

// Both clocks, both resets and both handshakes are free, so the solver tries
// every interleaving. A shadow count of writes and reads per slot shows that a
// word is read only once, only after it was written since the last joint
// reset, and is never overwritten before it is read. The counts are kept
// modulo 2, because the first write into an unread slot or read of a slot
// without a new word already breaks their parity.
module tb_async_fifo_formal (
  input logic wr_clk,
  input logic rd_clk,
  input logic wr_rst_n,
  input logic rd_rst_n,
  input logic wr_valid,
  input logic rd_ready
);

`ifdef ARN_FORMAL_DEPTH_2
  localparam int DEPTH = 2;
`else
  localparam int DEPTH = 4;
`endif
  localparam int WIDTH = 1;
  localparam int CW    = $clog2(DEPTH) + 1;
  localparam int AW    = CW - 1;

  logic          wr_ready;
  logic [CW-1:0] wr_free;
  logic          wr_in_reset;
  logic          rd_valid;
  logic [0:0]    rd_data;
  logic [CW-1:0] rd_level;
  logic          rd_in_reset;
  logic          push;
  logic          pop;
  logic [AW-1:0] wr_slot;
  logic [AW-1:0] rd_slot;
  logic [CW-1:0] used;
  logic          wr_rst_sync_n = 1'b0;
  logic          rd_rst_sync_n = 1'b0;

  // pointer synchronizers take the Gray model
  defparam u_dut.u_wr_ptr_sync.GRAY = 1'b1;
  defparam u_dut.u_rd_ptr_sync.GRAY = 1'b1;

  arn_async_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .wr_clk      (wr_clk),
    .wr_rst_n    (wr_rst_sync_n),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready),
    .wr_data     (1'b0),
    .wr_free     (wr_free),
    .wr_in_reset (wr_in_reset),
    .rd_clk      (rd_clk),
    .rd_rst_n    (rd_rst_sync_n),
    .rd_valid    (rd_valid),
    .rd_ready    (rd_ready),
    .rd_data     (rd_data),
    .rd_level    (rd_level),
    .rd_in_reset (rd_in_reset)
  );

  assign push    = wr_valid && wr_ready;
  assign pop     = rd_valid && rd_ready;
  assign wr_slot = u_dut.wr_ptr_q[AW-1:0];
  assign rd_slot = u_dut.rd_ptr_q[AW-1:0];
  assign used    = u_dut.wr_ptr_q - u_dut.rd_ptr_q;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Each reset is asserted at any time and released just after an edge of its
  // own clock, as from a reset synchronizer, once it has lasted MIN_RESET
  // edges of both clocks. Both start asserted.
  localparam int MIN_RESET = 4;

  logic [2:0] wr_reset_wr_edges = '0;
  logic [2:0] wr_reset_rd_edges = '0;
  logic [2:0] rd_reset_wr_edges = '0;
  logic [2:0] rd_reset_rd_edges = '0;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_reset_wr_edges <= '0;
    end else if (wr_reset_wr_edges != 3'(MIN_RESET)) begin
      wr_reset_wr_edges <= wr_reset_wr_edges + 1'b1;
    end
  end

  always @(posedge rd_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_reset_rd_edges <= '0;
    end else if (wr_reset_rd_edges != 3'(MIN_RESET)) begin
      wr_reset_rd_edges <= wr_reset_rd_edges + 1'b1;
    end
  end

  always @(posedge wr_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_reset_wr_edges <= '0;
    end else if (rd_reset_wr_edges != 3'(MIN_RESET)) begin
      rd_reset_wr_edges <= rd_reset_wr_edges + 1'b1;
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_reset_rd_edges <= '0;
    end else if (rd_reset_rd_edges != 3'(MIN_RESET)) begin
      rd_reset_rd_edges <= rd_reset_rd_edges + 1'b1;
    end
  end

  // The counters run from the assertion, so the input must stay low until
  // both have reached MIN_RESET.
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_rst_sync_n <= 1'b0;
    end else if (wr_reset_wr_edges == 3'(MIN_RESET) && wr_reset_rd_edges == 3'(MIN_RESET)) begin
      wr_rst_sync_n <= 1'b1;
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_rst_sync_n <= 1'b0;
    end else if (rd_reset_wr_edges == 3'(MIN_RESET) && rd_reset_rd_edges == 3'(MIN_RESET)) begin
      rd_rst_sync_n <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow counts per slot, modulo 2
  // ---------------------------------------------------------------------------
  logic       write_count [DEPTH] = '{default: '0};
  logic       read_count  [DEPTH] = '{default: '0};

  always @(posedge wr_clk) begin
    if (u_dut.wr_clear_q) begin
      for (int i = 0; i < DEPTH; i++) begin
        write_count[i] <= '0;
      end
    end else if (push) begin
      write_count[wr_slot] <= write_count[wr_slot] + 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    if (u_dut.rd_clear_q) begin
      for (int i = 0; i < DEPTH; i++) begin
        read_count[i] <= '0;
      end
    end else if (pop) begin
      read_count[rd_slot] <= read_count[rd_slot] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge wr_clk) begin
    if (push) begin
      assert (write_count[wr_slot] == read_count[wr_slot]);
      assert (used < CW'(DEPTH));
    end
    // the write pointers jump only while the read side is held, and the room
    // seen by the write side never exceeds the true room
    if (u_dut.wr_request_q && !u_dut.wr_clear_q && u_dut.wr_rd_ack) begin
      assert (rd_in_reset || u_dut.wr_ptr_q == '0);
    end
    if (!wr_in_reset) begin
      assert (wr_free <= CW'(DEPTH) - used);
    end
  end

  always @(posedge rd_clk) begin
    if (pop) begin
      assert (write_count[rd_slot] == read_count[rd_slot] + 1'b1);
      assert (used != '0);
    end
    // the level seen by the read side never exceeds the words held
    if (!rd_in_reset) begin
      assert (rd_level <= used);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always @(posedge rd_clk) begin
    cover (pop && read_count[rd_slot] == 1'b1 && !rd_in_reset);
  end

endmodule
