// =============================================================================
// arn_flop_array.sv : flop storage in column slices under the array limit
// =============================================================================

// One write port on wr_clk and an unclocked read, the flop build of the
// two-clock register file wrapper. The columns are split into arrays of at
// most MAX_BITS bits, the largest array the layout flow accepts outside a RAM
// wrapper.
module arn_flop_array #(
  parameter int WIDTH    = 32,
  parameter int DEPTH    = 16,
  parameter int AW       = $clog2(DEPTH),
  parameter int MAX_BITS = 4096
) (
  input  logic             wr_clk,
  input  logic             wr_en,
  input  logic [AW-1:0]    wr_addr,
  input  logic [WIDTH-1:0] wr_data,
  input  logic [AW-1:0]    rd_addr,
  output logic [WIDTH-1:0] rd_data
);

  localparam int SLICE_W = (MAX_BITS / DEPTH < WIDTH) ? MAX_BITS / DEPTH : WIDTH;
  localparam int SLICES  = (WIDTH + SLICE_W - 1) / SLICE_W;

  if (SLICE_W < 1) begin : g_too_deep
    $error("arn_flop_array: %0d words do not fit one column under %0d bits", DEPTH, MAX_BITS);
  end

  for (genvar k = 0; k < SLICES; k++) begin : g_slice
    localparam int LOW = k * SLICE_W;
    localparam int W   = (WIDTH - LOW < SLICE_W) ? WIDTH - LOW : SLICE_W;

    logic [W-1:0] mem_q [DEPTH];

    always_ff @(posedge wr_clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data[LOW+:W];
      end
    end

    assign rd_data[LOW+:W] = mem_q[rd_addr];
  end

endmodule
