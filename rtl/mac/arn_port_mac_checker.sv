// =============================================================================
// arn_port_mac_checker.sv : transmit stop handshake assertions, core side
// =============================================================================

module arn_port_mac_checker (
  input logic core_clk,
  input logic core_rst_n,
  input logic bm_mac_stop,
  input logic mac_bm_stopped
);

  /* verilator lint_off SYNCASYNCNET */
  // A low of the stop that the port domain missed would leave the report
  // high, and the new stop would never be acknowledged.
  a_stop_after_report_low :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $rose(bm_mac_stop) |-> !mac_bm_stopped)
  else $error("transmit stop raised again before mac_bm_stopped fell");

  a_stopped_core_reset :
  assert property (@(posedge core_clk)
    !core_rst_n |=> !mac_bm_stopped)
  else $error("mac_bm_stopped high in the core reset");
  /* verilator lint_on SYNCASYNCNET */

endmodule
