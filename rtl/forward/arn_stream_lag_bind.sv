// =============================================================================
// arn_stream_lag_bind.sv : lag checker bind for the switch
// =============================================================================

// Lag bound of the Stream Filtering and Policing document, section 2.4: the
// receive path, 15 arbiter rounds of 4 x NUM_PORTS + 1 cycles, eight blocked
// start cycles and five cycles to S5, at 20/9 ns a cycle.
bind arn_forward arn_stream_lag_checker #(
  .LAG_BOUND_NS (70 + ((15 * (4 * arn_pkg::NUM_PORTS + 1) + 13) * 20 + 8) / 9)
) u_stream_lag_checker (
  .core_clk     (core_clk),
  .core_rst_n   (core_rst_n),
  .lookup_valid (lkp_valid_s5 && lkp_word_s5.start),
  .lookup_stamp (lkp_parse_s5.timestamp),
  .tb_ptp_time  (tb_ptp_time)
);
