// =============================================================================
// arn_edit_bind.sv : checker binds for the egress editor
// =============================================================================

bind arn_edit_align arn_edit_checker u_edit_checker (
  .core_clk              (core_clk),
  .core_rst_n            (core_rst_n),
  .header_align_valid_s2 (header_align_valid_s2),
  .chunk_start           (header_align_chunk_s2.start),
  .chunk_last            (header_align_chunk_s2.last),
  .chunk_channel         (header_align_chunk_s2.channel),
  .tail_valid_q          (tail_valid_q),
  .align_out_write_s3    (align_out_write_s3),
  .out_last              (align_out_word_s3.last),
  .out_bytes             (align_out_word_s3.bytes)
);

bind arn_edit_header arn_edit_header_checker u_edit_header_checker (
  .core_clk    (core_clk),
  .core_rst_n  (core_rst_n),
  .valid_s1    (valid_s1),
  .editable    (editable),
  .rtag_action (edit.rtag_action),
  .rtag_found  (rtag_found)
);
