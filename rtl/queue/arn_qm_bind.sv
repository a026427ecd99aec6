// =============================================================================
// arn_qm_bind.sv : checker binds for the queue manager
// =============================================================================

bind arn_queue_manager arn_qm_checker u_qm_checker (
  .core_clk            (core_clk),
  .core_rst_n          (core_rst_n),
  .qm_init_done        (qm_init_done),
  .frer_qm_frame_valid (frer_qm_frame_valid),
  .bm_qm_admit_mask    (frer_qm_frame.admit_mask),
  .bm_qm_reserved_mask (frer_qm_frame.reserved_mask),
  .bm_qm_express_mask  (frer_qm_frame.express_mask),
  .head_valid_q        (head_valid_q),
  .count_q             (count_q),
  .sch_qm_deq_valid    (sch_qm_deq_valid),
  .sch_qm_deq_class    (sch_qm_deq_class),
  .sch_qm_deq_pmac     (sch_qm_deq_pmac),
  .sch_qm_deq_discard  (sch_qm_deq_discard),
  .qm_sch_deq_ready    (qm_sch_deq_ready),
  .qm_bm_job_valid     (qm_bm_job_valid),
  .enq_a_q             (enq_a_q),
  .deq_a_q             (deq_a_q),
  .enq_go              (enq_go),
  .free_avail          (free_avail),
  .fifo_overflow       (fifo_overflow),
  .free_count          (free_count)
);

bind arn_qm_free_list arn_qm_free_list_checker u_free_list_checker (
  .core_clk        (core_clk),
  .core_rst_n      (core_rst_n),
  .ready_q         (ready_q),
  .link_free_alloc (link_free_alloc),
  .link_free_push  (link_free_push),
  .spill           (spill),
  .refill          (refill),
  .cache_count_q   (cache_count_q),
  .stack_ptr_q     (stack_ptr_q),
  .fresh_q         (fresh_q),
  .free_regs_count (free_regs_count)
);

bind arn_qm_expand arn_qm_expand_checker #(
  .ENTRY_W (ENTRY_W)
) u_expand_checker (
  .core_clk         (core_clk),
  .core_rst_n       (core_rst_n),
  .fifo_wr_valid    (fifo_wr_valid),
  .fifo_wr_ready    (fifo_wr_ready),
  .fifo_push        (fifo_push),
  .fifo_pop         (fifo_pop),
  .wr_ptr_q         (wr_ptr_q),
  .rd_ptr_q         (rd_ptr_q),
  .level_q          (level_q),
  .copy_mask_q      (copy_mask_q),
  .entry_class_q    (entry_class_q),
  .preempt_map_q    (preempt_map_q),
  .reserved_first   (reserved_first),
  .pick_go          (pick_go),
  .pick_port        (pick_port),
  .pick_fifo        (pick_fifo),
  .pick_entry       (pick_entry),
  .pick_valid_q     (pick_valid_q),
  .pick_fifo_q      (pick_fifo_q),
  .pick_entry_q     (pick_entry_q)
);
