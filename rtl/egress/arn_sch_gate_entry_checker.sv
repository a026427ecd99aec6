// =============================================================================
// arn_sch_gate_entry_checker.sv : assertions bound into arn_sch_gate_entry
// =============================================================================

module arn_sch_gate_entry_checker
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
#(
  parameter int READ_CW = 2
)
(
  input logic               core_clk,
  input logic               core_rst_n,
  input logic               flush,
  input logic               advance,
  input logic               read_issue,
  input logic               inflight_q,
  input logic [READ_CW-1:0] fetched_count_q,
  input logic               fetched_pop,
  input slot_seq_t          read_seq_q,
  input slot_seq_t          walk_seq_q,
  input logic               emit,
  input logic               s5_valid_q,
  input sched_time_t        s5_at
);

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.

  // ---------------------------------------------------------------------------
  // Reads ahead
  // ---------------------------------------------------------------------------
  a_fetch_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (32'(fetched_count_q) + 32'(inflight_q)) <= READ_DEPTH)
  else $error("entry reads ahead overflow their FIFO");

  a_pop_needs_entry :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    fetched_pop |-> (fetched_count_q != '0))
  else $error("entry FIFO popped while empty");

  // The reads run at most two prepared cycles ahead of the walk.
  a_read_ahead :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !flush |-> ((read_seq_q - walk_seq_q) <= 2'd2))
  else $error("entry reads ran more than two cycles ahead");

  // ---------------------------------------------------------------------------
  // Close pipeline
  // ---------------------------------------------------------------------------
  a_emit_advances :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    emit |-> advance)
  else $error("entry sent while the queue is full");

  a_held_event_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    s5_valid_q && !advance && !flush |=> s5_valid_q && $stable(s5_at))
  else $error("held event changed while the queue is full");

  c_read_issue :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) read_issue && fetched_pop);
  /* verilator lint_on SYNCASYNCNET */

endmodule
