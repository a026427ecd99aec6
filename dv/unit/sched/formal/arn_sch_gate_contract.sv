// =============================================================================
// arn_sch_gate_contract.sv : gate engine replaced by its stated contract
// =============================================================================

// Stands in for arn_sch_gate in the gate proof, with the same ports. One
// watched class follows a free schedule and shows it to the selection and the
// guard hold as Egress Scheduler sections 5.5 and 5.7 state. Every other class
// is open for good, so its frames compete whenever they can, and the list
// hold is free in every cycle.
// Times are kept in ticks of 1/45 ns, so a core cycle is 100 ticks and a line
// byte 36.
module arn_sch_gate
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  // configuration
  input  gate_config_t                      regs_gate_config,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                              regs_gate_commit,

  // list windows
  input  logic                              regs_gate_list_valid,
  input  logic                              regs_gate_list_write,
  input  logic                              regs_gate_list_oper,
  input  entry_index_t                      regs_gate_list_index,
  input  logic                              regs_gate_list_word,
  input  ns_t                               regs_gate_list_wdata,
  output logic                              gate_regs_list_done,
  output logic                              gate_regs_list_error,
  output logic       [31:0]                 gate_regs_list_rdata,

  // time base
  input  ptp_time_t                         tb_ptp_time,
  input  logic                              tb_discontinuity,
  /* verilator lint_on UNUSEDSIGNAL */

  // gate state to the selection
  output class_mask_t                       gate_sel_open,
  output open_ns_t   [NUM_CLASSES-1:0]      gate_sel_open_ns,
  output class_mask_t                       gate_sel_unlimited,
  output logic                              gate_hold_list,
  output logic                              gate_hold_resync,

  // status
  output class_mask_t                       gate_regs_states,
  output logic                              gate_regs_busy,
  output logic                              gate_regs_pending,
  output logic                              gate_regs_locked,
  output logic                              gate_regs_planning,
  output logic                              gate_regs_running,
  output sched_time_t                       gate_regs_change_time,
  output logic       [31:0]                 gate_regs_change_errors,
  output schedule_t                         gate_regs_oper
);

  // ---------------------------------------------------------------------------
  // Ticks
  // ---------------------------------------------------------------------------
  localparam int TICKS_PER_NS    = 45;
  localparam int TICKS_PER_CYCLE = 100;
  localparam int TICK_W          = 20;
  localparam int INTERVAL_MIN    = 1300;                       // above MIN_LATENCY plus two cycles
  localparam int INTERVAL_MAX    = 2 ** 17 - 1;
  localparam int SINCE_MAX       = 2 ** 18;
  localparam int OPEN_NS_MAX     = 2 ** 16 - 1;
  localparam int LATE_MAX        = 3;                          // cycles an opening may be shown late

  // ---------------------------------------------------------------------------
  // Free choices, inputs of the proof harness
  // ---------------------------------------------------------------------------
  tclass_t                       watch_class;
  logic                          free_start_open;
  logic        [TICK_W-1:0]      free_interval;
  logic        [1:0]             free_late;
  open_ns_t                      free_open_ns;
  logic                          free_list_hold;

  assign free_start_open = tb_sch_gate_formal.free_start_open;
  assign free_interval   = tb_sch_gate_formal.free_interval;
  assign free_late       = tb_sch_gate_formal.free_late;
  assign free_open_ns    = tb_sch_gate_formal.free_open_ns;
  assign free_list_hold  = tb_sch_gate_formal.free_list_hold;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      watch_class <= tb_sch_gate_formal.watch_choice;
    end
  end

  // ---------------------------------------------------------------------------
  // Schedule of the watched class at E(n) = T(n) + MIN_LATENCY
  // ---------------------------------------------------------------------------
  // lead_open is the state at E(n), lead_remain the ticks from E(n) to the
  // next transition and lead_since the ticks since the last one.
  logic                     lead_open;
  logic        [TICK_W-1:0] lead_remain;
  logic        [TICK_W:0]   lead_since;
  logic        [1:0]        lead_late;
  logic                     lead_step;
  logic                     gate_q;
  logic        [TICK_W-1:0] remain_q;

  assign lead_step = (lead_remain <= TICK_W'(TICKS_PER_CYCLE));

  // The schedule takes a free state during reset rather than a reset value.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      lead_open   <= free_start_open;
      lead_remain <= free_interval;
      lead_since  <= (TICK_W + 1)'(SINCE_MAX);
      lead_late   <= '0;
    end else if (lead_step) begin
      lead_open   <= !lead_open;
      lead_remain <= free_interval - (TICK_W'(TICKS_PER_CYCLE) - lead_remain);
      lead_since  <= (TICK_W + 1)'(TICKS_PER_CYCLE) - (TICK_W + 1)'(lead_remain);
      lead_late   <= free_late;
    end else begin
      lead_remain <= lead_remain - TICK_W'(TICKS_PER_CYCLE);
      if (lead_since < (TICK_W + 1)'(SINCE_MAX)) begin
        lead_since <= lead_since + (TICK_W + 1)'(TICKS_PER_CYCLE);
      end
    end
  end

  always_comb begin
    assume (free_interval >= TICK_W'(INTERVAL_MIN));
    assume (free_interval <= TICK_W'(INTERVAL_MAX));
    assume (free_late <= 2'(LATE_MAX));
  end

  // ---------------------------------------------------------------------------
  // Gate register, loaded in the first cycle with E(n) at or after t
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      gate_q   <= free_start_open;
      remain_q <= free_interval;
    end else begin
      gate_q   <= lead_open;
      remain_q <= lead_remain;
    end
  end

  // ---------------------------------------------------------------------------
  // Shown state and open time of the watched class
  // ---------------------------------------------------------------------------
  // A close is shown with the register. An opening is shown once
  // MIN_LATENCY - OPEN_LEAD has passed since E reached it, or up to three
  // cycles later.
  logic        [TICK_W+1:0] open_wait;
  logic                     watch_shown;
  logic                     shown_q;
  logic signed [TICK_W+2:0] open_bound;
  open_ns_t                 watch_open_ns;

  assign open_wait   = (TICK_W + 2)'(regs_gate_config.min_latency - regs_gate_config.open_lead)
                       * (TICK_W + 2)'(TICKS_PER_NS)
                       + (TICK_W + 2)'(lead_late) * (TICK_W + 2)'(TICKS_PER_CYCLE);
  // A close at E between two cycles leaves the register open for one more
  // cycle, which then shows what it showed before.
  assign watch_shown = gate_q && (lead_open ? ((TICK_W + 2)'(lead_since) >= open_wait) : shown_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shown_q <= 1'b0;
    end else begin
      shown_q <= watch_shown;
    end
  end

  // open(c) = close - E(n - 1) - 3 ns - LATENCY_SPREAD, with up to one
  // nanosecond more for the whole nanoseconds of the time base
  assign open_bound = (TICK_W + 3)'(remain_q)
                      - (TICK_W + 3)'(3 + regs_gate_config.spread) * (TICK_W + 3)'(TICKS_PER_NS)
                      + (TICK_W + 3)'(TICKS_PER_NS - 1);

  assign watch_open_ns = free_open_ns;

  always_comb begin
    if (core_rst_n) begin
      assume (watch_open_ns <= open_ns_t'(OPEN_NS_MAX));
      if (gate_q) begin
        if (open_bound < 0) begin
          assume (watch_open_ns == '0);
        end else begin
          assume ((TICK_W + 3)'(watch_open_ns) * (TICK_W + 3)'(TICKS_PER_NS) <= open_bound);
        end
      end
    end
  end

  always_comb begin
    gate_sel_open                   = '1;
    gate_sel_open[watch_class]      = watch_shown;
    gate_sel_unlimited              = '1;
    gate_sel_unlimited[watch_class] = 1'b0;
    gate_sel_open_ns                = '0;
    gate_sel_open_ns[watch_class]   = watch_open_ns;
  end

  assign gate_hold_list   = free_list_hold;
  assign gate_hold_resync = 1'b0;

  // ---------------------------------------------------------------------------
  // Status, not used by the proof
  // ---------------------------------------------------------------------------
  assign gate_regs_list_done     = 1'b0;
  assign gate_regs_list_error    = 1'b0;
  assign gate_regs_list_rdata    = '0;
  assign gate_regs_states        = gate_sel_open;
  assign gate_regs_busy          = 1'b0;
  assign gate_regs_pending       = 1'b0;
  assign gate_regs_locked        = 1'b0;
  assign gate_regs_planning      = 1'b0;
  assign gate_regs_running       = 1'b1;
  assign gate_regs_change_time   = '0;
  assign gate_regs_change_errors = '0;
  assign gate_regs_oper          = '0;

endmodule
