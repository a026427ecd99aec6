// =============================================================================
// arn_tb_request_tap.sv : request edges of the scheduler for the tests
// =============================================================================

module arn_tb_request_tap
  import arn_pkg::*;
(
  input logic                 core_clk,
  input logic                 core_rst_n,
  input logic [NUM_PORTS-1:0] sch_qm_deq_valid,
  input logic [NUM_PORTS-1:0] qm_sch_deq_ready
);

  // The queues are simulation variables read by the test classes, so
  // blocking updates are intended.
  /* verilator lint_off BLKSEQ */

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic   request_q;
    longint request_at_ps;
    longint core_edge_ps;

    // A request is timed at the edge that raised it, the edge before the
    // one at which it is seen here.
    always @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        request_q <= 1'b0;
      end else begin
        if (sch_qm_deq_valid[p] && !request_q) request_at_ps = core_edge_ps;
        request_q <= sch_qm_deq_valid[p] && !qm_sch_deq_ready[p];
        if (sch_qm_deq_valid[p] && qm_sch_deq_ready[p]) begin
          arn_tb_start_limit_tests_pkg::request_ps[p].push_back(request_at_ps);
        end
      end
      core_edge_ps = longint'($time);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

bind arn_switch arn_tb_request_tap u_request_tap (
  .core_clk         (core_clk),
  .core_rst_n       (core_rst_sync_n),
  .sch_qm_deq_valid (sch_qm_deq_valid[NUM_PORTS-1:0]),
  .qm_sch_deq_ready (qm_sch_deq_ready[NUM_PORTS-1:0])
);
