// =============================================================================
// arn_sync.sv : multi-stage level synchronizer
// =============================================================================

// Every bit is synchronized on its own. A bus may only pass through here if
// its bits are Gray coded or held stable while they cross.
module arn_sync #(
  parameter int            WIDTH     = 1,
  parameter int            STAGES    = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [WIDTH-1:0] d,
  output logic [WIDTH-1:0] q
);

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d};
    end
  end

  assign q = stage_q[STAGES-1];

endmodule
