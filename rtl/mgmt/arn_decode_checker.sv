// =============================================================================
// arn_decode_checker.sv : assertions bound into arn_reg_decode
// =============================================================================

module arn_decode_checker
  import arn_pkg::*;
#(
  parameter int NUM_TARGETS = 7
) (
  input logic                       core_clk,
  input logic                       core_rst_n,
  input reg_req_t [NUM_TARGETS-1:0] decode_unit_req,
  input logic                       active_q,
  input logic                       axil_decode_start
);

  logic [NUM_TARGETS-1:0] valid;

  always_comb begin
    for (int t = 0; t < NUM_TARGETS; t++) begin
      valid[t] = decode_unit_req[t].valid;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_one_target :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $onehot0(valid));

  a_request_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    active_q && $past(active_q) |-> $stable(decode_unit_req));

  a_no_start_while_active :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    axil_decode_start |-> !active_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
