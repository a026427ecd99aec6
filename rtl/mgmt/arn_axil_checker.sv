// =============================================================================
// arn_axil_checker.sv : assertions bound into arn_axil_slave
// =============================================================================

module arn_axil_checker (
  input logic        core_clk,
  input logic        core_rst_n,
  input logic        init_done,
  input logic        s_axil_awready,
  input logic        s_axil_wready,
  input logic        s_axil_arready,
  input logic        s_axil_bvalid,
  input logic        s_axil_bready,
  input logic [ 1:0] s_axil_bresp,
  input logic        s_axil_rvalid,
  input logic        s_axil_rready,
  input logic [31:0] s_axil_rdata,
  input logic [ 1:0] s_axil_rresp,
  input logic        busy_q,
  input logic        axil_decode_start,
  input logic        decode_axil_done
);

  /* verilator lint_off SYNCASYNCNET */
  // Disabled by the asynchronous reset taken as a level, which is intended
  a_ready_after_init :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (s_axil_awready || s_axil_wready || s_axil_arready) |-> $past(init_done))
  else $error("AXI ready before the initialisation sweep ended");

  a_b_hold :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_hold :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  a_one_access :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    axil_decode_start |-> !busy_q);

  a_done_when_busy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    decode_axil_done |-> busy_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
