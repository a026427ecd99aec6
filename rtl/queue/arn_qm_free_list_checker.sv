// =============================================================================
// arn_qm_free_list_checker.sv : assertions bound into arn_qm_free_list
// =============================================================================

module arn_qm_free_list_checker
  import arn_pkg::*;
  import arn_qm_pkg::*;
(
  input logic                 core_clk,
  input logic                 core_rst_n,
  input logic                 ready_q,
  input logic                 link_free_alloc,
  input logic                 link_free_push,
  input logic                 spill,
  input logic                 refill,
  input logic [CACHE_W-1:0]   cache_count_q,
  input desc_count_t          stack_ptr_q,
  input desc_count_t          fresh_q,
  input desc_count_t          free_regs_count
);

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.
  a_no_alloc_when_empty :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    link_free_alloc |-> cache_count_q != '0)
  else $error("descriptor allocated from an empty cache");

  a_no_traffic_at_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !ready_q |-> !link_free_alloc && !link_free_push);

  a_cache_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    cache_count_q <= CACHE_W'(CACHE_DEPTH));

  // The stack holds only descriptors that were handed out before.
  a_stack_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    fresh_q <= desc_count_t'(NUM_DESC) && stack_ptr_q <= fresh_q
    && free_regs_count <= desc_count_t'(NUM_DESC))
  else $error("more free descriptors than the pool holds");

  a_one_ram_access :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !(spill && refill));

  c_refill :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) refill);

  c_spill :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) spill);
  /* verilator lint_on SYNCASYNCNET */

endmodule
