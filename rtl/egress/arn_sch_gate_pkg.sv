// =============================================================================
// arn_sch_gate_pkg.sv : gate control engine types and time offsets
// =============================================================================

package arn_sch_gate_pkg;

  import arn_pkg::*;
  import arn_sch_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int OFF_W       = 34;                             // signed offset from a cycle start, ns
  localparam int PLAN_LEAD   = 256;                            // ns of events prepared ahead
  localparam int HOLD_LEAD   = 320;                            // ns of HOLD_ADVANCE added to the entry reach
  localparam int QUEUE_DEPTH = 3;
  localparam int RING        = QUEUE_DEPTH + 1;                // with the event that fired last
  localparam int RING_W      = $clog2(RING);
  localparam int READ_DEPTH  = 3;
  localparam int SEQ_W       = 2;
  localparam int CYCLE_BOUND = 3;                              // ns, bound on one core period
  localparam int CLOSE_W     = 32;                             // close after its event, ns, below 3 s
  localparam int TIME_STEP_W = 9;                              // time base step, ns modulo 512
  localparam int LEFT_W      = OFF_W + 2;

  typedef logic signed [OFF_W-1:0] offset_t;
  typedef logic [RING_W-1:0]       ring_index_t;
  typedef logic [SEQ_W-1:0]        slot_seq_t;
  typedef logic [CLOSE_W-1:0]      close_off_t;
  typedef logic [TIME_STEP_W-1:0]  step_t;

  // ---------------------------------------------------------------------------
  // Cycle and event records
  // ---------------------------------------------------------------------------
  // one prepared cycle, times less MIN_LATENCY
  typedef struct packed {
    sched_time_t         start;
    offset_t             end_off;
    logic                swap_start;                           // first cycle of the new list
    logic                swap_end;                             // ends at the change
    logic                bank;
    logic [LENGTH_W-1:0] length;
    slot_seq_t           seq;
  } cycle_slot_t;

  // entry 0 of a bank, for the close of a class open to the end of a cycle
  typedef struct packed {
    class_mask_t                 gates;
    class_mask_t                 unlimited;
    ns_t       [NUM_CLASSES-1:0] follow;
  } list_head_t;

  // closes are kept as offsets from the event
  typedef struct packed {
    sched_time_t                          at;
    sched_time_t                          hold_at;
    entry_state_t                         state;
    logic                                 swap;
    logic                                 aware;               // closes formed with the change planned
    class_mask_t                          unlimited;
    close_off_t  [NUM_CLASSES-1:0]        close;
  } gate_event_t;

  // close time of the change with the terms of its open time formed ahead
  typedef struct packed {
    sched_time_t        at;
    logic signed [33:0] left_same;                             // ns less the spread
    logic signed [33:0] left_next;                             // plus one second
  } close_t;

  // ---------------------------------------------------------------------------
  // Time plus a signed offset, in three steps
  // ---------------------------------------------------------------------------
  // The offset lies between -2^16 and 2^32 ns, so the sum carries between
  // -1 and 5 seconds. The first step adds, the second folds the carry by
  // comparing with every multiple of a second at once, the third adds the
  // carry to the seconds.
  localparam int SUM_W = OFF_W + 1;

  typedef struct packed {
    logic [SEC_W-1:0]        sec;
    logic signed [SUM_W-1:0] ns;
  } offset_sum_t;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic signed [3:0] carry;
    ns_t              ns;
  } offset_fold_t;

  function automatic offset_sum_t offset_add(sched_time_t t, offset_t amount);
    offset_sum_t s;
    s.sec = t.sec;
    s.ns  = SUM_W'(signed'({1'b0, t.ns})) + SUM_W'(amount);
    return s;
  endfunction

  function automatic offset_fold_t offset_fold(offset_sum_t s);
    offset_fold_t f;
    f.sec   = s.sec;
    f.carry = '0;
    f.ns    = s.ns[NS_W-1:0];
    if (s.ns < 0) begin
      f.carry = -4'sd1;
      f.ns    = NS_W'(s.ns + SUM_W'(NS_PER_SEC));
    end else begin
      for (int k = 1; k <= 5; k++) begin
        if (s.ns >= SUM_W'(longint'(k) * NS_PER_SEC)) begin
          f.carry = 4'(k);
          f.ns    = NS_W'(s.ns - SUM_W'(longint'(k) * NS_PER_SEC));
        end
      end
    end
    return f;
  endfunction

  function automatic sched_time_t offset_finish(offset_fold_t f);
    sched_time_t t;
    t.sec = f.sec + SEC_W'(signed'(f.carry));
    t.ns  = f.ns;
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Difference of two times as a saturated offset, in two steps
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEC_W-1:0]       sec;
    logic signed [NS_W+1:0] ns;
  } time_diff_t;

  function automatic time_diff_t diff_start(sched_time_t a, sched_time_t b);
    time_diff_t d;
    d.sec = a.sec - b.sec;
    d.ns  = (NS_W + 2)'(signed'({2'b00, a.ns})) - (NS_W + 2)'(signed'({2'b00, b.ns}));
    return d;
  endfunction

  // A gap of three seconds or more saturates.
  function automatic offset_t diff_finish(time_diff_t d);
    offset_t ns;
    ns = OFF_W'(d.ns);
    if (d.sec[SEC_W-1]) begin
      return {1'b1, {(OFF_W - 1){1'b0}}};
    end else if (d.sec == '0) begin
      return ns;
    end else if (d.sec == SEC_W'(1)) begin
      return ns + OFF_W'(NS_PER_SEC);
    end else if (d.sec == SEC_W'(2)) begin
      return ns + OFF_W'(2 * longint'(NS_PER_SEC));
    end
    return {1'b0, {(OFF_W - 1){1'b1}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Time after an event as a saturated offset, in one step
  // ---------------------------------------------------------------------------
  // Exact from one second before the event to four seconds after it, which
  // holds every close of the event. Every seconds case has its own adder,
  // so that the seconds difference only steers a mux. Term k adds k - 1
  // seconds and any further amount the caller folds in.
  localparam int REL_CASES = 5;

  typedef offset_t [REL_CASES-1:0] rel_terms_t;

  function automatic offset_t time_rel(sched_time_t a, sched_time_t b, rel_terms_t terms);
    logic [SEC_W-1:0] gap;
    offset_t          base [REL_CASES];
    gap = a.sec - b.sec;
    for (int k = 0; k < REL_CASES; k++) begin
      base[k] = OFF_W'(a.ns) - OFF_W'(b.ns) + terms[k];
    end
    if (gap == '1) begin
      return base[0];
    end else if (gap[SEC_W-1]) begin
      return {1'b1, {(OFF_W - 1){1'b0}}};
    end else if (gap[SEC_W-1:2] == '0) begin
      return base[gap[1:0] + 1];
    end
    return {1'b0, {(OFF_W - 1){1'b1}}};
  endfunction

endpackage
