// =============================================================================
// arn_sch_gate_queue.sv : queue of prepared gate events
// =============================================================================

module arn_sch_gate_queue
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  input  logic                              gate_queue_flush,
  input  logic                              gate_queue_pending,
  input  sched_time_t                       gate_queue_change,
  input  logic signed [33:0]                gate_queue_spread_cycle,
  input  logic signed [33:0]                gate_queue_second_less_spread,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ptp_time_t                         tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic                              entry_queue_valid,
  input  gate_event_t                       entry_queue_event,
  output logic                              queue_entry_full,

  // next event
  output logic                              queue_gate_valid,
  output gate_event_t                       queue_gate_event,
  output close_t      [NUM_CLASSES-1:0]     queue_gate_close,
  output class_mask_t                       queue_gate_clamp,
  output logic                              queue_gate_fire,
  output logic                              queue_gate_hold_event
);

  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  sched_time_t                          now;
  gate_event_t [QUEUE_DEPTH-1:0]        event_q;
  logic        [COUNT_W-1:0]            count_q;
  logic        [COUNT_W-1:0]            kept;
  logic                                 push;
  logic                                 pop;
  gate_event_t [QUEUE_DEPTH-1:0]        event_next;
  logic        [COUNT_W-1:0]            count_next;
  logic                                 pending_next;
  close_t      [NUM_CLASSES-1:0]        close_q;
  class_mask_t                          clamp_q;

  assign now = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};

  // ---------------------------------------------------------------------------
  // Shift queue, head at position 0
  // ---------------------------------------------------------------------------
  assign queue_entry_full = (count_q == COUNT_W'(QUEUE_DEPTH));
  assign push             = entry_queue_valid && !queue_entry_full;
  assign pop              = queue_gate_fire;
  assign kept             = count_q - COUNT_W'(pop);
  assign count_next       = kept + COUNT_W'(push);

  always_comb begin
    for (int p = 0; p < QUEUE_DEPTH; p++) begin
      event_next[p] = event_q[p];
      if (pop && (p + 1 < QUEUE_DEPTH)) begin
        event_next[p] = event_q[p+1];
      end
      if (push && (COUNT_W'(p) == kept)) begin
        event_next[p] = entry_queue_event;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      event_q <= '0;
      count_q <= '0;
    end else if (gate_queue_flush) begin
      count_q <= '0;
    end else begin
      if (push || pop) begin
        event_q <= event_next;
      end
      count_q <= count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Head terms
  // ---------------------------------------------------------------------------
  // The open-time terms and the clamp to a pending change are formed as an
  // event enters the head, and again every cycle while it waits there, so
  // that an event can fire in the cycle after the one before it.
  assign pending_next = gate_queue_pending && !(pop && event_q[0].swap);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      close_q <= '0;
      clamp_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        close_q[c].at         <= event_next[0].close[c];
        close_q[c].sec_before <= event_next[0].close[c].sec - 1'b1;
        close_q[c].left_same  <= 34'(event_next[0].close[c].ns) - gate_queue_spread_cycle;
        close_q[c].left_next  <= 34'(event_next[0].close[c].ns) + gate_queue_second_less_spread;
        clamp_q[c]            <= pending_next && !event_next[0].aware && !event_next[0].swap
                                 && (event_next[0].unlimited[c]
                                     || time_ge(event_next[0].close[c], gate_queue_change));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign queue_gate_valid      = (count_q != '0);
  assign queue_gate_event      = event_q[0];
  assign queue_gate_close      = close_q;
  assign queue_gate_clamp      = clamp_q;
  assign queue_gate_fire       = queue_gate_valid && time_ge(now, event_q[0].at);
  assign queue_gate_hold_event = queue_gate_valid && time_ge(now, event_q[0].hold_at)
                                 && ((event_q[0].state.op == OP_HOLD)
                                     || (event_q[0].state.op == OP_RELEASE));

endmodule
