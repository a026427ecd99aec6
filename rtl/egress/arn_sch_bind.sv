// =============================================================================
// arn_sch_bind.sv : checker binds for the egress scheduler
// =============================================================================

bind arn_sch_select arn_sch_checker u_sch_checker (
  .core_clk           (core_clk),
  .core_rst_n         (core_rst_n),
  .pmac_mask          (regs_sel_config.pmac_mask),
  .max_sdu            (regs_sel_config.max_sdu),
  .qm_sch_head_valid  (qm_sch_head_valid),
  .qm_sch_head_len    (qm_sch_head_len),
  .sch_qm_deq_valid   (sch_qm_deq_valid),
  .sch_qm_deq_class   (sch_qm_deq_class),
  .sch_qm_deq_pmac    (sch_qm_deq_pmac),
  .sch_qm_deq_discard (sch_qm_deq_discard),
  .qm_sch_deq_ready   (qm_sch_deq_ready),
  .bm_sch_job_done    (bm_sch_job_done),
  .jobs_q             (jobs_q),
  .pick_valid         (pick_valid),
  .pick_class         (pick_class),
  .pick_discard       (pick_discard),
  .advance_valid      (advance_valid),
  .owed_bytes         (owed_express_q),
  .overhead           (regs_sel_config.overhead),
  .guard_band         (regs_sel_config.guard_band),
  .byte_time          (regs_sel_config.byte_time),
  .gate_open          (gate_sel_open),
  .open_ns            (gate_sel_open_ns),
  .unlimited          (gate_sel_unlimited),
  .pmac_stop          (hold_sel_pmac_stop)
);

bind arn_sch_gate arn_sch_gate_checker u_gate_checker (
  .core_clk         (core_clk),
  .core_rst_n       (core_rst_n),
  .enabled          (regs_gate_config.enabled),
  .running_q        (running_q),
  .resync_q         (resync_q),
  .pending_q        (pending_q),
  .fire             (fire),
  .restart          (restart),
  .gate_q           (gate_q),
  .gate_sel_open    (gate_sel_open),
  .nx_valid_q       (nx_valid_q),
  .nx_time_q        (nx_time_q),
  .search_busy      (search_busy),
  .commit_busy      (commit_busy),
  .flush            (flush),
  .skip             (skip),
  .swap_fire        (swap_fire),
  .entry_valid      (entry_valid),
  .entry_time       (entry_event.at),
  .queue_full       (queue_full),
  .tb_ptp_time      (tb_ptp_time),
  .tb_discontinuity (tb_discontinuity),
  .min_latency      (regs_gate_config.min_latency),
  .admin            (regs_gate_config.admin),
  .commit_start     (commit_start),
  .change_time_q    (change_time_q),
  .list_valid       (regs_gate_list_valid),
  .list_write       (regs_gate_list_write),
  .list_oper        (regs_gate_list_oper),
  .list_index       (regs_gate_list_index),
  .list_word        (regs_gate_list_word),
  .list_wdata       (regs_gate_list_wdata),
  .list_done        (gate_regs_list_done),
  .list_error       (gate_regs_list_error)
);

bind arn_sch_hold arn_sch_hold_checker u_hold_checker (
  .core_clk        (core_clk),
  .core_rst_n      (core_rst_n),
  .byte_time       (regs_hold_byte_time),
  .hold_advance    (regs_hold_advance),
  .gate_open       (gate_hold_open),
  .open_ns         (gate_hold_open_ns),
  .unlimited       (gate_hold_unlimited),
  .preempt_active  (report_q.active),
  .pmac_busy       (report_q.busy),
  .pmac_sent       (report_q.sent),
  .add_frag_size   (report_q.frag_size),
  .flush           (report_q.flush),
  .line_valid      (line_valid),
  .line_class      (line_frame.tclass),
  .line_length     (line_frame.length),
  .line_wire_bytes (line_frame.wire_bytes),
  .next_valid      (next_valid),
  .next_class      (next_frame.tclass),
  .next_length     (next_frame.length),
  .next_wire_bytes (next_frame.wire_bytes),
  .level           (level),
  .retire          (retire),
  .push            (sel_hold_push && !report_q.flush),
  .push_ready      (push_ready),
  .hold            (hold_sch_guard)
);

bind arn_egress_scheduler arn_sch_gate_compliance_checker u_gate_compliance_checker (
  .core_clk               (core_clk),
  .core_rst_n             (core_rst_n),
  .tb_ptp_time            (tb_ptp_time),
  .tb_discontinuity       (tb_discontinuity),
  .gate_running           (gate_running),
  .gate_resync            (hold_resync),
  .gate_states            (gate_states),
  .min_latency            (gate_config_q.min_latency),
  .guard_band             (config_q.guard_band),
  .byte_time              (config_q.byte_time),
  .sch_qm_deq_valid       (sch_qm_deq_valid),
  .sch_qm_deq_class       (sch_qm_deq_class),
  .sch_qm_deq_pmac        (sch_qm_deq_pmac),
  .sch_qm_deq_discard     (sch_qm_deq_discard),
  .qm_sch_deq_ready       (qm_sch_deq_ready),
  .mac_sch_pmac_busy      (mac_sch_pmac_busy),
  .mac_sch_pmac_sent      (mac_sch_pmac_sent),
  .mac_sch_pmac_ended     (mac_sch_pmac_ended),
  .mac_sch_pmac_flush     (mac_sch_pmac_flush)
);

bind arn_sch_gate_entry arn_sch_gate_entry_checker #(
  .READ_CW (READ_CW)
) u_entry_checker (
  .core_clk        (core_clk),
  .core_rst_n      (core_rst_n),
  .flush           (gate_entry_flush),
  .advance         (advance),
  .read_issue      (read_issue),
  .inflight_q      (inflight_q),
  .fetched_count_q (fetched_count_q),
  .fetched_pop     (fetched_pop),
  .read_seq_q      (read_seq_q),
  .walk_seq_q      (walk_seq_q),
  .emit            (emit),
  .s5_valid_q      (s5_valid_q),
  .s5_at           (s5_event_q.at)
);

bind arn_sch_gate_queue arn_sch_gate_queue_checker #(
  .COUNT_W (COUNT_W),
  .PTR_W   (PTR_W)
) u_queue_checker (
  .core_clk     (core_clk),
  .core_rst_n   (core_rst_n),
  .flush        (gate_queue_flush),
  .push         (push),
  .pop          (pop),
  .count_q      (count_q),
  .read_q       (read_q),
  .write_q      (write_q),
  .write_slot_q (write_slot_q),
  .full_q       (full_q),
  .fire         (queue_gate_fire),
  .skip         (queue_gate_skip)
);
