// =============================================================================
// arn_mac_rx_checker.sv : receive path assertions
// =============================================================================

module arn_mac_rx_checker
  import arn_pkg::*;
(
  input logic        xgmii_clk,
  input logic        joint_rst_n,
  input logic        decode_gearbox_valid,
  input logic [ 3:0] decode_gearbox_bytes,
  input logic        decode_gearbox_last,
  input logic        word_valid_q,
  input logic        word_start_q,
  input logic        cut_pending_q,
  input logic        fifo_wr_valid,
  input logic        fifo_wr_ready,
  input logic        fifo_wr_last,
  input word_bytes_t fifo_wr_bytes
);

  // Checks are disabled by the joint reset, taken as a level.
  /* verilator lint_off SYNCASYNCNET */
  a_slice_bytes :
  assert property (@(posedge xgmii_clk) disable iff (!joint_rst_n)
    decode_gearbox_valid |-> (decode_gearbox_bytes != '0) && (decode_gearbox_bytes <= 4'd8) &&
                             (decode_gearbox_last || decode_gearbox_bytes == 4'd8))
  else $error("decoder passed a short word before the last");

  a_start_word_written :
  assert property (@(posedge xgmii_clk) disable iff (!joint_rst_n)
    word_valid_q && word_start_q |-> fifo_wr_ready)
  else $error("start word met a full FIFO after its frame was accepted");

  a_one_writer :
  assert property (@(posedge xgmii_clk) disable iff (!joint_rst_n)
    !(word_valid_q && cut_pending_q))
  else $error("cut word and data word in one cycle");

  a_word_bytes :
  assert property (@(posedge xgmii_clk) disable iff (!joint_rst_n)
    fifo_wr_valid |-> (fifo_wr_bytes != '0) && (fifo_wr_bytes <= word_bytes_t'(WORD_BYTES)) &&
                      (fifo_wr_last || fifo_wr_bytes == word_bytes_t'(WORD_BYTES)))
  else $error("FIFO word with a bad byte count");

  c_cut :
  cover property (@(posedge xgmii_clk) disable iff (!joint_rst_n) cut_pending_q && fifo_wr_ready);
  /* verilator lint_on SYNCASYNCNET */

endmodule
