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
  input logic         queue_full,
  // list in force
  /* verilator lint_off UNUSEDSIGNAL */
  input ptp_time_t    tb_ptp_time,
  input schedule_t    admin,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic         tb_discontinuity,
  input logic [15:0]  min_latency,
  input logic         commit_start,
  input sched_time_t  change_time_q,
  input logic         list_valid,
  input logic         list_write,
  input logic         list_oper,
  input entry_index_t list_index,
  input logic         list_word,
  input ns_t          list_wdata,
  input logic         list_done,
  input logic         list_error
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
  // Gate state changes at the entry times of the list in force
  // ---------------------------------------------------------------------------
  // The checker keeps its own copy of the administrative list from the window
  // writes, takes it with the schedule at a commit, and holds the list that
  // runs and the one that is pending. A list's entries start at base + k x
  // cycle plus the intervals before them, and the pending list takes over at
  // ConfigChangeTime. A change of the gate state register in cycle n must
  // come from an entry that starts in (E(n - 2), E(n - 1)] with the states
  // shown. An extended or shortened cycle moves no entry off that grid.
  // Changes are not checked for two cycles after a time step, because the
  // window then spans the step.
  localparam int     STEP_HOLD = 2;
  localparam longint LATEST    = 64'h7FFF_FFFF_FFFF_FFFF;

  class_mask_t  admin_gates_q    [ENTRIES];
  longint       admin_interval_q [ENTRIES];
  class_mask_t  list_gates_q     [2][ENTRIES];
  longint       list_offset_q    [2][ENTRIES];
  longint       list_base_q      [2];
  longint       list_cycle_q     [2];
  int           list_length_q    [2];
  logic         list_valid_q     [2];
  logic         run_q;                                      // slot of the list in force
  longint       change_q;
  logic         write_wait_q;
  entry_index_t write_index_q;
  logic         write_word_q;
  ns_t          write_data_q;
  longint       now_ns;
  longint       now_q1;
  longint       now_q2;
  class_mask_t  states_q;
  logic         running_q1;
  logic         pending_q1;
  logic         enabled_q1;
  logic [1:0]   step_hold_q;
  logic         change_checked_q;
  logic         change_found_q;
  logic         grid_checked_q;
  logic         grid_found_q;

  assign now_ns = longint'(tb_ptp_time.sec) * longint'(NS_PER_SEC) + longint'(tb_ptp_time.ns);

  function automatic longint time_ns(sched_time_t t);
    return longint'(t.sec) * longint'(NS_PER_SEC) + longint'(t.ns);
  endfunction

  function automatic longint modulo(longint x, longint m);
    longint r;
    r = x % m;
    return (r < 0) ? r + m : r;
  endfunction

  // an entry of list l starting in (from, to], at or after first and before last
  function automatic logic entry_in(logic l, longint from, longint to, longint first, longint last,
                                    class_mask_t gates);
    for (int j = 0; j < list_length_q[l]; j++) begin
      if ((list_offset_q[l][j] < list_cycle_q[l]) && (list_cycle_q[l] != 0)) begin
        automatic longint at = to - modulo(to - list_base_q[l] - list_offset_q[l][j], list_cycle_q[l]);
        if ((at > from) && (at >= first) && (at < last) && (list_gates_q[l][j] == gates)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      run_q            <= 1'b0;
      change_q         <= '0;
      write_wait_q     <= 1'b0;
      write_index_q    <= '0;
      write_word_q     <= 1'b0;
      write_data_q     <= '0;
      now_q1           <= '0;
      now_q2           <= '0;
      states_q         <= '1;
      running_q1       <= 1'b0;
      pending_q1       <= 1'b0;
      enabled_q1       <= 1'b0;
      step_hold_q      <= '0;
      change_checked_q <= 1'b0;
      change_found_q   <= 1'b0;
      grid_checked_q   <= 1'b0;
      grid_found_q     <= 1'b0;
      for (int l = 0; l < 2; l++) begin
        list_valid_q[l] <= 1'b0;
      end
    end else begin
      automatic longint e_1     = now_q1 + longint'(min_latency);
      automatic longint e_2     = now_q2 + longint'(min_latency);
      automatic logic   takeover = list_valid_q[!run_q] && pending_q1 && (change_q <= e_1);

      now_q1     <= now_ns;
      now_q2     <= now_q1;
      states_q   <= gate_q;
      running_q1 <= running_q;
      pending_q1 <= pending_q;
      enabled_q1 <= enabled;
      if (tb_discontinuity || restart) begin
        step_hold_q <= 2'(STEP_HOLD);
      end else if (step_hold_q != '0) begin
        step_hold_q <= step_hold_q - 1'b1;
      end

      // administrative list
      if (list_valid && list_write && !list_oper) begin
        write_wait_q  <= 1'b1;
        write_index_q <= list_index;
        write_word_q  <= list_word;
        write_data_q  <= list_wdata;
      end else if (list_done) begin
        write_wait_q <= 1'b0;
        if (write_wait_q && !list_error) begin
          if (write_word_q) begin
            admin_interval_q[write_index_q] <= longint'(write_data_q);
          end else begin
            admin_gates_q[write_index_q] <= write_data_q[NUM_CLASSES-1:0];
          end
        end
      end

      // a change of this cycle against the lists as they stood in the last
      change_checked_q <= 1'b0;
      if (running_q && enabled && enabled_q1 && (step_hold_q == '0) && !restart
          && (gate_q != states_q)) begin
        automatic longint last_run = takeover ? change_q : LATEST;
        automatic logic   found    = 1'b0;
        if (list_valid_q[run_q] && running_q1) begin
          found = entry_in(run_q, e_2, e_1, list_base_q[run_q], last_run, gate_q);
        end
        if (takeover) begin
          found = found || entry_in(!run_q, e_2, e_1, change_q, LATEST, gate_q);
        end
        change_checked_q <= 1'b1;
        change_found_q   <= found;
      end

      // the pending list is in force from its change
      if (takeover && running_q && (step_hold_q == '0)) begin
        run_q               <= !run_q;
        list_valid_q[run_q] <= 1'b0;
      end

      // ConfigChangeTime of a new search
      grid_checked_q <= 1'b0;
      if (pending_q) begin
        change_q <= time_ns(change_time_q);
        if ((!pending_q1 || (change_q != time_ns(change_time_q))) && list_valid_q[!run_q]
            && (list_cycle_q[!run_q] != 0)) begin
          grid_checked_q <= 1'b1;
          grid_found_q   <= (time_ns(change_time_q) >= list_base_q[!run_q])
                            && (modulo(time_ns(change_time_q) - list_base_q[!run_q],
                                       list_cycle_q[!run_q]) == 0);
        end
      end

      // a commit fills the list that does not run
      if (commit_start) begin
        automatic longint offset = 0;
        list_valid_q[!run_q]  <= 1'b1;
        list_base_q[!run_q]   <= time_ns(admin.base);
        list_cycle_q[!run_q]  <= longint'(admin.cycle);
        list_length_q[!run_q] <= int'(admin.length);
        for (int j = 0; j < ENTRIES; j++) begin
          list_gates_q[!run_q][j]  <= admin_gates_q[j];
          list_offset_q[!run_q][j] <= offset;
          offset += admin_interval_q[j];
        end
      end

      if (!enabled) begin
        for (int l = 0; l < 2; l++) begin
          list_valid_q[l] <= 1'b0;
        end
      end
    end
  end

  a_change_at_entry :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    change_checked_q |-> change_found_q)
  else $error("gate state changed away from an entry time of the list in force");

  c_change_at_entry :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) change_checked_q && change_found_q);

  a_change_time_on_grid :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    grid_checked_q |-> grid_found_q)
  else $error("ConfigChangeTime is not a cycle start of the committed schedule");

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
