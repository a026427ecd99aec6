// =============================================================================
// arn_reset_sync.sv : asynchronous assert, synchronous release
// =============================================================================

module arn_reset_sync #(
  parameter int STAGES = 2
) (
  input  logic clk,
  input  logic rst_in_n,
  output logic rst_out_n
);

  // The last stage is shifted as data here and drives asynchronous resets
  // outside, which is what a reset synchronizer does.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = stage_q[STAGES-1];

endmodule
