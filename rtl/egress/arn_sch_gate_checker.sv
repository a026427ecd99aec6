// =============================================================================
// arn_sch_gate_checker.sv : assertions bound into arn_sch_gate
// =============================================================================

module arn_sch_gate_checker
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input logic         core_clk,
  input logic         core_rst_n,
  input logic         enabled,
  input logic         running_q,
  input logic         resync_q,
  input logic         pending_q,
  input logic         fire,
  input logic         restart,
  input class_mask_t  gate_q,
  input class_mask_t  gate_sel_open,
  input logic         nx_valid_q,
  input sched_time_t  nx_time_q,
  input logic         search_busy,
  input logic         commit_busy,
  input logic         flush,
  input logic         skip,
  input logic         swap_fire,
  input logic         entry_valid,
  input sched_time_t  entry_time,
  input logic         queue_full
);

  localparam int SEARCH_CYCLES = 200;
  localparam int COMMIT_CYCLES = ENTRIES + 4;

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.

  // ---------------------------------------------------------------------------
  // Gate state
  // ---------------------------------------------------------------------------
  a_closed_in_resync :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    resync_q |-> (gate_sel_open == '0))
  else $error("a gate open while the engine resynchronises");

  a_change_at_fire :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $past(running_q) && running_q && enabled && $past(enabled) && (gate_q != $past(gate_q))
    |-> $past(fire))
  else $error("gate state changed without a scheduled event");

  a_fire_needs_event :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    fire |-> nx_valid_q);

  a_no_pending_when_disabled :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !enabled |=> !pending_q && !running_q);

  // Between steps of the time no event lies before the one that fired last.
  sched_time_t last_fire_q;
  logic        last_valid_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_fire_q  <= '0;
      last_valid_q <= 1'b0;
    end else if (restart || !enabled) begin
      last_valid_q <= 1'b0;
    end else if (fire) begin
      last_fire_q  <= nx_time_q;
      last_valid_q <= 1'b1;
    end
  end

  a_event_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    nx_valid_q && last_valid_q |-> time_ge(nx_time_q, last_fire_q))
  else $error("prefetched event earlier than the one that fired before it");

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------
  a_skip_needs_fire :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    skip |-> fire)
  else $error("second event fired without the first");

  a_swap_needs_pending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    swap_fire |-> pending_q)
  else $error("banks swapped without a pending change");

  a_full_holds_event :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    entry_valid && queue_full && !flush |=> entry_valid && $stable(entry_time))
  else $error("prepared event lost at a full queue");

  // Events enter the queue in time order between flushes.
  sched_time_t last_push_q;
  logic        push_valid_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_push_q  <= '0;
      push_valid_q <= 1'b0;
    end else if (flush) begin
      push_valid_q <= 1'b0;
    end else if (entry_valid && !queue_full) begin
      last_push_q  <= entry_time;
      push_valid_q <= 1'b1;
    end
  end

  a_push_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    entry_valid && !queue_full && !flush && push_valid_q |-> time_ge(entry_time, last_push_q))
  else $error("event queued ahead of an earlier one");

  // ---------------------------------------------------------------------------
  // Sequential engines end in bounded time
  // ---------------------------------------------------------------------------
  // Run lengths are counted rather than written as ##[1:N], which Verilator
  // expands into one state per cycle of the window on every port.
  localparam int RUN_WIDTH = $clog2(SEARCH_CYCLES + COMMIT_CYCLES + 2);

  logic [RUN_WIDTH-1:0] search_run_q;
  logic [RUN_WIDTH-1:0] commit_run_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      search_run_q <= '0;
    end else if (!search_busy) begin
      search_run_q <= '0;
    end else if (search_run_q <= RUN_WIDTH'(SEARCH_CYCLES)) begin
      search_run_q <= search_run_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      commit_run_q <= '0;
    end else if (!commit_busy) begin
      commit_run_q <= '0;
    end else if (commit_run_q <= RUN_WIDTH'(COMMIT_CYCLES)) begin
      commit_run_q <= commit_run_q + 1'b1;
    end
  end

  a_search_bounded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    search_busy |-> search_run_q < RUN_WIDTH'(SEARCH_CYCLES))
  else $error("cycle start search ran too long");

  a_commit_bounded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    commit_busy |-> commit_run_q < RUN_WIDTH'(COMMIT_CYCLES))
  else $error("commit sweep ran too long");

  c_resync :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) $rose(resync_q));

  c_swap :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) $fell(pending_q) && running_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
