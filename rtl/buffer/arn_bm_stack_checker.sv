// =============================================================================
// arn_bm_stack_checker.sv : assertions bound into arn_bm_free_stack
// =============================================================================

module arn_bm_stack_checker
  import arn_pkg::*;
  import arn_bm_pkg::*;
#(
  parameter int LEVEL_W    = 5,
  parameter int WORD_CNT_W = 10
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  alloc_stack_pop,
  input logic [1:0]            free_stack_push,
  input logic [LEVEL_W-1:0]    level_q,
  input logic [WORD_CNT_W-1:0] words_q,
  input logic                  fill_pending_q,
  input logic                  sweep_busy_q,
  input cell_count_t           free_count_q
);

  /* verilator lint_off SYNCASYNCNET */
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_stack_pop |-> level_q != '0 && !sweep_busy_q)
  else $error("cell taken from an empty stack cache");

  a_cache_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_q <= LEVEL_W'(STACK_CACHE_DEPTH))
  else $error("stack cache overflow");

  a_no_push_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy_q |-> free_stack_push == '0 && !alloc_stack_pop);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(free_count_q) == 32'(level_q) + 2 * (32'(words_q) + 32'(fill_pending_q)))
  else $error("free count differs from the stack contents");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(free_count_q) <= BANK_CELLS)
  else $error("more free cells than the bank holds");
  /* verilator lint_on SYNCASYNCNET */

endmodule
