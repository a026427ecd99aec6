// =============================================================================
// tb_ram.sv : one-port RAM wrapper test, flops or tiled macros
// =============================================================================

module tb_ram;

  localparam int NUM_LANES = 6;
  localparam int CYCLES    = 60_000;

  logic        clk;
  int unsigned reads_checked [NUM_LANES];

  tb_ram_lane #(.WIDTH (32),  .DEPTH (256))   u_lane_0 (.clk (clk), .reads_checked (reads_checked[0]));
  tb_ram_lane #(.WIDTH (256), .DEPTH (1024))  u_lane_1 (.clk (clk), .reads_checked (reads_checked[1]));
  tb_ram_lane #(.WIDTH (39),  .DEPTH (6000))  u_lane_2 (.clk (clk), .reads_checked (reads_checked[2]));
  tb_ram_lane #(.WIDTH (300), .DEPTH (300))   u_lane_3 (.clk (clk), .reads_checked (reads_checked[3]));
  tb_ram_lane #(.WIDTH (72),  .DEPTH (2048))  u_lane_4 (.clk (clk), .reads_checked (reads_checked[4]));
  tb_ram_lane #(.WIDTH (16),  .DEPTH (100))   u_lane_5 (.clk (clk), .reads_checked (reads_checked[5]));

  initial begin
    clk = 1'b0;
    forever #(1) clk = !clk;
  end

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (CYCLES) @(posedge clk);
    for (int i = 0; i < NUM_LANES; i++) begin
      if (reads_checked[i] < 1000) begin
        $fatal(1, "lane %0d checked only %0d reads", i, reads_checked[i]);
      end
    end
    $display("reads checked %0d %0d %0d %0d %0d %0d", reads_checked[0], reads_checked[1],
             reads_checked[2], reads_checked[3], reads_checked[4], reads_checked[5]);
    $display("PASS");
    $finish;
  end

endmodule
