// =============================================================================
// arn_sch_pkg.sv : egress scheduler local types and sizes
// =============================================================================

package arn_sch_pkg;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and fixed point
  // ---------------------------------------------------------------------------
  localparam int FRAC_W      = 16;                             // fraction bits of rates and credit
  localparam int OWED_W      = 16 + FRAC_W;                    // line bytes owed
  localparam int RATE_W      = 8 + FRAC_W;                     // line bytes per cycle
  localparam int SLOPE_W     = 32;                             // idleSlope, bits per cycle
  localparam int CREDIT_W    = 24 + FRAC_W;                    // signed credit, bits
  localparam int QUANTUM_W   = 20;
  localparam int DEFICIT_W   = QUANTUM_W + 1;
  localparam int OPEN_W      = 32;                             // gate open time, ns
  localparam int WIRE_W      = LEN_W + 1;
  localparam int JOB_LIMIT   = 2;
  localparam int SETTLE      = 5;                              // cycles until a new head is fitted
  localparam int TX_OVERHEAD = 24;                             // FCS, preamble and gap
  localparam int EDIT_GROWTH = 10;                             // VLAN tag and R-tag added
  localparam int FIT_SUM_W   = 18;                             // bytes summed for the fit test
  localparam int BYTE_TIME_W = 4 + FRAC_W;                     // ns per byte, 4.16
  localparam int FIT_NS_W    = FIT_SUM_W + 4;                  // line time of the fit sum, ns
  localparam int PREEMPT_FIT = 124;                            // bytes sent before the first cut
  localparam int FRAG_STEP_W = 7;                              // 128 more for each addFragSize step
  localparam int LIMIT_W     = 23;                             // hiCredit and loCredit, whole bits

  // gate control lists
  localparam int ENTRIES     = 256;
  localparam int ENTRY_AW    = 8;
  localparam int LENGTH_W    = ENTRY_AW + 1;
  localparam int NS_W        = 30;
  localparam int SEC_W       = 48;
  localparam int NS_PER_SEC  = 1_000_000_000;
  localparam int NS_MAX      = NS_PER_SEC - 1;
  localparam int START_MARGIN = 1024;                          // ns from a search to its start
  localparam int PRODUCT_W   = SEC_W + NS_W;                   // elapsed ns of a search

  // ---------------------------------------------------------------------------
  // Latency spread of the build
  // ---------------------------------------------------------------------------
  // Greatest latency from the open time to the pins, in ps, less MIN_LATENCY
  // at reset. The arbitration terms grow with the port count, and from
  // eleven ports on a frame start can wait for a busy port to send the words
  // left in its FIFOs, the express frames that cut into its preemptable frame
  // and the rest of that frame.
  localparam int     PORT_LIMIT_RESET  = 10;                   // FRAME_PORT_LIMIT of the reader
  localparam int     PICK_CYCLES       = 2;                    // open time to the request edge
  localparam longint PICK_GREATEST_PS  = 65_300;               // request edge to the pins
  localparam longint LINE_MODEL_PS     = 5_600;
  localparam longint CELL_LINE_PS      = 25_600;               // one cell on the line
  localparam longint BYTE_LINE_PS      = 800;
  localparam int     CUT_BYTES         = 44;                   // preamble, gap and the cut
  localparam int     TAIL_BYTES        = 1_360;                // 41 FIFO words of two frames
  localparam int     EXPRESS_WAIT_BYTES = 512;                 // express budget of the reader
  localparam int     START_OPEN_CYCLES = 5;                    // last read to the second start
  localparam int     LATENCY_RESET_NS  = 56;

  function automatic int spread_reset_ns();
    int     rivals;
    int     reads;
    int     fill;
    int     cycles;
    int     cells;
    int     cut_frame;
    longint start_ps;
    longint total_ps;
    rivals   = ((NUM_CHANNELS < 2 * PORT_LIMIT_RESET + 1) ? NUM_CHANNELS
                                                         : 2 * PORT_LIMIT_RESET + 1) - 1;
    reads    = START_WORDS * (rivals + 1) - (2 * START_WORDS - 1);
    // The reader's fill share can take 2 cycles in every 32 of the wait. The
    // iteration starts above the wait, so it settles on the longest one.
    fill     = 2 * ((2 * reads + FILL_SHARE - 1) / FILL_SHARE) + 2;
    for (int i = 0; i < 3; i++) begin
      fill = 2 * ((reads + fill + FILL_SHARE - 1) / FILL_SHARE);
    end
    cycles   = PICK_CYCLES + 2 * NUM_DEST + reads + fill;
    start_ps = 0;
    if (NUM_PORTS - 1 >= PORT_LIMIT_RESET) begin
      cells     = (MAX_FRAME_BYTES - 4 + WORD_BYTES - 1) / WORD_BYTES - 8;
      cut_frame = TAIL_BYTES + EXPRESS_WAIT_BYTES + MAX_FRAME_BYTES + CUT_BYTES;
      start_ps  = longint'(cut_frame) * BYTE_LINE_PS + longint'(cells) * CELL_LINE_PS;
      cycles    = cycles + START_OPEN_CYCLES;
    end
    total_ps = longint'(cycles) * 1_000_000 / 450 + PICK_GREATEST_PS + LINE_MODEL_PS + start_ps;
    return int'((total_ps + 999) / 1000) - LATENCY_RESET_NS;
  endfunction

  // ---------------------------------------------------------------------------
  // Register reset values
  // ---------------------------------------------------------------------------
  localparam logic [RATE_W-1:0]    LINE_RATE_RESET = 24'h02C71C;   // 2.7778 bytes a cycle
  localparam logic [15:0]          LEAD_RESET      = 16'd192;
  localparam logic [7:0]           OVERHEAD_RESET  = 8'(TX_OVERHEAD);
  localparam logic [QUANTUM_W-1:0] QUANTUM_RESET   = 20'd9216;
  localparam logic [LIMIT_W-1:0]   LIMIT_RESET     = '1;           // no credit limit
  localparam logic [NS_W-1:0]      CYCLE_RESET     = 30'd1_000_000;
  localparam logic [15:0]          LATENCY_RESET   = 16'(LATENCY_RESET_NS);
  localparam logic [15:0]          SPREAD_RESET    = 16'(spread_reset_ns());
  localparam logic [15:0]          OPEN_LEAD_RESET = 16'd23;
  localparam logic [15:0]          ADVANCE_RESET   = 16'd142;
  // largest HOLD_ADVANCE that the entry reach honours
  localparam int                   ADVANCE_MAX     = 512;
  localparam logic [BYTE_TIME_W-1:0] BYTE_TIME_RESET = 20'h0CCCD;  // 0.8 ns
  // The longest edited frame, so nothing is discarded at reset
  localparam frame_len_t           MAX_SDU_RESET   = frame_len_t'(MAX_FRAME_BYTES - 4 + EDIT_GROWTH);

  typedef enum logic [1:0] {
    MODE_STRICT   = 2'd0,
    MODE_CBS      = 2'd1,
    MODE_BEST     = 2'd2,
    MODE_RESERVED = 2'd3                                       // served as strict
  } class_mode_t;

  typedef enum logic [1:0] {
    OP_SET     = 2'd0,                                         // SetGateStates
    OP_HOLD    = 2'd1,                                         // Set-And-Hold-MAC
    OP_RELEASE = 2'd2,                                         // Set-And-Release-MAC
    OP_OTHER   = 2'd3                                          // served as SetGateStates
  } gate_op_t;

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic [DEFICIT_W-1:0]       deficit_t;
  typedef logic [OPEN_W-1:0]          open_ns_t;

  // ---------------------------------------------------------------------------
  // Configuration seen by the selection
  // ---------------------------------------------------------------------------
  typedef struct packed {
    class_mode_t [NUM_CLASSES-1:0]                mode;
    class_mask_t                                  pmac_mask;
    logic        [RATE_W-1:0]                     line_rate;
    logic        [15:0]                           lead;
    logic        [15:0]                           guard_band;
    logic        [7:0]                            overhead;
    logic        [NUM_CLASSES-1:0][QUANTUM_W-1:0] quantum;
    logic        [NUM_CLASSES-1:0][SLOPE_W-1:0]   idle_slope;
    frame_len_t  [NUM_CLASSES-1:0]                max_sdu;
    logic        [NUM_CLASSES-1:0][LIMIT_W-1:0]   hi_credit;
    logic        [NUM_CLASSES-1:0][LIMIT_W-1:0]   lo_credit;
    logic        [BYTE_TIME_W-1:0]                byte_time;
  } sch_config_t;

  // ---------------------------------------------------------------------------
  // Gate control list
  // ---------------------------------------------------------------------------
  typedef logic [NS_W-1:0]   ns_t;
  typedef logic [ENTRY_AW-1:0] entry_index_t;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    ns_t              ns;
  } sched_time_t;

  typedef struct packed {
    class_mask_t gates;
    gate_op_t    op;
  } entry_state_t;

  typedef struct packed {
    entry_state_t state;
    ns_t          interval;
  } gate_entry_t;

  // a running bank entry with the open times of the commit sweep
  typedef struct packed {
    gate_entry_t                  entry;
    ns_t       [NUM_CLASSES-1:0]  follow;
    class_mask_t                  to_end;
  } bank_entry_t;

  // one schedule as the administrative or operational objects give it
  typedef struct packed {
    sched_time_t     base;
    ns_t             cycle;
    ns_t             extension;
    logic [LENGTH_W-1:0] length;
  } schedule_t;

  typedef struct packed {
    logic            enabled;
    schedule_t       admin;
    class_mask_t     admin_gate;
    logic [15:0]     min_latency;
    logic [15:0]     spread;
    logic [15:0]     open_lead;
    logic [15:0]     hold_advance;
  } gate_config_t;

  // ---------------------------------------------------------------------------
  // Time arithmetic
  // ---------------------------------------------------------------------------
  // Both take a time below one second of nanoseconds and an amount below one
  // second, so one carry or borrow is enough. A sum or difference is split
  // over two cycles: the first forms the raw
  // nanoseconds and both candidate seconds, the second folds the carry or
  // borrow.
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [SEC_W-1:0] sec_carry;
    logic [NS_W:0]    ns;
  } time_part_t;

  function automatic time_part_t time_add_start(sched_time_t t, ns_t amount);
    time_part_t p;
    p.sec       = t.sec;
    p.sec_carry = t.sec + 1'b1;
    p.ns        = {1'b0, t.ns} + {1'b0, amount};
    return p;
  endfunction

  function automatic sched_time_t time_add_finish(time_part_t p);
    sched_time_t r;
    if (p.ns >= (NS_W + 1)'(NS_PER_SEC)) begin
      r.ns  = NS_W'(p.ns - (NS_W + 1)'(NS_PER_SEC));
      r.sec = p.sec_carry;
    end else begin
      r.ns  = p.ns[NS_W-1:0];
      r.sec = p.sec;
    end
    return r;
  endfunction

  function automatic time_part_t time_sub_start(sched_time_t t, ns_t amount);
    time_part_t p;
    p.sec       = t.sec;
    p.sec_carry = t.sec - 1'b1;
    p.ns        = {1'b0, t.ns} - {1'b0, amount};
    return p;
  endfunction

  function automatic sched_time_t time_sub_finish(time_part_t p);
    sched_time_t r;
    if (p.ns[NS_W]) begin
      r.ns  = p.ns[NS_W-1:0] + NS_W'(NS_PER_SEC);
      r.sec = p.sec_carry;
    end else begin
      r.ns  = p.ns[NS_W-1:0];
      r.sec = p.sec;
    end
    return r;
  endfunction

  function automatic logic time_ge(sched_time_t a, sched_time_t b);
    return {a.sec, a.ns} >= {b.sec, b.ns};
  endfunction

endpackage
