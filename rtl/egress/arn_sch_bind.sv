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
  .advance_valid      (advance_valid)
);
