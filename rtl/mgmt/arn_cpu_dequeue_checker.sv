// =============================================================================
// arn_cpu_dequeue_checker.sv : assertions bound into arn_cpu_dequeue
// =============================================================================

module arn_cpu_dequeue_checker
  import arn_pkg::*;
(
  input logic       core_clk,
  input logic       core_rst_n,
  input logic       mgmt_qm_deq_valid,
  input tclass_t    mgmt_qm_deq_class,
  input logic       qm_mgmt_deq_ready,
  input logic [1:0] jobs_q
);

  /* verilator lint_off SYNCASYNCNET */
  a_hold_until_ready :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    mgmt_qm_deq_valid && !qm_mgmt_deq_ready |=> mgmt_qm_deq_valid && $stable(mgmt_qm_deq_class));

  a_two_jobs :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    jobs_q <= 2'd2);
  /* verilator lint_on SYNCASYNCNET */

endmodule
