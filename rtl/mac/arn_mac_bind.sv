// =============================================================================
// arn_mac_bind.sv : checker binds for the port MAC
// =============================================================================

bind arn_mac_rx_gearbox arn_mac_rx_checker u_rx_checker (
  .xgmii_clk            (xgmii_clk),
  .joint_rst_n          (joint_rst_n),
  .decode_gearbox_valid (decode_gearbox_valid),
  .decode_gearbox_bytes (decode_gearbox_bytes),
  .decode_gearbox_last  (decode_gearbox_last),
  .word_valid_q         (word_valid_q),
  .word_start_q         (word_start_q),
  .cut_pending_q        (cut_pending_q),
  .fifo_wr_valid        (fifo_wr_valid),
  .fifo_wr_ready        (fifo_wr_ready),
  .fifo_wr_last         (fifo_wr_data.last),
  .fifo_wr_bytes        (fifo_wr_data.bytes)
);

bind arn_mac_rx_core arn_mac_rx_core_checker u_rx_core_checker (
  .core_clk        (core_clk),
  .core_rst_n      (core_rst_n),
  .joint_rst_n     (joint_rst_n),
  .joint_active_q  (joint_active_q),
  .ts_push         (ts_push),
  .ts_push_ready   (ts_push_ready),
  .ts_valid        (ts_valid),
  .open_q          (open_q),
  .abort_pending_q (abort_pending_q),
  .mac_fwd_valid   (mac_fwd_valid),
  .mac_fwd_word    (mac_fwd_word),
  .fwd_mac_ready   (fwd_mac_ready)
);

bind arn_mac_tx_core arn_mac_tx_core_checker u_tx_core_checker (
  .core_clk       (core_clk),
  .joint_rst_n    (joint_rst_n),
  .fifo_wr_valid  (fifo_wr_valid),
  .fifo_wr_ready  (fifo_wr_ready),
  .tag_push       (tag_push),
  .tag_push_ready (tag_push_ready),
  .tag_valid      (tag_valid),
  .stamp_edge     (stamp_edge),
  .stamp_changes  (stamp_sync ^ stamp_seen_q),
  .stamp_valid    (stamp_valid)
);

bind arn_mac_tx arn_mac_tx_checker u_tx_checker (
  .xgmii_clk        (xgmii_clk),
  .port_rst_n       (port_rst_n),
  .underrun         (underrun),
  .fifo_rd_in_reset (fifo_rd_in_reset),
  .stamp_clear_q    (stamp_clear_q)
);

bind arn_mac_tx_line arn_mac_tx_line_checker u_line_checker (
  .xgmii_clk    (xgmii_clk),
  .port_rst_n   (port_rst_n),
  .slice_kind_q (slice_kind_q),
  .slice_swap_q (slice_swap_q),
  .upper_data_q (upper_data_q),
  .upper_ctrl_q (upper_ctrl_q),
  .xgmii_txd    (xgmii_txd),
  .xgmii_txc    (xgmii_txc)
);

bind arn_mac_tx arn_mm_tx_checker u_mm_checker (
  .xgmii_clk        (xgmii_clk),
  .port_rst_n       (port_rst_n),
  .kind             (kind),
  .delimiter        (delimiter),
  .frame_end        (frame_end),
  .end_mcrc         (end_mcrc),
  .pm_abandon       (pm_abandon),
  .pm_final         (pm_final),
  .pm_start         (pm_start),
  .preempt_active   (verify_tx_preempt_active),
  .queue_head_start (queue_head_word.start),
  .hold_tx_hold     (hold_tx_hold),
  .cut              (cut)
);


bind arn_mac_tx arn_mac_tx_stop_checker u_stop_checker (
  .xgmii_clk    (xgmii_clk),
  .port_rst_n   (port_rst_n),
  .stop_tx_stop (stop_tx_stop),
  .stopped_q    (stopped_q),
  .kind         (kind),
  .source_q     (source_q),
  .next_source  (next_source),
  .frame_end    (frame_end),
  .end_spill    (end_spill),
  .end_upper    (end_lane[2]),
  .swap_q       (swap_q),
  .pop_start    (pop_start),
  .pm_start     (pm_start),
  .pm_resume    (pm_resume)
);

bind arn_port_mac arn_port_mac_checker u_port_checker (
  .core_clk       (core_clk),
  .core_rst_n     (core_rst_n),
  .bm_mac_stop    (bm_mac_stop),
  .mac_bm_stopped (mac_bm_stopped)
);
