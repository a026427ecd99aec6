// =============================================================================
// arn_tb_if.sv : testbench interfaces for XGMII, AXI4-Lite and CPU streams
// =============================================================================

// -----------------------------------------------------------------------------
// XGMII, one port
// -----------------------------------------------------------------------------
interface arn_tb_xgmii_if (
  input logic clk
);
  logic        rst_n;
  logic [63:0] rxd;
  logic [ 7:0] rxc;
  logic [63:0] txd;
  logic [ 7:0] txc;
endinterface

// -----------------------------------------------------------------------------
// AXI4-Lite
// -----------------------------------------------------------------------------
interface arn_tb_axil_if (
  input logic clk
);
  logic [23:0] awaddr;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [23:0] araddr;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface

// -----------------------------------------------------------------------------
// CPU streams and core control
// -----------------------------------------------------------------------------
interface arn_tb_core_if (
  input logic clk
);
  import arn_pkg::*;

  logic          rst_n;
  longint        cycles;

  logic [63:0]   s_tdata;
  logic [ 7:0]   s_tkeep;
  logic          s_tlast;
  cpu_in_user_t  s_tuser;
  logic          s_tvalid;
  logic          s_tready;

  logic [63:0]   m_tdata;
  logic [ 7:0]   m_tkeep;
  logic          m_tlast;
  cpu_out_user_t m_tuser;
  logic          m_tvalid;
  logic          m_tready;

  logic          irq;
endinterface
