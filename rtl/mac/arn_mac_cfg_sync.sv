// =============================================================================
// arn_mac_cfg_sync.sv : configuration crossing into the port domain
// =============================================================================

module arn_mac_cfg_sync
  import arn_pkg::*;
#(
  parameter int THRESHOLD_W = 5
) (
  input  logic                   xgmii_clk,
  input  logic                   port_rst_n,

  input  logic                   core_rx_enable,
  input  logic                   core_tx_enable,
  input  frame_len_t             core_max_len,
  input  logic [THRESHOLD_W-1:0] core_tx_threshold,

  output logic                   cfg_rx_enable,
  output logic                   cfg_tx_enable,
  output frame_len_t             cfg_max_len,
  output logic [THRESHOLD_W-1:0] cfg_tx_threshold
);

  localparam int ENABLE_STAGES = 4;

  // The values are quasi-static and are taken into the port domain only while
  // their enable is off. The enables cross with two more stages than the
  // values, so a value written just before its enable has settled first.
  logic                   rx_enable_sync;
  logic                   tx_enable_sync;
  frame_len_t             max_len_sync;
  logic [THRESHOLD_W-1:0] threshold_sync;

  arn_sync #(
    .WIDTH       (2),
    .STAGES      (ENABLE_STAGES),
    .RESET_VALUE (2'b00)
  ) u_enable_sync (
    .clk   (xgmii_clk),
    .rst_n (port_rst_n),
    .d     ({core_rx_enable, core_tx_enable}),
    .q     ({rx_enable_sync, tx_enable_sync})
  );

  arn_sync #(
    .WIDTH       (LEN_W + THRESHOLD_W),
    .STAGES      (2),
    .RESET_VALUE ('0)
  ) u_value_sync (
    .clk   (xgmii_clk),
    .rst_n (port_rst_n),
    .d     ({core_max_len, core_tx_threshold}),
    .q     ({max_len_sync, threshold_sync})
  );

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      cfg_rx_enable    <= 1'b0;
      cfg_tx_enable    <= 1'b0;
      cfg_max_len      <= frame_len_t'(MAX_FRAME_BYTES);
      cfg_tx_threshold <= THRESHOLD_W'(4);
    end else begin
      cfg_rx_enable <= rx_enable_sync;
      cfg_tx_enable <= tx_enable_sync;
      if (!cfg_rx_enable) begin
        cfg_max_len <= max_len_sync;
      end
      if (!cfg_tx_enable) begin
        cfg_tx_threshold <= threshold_sync;
      end
    end
  end

endmodule
