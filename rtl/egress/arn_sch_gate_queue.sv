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
  input  logic                               gate_queue_change_load,
  input  logic signed [33:0]                 gate_queue_spread_cycle,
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
  output close_off_t  [RING-1:0][NUM_CLASSES-1:0] queue_gate_ring_close,
  output offset_t     [RING-1:0]             queue_gate_ring_elapsed,
  output step_t                              queue_gate_step,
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
  sched_time_t                                 now_q;
  step_t                                       step_q;
  rel_terms_t                                  elapsed_terms_q;
  rel_terms_t                                  ahead_terms_q;
  offset_t                                     change_ahead_q;
  gate_event_t [RING-1:0]                      event_q;
  logic        [RING-1:0]                      write_now;
  offset_t                                     entry_elapsed;
  offset_t     [RING-1:0]                      elapsed_q;
  logic signed [LEFT_W-1:0]                    change_rel [RING];
  class_mask_t [RING-1:0]                      clamp_q;
  logic        [PTR_W-1:0]                     active_q;
  logic        [COUNT_W-1:0]                   count_q;
  logic        [PTR_W-1:0]                     read_q;
  logic        [PTR_W-1:0]                     write_q;
  logic        [RING-1:0]                      write_slot_q;
  logic                                        full_q;
  logic                                        change_loaded_q;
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
  // pointers, and the event that fired is read where it stands. The ring
  // slot being written is also kept one-hot and the full flag registered,
  // so that the time since an event can be formed as it is written.
  assign queue_entry_full = (count_q == COUNT_W'(QUEUE_DEPTH));
  assign push             = entry_queue_valid && !queue_entry_full;
  assign second           = read_q + 1'b1;
  assign pop              = {1'b0, queue_gate_fire} + {1'b0, fire_second};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      event_q      <= '0;
      count_q      <= '0;
      read_q       <= '0;
      write_q      <= '0;
      write_slot_q <= RING'(1);
      full_q       <= 1'b0;
      active_q     <= '0;
    end else if (gate_queue_flush) begin
      count_q      <= '0;
      read_q       <= '0;
      write_q      <= '0;
      write_slot_q <= RING'(1);
      full_q       <= 1'b0;
    end else begin
      if (queue_gate_fire) begin
        active_q <= fire_second ? second : read_q;
      end
      if (push) begin
        event_q[write_q] <= entry_queue_event;
        write_q          <= write_q + 1'b1;
        write_slot_q     <= {write_slot_q[RING-2:0], write_slot_q[RING-1]};
      end
      read_q  <= read_q + PTR_W'(pop);
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      full_q  <= (count_q + COUNT_W'(push) - COUNT_W'(pop)) == COUNT_W'(QUEUE_DEPTH);
    end
  end

  // ---------------------------------------------------------------------------
  // Time since each event
  // ---------------------------------------------------------------------------
  // The time is taken registered, so the time since an event trails the
  // open time by one core cycle, and the open time adds the step of the
  // time base in that cycle. The step is exact modulo 512 ns because a
  // second is a multiple of 512 ns. The time since an event is formed as
  // the event is written, so that it can fire in the next cycle, and then
  // advanced by the step in every cycle. It stops once past every close. A
  // time step leaves it wrong, but the queue is flushed and the gates stay
  // closed until the next event fires.
  always_comb begin
    for (int p = 0; p < RING; p++) begin
      write_now[p] = entry_queue_valid && !full_q && write_slot_q[p];
    end
  end

  assign entry_elapsed = time_rel(now_q, entry_queue_event.at, elapsed_terms_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      now_q           <= '0;
      step_q          <= '0;
      elapsed_terms_q <= '0;
      ahead_terms_q   <= '0;
      change_ahead_q  <= '0;
      elapsed_q       <= '0;
      change_loaded_q <= 1'b0;
    end else begin
      change_loaded_q <= gate_queue_change_load;
      now_q           <= now;
      step_q          <= now.ns[TIME_STEP_W-1:0] - now_q.ns[TIME_STEP_W-1:0];
      for (int k = 0; k < REL_CASES; k++) begin
        elapsed_terms_q[k] <= OFF_W'((longint'(k) - 1) * NS_PER_SEC) + gate_queue_spread_cycle;
        ahead_terms_q[k]   <= OFF_W'((longint'(k) - 1) * NS_PER_SEC) - gate_queue_spread_cycle;
      end
      change_ahead_q  <= time_rel(gate_queue_change, now_q, ahead_terms_q);
      for (int p = 0; p < RING; p++) begin
        if (write_now[p]) begin
          elapsed_q[p] <= entry_elapsed;
        end else if (elapsed_q[p][OFF_W-1:OFF_W-2] != 2'b01) begin
          elapsed_q[p] <= elapsed_q[p] + OFF_W'(step_q);
        end
      end
    end
  end

  // The change after each event, from the change ahead of the time and the
  // time since the event, both taken against the same registered time.
  always_comb begin
    for (int p = 0; p < RING; p++) begin
      change_rel[p] = LEFT_W'(change_ahead_q) + LEFT_W'(offset_t'(elapsed_q[p]));
    end
  end

  // ---------------------------------------------------------------------------
  // Clamp to a pending change
  // ---------------------------------------------------------------------------
  // Formed for every entry in every cycle, the one that fired included, so
  // that an event can fire in the cycle after the one before it. The clamp
  // holds for one cycle after the change time loads, until the change ahead
  // of the time follows.
  assign pending_next = gate_queue_pending
                        && !(queue_gate_fire && event_q[read_q].swap)
                        && !(fire_second && event_q[second].swap);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      clamp_q <= '0;
    end else if (!change_loaded_q) begin
      for (int p = 0; p < RING; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          clamp_q[p][c] <= pending_next && !event_q[p].aware && !event_q[p].swap
                           && (event_q[p].unlimited[c]
                               || (LEFT_W'(signed'({1'b0, event_q[p].close[c]})) >= change_rel[p]));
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
  for (genvar p = 0; p < RING; p++) begin : g_ring_close
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign queue_gate_ring_close[p][c] = event_q[p].close[c];
    end
  end
  assign queue_gate_ring_elapsed     = elapsed_q;
  assign queue_gate_step             = step_q;
  assign queue_gate_ring_clamp       = clamp_q;
  assign queue_gate_read             = read_q;
  assign queue_gate_second           = second;
  assign queue_gate_active           = active_q;
  assign queue_gate_active_unlimited = event_q[active_q].unlimited;
  assign queue_gate_hold_event = queue_gate_valid && time_ge(now, event_q[read_q].hold_at)
                                 && ((event_q[read_q].state.op == OP_HOLD)
                                     || (event_q[read_q].state.op == OP_RELEASE));

endmodule
