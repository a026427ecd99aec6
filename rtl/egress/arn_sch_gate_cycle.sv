// =============================================================================
// arn_sch_gate_cycle.sv : cycle planner of the gate control engine
// =============================================================================

module arn_sch_gate_cycle
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
(
  input  logic                        core_clk,
  input  logic                        core_rst_n,

  input  logic                        gate_cycle_flush,
  input  logic                        gate_cycle_seed,
  input  sched_time_t                 gate_cycle_seed_start,
  input  logic                        gate_cycle_seed_bank,
  input  logic                        gate_cycle_seed_swap,
  input  schedule_t   [1:0]           gate_cycle_sched,
  input  logic                        gate_cycle_pending,
  input  logic                        gate_cycle_change_load,
  input  sched_time_t                 gate_cycle_change,
  input  logic                        gate_cycle_swap_fired,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ptp_time_t                   tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic                        entry_cycle_release,
  input  logic                        entry_cycle_release_slot,

  output cycle_slot_t [1:0]           cycle_entry_slot,
  output logic        [1:0]           cycle_entry_valid,
  output logic                        cycle_entry_cut,
  output logic                        cycle_gate_idle,
  output logic                        cycle_gate_swap_planned,
  output logic                        cycle_gate_planning
);

  localparam int SETTLED = 2;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  sched_time_t                now;

  // start of the next cycle to prepare
  logic                       start_valid_q;
  sched_time_t                start_q;
  logic                       start_bank_q;
  logic                       start_swap_q;
  logic        [1:0]          age_q;
  logic                       settled;

  // end of the last prepared cycle, the next start
  logic        [1:0]          conv_valid_q;
  offset_sum_t                conv_sum_q;
  offset_fold_t               conv_fold_q;
  logic        [1:0]          conv_bank_q;
  logic        [1:0]          conv_swap_q;

  // change against the next start, and the planning horizon
  time_diff_t                 diff_part_q;
  offset_t                    diff_q;
  time_part_t                 horizon_part_q;
  sched_time_t                horizon_q;
  logic                       ahead_q;
  offset_t     [1:0]          stretch_q;

  // prepared cycles
  cycle_slot_t [1:0]          slot_q;
  logic        [1:0]          slot_valid_q;
  slot_seq_t                  seq_q;
  logic                       last_slot;
  logic                       swap_planned_q;
  logic                       pending_open;
  logic                       cut;
  logic                       decide;
  logic                       swap_end;
  offset_t                    end_off;
  logic                       cut_q;

  assign now = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};

  // ---------------------------------------------------------------------------
  // Horizon and change distance
  // ---------------------------------------------------------------------------
  // A cycle is prepared only once its start is within PLAN_LEAD of the
  // time. A commit places its change at least START_MARGIN ahead, so no
  // prepared cycle starts at or after a change that becomes pending later.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      horizon_part_q <= '0;
      horizon_q      <= '0;
      ahead_q        <= 1'b0;
      diff_part_q    <= '0;
      diff_q         <= '0;
      stretch_q      <= '0;
    end else begin
      horizon_part_q <= time_add_start(now, NS_W'(PLAN_LEAD));
      horizon_q      <= time_add_finish(horizon_part_q);
      ahead_q        <= time_ge(horizon_q, start_q);
      diff_part_q    <= diff_start(gate_cycle_change, start_q);
      diff_q         <= diff_finish(diff_part_q);
      for (int b = 0; b < 2; b++) begin
        stretch_q[b] <= OFF_W'(gate_cycle_sched[b].cycle) + OFF_W'(gate_cycle_sched[b].extension);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  assign pending_open = gate_cycle_pending && !swap_planned_q;
  assign settled      = start_valid_q && (age_q == 2'(SETTLED));
  assign last_slot    = !seq_q[0];

  // A change at or before the next start falls in the cycle already
  // prepared, which is cut there. The entries of that cycle already sent
  // lie before the change.
  assign cut      = settled && pending_open && (diff_q <= 0);
  assign swap_end = pending_open && (diff_q <= stretch_q[start_bank_q]);
  assign end_off  = swap_end ? diff_q : OFF_W'(gate_cycle_sched[start_bank_q].cycle);
  assign decide   = settled && !cut && ahead_q && !slot_valid_q[seq_q[0]];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_valid_q  <= 1'b0;
      start_q        <= '0;
      start_bank_q   <= 1'b0;
      start_swap_q   <= 1'b0;
      age_q          <= '0;
      conv_valid_q   <= '0;
      conv_sum_q     <= '0;
      conv_fold_q    <= '0;
      conv_bank_q    <= '0;
      conv_swap_q    <= '0;
      slot_q         <= '0;
      slot_valid_q   <= '0;
      seq_q          <= '0;
      swap_planned_q <= 1'b0;
      cut_q          <= 1'b0;
    end else if (gate_cycle_flush) begin
      start_valid_q  <= 1'b0;
      conv_valid_q   <= '0;
      slot_valid_q   <= '0;
      seq_q          <= '0;
      swap_planned_q <= 1'b0;
      cut_q          <= 1'b0;
    end else begin
      cut_q <= cut;

      // settling of the change distance
      if (gate_cycle_change_load) begin
        age_q <= '0;
      end else if (age_q != 2'(SETTLED)) begin
        age_q <= age_q + 1'b1;
      end

      // seed, cut or the end of the prepared cycle
      if (gate_cycle_seed) begin
        start_valid_q  <= 1'b1;
        start_q        <= gate_cycle_seed_start;
        start_bank_q   <= gate_cycle_seed_bank;
        start_swap_q   <= gate_cycle_seed_swap;
        age_q          <= '0;
        swap_planned_q <= gate_cycle_seed_swap;
      end else if (cut) begin
        start_q        <= gate_cycle_change;
        start_bank_q   <= !start_bank_q;
        start_swap_q   <= 1'b1;
        age_q          <= '0;
        swap_planned_q <= 1'b1;
        if (slot_valid_q[last_slot]) begin
          slot_q[last_slot].end_off  <= slot_q[last_slot].end_off + diff_q;
          slot_q[last_slot].swap_end <= 1'b1;
        end
      end else if (decide) begin
        start_valid_q            <= 1'b0;
        slot_valid_q[seq_q[0]]   <= 1'b1;
        slot_q[seq_q[0]]         <= '{start:      start_q,
                                      end_off:    end_off,
                                      swap_start: start_swap_q,
                                      swap_end:   swap_end,
                                      bank:       start_bank_q,
                                      length:     gate_cycle_sched[start_bank_q].length,
                                      seq:        seq_q};
        seq_q                    <= seq_q + 1'b1;
        conv_sum_q               <= offset_add(start_q, end_off);
        conv_bank_q[0]           <= start_bank_q ^ swap_end;
        conv_swap_q[0]           <= swap_end;
        if (swap_end) begin
          swap_planned_q <= 1'b1;
        end
      end else if (conv_valid_q[1]) begin
        start_valid_q <= 1'b1;
        start_q       <= offset_finish(conv_fold_q);
        start_bank_q  <= conv_bank_q[1];
        start_swap_q  <= conv_swap_q[1];
        age_q         <= '0;
      end

      conv_valid_q <= {conv_valid_q[0], decide};
      if (conv_valid_q[0]) begin
        conv_fold_q    <= offset_fold(conv_sum_q);
        conv_bank_q[1] <= conv_bank_q[0];
        conv_swap_q[1] <= conv_swap_q[0];
      end

      if (gate_cycle_swap_fired) begin
        swap_planned_q <= 1'b0;
      end
      if (entry_cycle_release) begin
        slot_valid_q[entry_cycle_release_slot] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cycle_entry_slot        = slot_q;
  assign cycle_entry_valid       = slot_valid_q;
  assign cycle_entry_cut         = cut_q;
  assign cycle_gate_idle         = !start_valid_q && (conv_valid_q == '0) && (slot_valid_q == '0);
  assign cycle_gate_swap_planned = swap_planned_q;
  assign cycle_gate_planning     = decide || cut || cut_q;

endmodule
