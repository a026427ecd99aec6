// =============================================================================
// arn_sch_gate_queue.sv : queue of prepared gate events
// =============================================================================

module arn_sch_gate_queue
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
(
  input  logic                               core_clk,
  input  logic                               core_rst_n,

  input  logic                               gate_queue_flush,
  input  logic                               gate_queue_pending,
  input  sched_time_t                        gate_queue_change,
  input  logic signed [33:0]                 gate_queue_spread_cycle,
  input  logic signed [33:0]                 gate_queue_second_less_spread,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ptp_time_t                          tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic                               entry_queue_valid,
  input  gate_event_t                        entry_queue_event,
  output logic                               queue_entry_full,

  // next two events
  output logic                               queue_gate_valid,
  output gate_event_t [1:0]                  queue_gate_event,
  output logic                               queue_gate_fire,
  output logic                               queue_gate_skip,
  output logic                               queue_gate_hold_event,

  // every event held, and where the next two and the one that fired last are
  output close_t      [RING-1:0][NUM_CLASSES-1:0] queue_gate_ring_close,
  output class_mask_t [RING-1:0]             queue_gate_ring_clamp,
  output ring_index_t                        queue_gate_read,
  output ring_index_t                        queue_gate_second,
  output ring_index_t                        queue_gate_active,
  output class_mask_t                        queue_gate_active_unlimited
);

  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int PTR_W   = RING_W;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  sched_time_t                                 now;
  gate_event_t [RING-1:0]                      event_q;
  close_t      [RING-1:0][NUM_CLASSES-1:0]     close_q;
  class_mask_t [RING-1:0]                      clamp_q;
  logic        [PTR_W-1:0]                     active_q;
  logic        [COUNT_W-1:0]                   count_q;
  logic        [PTR_W-1:0]                     read_q;
  logic        [PTR_W-1:0]                     write_q;
  logic        [PTR_W-1:0]                     second;
  logic                                        push;
  logic                                        fire_second;
  logic        [1:0]                           pop;
  logic                                        pending_next;

  assign now = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};

  // ---------------------------------------------------------------------------
  // Ring of events
  // ---------------------------------------------------------------------------
  // Entries stay where they are written, so the time comparison only moves
  // pointers, and the event that fired is read where it stands. The
  // open-time terms are formed as an event is written.
  assign queue_entry_full = (count_q == COUNT_W'(QUEUE_DEPTH));
  assign push             = entry_queue_valid && !queue_entry_full;
  assign second           = read_q + 1'b1;
  assign pop              = {1'b0, queue_gate_fire} + {1'b0, fire_second};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      event_q <= '0;
      close_q <= '0;
      count_q  <= '0;
      read_q   <= '0;
      write_q  <= '0;
      active_q <= '0;
    end else if (gate_queue_flush) begin
      count_q <= '0;
      read_q  <= '0;
      write_q <= '0;
    end else begin
      if (queue_gate_fire) begin
        active_q <= fire_second ? second : read_q;
      end
      if (push) begin
        event_q[write_q] <= entry_queue_event;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          close_q[write_q][c].at        <= entry_queue_event.close[c];
          close_q[write_q][c].left_same <= 34'(entry_queue_event.close[c].ns) - gate_queue_spread_cycle;
          close_q[write_q][c].left_next <= 34'(entry_queue_event.close[c].ns) + gate_queue_second_less_spread;
        end
        write_q <= write_q + 1'b1;
      end
      read_q  <= read_q + PTR_W'(pop);
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Clamp to a pending change
  // ---------------------------------------------------------------------------
  // Formed for every entry in every cycle, the one that fired included, so
  // that an event can fire in the cycle after the one before it.
  assign pending_next = gate_queue_pending
                        && !(queue_gate_fire && event_q[read_q].swap)
                        && !(fire_second && event_q[second].swap);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      clamp_q <= '0;
    end else begin
      for (int p = 0; p < RING; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          clamp_q[p][c] <= pending_next && !event_q[p].aware && !event_q[p].swap
                           && (event_q[p].unlimited[c] || time_ge(close_q[p][c].at, gate_queue_change));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Firing
  // ---------------------------------------------------------------------------
  // An event due in the same cycle as the one before it replaces it, which
  // never shows. This happens where a change cuts an entry to less than one
  // core period.
  assign queue_gate_valid      = (count_q != '0);
  assign queue_gate_fire       = queue_gate_valid && time_ge(now, event_q[read_q].at);
  assign fire_second           = queue_gate_fire && (count_q >= COUNT_W'(2))
                                 && time_ge(now, event_q[second].at);
  assign queue_gate_skip       = fire_second;
  assign queue_gate_event      = {event_q[second], event_q[read_q]};
  assign queue_gate_ring_close       = close_q;
  assign queue_gate_ring_clamp       = clamp_q;
  assign queue_gate_read             = read_q;
  assign queue_gate_second           = second;
  assign queue_gate_active           = active_q;
  assign queue_gate_active_unlimited = event_q[active_q].unlimited;
  assign queue_gate_hold_event = queue_gate_valid && time_ge(now, event_q[read_q].hold_at)
                                 && ((event_q[read_q].state.op == OP_HOLD)
                                     || (event_q[read_q].state.op == OP_RELEASE));

endmodule
