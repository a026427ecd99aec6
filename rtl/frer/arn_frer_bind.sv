// =============================================================================
// arn_frer_bind.sv : checker bind for FRER
// =============================================================================

bind arn_frer arn_frer_checker u_frer_checker (
  .core_clk             (core_clk),
  .core_rst_n           (core_rst_n),
  .frer_init_done       (frer_init_done),
  .lookahead_need       (lookahead_need),
  .regs_cmd_valid       (regs_cmd_valid),
  .cmd_issued_q         (cmd_issued_q),
  .op_d                 (op_d),
  .bm_frer_frame_valid  (bm_frer_frame_valid),
  .bm_frer_frame        (bm_frer_frame),
  .frer_bm_refund_valid (frer_bm_refund_valid),
  .decide_frame         (decide_frame),
  .decide_clear         (decide_clear),
  .decide_event         (decide_event),
  .state_take_any       (state_cur.take_any),
  .config_d             (config_d)
);
