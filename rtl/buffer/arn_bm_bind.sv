// =============================================================================
// arn_bm_bind.sv : checker binds for the buffer manager
// =============================================================================

bind arn_buffer_manager arn_bm_checker u_bm_checker (
  .clk                (core_clk),
  .rst_n              (core_rst_n),
  .bm_init_done       (bm_init_done),
  .fwd_bm_wr_valid    (fwd_bm_wr_valid),
  .psfp_bm_rec_valid   (psfp_bm_rec_valid),
  .psfp_bm_rec         (psfp_bm_rec),
  .bm_frer_frame_valid  (bm_frer_frame_valid),
  .bm_frer_frame        (bm_frer_frame),
  .frer_bm_refund_valid (frer_bm_refund_valid),
  .frer_bm_refund       (frer_bm_refund),
  .alloc_stack_pop    (alloc_stack_pop),
  .stack_alloc_index  (stack_alloc_index),
  .stack_free_count   (stack_free_count),
  .stack_alloc_ready  (stack_alloc_ready),
  .rd_stack_push      (rd_stack_push),
  .rd_stack_cell      (rd_stack_cell),
  .rel_stack_push     (rel_stack_push),
  .rel_stack_cell0    (rel_stack_cell0),
  .rel_stack_cell1    (rel_stack_cell1),
  .write_ram_valid_s1 (write_ram_valid_s1),
  .write_ram_cell_s1  (write_ram_cell_s1),
  .rd_ram_valid       (rd_ram_valid),
  .rd_ram_cell        (rd_ram_cell),
  .adm_rel_valid      (adm_rel_valid),
  .adm_rel_release    (adm_rel_release),
  .adm_rel_req        (adm_rel_req),
  .ref_rel_valid      (ref_rel_valid),
  .ref_rel_req        (ref_rel_req),
  .adm_regs_inflight  (adm_regs_inflight),
  .rel_adm_pending    (rel_adm_pending),
  .mgmt_bm_req        (mgmt_bm_req),
  .bm_mgmt_rsp        (bm_mgmt_rsp)
);

bind arn_bm_free_stack arn_bm_stack_checker #(
  .LEVEL_W    (LEVEL_W),
  .WORD_CNT_W (WORD_CNT_W)
) u_stack_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .alloc_stack_pop (alloc_stack_pop),
  .free_stack_push (free_stack_push),
  .level_q         (level_q),
  .words_q         (words_q),
  .fill_pending_q  (fill_pending_q),
  .sweep_busy_q    (sweep_busy_q),
  .free_count_q    (free_count_q)
);

bind arn_bm_reader arn_bm_reader_checker #(
  .CREDIT_W (CREDIT_W)
) u_reader_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .qm_bm_job_valid  (qm_bm_job_valid),
  .qm_bm_job        (qm_bm_job),
  .job_push_ready   (job_push_ready),
  .edit_bm_tx_write (edit_bm_tx_write),
  .pending_q        (pending_q),
  .credit_used_q    (credit_used_q),
  .bm_edit_valid    (bm_edit_valid),
  .bm_edit_word     (bm_edit_word),
  .idle_q           (idle_q),
  .rd_ram_valid     (rd_ram_valid),
  .win              (win),
  .read_hot         (read_hot),
  .started_q        (started_q),
  .eligible         (eligible),
  .rank             (rank),
  .fill_urgent      (fill_urgent),
  .regs_rd_frame_limit (regs_rd_frame_limit),
  .mac_bm_tx_enable (mac_bm_tx_enable),
  .mac_bm_stopped   (mac_bm_stopped),
  .bm_mac_stop      (bm_mac_stop),
  .parked_q         (parked_q),
  .victim_q         (victim_q)
);

bind arn_bm_release arn_bm_release_checker u_release_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .close             (close),
  .closed_fifo_ready (closed_fifo_ready),
  .ref_rel_valid     (ref_rel_valid),
  .copy_fifo_ready   (copy_fifo_ready),
  .slot_active_q     (slot_active_q),
  .seg_valid_q       (seg_valid_q),
  .closed_fifo_valid (closed_fifo_valid),
  .copy_fifo_valid   (copy_fifo_valid),
  .free_valid_q      (free_valid_q),
  .pending_q         (pending_q)
);

bind arn_bm_refcount arn_bm_refcount_checker u_refcount_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .op_push             (op_push),
  .op_ready            (op_ready),
  .back_now_valid      (back_now.valid),
  .back_pending_valid  (back_pending_q.valid),
  .dec_valid_s1        (dec_valid_s1),
  .dec_read_s1         (dec_read_s1),
  .remaining           (remaining),
  .op_valid            (op_valid),
  .uncharge_deciding_q (uncharge_deciding_q),
  .decided             (decided),
  .deciding_q          (deciding_q)
);

bind arn_buffer_manager arn_bm_owner_checker u_owner_checker (
  .clk                (core_clk),
  .rst_n              (core_rst_n),
  .bm_init_done       (bm_init_done),
  .alloc_stack_pop    (alloc_stack_pop),
  .stack_alloc_index  (stack_alloc_index),
  .stack_free_count   (stack_free_count),
  .write_ram_valid_s1 (write_ram_valid_s1),
  .write_ram_cell_s1  (write_ram_cell_s1),
  .write_ram_next_s1  (write_ram_next_s1),
  .adm_rel_valid      (adm_rel_valid),
  .adm_rel_release    (adm_rel_release),
  .adm_rel_req        (adm_rel_req),
  .bm_frer_frame      (bm_frer_frame),
  .adm_regs_inflight  (adm_regs_inflight),
  .rd_ram_valid       (rd_ram_valid),
  .rd_ram_cell        (rd_ram_cell),
  .rd_ref_valid       (rd_ref_valid),
  .rd_ref_op          (rd_ref_op),
  .rd_rel_push_next   (rd_rel_push_next),
  .rd_stack_push      (rd_stack_push),
  .rd_stack_cell      (rd_stack_cell),
  .ref_rel_valid      (ref_rel_valid),
  .ref_rel_req        (ref_rel_req),
  .rel_adm_pending    (rel_adm_pending),
  .rel_stack_push     (rel_stack_push),
  .rel_stack_cell0    (rel_stack_cell0),
  .rel_stack_cell1    (rel_stack_cell1)
);
