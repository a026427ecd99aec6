// =============================================================================
// arn_mac_rx_core_checker.sv : receive channel core side assertions
// =============================================================================

module arn_mac_rx_core_checker
  import arn_pkg::*;
(
  input logic       core_clk,
  input logic       core_rst_n,
  input logic       joint_rst_n,
  input logic       joint_active_q,
  input logic       ts_push,
  input logic       ts_push_ready,
  input logic       ts_valid,
  input logic       open_q,
  input logic       abort_pending_q,
  input logic       mac_fwd_valid,
  input chan_word_t mac_fwd_word,
  input logic       fwd_mac_ready
);

  /* verilator lint_off SYNCASYNCNET */
  a_ts_room :
  assert property (@(posedge core_clk) disable iff (!joint_rst_n)
    ts_push |-> ts_push_ready)
  else $error("receive timestamp FIFO overflow");

  a_start_has_ts :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    mac_fwd_valid && mac_fwd_word.start |-> ts_valid && !abort_pending_q)
  else $error("start word presented without its timestamp");

  a_held_until_taken :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    mac_fwd_valid && !fwd_mac_ready && joint_active_q |=>
      (mac_fwd_valid && $stable(mac_fwd_word)) || !joint_active_q)
  else $error("receive word withdrawn before it was taken");

  a_abort_only_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $rose(abort_pending_q) |-> $past(open_q))
  else $error("abort word without an open frame");

  c_abort :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) abort_pending_q && fwd_mac_ready);
  /* verilator lint_on SYNCASYNCNET */

endmodule
