// =============================================================================
// arn_bm_refcount_checker.sv : assertions bound into arn_bm_refcount
// =============================================================================

module arn_bm_refcount_checker
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        op_push,
  input logic        op_ready,
  input logic        back_now_valid,
  input logic        back_pending_valid,
  input logic        dec_valid_s1,
  input logic        dec_read_s1,
  input copy_count_t remaining,
  input logic        op_valid,
  input logic        uncharge_deciding_q,
  input logic        decided,
  input cell_count_t deciding_q
);

  /* verilator lint_off SYNCASYNCNET */
  a_op_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_push |-> op_ready)
  else $error("reference count decrement FIFO overflow");

  a_one_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(back_now_valid && back_pending_valid))
  else $error("two reference count write-backs waiting");

  a_count_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid_s1 && dec_read_s1 |-> remaining != '0)
  else $error("decrement of a reference count that was never set");

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid_s1 && dec_read_s1 |-> remaining <= copy_count_t'(NUM_DEST))
  else $error("reference count %0d above the number of destinations", remaining);

  a_deciding_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    !op_valid && !dec_valid_s1 && !uncharge_deciding_q && !decided |-> deciding_q == '0)
  else $error("%0d cells left awaiting a decision with none pending", deciding_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
