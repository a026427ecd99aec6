// =============================================================================
// arn_sch_start_probe.sv : scheduler events of an express opening
// =============================================================================

module arn_sch_start_probe
  import arn_pkg::*;
#(
  parameter int TRACE_CLASS = 5
) (
  input logic        core_clk,
  input logic        core_rst_n,
  input ptp_time_t   tb_ptp_time,
  input class_mask_t gate_open,
  input logic        sch_qm_deq_valid,
  input logic        qm_sch_deq_ready,
  input tclass_t     sch_qm_deq_class,
  input logic        sch_qm_deq_pmac,
  input logic        sch_mac_hold
);

  // A simulation probe, silent unless +start_trace is given. It prints the
  // cycles in which the gate of TRACE_CLASS is shown open or closed to the
  // selection, every dequeue request and grant, and every change of
  // sch_mac_hold. Each line gives the simulation time and the nanoseconds of
  // the PTP time in the same cycle, which differ by the time base's offset.

  bit   trace;
  logic open_q;
  logic request_q;
  logic hold_q;

  initial begin
    trace = $test$plusargs("start_trace");
  end

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q    <= 1'b0;
      request_q <= 1'b0;
      hold_q    <= 1'b0;
    end else if (trace) begin
      if (gate_open[TRACE_CLASS] != open_q) begin
        $display("start_trace %0.3f ptp %0d %m gate %0d shown %s", $realtime / 1ns, tb_ptp_time.ns,
                 TRACE_CLASS, gate_open[TRACE_CLASS] ? "open" : "closed");
      end
      if (sch_qm_deq_valid && !request_q) begin
        $display("start_trace %0.3f ptp %0d %m request class %0d %s", $realtime / 1ns,
                 tb_ptp_time.ns, sch_qm_deq_class, sch_qm_deq_pmac ? "preemptable" : "express");
      end
      if (sch_qm_deq_valid && qm_sch_deq_ready) begin
        $display("start_trace %0.3f ptp %0d %m grant class %0d", $realtime / 1ns, tb_ptp_time.ns,
                 sch_qm_deq_class);
      end
      if (sch_mac_hold != hold_q) begin
        $display("start_trace %0.3f ptp %0d %m hold %0d", $realtime / 1ns, tb_ptp_time.ns,
                 sch_mac_hold);
      end
      open_q    <= gate_open[TRACE_CLASS];
      request_q <= sch_qm_deq_valid && !qm_sch_deq_ready;
      hold_q    <= sch_mac_hold;
    end
  end

endmodule
