// =============================================================================
// arn_port_mac_checker.sv : transmit stop handshake assertions, core side
// =============================================================================

module arn_port_mac_checker (
  input logic core_clk,
  input logic core_rst_n,
  input logic bm_mac_stop,
  input logic mac_bm_stopped
);

  // Four core cycles are longer than one XGMII cycle with margin, so the
  // port domain samples a low of that length at least once.
  localparam int STOP_LOW_MIN = 4;

  logic [2:0] low_cycles_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      low_cycles_q <= '1;
    end else if (bm_mac_stop) begin
      low_cycles_q <= '0;
    end else if (low_cycles_q != '1) begin
      low_cycles_q <= low_cycles_q + 1'b1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // A shorter low can be missed, and the report then never falls and rises
  // again for the new stop.
  a_stop_low_seen :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $rose(bm_mac_stop) |-> !mac_bm_stopped || (int'(low_cycles_q) >= STOP_LOW_MIN))
  else $error("transmit stop raised again too soon for the port to see it low");

  a_stopped_core_reset :
  assert property (@(posedge core_clk)
    !core_rst_n |=> !mac_bm_stopped)
  else $error("mac_bm_stopped high in the core reset");
  /* verilator lint_on SYNCASYNCNET */

endmodule
