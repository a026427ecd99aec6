// =============================================================================
// tb_async_fifo_lane.sv : one async FIFO with its driver and queue model
// =============================================================================

// The model is updated with blocking assignments, in order, inside each
// clocked block. Random delays may be zero.
/* verilator lint_off BLKSEQ */
/* verilator lint_off ZERODLY */
module tb_async_fifo_lane #(
  parameter int DEPTH = 16,
  parameter int WIDTH = 32,
  parameter int CW    = $clog2(DEPTH) + 1
) (
  input  logic        wr_clk,
  input  logic        wr_rst_n,
  input  logic        rd_clk,
  input  logic        rd_rst_n,
  input  logic        write_enable,
  input  int unsigned write_percent,
  input  int unsigned read_percent,
  output int unsigned model_size
);

  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic [CW-1:0]    wr_free;
  logic             wr_in_reset;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic [CW-1:0]    rd_level;
  logic             rd_in_reset;

  arn_async_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .wr_clk      (wr_clk),
    .wr_rst_n    (wr_rst_n),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready),
    .wr_data     (wr_data),
    .wr_free     (wr_free),
    .wr_in_reset (wr_in_reset),
    .rd_clk      (rd_clk),
    .rd_rst_n    (rd_rst_n),
    .rd_valid    (rd_valid),
    .rd_ready    (rd_ready),
    .rd_data     (rd_data),
    .rd_level    (rd_level),
    .rd_in_reset (rd_in_reset)
  );

  // ---------------------------------------------------------------------------
  // Queue model
  // ---------------------------------------------------------------------------
  // Words carry a running sequence number. A joint reset discards every word
  // accepted before the write side entered reset, once both sides are held.
  logic [WIDTH-1:0] model_q[$];
  logic [WIDTH-1:0] wr_sequence;
  logic [WIDTH-1:0] flush_marker;
  int unsigned      pushes;
  int unsigned      pops;
  int unsigned      flushed;
  int unsigned      episodes;
  int unsigned      first_cycle_pushes;
  logic             wr_in_reset_prev;
  logic             wr_taken;

  assign model_size = model_q.size();

  // The word repeats the low 32 bits of the sequence number across its
  // width, so every column of a wide FIFO carries data. The flush compares
  // the low 32 bits only, because a width that is not a multiple of 32 cuts
  // the top copy short and the whole words then lose their order.
  function automatic logic [WIDTH-1:0] spread(logic [WIDTH-1:0] sequence_number);
    logic [WIDTH-1:0] word;
    if (WIDTH <= 32) return sequence_number;
    word = '0;
    for (int i = 0; i < WIDTH; i++) begin
      word[i] = sequence_number[i % 32];
    end
    return word;
  endfunction

  function automatic void flush_model();
    while (model_q.size() != 0 && 32'(model_q[0]) < 32'(flush_marker)) begin
      void'(model_q.pop_front());
      flushed++;
    end
    if (model_q.size() != 0 && 32'(model_q[0]) < 32'(flush_marker)) begin
      $fatal(1, "model flush left a stale word");
    end
  endfunction

  initial begin
    wr_sequence  = '0;
    flush_marker = '0;
    pushes       = 0;
    pops         = 0;
    flushed      = 0;
    episodes     = 0;
    first_cycle_pushes = 0;
    wr_in_reset_prev = 1'b0;
    wr_taken     = 1'b0;
    wr_valid     = 1'b0;
    wr_data      = '0;
    rd_ready     = 1'b0;
  end

  always @(posedge wr_in_reset) begin
    flush_marker = spread(wr_sequence);
    episodes++;
    if (rd_in_reset) begin
      flush_model();
    end
  end

  always @(posedge rd_in_reset) begin
    if (wr_in_reset) begin
      flush_model();
    end
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  always @(posedge wr_clk) begin
    if (!wr_in_reset && int'(wr_free) > DEPTH - int'(model_q.size())) begin
      $fatal(1, "depth %0d: wr_free %0d above true room %0d", DEPTH, wr_free,
             DEPTH - int'(model_q.size()));
    end
    if (wr_valid && wr_ready) begin
      if (wr_data != spread(wr_sequence)) begin
        $fatal(1, "driver error");
      end
      model_q.push_back(wr_data);
      wr_sequence = wr_sequence + 1'b1;
      wr_taken    = 1'b1;
      pushes++;
    end
    if (!wr_in_reset && !wr_ready && wr_in_reset_prev) begin
      $fatal(1, "depth %0d: write side not ready in the first cycle after reset", DEPTH);
    end
    if (!wr_in_reset && wr_in_reset_prev && wr_valid) begin
      first_cycle_pushes++;
    end
    wr_in_reset_prev = wr_in_reset;
  end

  // a word is held until taken
  always @(negedge wr_clk) begin
    if (!wr_valid || wr_taken) begin
      wr_valid <= write_enable && ($urandom_range(99) < write_percent);
      wr_data  <= spread(wr_sequence);
    end
    wr_taken = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  always @(posedge rd_clk) begin
    if (!rd_in_reset && int'(rd_level) > int'(model_q.size())) begin
      $fatal(1, "depth %0d: rd_level %0d above the words in flight %0d", DEPTH, rd_level,
             model_q.size());
    end
    if (rd_valid && rd_ready) begin
      if (model_q.size() == 0) begin
        $fatal(1, "depth %0d: phantom word %0h read from an empty model", DEPTH, rd_data);
      end
      if (rd_data != model_q[0]) begin
        $fatal(1, "depth %0d: read %0h, expected %0h (replay, loss or reorder)", DEPTH, rd_data,
               model_q[0]);
      end
      void'(model_q.pop_front());
      pops++;
    end
  end

  always @(negedge rd_clk) begin
    rd_ready <= ($urandom_range(99) < read_percent);
  end

endmodule
