// =============================================================================
// arn_edit_regs.sv : egress editor PCP remap registers
// =============================================================================

module arn_edit_regs
  import arn_pkg::*;
(
  input  logic                            core_clk,
  input  logic                            core_rst_n,
  input  reg_req_t                        mgmt_edit_req,
  output reg_rsp_t                        edit_mgmt_rsp,
  output logic     [NUM_PORTS-1:0][23:0]  regs_header_remap
);

  localparam logic [23:0] REMAP_IDENTITY = 24'hFAC688;
  localparam int          INDEX_W        = REG_AW - 2;

  logic [NUM_PORTS-1:0][23:0] remap_q;
  logic                       rsp_ready_q;
  logic                       rsp_error_q;
  logic [31:0]                rsp_rdata_q;
  logic                       access;
  logic [INDEX_W-1:0]         index;
  logic                       hit;
  logic [23:0]                read_value;

  // Address decode
  assign access = mgmt_edit_req.valid && !rsp_ready_q;
  assign index  = mgmt_edit_req.addr[REG_AW-1:2];
  assign hit    = (index < INDEX_W'(NUM_PORTS));

  // Remap table
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_remap
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        remap_q[p] <= REMAP_IDENTITY;
      end else if (access && mgmt_edit_req.write && index == INDEX_W'(p)) begin
        remap_q[p] <= mgmt_edit_req.wdata[23:0];
      end
    end
  end

  // Read mux
  always_comb begin
    read_value = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (index == INDEX_W'(p)) begin
        read_value = remap_q[p];
      end
    end
  end

  // Response
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
    end else begin
      rsp_ready_q <= access;
      if (access) begin
        rsp_error_q <= !hit;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rsp_rdata_q <= '0;
    end else if (access) begin
      rsp_rdata_q <= mgmt_edit_req.write ? '0 : {8'h00, read_value};
    end
  end

  assign edit_mgmt_rsp.ready = rsp_ready_q;
  assign edit_mgmt_rsp.error = rsp_error_q;
  assign edit_mgmt_rsp.rdata = rsp_rdata_q;
  assign regs_header_remap   = remap_q;

endmodule
