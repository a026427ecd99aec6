// =============================================================================
// arn_edit_checker.sv : assertions bound into arn_edit_align
// =============================================================================

module arn_edit_checker
  import arn_pkg::*;
(
  input logic                    core_clk,
  input logic                    core_rst_n,
  input logic                    header_align_valid_s2,
  input logic                    chunk_start,
  input logic                    chunk_last,
  input chan_t                   chunk_channel,
  input logic                    tail_valid_q,
  input logic [NUM_CHANNELS-1:0] align_out_write_s3,
  input logic                    out_last,
  input word_bytes_t             out_bytes
);

  /* verilator lint_off SYNCASYNCNET */
  // Disabled by the asynchronous reset taken as a level, which is intended
  a_tail_slot_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    tail_valid_q |-> !header_align_valid_s2)
  else $error("word arrived in the cycle owed to a frame tail");

  a_start_word_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    header_align_valid_s2 && chunk_start && chunk_channel != chan_t'(CPU_CHANNEL)
      |-> !chunk_last)
  else $error("edited frame shorter than one word");

  a_one_write :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $onehot0(align_out_write_s3));

  a_bytes_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    align_out_write_s3 != '0 |->
      out_bytes != '0 && out_bytes <= word_bytes_t'(WORD_BYTES)
      && (out_last || out_bytes == word_bytes_t'(WORD_BYTES)));
  /* verilator lint_on SYNCASYNCNET */

endmodule
