// =============================================================================
// netlist_cover.sv : cover points left out of the netlist testbench
// =============================================================================

// Takes the place of dv/tb/arn_tb_cover.sv on a switch built from unit
// netlists. Most of its cover points read signals inside the units, which a
// netlist no longer holds, and no coverage is collected from a netlist run.
module arn_tb_cover
  import arn_pkg::*;
(
  input logic                       core_clk,
  input logic                       core_rst_n,
  input logic       [NUM_PORTS-1:0] xgmii_clk,
  input logic       [NUM_PORTS-1:0] xgmii_rst_n,
  input logic [NUM_PORTS-1:0][ 7:0] xgmii_rxc,
  input logic [NUM_PORTS-1:0][ 7:0] xgmii_txc
);

endmodule
