// =============================================================================
// arn_vlan_table.sv : VLAN membership RAM with management window
// =============================================================================

module arn_vlan_table
  import arn_pkg::*;
  import arn_fwd_pkg::*;
(
  input  logic        core_clk,
  input  logic        core_rst_n,
  output logic        vlan_init_done,

  // lookup, read at S2, entry at S3
  input  logic        prs_vlan_read_s2,
  input  vid_t        prs_vlan_vid_s2,
  output vlan_entry_t vlan_lkp_entry_s3,

  // management window
  input  logic        regs_vlan_cmd_valid,
  input  logic        regs_vlan_cmd_write,
  input  vid_t        regs_vlan_index,
  input  vlan_entry_t regs_vlan_wdata,
  output logic        vlan_regs_busy,
  output logic        vlan_regs_done,
  output vlan_entry_t vlan_regs_rdata
);

  localparam int VLAN_W = $bits(vlan_entry_t);

  // ---------------------------------------------------------------------------
  // Initialisation sweep
  // ---------------------------------------------------------------------------
  logic        init_active_q;
  vid_t        init_vid_q;
  vlan_entry_t init_entry;

  always_comb begin
    init_entry = '0;
    if (init_vid_q == vid_t'(1)) begin
      init_entry.member   = '1;
      init_entry.untagged = '1;
      init_entry.learn    = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      init_active_q <= 1'b1;
      init_vid_q    <= '0;
    end else if (init_active_q) begin
      init_vid_q <= init_vid_q + 1'b1;
      if (init_vid_q == vid_t'(VLAN_COUNT - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign vlan_init_done = !init_active_q;

  // ---------------------------------------------------------------------------
  // Management access, in a cycle without a lookup
  // ---------------------------------------------------------------------------
  logic        mgmt_pending_q;
  logic        mgmt_write_q;
  vid_t        mgmt_vid_q;
  vlan_entry_t mgmt_wdata_q;
  logic        mgmt_go;
  logic        mgmt_read_return_q;

  assign mgmt_go = mgmt_pending_q && !prs_vlan_read_s2 && !init_active_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mgmt_pending_q     <= 1'b0;
      mgmt_read_return_q <= 1'b0;
      vlan_regs_done     <= 1'b0;
    end else begin
      if (regs_vlan_cmd_valid && !mgmt_pending_q) begin
        mgmt_pending_q <= 1'b1;
      end else if (mgmt_go) begin
        mgmt_pending_q <= 1'b0;
      end
      mgmt_read_return_q <= mgmt_go && !mgmt_write_q;
      vlan_regs_done     <= (mgmt_go && mgmt_write_q) || mgmt_read_return_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (regs_vlan_cmd_valid && !mgmt_pending_q) begin
      mgmt_write_q <= regs_vlan_cmd_write;
      mgmt_vid_q   <= regs_vlan_index;
      mgmt_wdata_q <= regs_vlan_wdata;
    end
  end

  // Busy covers the done cycle, so the window shows busy until its done flag
  // and result registers are loaded.
  assign vlan_regs_busy = mgmt_pending_q || mgmt_read_return_q || vlan_regs_done;

  // ---------------------------------------------------------------------------
  // Table RAM
  // ---------------------------------------------------------------------------
  logic                ram_en;
  logic                ram_we;
  vid_t                ram_addr;
  logic [VLAN_W-1:0]   ram_wdata;
  logic [VLAN_W-1:0]   ram_rdata;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = prs_vlan_vid_s2;
    ram_wdata = mgmt_wdata_q;
    if (init_active_q) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_vid_q;
      ram_wdata = init_entry;
    end else if (prs_vlan_read_s2) begin
      ram_en = 1'b1;
    end else if (mgmt_go) begin
      ram_en   = 1'b1;
      ram_we   = mgmt_write_q;
      ram_addr = mgmt_vid_q;
    end
  end

  arn_ram_1rw #(
    .WIDTH (VLAN_W),
    .DEPTH (VLAN_COUNT)
  ) u_vlan_ram (
    .clk   (core_clk),
    .en    (ram_en),
    .we    (ram_we),
    .addr  (ram_addr),
    .wdata (ram_wdata),
    .rdata (ram_rdata)
  );

  assign vlan_lkp_entry_s3 = ram_rdata;

  always_ff @(posedge core_clk) begin
    if (mgmt_read_return_q) begin
      vlan_regs_rdata <= ram_rdata;
    end
  end

endmodule
