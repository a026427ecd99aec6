// =============================================================================
// arn_sch_gate_compliance_checker.sv : no preemptable byte past a close or guard
// =============================================================================

module arn_sch_gate_compliance_checker
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input logic                          core_clk,
  input logic                          core_rst_n,
  // The fraction of the time base is below every comparison.
  /* verilator lint_off UNUSEDSIGNAL */
  input ptp_time_t                     tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                          tb_discontinuity,
  input logic                          gate_running,
  input logic                          gate_resync,
  input class_mask_t                   gate_states,
  input logic [15:0]                   min_latency,
  input logic [15:0]                   guard_band,
  input logic [BYTE_TIME_W-1:0]        byte_time,
  input logic                          sch_qm_deq_valid,
  input tclass_t                       sch_qm_deq_class,
  input logic                          sch_qm_deq_pmac,
  input logic                          sch_qm_deq_discard,
  input logic                          qm_sch_deq_ready,
  input logic                          mac_sch_pmac_busy,
  input frame_len_t                    mac_sch_pmac_sent,
  input pmac_ended_t                   mac_sch_pmac_ended,
  input logic                          mac_sch_pmac_flush
);

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  // The progress report lags the pins by up to 64 ns.
  localparam longint REPORT_LAG_NS = 64;
  localparam int     FRAMES        = 16;

  // ---------------------------------------------------------------------------
  // Time and the edges of the gate register
  // ---------------------------------------------------------------------------
  // The register shows the state at E(n) = T(n) + MIN_LATENCY. A close it
  // shows in cycle m is at the pins by T(m) + MIN_LATENCY. Closes are
  // forgotten while no list runs and around a time step, because the gates
  // then change without the lead.
  longint                           now_ns;
  longint                           now_q;
  class_mask_t                      states_q;
  logic        [NUM_CLASSES-1:0]    edges_seen_q;
  longint                           close_edge_q [NUM_CLASSES];

  assign now_ns = longint'(tb_ptp_time.sec) * longint'(NS_PER_SEC) + longint'(tb_ptp_time.ns);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      now_q        <= '0;
      states_q     <= '1;
      edges_seen_q <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        close_edge_q[c] <= '0;
      end
    end else begin
      now_q    <= now_ns;
      states_q <= gate_states;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!gate_running || gate_resync || tb_discontinuity) begin
          edges_seen_q[c] <= 1'b0;
        end else if (states_q[c] && !gate_states[c]) begin
          close_edge_q[c] <= now_ns;
          edges_seen_q[c] <= 1'b1;
        end
      end
    end
  end

  // A class whose register is still closed stays closed at the pins until
  // at least T(n) + MIN_LATENCY, so only the start of the close matters.
  function automatic logic pins_closed(tclass_t c, longint from_ns);
    return edges_seen_q[c] && !states_q[c] && !gate_states[c]
           && (close_edge_q[c] + longint'(min_latency) <= from_ns);
  endfunction

  // ---------------------------------------------------------------------------
  // Class of the oldest preemptable frame in the MAC
  // ---------------------------------------------------------------------------
  // Every preemptable pick is recorded and the ended count of the report
  // retires as many, so the oldest entry is the frame that busy and sent
  // describe.
  localparam int LEVEL_W = $clog2(FRAMES) + 1;

  tclass_t                          frames_q [FRAMES];
  logic        [LEVEL_W-1:0]        level_q;
  logic                             busy_q;
  frame_len_t                       sent_q;
  pmac_ended_t                      ended_q;
  pmac_ended_t                      ended_step;
  logic        [LEVEL_W-1:0]        retire;
  logic                             push;

  assign push       = sch_qm_deq_valid && qm_sch_deq_ready && sch_qm_deq_pmac && !sch_qm_deq_discard
                      && !mac_sch_pmac_flush;
  assign ended_step = mac_sch_pmac_ended - ended_q;
  assign retire     = (LEVEL_W'(ended_step) > level_q) ? level_q : LEVEL_W'(ended_step);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      level_q <= '0;
      busy_q  <= 1'b0;
      sent_q  <= '0;
      ended_q <= '0;
      for (int i = 0; i < FRAMES; i++) begin
        frames_q[i] <= '0;
      end
    end else begin
      automatic logic [LEVEL_W-1:0] level = level_q - retire;
      busy_q  <= mac_sch_pmac_busy;
      sent_q  <= mac_sch_pmac_sent;
      ended_q <= mac_sch_pmac_ended;
      for (int i = 0; i < FRAMES; i++) begin
        if (i + int'(retire) < FRAMES) begin
          frames_q[i] <= frames_q[i+int'(retire)];
        end
      end
      if (push && (level < LEVEL_W'(FRAMES))) begin
        frames_q[level[LEVEL_W-2:0]] <= sch_qm_deq_class;
        level = level + 1'b1;
      end
      level_q <= mac_sch_pmac_flush ? '0 : level;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A byte counted between two reports left the pins at most the report lag
  // before the earlier one, so the close of its gate at the pins must lie
  // more than GUARD_BAND byte times after that point.
  logic   progress;
  longint guard_ns;

  assign guard_ns = (longint'(guard_band) * longint'(byte_time)) >>> FRAC_W;

  assign progress = busy_q && mac_sch_pmac_busy && (mac_sch_pmac_ended == ended_q)
                    && (mac_sch_pmac_sent > sent_q) && (level_q != '0) && !mac_sch_pmac_flush;

  a_pmac_byte_in_gate :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    progress |-> !pins_closed(frames_q[0], now_q - REPORT_LAG_NS + guard_ns))
  else $error("preemptable byte sent while its gate or its guard band was closed at the pins");

  a_pmac_frames_tracked :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    push |-> (level_q - retire < LEVEL_W'(FRAMES)))
  else $error("more preemptable frames picked than the MAC can hold");

  c_pmac_after_close :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
    progress && edges_seen_q[frames_q[0]] && !gate_states[frames_q[0]]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
