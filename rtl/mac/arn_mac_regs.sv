// =============================================================================
// arn_mac_regs.sv : port MAC registers
// =============================================================================

module arn_mac_regs
  import arn_pkg::*;
#(
  parameter int THRESHOLD_W = 5
) (
  input  logic                   core_clk,
  input  logic                   core_rst_n,

  input  reg_req_t               mgmt_mac_req,
  output reg_rsp_t               mac_mgmt_rsp,

  output logic                   core_rx_enable,
  output logic                   core_tx_enable,
  output frame_len_t             core_max_len,
  output logic [THRESHOLD_W-1:0] core_tx_threshold,

  input  logic                   rx_joint_active,
  input  logic [1:0]             tx_joint_active,
  input  logic [15:0]            decode_core_port_drops_gray,
  input  logic [15:0]            stamp_lost
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [REG_AW-1:0] ADDR_CONTROL       = REG_AW'('h00);
  localparam logic [REG_AW-1:0] ADDR_MAX_FRAME     = REG_AW'('h04);
  localparam logic [REG_AW-1:0] ADDR_TX_THRESHOLD  = REG_AW'('h08);
  localparam logic [REG_AW-1:0] ADDR_STATUS        = REG_AW'('h0C);
  localparam logic [REG_AW-1:0] ADDR_RX_PORT_DROPS = REG_AW'('h10);
  localparam logic [REG_AW-1:0] ADDR_TX_STAMP_LOST = REG_AW'('h14);

  localparam int TX_THRESHOLD_RESET = 4;

  // ---------------------------------------------------------------------------
  // Port drop count
  // ---------------------------------------------------------------------------
  logic [15:0] drops_gray_sync;
  logic [15:0] drops;

  arn_sync #(
    .WIDTH       (16),
    .STAGES      (2),
    .RESET_VALUE ('0)
  ) u_drops_sync (
    .clk   (core_clk),
    .rst_n (core_rst_n),
    .d     (decode_core_port_drops_gray),
    .q     (drops_gray_sync)
  );

  function automatic logic [15:0] gray_to_bin(logic [15:0] gray);
    logic [15:0] bin;
    bin[15] = gray[15];
    for (int i = 14; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  assign drops = gray_to_bin(drops_gray_sync);

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------
  // A request is taken in the cycle it arrives and answered in the next, and
  // the held request is not taken again in the answer cycle.
  logic        access;
  logic        write_access;
  logic [31:0] read_data;
  logic        decode_error;

  assign access       = mgmt_mac_req.valid && !mac_mgmt_rsp.ready;
  assign write_access = access && mgmt_mac_req.write;

  always_comb begin
    read_data    = '0;
    decode_error = 1'b0;
    unique case (mgmt_mac_req.addr)
      ADDR_CONTROL: begin
        read_data[1:0] = {core_tx_enable, core_rx_enable};
      end
      ADDR_MAX_FRAME: begin
        read_data[LEN_W-1:0] = core_max_len;
      end
      ADDR_TX_THRESHOLD: begin
        read_data[THRESHOLD_W-1:0] = core_tx_threshold;
      end
      ADDR_STATUS: begin
        read_data[2:0] = {!tx_joint_active[1], !tx_joint_active[0], !rx_joint_active};
      end
      ADDR_RX_PORT_DROPS: begin
        read_data[15:0] = drops;
      end
      ADDR_TX_STAMP_LOST: begin
        read_data[15:0] = stamp_lost;
      end
      default: begin
        decode_error = 1'b1;
      end
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_rx_enable    <= 1'b1;
      core_tx_enable    <= 1'b1;
      core_max_len      <= frame_len_t'(MAX_FRAME_BYTES);
      core_tx_threshold <= THRESHOLD_W'(TX_THRESHOLD_RESET);
    end else if (write_access) begin
      if (mgmt_mac_req.addr == ADDR_CONTROL) begin
        core_rx_enable <= mgmt_mac_req.wdata[0];
        core_tx_enable <= mgmt_mac_req.wdata[1];
      end
      if (mgmt_mac_req.addr == ADDR_MAX_FRAME) begin
        core_max_len <= mgmt_mac_req.wdata[LEN_W-1:0];
      end
      if (mgmt_mac_req.addr == ADDR_TX_THRESHOLD) begin
        core_tx_threshold <= mgmt_mac_req.wdata[THRESHOLD_W-1:0];
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mac_mgmt_rsp <= '0;
    end else begin
      mac_mgmt_rsp.ready <= access;
      if (access) begin
        mac_mgmt_rsp.error <= decode_error;
        mac_mgmt_rsp.rdata <= mgmt_mac_req.write ? '0 : read_data;
      end
    end
  end

endmodule
