// =============================================================================
// arn_vlan_table_checker.sv : assertions bound into arn_vlan_table
// =============================================================================

module arn_vlan_table_checker (
  input logic core_clk,
  input logic core_rst_n,
  input logic vlan_regs_busy
);

  localparam int BUSY_BOUND = 4;

  logic [3:0] busy_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      busy_q <= '0;
    end else if (!vlan_regs_busy) begin
      busy_q <= '0;
    end else if (!(&busy_q)) begin
      busy_q <= busy_q + 1'b1;
    end
  end

  // Every check is disabled by the asynchronous reset, taken as a level.
  // Lint reports that as a reset flopped both ways, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  a_vlan_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    busy_q <= 4'(BUSY_BOUND))
  else $error("VLAN management access took longer than its bound");
  /* verilator lint_on SYNCASYNCNET */

endmodule
