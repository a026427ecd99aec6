// =============================================================================
// arn_sch_gate_open.sv : active gate states and open time left
// =============================================================================

module arn_sch_gate_open
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  input  logic                              gate_open_disable,
  input  class_mask_t                       gate_open_admin_gate,
  input  logic                              gate_open_running,
  input  logic                              gate_open_resync,
  input  logic                              gate_open_pending,
  input  sched_time_t                       gate_open_change,
  input  logic        [15:0]                gate_open_min_latency,
  input  logic        [15:0]                gate_open_lead,
  input  logic signed [33:0]                gate_open_spread_cycle,
  input  logic signed [33:0]                gate_open_second_less_spread,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ptp_time_t                         tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */

  // next event
  input  logic                              queue_open_fire,
  input  logic                              queue_open_skip,
  input  logic                              queue_open_hold_event,
  input  gate_op_t                          queue_open_hold_op,
  input  class_mask_t                       queue_open_gates,
  input  class_mask_t                       queue_open_unlimited,
  input  close_off_t  [RING-1:0][NUM_CLASSES-1:0] queue_open_ring_close,
  input  offset_t     [RING-1:0]            queue_open_ring_elapsed,
  input  step_t                             queue_open_step,
  input  class_mask_t [RING-1:0]            queue_open_ring_clamp,
  input  ring_index_t                       queue_open_read,
  input  ring_index_t                       queue_open_second,
  input  ring_index_t                       queue_open_active,
  input  class_mask_t                       queue_open_active_unlimited,

  output class_mask_t                       open_gate_states,
  output class_mask_t                       gate_sel_open,
  output open_ns_t    [NUM_CLASSES-1:0]     gate_sel_open_ns,
  output class_mask_t                       gate_sel_unlimited,
  output logic                              gate_hold_list,
  output class_mask_t                       gate_regs_states
);

  localparam int STEP_W = 8;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  sched_time_t                          now;
  sched_time_t                          now_q;
  logic        [SEC_W-1:0]              now_sec_next_q;

  // active entry
  class_mask_t                          gate_q;
  close_t                               change_close_q;
  open_ns_t                             open_change;
  open_ns_t    [RING-1:0][NUM_CLASSES-1:0] open_ring;
  open_ns_t    [NUM_CLASSES-1:0]        open_active;
  open_ns_t    [1:0][NUM_CLASSES-1:0]   open_next;
  class_mask_t                          clamp_active;
  class_mask_t                          clamp_fired;
  class_mask_t                          unlimited_sel;
  class_mask_t                          clamp_sel;
  logic                                 hold_list_q;

  // opening lead
  class_mask_t                          states;
  class_mask_t                          states_q;
  logic        [15:0]                   open_delay_q;
  logic        [NS_W:0]                 step_raw_q;
  ns_t                                  step_ns;
  logic        [STEP_W-1:0]             step_q;
  logic        [NUM_CLASSES-1:0][15:0]  open_wait_q;
  class_mask_t                          open_ready;

  assign now = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};

  // ---------------------------------------------------------------------------
  // Active entry and list hold
  // ---------------------------------------------------------------------------
  assign clamp_active = queue_open_ring_clamp[queue_open_active];
  assign clamp_fired  = queue_open_skip ? queue_open_ring_clamp[queue_open_second]
                        : queue_open_ring_clamp[queue_open_read];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gate_q      <= '1;
      hold_list_q <= 1'b0;
    end else if (gate_open_disable) begin
      gate_q      <= gate_open_admin_gate;
      hold_list_q <= 1'b0;
    end else begin
      if (queue_open_fire) begin
        gate_q <= queue_open_gates;
      end else if (!gate_open_running) begin
        gate_q <= gate_open_admin_gate;
      end
      if (queue_open_hold_event) begin
        hold_list_q <= (queue_open_hold_op == OP_HOLD);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Change as a close
  // ---------------------------------------------------------------------------
  // An entry prepared before the change was planned takes the change as its
  // close when its own close lies at or after it, which is never later
  // than the schedule's close. The queue forms the clamp of every event.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      change_close_q <= '0;
    end else begin
      change_close_q.at        <= gate_open_change;
      change_close_q.left_same <= 34'(gate_open_change.ns) - gate_open_spread_cycle;
      change_close_q.left_next <= 34'(gate_open_change.ns) + gate_open_second_less_spread;
    end
  end

  // ---------------------------------------------------------------------------
  // Open time left at the pins
  // ---------------------------------------------------------------------------
  // The open time is formed from the time of the cycle before, registered at
  // the input, less CYCLE_BOUND for the cycle it lags. Both candidates are
  // formed so that the late fire only steers a mux.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      now_q          <= '0;
      now_sec_next_q <= '0;
    end else begin
      now_q          <= now;
      now_sec_next_q <= now.sec + 1'b1;
    end
  end

  assign open_change = open_left(change_close_q, now_q, now_sec_next_q);

  // The open time of every event in the ring is formed in place and then
  // picked, which keeps the ring pointers off the adders.
  always_comb begin
    for (int p = 0; p < RING; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        open_ring[p][c] = queue_open_ring_clamp[p][c] ? open_change
                          : open_after(queue_open_ring_close[p][c], queue_open_ring_elapsed[p],
                                       queue_open_step);
      end
    end
  end

  assign open_active  = open_ring[queue_open_active];
  assign open_next[0] = open_ring[queue_open_read];
  assign open_next[1] = open_ring[queue_open_second];

  assign unlimited_sel = queue_open_fire ? queue_open_unlimited : queue_open_active_unlimited;
  assign clamp_sel     = queue_open_fire ? clamp_fired : clamp_active;

  // Before a list runs, the gates follow ADMIN_GATE and a pending first
  // list may close any class at its start.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gate_sel_open_ns   <= '0;
      gate_sel_unlimited <= '1;
    end else begin
      if (queue_open_fire) begin
        gate_sel_open_ns <= queue_open_skip ? open_next[1] : open_next[0];
      end else if (gate_open_running) begin
        gate_sel_open_ns <= open_active;
      end else begin
        gate_sel_open_ns <= {NUM_CLASSES{open_change}};
      end
      if (gate_open_running || queue_open_fire) begin
        gate_sel_unlimited <= unlimited_sel & ~clamp_sel;
      end else begin
        gate_sel_unlimited <= gate_open_pending ? '0 : '1;
      end
    end
  end

  // The close after its event, less the time since the event and the spread
  // (elapsed) and the last step of the time base.
  function automatic open_ns_t open_after(close_off_t close, offset_t elapsed, step_t step);
    logic signed [LEFT_W-1:0] left;
    left = LEFT_W'(close) - LEFT_W'(elapsed) - LEFT_W'(step);
    if (left[LEFT_W-1]) begin
      return '0;
    end else if (left[LEFT_W-2:OPEN_W] != '0) begin
      return '1;
    end
    return left[OPEN_W-1:0];
  endfunction

  // The seconds are only compared, and one subtract of the time's
  // nanoseconds remains.
  function automatic open_ns_t open_left(close_t close, sched_time_t at, logic [SEC_W-1:0] at_sec_next);
    logic               same;
    logic               next;
    logic               far;
    logic signed [33:0] left_same;
    logic signed [33:0] left_next;
    logic signed [33:0] left;
    same      = (close.at.sec == at.sec);
    next      = (close.at.sec == at_sec_next);
    far       = (close.at.sec > at.sec) && !same && !next;
    left_same = close.left_same - 34'(at.ns);
    left_next = close.left_next - 34'(at.ns);
    left      = next ? left_next : left_same;
    if (far) begin
      return '1;
    end else if ((same || next) && !left[33]) begin
      return (left[32]) ? '1 : left[31:0];
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Opening lead
  // ---------------------------------------------------------------------------
  // The list is evaluated MIN_LATENCY ahead, but a released fragment reaches
  // the pins sooner than that. A class that opens is therefore shown to the
  // selection and the hold only after MIN_LATENCY less OPEN_LEAD of PTP time
  // has passed. A close is shown at once.
  assign states  = gate_open_resync ? '0 : gate_q;
  assign step_ns = step_raw_q[NS_W] ? step_raw_q[NS_W-1:0] + NS_W'(NS_PER_SEC)
                   : step_raw_q[NS_W-1:0];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_delay_q <= '0;
      step_raw_q   <= '0;
      step_q       <= '0;
    end else begin
      open_delay_q <= (gate_open_min_latency > gate_open_lead)
                      ? gate_open_min_latency - gate_open_lead : '0;
      // A time step ends every wait, while the gates are closed for the
      // resynchronisation anyway.
      step_raw_q <= {1'b0, now.ns} - {1'b0, now_q.ns};
      step_q     <= (step_ns[NS_W-1:STEP_W] != '0) ? '1 : step_ns[STEP_W-1:0];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      states_q    <= '1;
      open_wait_q <= '0;
    end else begin
      states_q <= states;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (states[c] && !states_q[c]) begin
          open_wait_q[c] <= open_delay_q;
        end else if (open_wait_q[c] != '0) begin
          open_wait_q[c] <= (open_wait_q[c] > 16'(step_q)) ? open_wait_q[c] - 16'(step_q) : '0;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_open_ready
    assign open_ready[c] = states[c] && states_q[c] && (open_wait_q[c] == '0);
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign open_gate_states   = gate_q;
  assign gate_sel_open      = open_ready;
  assign gate_hold_list     = hold_list_q;
  assign gate_regs_states   = states;

endmodule
