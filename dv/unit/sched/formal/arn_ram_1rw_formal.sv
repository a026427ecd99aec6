// =============================================================================
// arn_ram_1rw_formal.sv : RAM wrapper cut to the words a proof uses
// =============================================================================

// Same ports and read timing as arn_ram_1rw, holding only the first WORDS
// words. An access past them fails the proof, so the cut never hides a read.
module arn_ram_1rw #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256,
  parameter int AW    = $clog2(DEPTH)
) (
  input  logic             clk,
  input  logic             en,
  input  logic             we,
  input  logic [AW-1:0]    addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

  localparam int WORDS = 4;
  localparam int WW    = $clog2(WORDS);

  logic [WIDTH-1:0] mem [WORDS];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr[WW-1:0]] <= wdata;
        rdata             <= 'x;
      end else begin
        rdata             <= mem[addr[WW-1:0]];
      end
    end
  end

  always_comb begin
    if (en) begin
      assert (addr < AW'(WORDS));
    end
  end

endmodule
