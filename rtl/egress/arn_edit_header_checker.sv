// =============================================================================
// arn_edit_header_checker.sv : assertions bound into arn_edit_header
// =============================================================================

module arn_edit_header_checker
  import arn_pkg::*;
(
  input logic         core_clk,
  input logic         core_rst_n,
  input logic         valid_s1,
  input logic         editable,
  input rtag_action_t rtag_action,
  input logic         rtag_found
);

  // The reader sizes a frame from its descriptor and takes every R-tag strip
  // as done, so a strip request must find its R-tag.
  /* verilator lint_off SYNCASYNCNET */
  a_strip_finds_rtag :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    valid_s1 && editable && rtag_action == RTAG_STRIP |-> rtag_found)
  else $error("R-tag strip requested on a frame without an R-tag");
  /* verilator lint_on SYNCASYNCNET */

endmodule
