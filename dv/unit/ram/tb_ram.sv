// =============================================================================
// tb_ram.sv : RAM wrapper test over every shape of the builds
// =============================================================================

module tb_ram;

  localparam int CYCLES = 20_000;

  logic clk;

  `include "tb_ram_shapes.svh"

  int unsigned reads_checked [NUM_LANES];

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Every array of the builds maps to fakeregfile_128x64, so three shapes
  // outside the builds are added on which each macro kind covers the least
  // area in turn.
`ifdef ARN_ASAP7
  localparam int NUM_KIND_LANES              = 3;
  localparam int KIND_WIDTH [NUM_KIND_LANES] = '{64, 128, 46};
  localparam int KIND_DEPTH [NUM_KIND_LANES] = '{128, 64, 96};

  int unsigned kind_reads_checked [NUM_KIND_LANES];

  for (genvar i = 0; i < NUM_KIND_LANES; i++) begin : g_kind
    tb_ram_1r1w_lane #(
      .WIDTH (KIND_WIDTH[i]),
      .DEPTH (KIND_DEPTH[i])
    ) u_lane (
      .clk           (clk),
      .reads_checked (kind_reads_checked[i])
    );
  end
`endif

  // Two-clock shapes on which each register file kind is chosen in turn, and
  // two that stay in flops, one small and one too deep for a macro row.
  localparam int NUM_2CLK_LANES              = 5;
  localparam int WIDTH_2CLK [NUM_2CLK_LANES] = '{64, 64, 46, 32, 8};
  localparam int DEPTH_2CLK [NUM_2CLK_LANES] = '{128, 64, 32, 16, 256};

  int unsigned reads_checked_2clk [NUM_2CLK_LANES];

  for (genvar i = 0; i < NUM_2CLK_LANES; i++) begin : g_2clk
    tb_ram_2clk_lane #(
      .WIDTH (WIDTH_2CLK[i]),
      .DEPTH (DEPTH_2CLK[i])
    ) u_lane (
      .clk           (clk),
      .reads_checked (reads_checked_2clk[i])
    );
  end

  initial begin
    clk = 1'b0;
    forever #(1) clk = !clk;
  end

  initial begin
    int unsigned seed;
    int unsigned fewest;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (CYCLES) @(posedge clk);
    fewest = reads_checked[0];
    for (int i = 0; i < NUM_LANES; i++) begin
      if (reads_checked[i] < 1000) begin
        $fatal(1, "lane %0d checked only %0d reads", i, reads_checked[i]);
      end
      if (reads_checked[i] < fewest) begin
        fewest = reads_checked[i];
      end
    end
    for (int i = 0; i < NUM_2CLK_LANES; i++) begin
      if (reads_checked_2clk[i] < 1000) begin
        $fatal(1, "two-clock lane %0d checked only %0d reads", i, reads_checked_2clk[i]);
      end
    end
`ifdef ARN_ASAP7
    for (int i = 0; i < NUM_KIND_LANES; i++) begin
      if (kind_reads_checked[i] < 1000) begin
        $fatal(1, "macro choice lane %0d checked only %0d reads", i, kind_reads_checked[i]);
      end
    end
    $display("%0d RAM shapes with ASAP7 macros, at least %0d reads checked each", NUM_LANES, fewest);
`else
    $display("%0d RAM shapes in flops, at least %0d reads checked each", NUM_LANES, fewest);
`endif
    $display("PASS");
    $finish;
  end

endmodule
