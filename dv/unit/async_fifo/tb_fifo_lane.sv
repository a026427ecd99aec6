// =============================================================================
// tb_fifo_lane.sv : one synchronous FIFO with its driver and queue model
// =============================================================================

// The model is updated with blocking assignments, in order, inside each
// clocked block.
/* verilator lint_off BLKSEQ */
module tb_fifo_lane #(
  parameter int DEPTH = 4,
  parameter int WIDTH = 16,
  parameter int LW    = $clog2(DEPTH + 1)
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        write_enable,
  input  int unsigned write_percent,
  input  int unsigned read_percent,
  output int unsigned model_size
);

  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic [LW-1:0]    level;

  arn_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_valid (wr_valid),
    .wr_ready (wr_ready),
    .wr_data  (wr_data),
    .rd_valid (rd_valid),
    .rd_ready (rd_ready),
    .rd_data  (rd_data),
    .level    (level)
  );

  logic [WIDTH-1:0] model_q[$];
  logic [WIDTH-1:0] sequence_number;
  int unsigned      pops;
  logic             taken;

  assign model_size = model_q.size();

  initial begin
    sequence_number = '0;
    pops            = 0;
    taken           = 1'b0;
    wr_valid        = 1'b0;
    wr_data         = '0;
    rd_ready        = 1'b0;
  end

  always @(negedge rst_n) begin
    model_q.delete();
  end

  // compare, then update the model
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(level) != int'(model_q.size()) || wr_ready != (model_q.size() < DEPTH) ||
          rd_valid != (model_q.size() != 0)) begin
        $fatal(1, "fifo %0d: level %0d ready %b valid %b, model holds %0d", DEPTH, level,
               wr_ready, rd_valid, model_q.size());
      end
      if (rd_valid && rd_ready) begin
        if (rd_data != model_q[0]) begin
          $fatal(1, "fifo %0d: read %0h, expected %0h", DEPTH, rd_data, model_q[0]);
        end
        void'(model_q.pop_front());
        pops++;
      end
      if (wr_valid && wr_ready) begin
        model_q.push_back(wr_data);
        sequence_number = sequence_number + 1'b1;
        taken           = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (!wr_valid || taken) begin
      wr_valid <= write_enable && ($urandom_range(99) < write_percent);
      wr_data  <= sequence_number;
    end
    taken = 1'b0;
    rd_ready <= ($urandom_range(99) < read_percent);
  end

endmodule
