// =============================================================================
// arn_sch_gate_queue_checker.sv : assertions bound into arn_sch_gate_queue
// =============================================================================

module arn_sch_gate_queue_checker
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
#(
  parameter int COUNT_W = 2,
  parameter int PTR_W   = 2
)
(
  input logic               core_clk,
  input logic               core_rst_n,
  input logic               flush,
  input logic               push,
  input logic [1:0]         pop,
  input logic [COUNT_W-1:0] count_q,
  input logic [PTR_W-1:0]   read_q,
  input logic [PTR_W-1:0]   write_q,
  input logic [RING-1:0]    write_slot_q,
  input logic               full_q,
  input logic               fire,
  input logic               skip
);

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.

  a_count_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    32'(count_q) <= QUEUE_DEPTH)
  else $error("gate event queue overflow");

  a_pop_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    32'(pop) <= 32'(count_q))
  else $error("gate event queue popped past its events");

  a_pointers :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    PTR_W'(write_q - read_q) == PTR_W'(count_q))
  else $error("gate event queue pointers disagree with the count");

  a_write_slot :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    write_slot_q == RING'(1) << write_q)
  else $error("gate event queue write slot disagrees with its pointer");

  a_full_copy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    full_q == (32'(count_q) == QUEUE_DEPTH))
  else $error("gate event queue full flag disagrees with the count");

  a_skip_after_fire :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    skip |-> fire && (count_q >= COUNT_W'(2)))
  else $error("second event fired without a first");

  c_skip :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) skip);

  c_full_push :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) push && (pop != '0) && !flush);
  /* verilator lint_on SYNCASYNCNET */

endmodule
