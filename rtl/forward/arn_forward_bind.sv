// =============================================================================
// arn_forward_bind.sv : checker binds for the forwarding unit
// =============================================================================

bind arn_forward arn_forward_checker u_forward_checker (
  .core_clk               (core_clk),
  .core_rst_n             (core_rst_n),
  .init_done              (init_done),
  .mac_fwd_valid          (mac_fwd_valid),
  .fwd_mac_ready          (fwd_mac_ready),
  .mgmt_fwd_cpu_valid     (mgmt_fwd_cpu_valid),
  .fwd_mgmt_cpu_ready     (fwd_mgmt_cpu_ready),
  .fwd_bm_wr_valid        (fwd_bm_wr_valid),
  .fwd_bm_wr_chan         (fwd_bm_wr_chan),
  .fwd_bm_wr_start        (fwd_bm_wr_word.start),
  .fwd_bm_wr_last         (fwd_bm_wr_word.last),
  .fwd_psfp_rec_valid       (fwd_psfp_rec_valid),
  .fwd_psfp_rx_stat_valid (fwd_psfp_rx_stat.valid)
);

bind arn_fdb arn_fdb_checker #(
  .HOLD_AFTER (HOLD_AFTER)
) u_fdb_checker (
  .core_clk           (core_clk),
  .core_rst_n         (core_rst_n),
  .wait_q             (wait_q),
  .slot_free          (slot_free),
  .lkp_valid_s3       (lkp_valid_s3),
  .lkp_valid_s4       (lkp_valid_s4),
  .fdb_regs_busy      (fdb_regs_busy),
  .engine_write       (state_q == ENG_WRITE),
  .fdb_learn_overflow (fdb_learn_overflow),
  .age_pending        (u_aging.pending_q),
  .age_due            (age_due),
  .age_taken          (age_taken),
  .init_active        (init_active_q),
  .way0_write         (way_write[0]),
  .way1_write         (way_write[1]),
  .way0_bucket        (way_bucket[0]),
  .way1_bucket        (way_bucket[1]),
  .way0_slots         (write_slot_q[0]),
  .way1_slots         (write_slot_q[1]),
  .way0_row           (new_row_q[0]),
  .way1_row           (new_row_q[1])
);

bind arn_fdb arn_fifo_checker #(
  .WIDTH ($bits(learn_req_t)),
  .DEPTH (LEARN_DEPTH)
) u_learn_queue_checker (
  .clk      (core_clk),
  .rst_n    (core_rst_n),
  .wr_valid (cmp_fdb_learn_valid),
  .wr_ready (learn_push_ready),
  .rd_valid (learn_pop_valid),
  .rd_ready (learn_pop),
  .rd_data  (learn_head),
  .level    (learn_level)
);

bind arn_vlan_table arn_vlan_table_checker u_vlan_table_checker (
  .core_clk       (core_clk),
  .core_rst_n     (core_rst_n),
  .vlan_regs_busy (vlan_regs_busy)
);
