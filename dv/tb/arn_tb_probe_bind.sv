// =============================================================================
// arn_tb_probe_bind.sv : latency probes bound into the switch
// =============================================================================

// ingress to merge request, Port MAC section 3.5.4
bind arn_switch arn_mm_latency_probe #(
  .REQUEST_MIN (182.6ns),
  .REQUEST_MAX (191.3ns),
  .LANE4_DELAY (6.4ns),
  .EDIT_DELAY  (2.22ns)
) u_mm_latency_probe (
  .core_clk            (core_clk),
  .core_rst_n          (core_rst_sync_n),
  .xgmii_clk           (xgmii_clk),
  .xgmii_rxd           (xgmii_rxd),
  .xgmii_rxc           (xgmii_rxc),
  .cpu_valid           (mgmt_fwd_cpu_valid),
  .mac_fwd_valid       (mac_fwd_valid),
  .mac_fwd_word        (mac_fwd_word),
  .fwd_mac_ready       (fwd_mac_ready),
  .fwd_psfp_rec_valid  (fwd_psfp_rec_valid),
  .frer_qm_frame_valid (frer_qm_frame_valid),
  .qm_sch_head_valid   (qm_sch_head_valid[NUM_PORTS-1:0]),
  .sch_qm_deq_valid    (sch_qm_deq_valid[NUM_PORTS-1:0]),
  .sch_qm_deq_pmac     (sch_qm_deq_pmac[NUM_PORTS-1:0]),
  .qm_sch_deq_ready    (qm_sch_deq_ready[NUM_PORTS-1:0]),
  .qm_bm_job_valid     (qm_bm_job_valid),
  .qm_bm_job           (qm_bm_job),
  .bm_sch_job_done     (bm_sch_job_done),
  .bm_edit_valid       (bm_edit_valid),
  .bm_edit_word        (bm_edit_word),
  .edit_mac_valid      (edit_mac_valid),
  .edit_tx_word        (edit_tx_word)
);

// selection to pins, Egress Scheduler section 6.2
bind arn_switch arn_sch_latency_probe #(
  .EXPRESS_LEAST    (52.2ns),
  .PMAC_LEAST       (50.0ns),
  .PICK_GREATEST    (65.4ns),
  .RELEASE_LEAST    (19.2ns),
  .RELEASE_GREATEST (25.6ns),
  .FRAME_PORT_LIMIT (10),
  .START_WORDS      (4)
) u_sch_latency_probe (
  .core_clk               (core_clk),
  .core_rst_n             (core_rst_sync_n),
  .sch_qm_deq_valid       (sch_qm_deq_valid[NUM_PORTS-1:0]),
  .qm_sch_deq_ready       (qm_sch_deq_ready[NUM_PORTS-1:0]),
  .sch_qm_deq_class       (sch_qm_deq_class[NUM_PORTS-1:0]),
  .sch_qm_deq_pmac        (sch_qm_deq_pmac[NUM_PORTS-1:0]),
  .sch_qm_deq_discard     (sch_qm_deq_discard[NUM_PORTS-1:0]),
  .sch_mac_hold           (sch_mac_hold),
  .mac_sch_preempt_active (mac_sch_preempt_active),
  .xgmii_clk              (xgmii_clk),
  .xgmii_txd              (xgmii_txd),
  .xgmii_txc              (xgmii_txc)
);

// express starts stage by stage, printed with +start_trace
bind arn_egress_scheduler arn_sch_start_probe u_sch_start_probe (
  .core_clk         (core_clk),
  .core_rst_n       (core_rst_n),
  .tb_ptp_time      (tb_ptp_time),
  .gate_open        (gate_open),
  .sch_qm_deq_valid (sch_qm_deq_valid),
  .qm_sch_deq_ready (qm_sch_deq_ready),
  .sch_qm_deq_class (sch_qm_deq_class),
  .sch_qm_deq_pmac  (sch_qm_deq_pmac),
  .sch_mac_hold     (sch_mac_hold)
);

bind arn_bm_reader arn_bm_start_probe u_bm_start_probe (
  .clk              (clk),
  .rst_n            (rst_n),
  .qm_bm_job_valid  (qm_bm_job_valid),
  .qm_bm_job        (qm_bm_job),
  .job_valid        (job_valid),
  .started_q        (started_q),
  .eligible         (eligible),
  .room_ok          (room_ok),
  .start_ok         (start_ok),
  .waiting_q        (waiting_q),
  .read_hot         (read_hot),
  .read_hot_s1      (read_hot_s1),
  .idle_q           (idle_q),
  .rank             (rank),
  .edit_bm_tx_write (edit_bm_tx_write),
  .tx_free          (tx_free)
);

bind arn_mac_tx arn_mm_start_probe #(
  .CW (CW)
) u_mm_start_probe (
  .xgmii_clk     (xgmii_clk),
  .eligible      (eligible),
  .fifo_rd_valid (fifo_rd_valid[0]),
  .fifo_rd_level (fifo_rd_level[0]),
  .express_go    (express_go),
  .cut           (cut),
  .fragment_ok   (fragment_ok),
  .rest_ok       (rest_ok),
  .channel_lost  (channel_lost),
  .current_last  (current_last),
  .pm_smds_q     (pm_smds_q),
  .abort_next_q  (abort_next_q),
  .hold_tx_hold  (hold_tx_hold),
  .kind          (kind),
  .source_q      (source_q),
  .state_q       (state_q),
  .pm_open_q     (pm_open_q),
  .queue_count   (queue_count)
);

// line service around an underrun, printed with +line_trace
bind arn_bm_reader arn_bm_line_probe u_bm_line_probe (
  .clk              (clk),
  .rst_n            (rst_n),
  .read_hot         (read_hot),
  .eligible         (eligible),
  .started_q        (started_q),
  .job_valid        (job_valid),
  .at_pins_q        (at_pins_q),
  .line_at          (line_at),
  .rank             (rank),
  .held             (held),
  .port_busy        (port_busy),
  .mac_bm_pmac_busy (mac_bm_pmac_busy),
  .start_open_q     (start_open_q),
  .fill_urgent      (fill_urgent),
  .pick_cpu         (pick_cpu),
  .edit_bm_tx_write (edit_bm_tx_write)
);

bind arn_mac_tx arn_mm_line_probe #(
  .CW (CW)
) u_mm_line_probe (
  .xgmii_clk          (xgmii_clk),
  .fifo_rd_valid      (fifo_rd_valid),
  .fifo_rd_level      (fifo_rd_level),
  .queue_count        (queue_count),
  .eligible           (eligible),
  .express_go         (express_go),
  .start_go           (start_go),
  .resume_go          (resume_go),
  .cut                (cut),
  .underrun           (underrun),
  .kind               (kind),
  .source_q           (source_q),
  .state_q            (state_q),
  .pm_open_q          (pm_open_q),
  .hold_tx_hold       (hold_tx_hold),
  .queue_last_present (queue_last_present),
  .current_last       (current_last)
);
