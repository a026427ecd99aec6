// =============================================================================
// tb_sch_gate_engine_formal.sv : gate engine follows the list in force
// =============================================================================

module tb_sch_gate_engine_formal
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input logic                  core_clk,

  // list contents and schedule, held from reset
  input class_mask_t [3:0]     free_gates,
  input gate_op_t    [3:0]     free_op,
  input logic        [3:0]     free_interval,
  input logic                  free_last_zero,
  input logic        [1:0]     free_cycle,
  input class_mask_t           free_admin_gate
);

  // ---------------------------------------------------------------------------
  // Sizes and register values
  // ---------------------------------------------------------------------------
  localparam int ENTRIES_USED  = 4;
  localparam int LATENCY_NS    = 16;
  localparam int ADVANCE_NS    = 16;
  localparam int PLAN_REACH_NS = 256;                          // Egress Scheduler 5.5
  localparam int SEARCH_AHEAD  = 1024 + 64;                    // start margin and the sweep
  localparam int INTERVAL_MIN  = 3;
  localparam int INTERVAL_LONG = 8;
  localparam int CYCLE_MIN     = 21;                           // 4 entries and 3 core periods
  localparam int QUIET_CYCLES  = 8;
  localparam int JUMP_GUARD_NS = 24;
  localparam int JUMP_MIN_NS   = 4;
  localparam int TIME_START_NS = 1_000_000;
  localparam int STEP_NS       = 3;                            // CYCLE_BOUND
  localparam int FAST_STEP_NS  = 8;
  localparam int REACH_NS      = LATENCY_NS + PLAN_REACH_NS + ADVANCE_NS;

  typedef logic [31:0] tns_t;

  localparam tns_t NEVER = '1;

  typedef enum logic [1:0] {
    STEP_WRITE,
    STEP_COMMIT,
    STEP_DONE
  } step_t;

  // ---------------------------------------------------------------------------
  // Reset and held choices
  // ---------------------------------------------------------------------------
  // Entries 0 to 2 last 3 or 8 ns, entry 3 the same or 0, and the cycle 21,
  // 30, 42 or 63 ns, so that every entry is on time (Egress Scheduler,
  // section 5.5). The few values keep the time terms narrow enough for the
  // depth.
  logic                  core_rst_n = 1'b0;
  class_mask_t [3:0]     gates;
  gate_op_t    [3:0]     ops;
  tns_t        [3:0]     interval;
  tns_t        [3:0]     offset;
  tns_t                  cycle;
  class_mask_t           admin_gate;

  always_ff @(posedge core_clk) begin
    core_rst_n <= 1'b1;
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      gates      <= free_gates;
      ops        <= free_op;
      admin_gate <= free_admin_gate;
      unique case (free_cycle)
        2'd0:    cycle <= tns_t'(CYCLE_MIN);
        2'd1:    cycle <= 32'd30;
        2'd2:    cycle <= 32'd42;
        default: cycle <= 32'd63;
      endcase
      for (int i = 0; i < ENTRIES_USED; i++) begin
        interval[i] <= free_interval[i] ? tns_t'(INTERVAL_LONG) : tns_t'(INTERVAL_MIN);
      end
      if (free_last_zero) begin
        interval[ENTRIES_USED-1] <= '0;
      end
    end
  end

  always_comb begin
    offset[0] = '0;
    for (int i = 1; i < ENTRIES_USED; i++) begin
      offset[i] = offset[i-1] + interval[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  // 3 ns a cycle, the bound of one core period. While nothing of the engine
  // is due within its reach the time jumps to the end of that span
  // (jump_bound below), and while the next change is more than 32 ns ahead
  // it runs at 8 ns a cycle. That still leaves the engine 36 cycles between
  // the reach of a change and the change, where it needs about 15.
  tns_t      time_q;
  tns_t      time_step;
  tns_t      jump_bound;
  logic      jump_ok;
  logic      fast_ok;
  ptp_time_t tb_ptp_time;

  assign time_step = jump_ok ? jump_bound - 1'b1 - time_q
                     : (fast_ok ? tns_t'(FAST_STEP_NS) : tns_t'(STEP_NS));

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      time_q <= tns_t'(TIME_START_NS);
    end else begin
      time_q <= time_q + time_step;
    end
  end

  assign tb_ptp_time = '{sec: '0, ns: time_q[NS_W-1:0], frac: '0};

  // ---------------------------------------------------------------------------
  // Engine under proof
  // ---------------------------------------------------------------------------
  gate_config_t               regs_gate_config;
  logic                       regs_gate_commit;
  logic                       regs_gate_list_valid;
  entry_index_t               regs_gate_list_index;
  logic                       regs_gate_list_word;
  ns_t                        regs_gate_list_wdata;
  logic                       gate_regs_list_done;
  logic                       gate_regs_list_error;
  logic [31:0]                gate_regs_list_rdata;
  class_mask_t                gate_sel_open;
  open_ns_t [NUM_CLASSES-1:0] gate_sel_open_ns;
  class_mask_t                gate_sel_unlimited;
  logic                       gate_hold_list;
  logic                       gate_hold_resync;
  class_mask_t                gate_regs_states;
  logic                       gate_regs_busy;
  logic                       gate_regs_pending;
  logic                       gate_regs_locked;
  logic                       gate_regs_planning;
  logic                       gate_regs_running;
  sched_time_t                gate_regs_change_time;
  logic [31:0]                gate_regs_change_errors;
  schedule_t                  gate_regs_oper;

  arn_sch_gate u_gate (
    .core_clk                (core_clk),
    .core_rst_n              (core_rst_n),
    .regs_gate_config        (regs_gate_config),
    .regs_gate_commit        (regs_gate_commit),
    .regs_gate_list_valid    (regs_gate_list_valid),
    .regs_gate_list_write    (1'b1),
    .regs_gate_list_oper     (1'b0),
    .regs_gate_list_index    (regs_gate_list_index),
    .regs_gate_list_word     (regs_gate_list_word),
    .regs_gate_list_wdata    (regs_gate_list_wdata),
    .gate_regs_list_done     (gate_regs_list_done),
    .gate_regs_list_error    (gate_regs_list_error),
    .gate_regs_list_rdata    (gate_regs_list_rdata),
    .tb_ptp_time             (tb_ptp_time),
    .tb_discontinuity        (1'b0),
    .gate_sel_open           (gate_sel_open),
    .gate_sel_open_ns        (gate_sel_open_ns),
    .gate_sel_unlimited      (gate_sel_unlimited),
    .gate_hold_list          (gate_hold_list),
    .gate_hold_resync        (gate_hold_resync),
    .gate_regs_states        (gate_regs_states),
    .gate_regs_busy          (gate_regs_busy),
    .gate_regs_pending       (gate_regs_pending),
    .gate_regs_locked        (gate_regs_locked),
    .gate_regs_planning      (gate_regs_planning),
    .gate_regs_running       (gate_regs_running),
    .gate_regs_change_time   (gate_regs_change_time),
    .gate_regs_change_errors (gate_regs_change_errors),
    .gate_regs_oper          (gate_regs_oper)
  );

  // ---------------------------------------------------------------------------
  // Register side: the list through the window, then its commit
  // ---------------------------------------------------------------------------
  // A write is issued in the cycle its predecessor is done, as the register
  // block does when software writes back to back.
  step_t        step_q;
  logic [2:0]   word_q;
  logic         write_wait_q;
  logic         write_issue;
  logic         write_last;
  logic [2:0]   write_slot;
  entry_index_t write_entry;
  logic         write_word;
  tns_t         base_now;

  assign write_last  = write_wait_q && gate_regs_list_done && (word_q == 3'(2 * ENTRIES_USED - 1));
  assign write_slot  = (write_wait_q && gate_regs_list_done) ? word_q + 1'b1 : word_q;
  assign write_entry = entry_index_t'(write_slot[2:1]);
  assign write_word  = write_slot[0];
  assign write_issue = (step_q == STEP_WRITE) && !gate_regs_busy && !write_last
                       && (!write_wait_q || gate_regs_list_done);

  // as the register block: refused while busy or locked, held while planning
  assign regs_gate_commit = (step_q == STEP_COMMIT) && !gate_regs_busy && !gate_regs_locked
                            && !gate_regs_planning;

  assign regs_gate_list_valid = write_issue;
  assign regs_gate_list_index = write_entry;
  assign regs_gate_list_word  = write_word;
  assign regs_gate_list_wdata = write_word ? interval[write_entry[1:0]][NS_W-1:0]
                                : ns_t'({ops[write_entry[1:0]], gates[write_entry[1:0]]});

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      step_q       <= STEP_WRITE;
      word_q       <= '0;
      write_wait_q <= 1'b0;
    end else begin
      if (write_issue) begin
        write_wait_q <= 1'b1;
        word_q       <= write_slot;
      end else if (gate_regs_list_done) begin
        write_wait_q <= 1'b0;
      end
      if (write_last) begin
        step_q <= STEP_COMMIT;
      end
      if (regs_gate_commit) begin
        step_q <= STEP_DONE;
      end
    end
  end

  // The base lies beyond the start point of the search, so it is taken as
  // it is and becomes ConfigChangeTime.
  assign base_now = time_q + tns_t'(LATENCY_NS + SEARCH_AHEAD);

  always_comb begin
    regs_gate_config                 = '0;
    regs_gate_config.enabled         = 1'b1;
    regs_gate_config.admin.base.ns   = base_now[NS_W-1:0];
    regs_gate_config.admin.cycle     = cycle[NS_W-1:0];
    regs_gate_config.admin.extension = '0;
    regs_gate_config.admin.length    = LENGTH_W'(ENTRIES_USED);
    regs_gate_config.admin_gate      = admin_gate;
    regs_gate_config.min_latency     = 16'(LATENCY_NS);
    regs_gate_config.spread          = SPREAD_RESET;
    regs_gate_config.open_lead       = OPEN_LEAD_RESET;
    regs_gate_config.hold_advance    = 16'(ADVANCE_NS);
  end

  // ---------------------------------------------------------------------------
  // Reference: the list in force at E(n) = T(n) + MIN_LATENCY
  // ---------------------------------------------------------------------------
  // Before the change the gates follow ADMIN_GATE. From it the list starts
  // a cycle every cycle time, and an entry that would start at or after the
  // end of its cycle is skipped.
  typedef struct packed {
    logic        pending;
    tns_t        change;
    logic        running;
    tns_t        start;
    logic [2:0]  next;
    class_mask_t gates;
  } ref_t;

  ref_t        ref_q;
  ref_t        ref_0;
  ref_t        ref_1;
  ref_t        ref_2;
  tns_t        now_e;
  tns_t        due_1;
  tns_t        due_2;
  tns_t        due_3;
  tns_t        due_4;
  logic [1:0]  steps;
  logic        stepped_q;
  logic [4:0]  quiet_q;
  logic        reached;
  logic        reached_q;

  assign now_e = time_q + tns_t'(LATENCY_NS);

  function automatic tns_t entry_due(ref_t r);
    if ((r.next < 3'(ENTRIES_USED)) && (offset[r.next[1:0]] < cycle)) begin
      return r.start + offset[r.next[1:0]];
    end
    return NEVER;
  endfunction

  function automatic tns_t ref_due(ref_t r);
    tns_t cycle_end;
    tns_t entry_at;
    if (!r.running) begin
      return r.pending ? r.change : NEVER;
    end
    cycle_end = r.start + cycle;
    entry_at  = entry_due(r);
    return (entry_at < cycle_end) ? entry_at : cycle_end;
  endfunction

  function automatic ref_t ref_take(ref_t r);
    ref_t n;
    n = r;
    if (!r.running) begin
      n.running = 1'b1;
      n.pending = 1'b0;
      n.start   = r.change;
      n.next    = 3'd1;
      n.gates   = gates[0];
    end else if (entry_due(r) < r.start + cycle) begin
      n.gates = gates[r.next[1:0]];
      n.next  = r.next + 1'b1;
    end else begin
      n.start = r.start + cycle;
      n.next  = 3'd1;
      n.gates = gates[0];
    end
    return n;
  endfunction

  always_comb begin
    ref_0 = ref_q;
    if (!ref_q.running) begin
      ref_0.gates = admin_gate;
    end
    due_1 = ref_due(ref_0);
    ref_1 = (due_1 <= now_e) ? ref_take(ref_0) : ref_0;
    due_2 = ref_due(ref_1);
    ref_2 = (due_2 <= now_e) ? ref_take(ref_1) : ref_1;
    due_3 = ref_due(ref_2);
    due_4 = (due_3 == NEVER) ? NEVER : ref_due(ref_take(ref_2));
    steps = 2'(due_1 <= now_e) + 2'(due_2 <= now_e);
  end

  assign reached = (due_3 != NEVER) && (time_q + tns_t'(REACH_NS) >= due_3);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      ref_q       <= '0;
      ref_q.gates <= '1;
      stepped_q   <= 1'b0;
      reached_q   <= 1'b0;
      quiet_q     <= '0;
    end else begin
      ref_q     <= ref_2;
      stepped_q <= (steps != '0);
      reached_q <= reached;
      if (regs_gate_commit) begin
        ref_q.pending <= 1'b1;
        ref_q.change  <= base_now;
      end
      if ((steps != '0) || regs_gate_commit || write_issue || write_wait_q || gate_regs_busy
          || (reached && !reached_q)) begin
        quiet_q <= '0;
      end else if (quiet_q != 5'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // A jump never carries the time across a point at which the engine looks
  // at the next change: the reach of the planner and the prefetch (its time
  // less MIN_LATENCY, 256 ns and HOLD_ADVANCE), its hold time and its own
  // time. Once the next change is within reach the bound is its hold time,
  // or the reach of the change after it. A jump also waits for 8 quiet
  // cycles, by which the engine's pipelines have settled.
  function automatic tns_t less(tns_t at, int amount);
    return (at == NEVER) ? NEVER : ((at > tns_t'(amount)) ? at - tns_t'(amount) : '0);
  endfunction

  always_comb begin
    if (!reached) begin
      jump_bound = less(due_3, REACH_NS + JUMP_GUARD_NS);
    end else begin
      jump_bound = less(due_3, LATENCY_NS + ADVANCE_NS + JUMP_GUARD_NS);
      if (less(due_4, REACH_NS + JUMP_GUARD_NS) < jump_bound) begin
        jump_bound = less(due_4, REACH_NS + JUMP_GUARD_NS);
      end
    end
  end

  assign fast_ok = core_rst_n && (steps == '0) && (due_3 > now_e + tns_t'(FAST_STEP_NS + JUMP_GUARD_NS));

  assign jump_ok = core_rst_n && (quiet_q == 5'(QUIET_CYCLES)) && (steps == '0)
                   && (jump_bound != NEVER) && (jump_bound > time_q + tns_t'(JUMP_MIN_NS));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  class_mask_t states_q;

  always_ff @(posedge core_clk) begin
    states_q <= gate_regs_states;
  end

  always_comb begin
    if (core_rst_n) begin
      // no change between the entry times of the list in force
      if (!stepped_q && ref_q.running) begin
        assert (gate_regs_states == states_q);
      end
      // the states of the entry in force
      assert (gate_regs_states == ref_q.gates);
      assert (gate_regs_running == ref_q.running);
      if (gate_regs_pending) begin
        assert (gate_regs_change_time.ns == ref_q.change[NS_W-1:0]);
      end
    end
  end

  // harness limits
  always_comb begin
    if (core_rst_n) begin
      assert (due_3 > now_e);
      assert (!(gate_regs_list_done && gate_regs_list_error));
    end
  end

  // Progress: with the shortest cycle the list has run one whole cycle by
  // step 89. The time base and the register side are fixed, so this holds
  // for every trace of that schedule unless the engine stalls, and it shows
  // that the depth reaches past the start of the list.
  localparam int REACH_STEP = 89;

  logic [6:0] step_count_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      step_count_q <= 7'd1;
    end else if (step_count_q != '1) begin
      step_count_q <= step_count_q + 1'b1;
    end
  end

  always_comb begin
    if (core_rst_n && (step_count_q >= 7'(REACH_STEP)) && (cycle == tns_t'(CYCLE_MIN))) begin
      assert (ref_q.running && (ref_q.start != ref_q.change));
    end
  end

endmodule
