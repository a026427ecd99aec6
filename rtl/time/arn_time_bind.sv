// =============================================================================
// arn_time_bind.sv : checker bind for the time base
// =============================================================================

bind arn_time_base arn_time_base_checker u_time_base_checker (
  .core_clk          (core_clk),
  .core_rst_n        (core_rst_n),
  .tb_ptp_time       (tb_ptp_time),
  .tb_discontinuity  (tb_discontinuity),
  .tb_cycle_count    (tb_cycle_count),
  .tb_mac_rx_time    (tb_mac_rx_time),
  .tb_mac_tx_time    (tb_mac_tx_time),
  .mgmt_tb_req_valid (mgmt_tb_req.valid),
  .tb_mgmt_rsp_ready (tb_mgmt_rsp.ready)
);
