// =============================================================================
// arn_sch_gate_entry.sv : entry prefetch and close-offset pipeline
// =============================================================================

module arn_sch_gate_entry
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  input  logic                              gate_entry_flush,
  input  list_head_t  [1:0]                 gate_entry_heads,
  input  logic        [15:0]                gate_entry_hold_advance,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ptp_time_t                         tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */

  // prepared cycles
  input  cycle_slot_t [1:0]                 cycle_entry_slot,
  input  logic        [1:0]                 cycle_entry_valid,
  input  logic                              cycle_entry_cut,
  output logic                              entry_cycle_release,
  output logic                              entry_cycle_release_slot,

  // running bank
  output logic                              entry_gate_rd_en,
  output logic                              entry_gate_rd_bank,
  output entry_index_t                      entry_gate_rd_addr,
  input  bank_entry_t [1:0]                 gate_entry_rd_data,

  // events to the queue
  input  logic                              queue_entry_full,
  output logic                              entry_queue_valid,
  output gate_event_t                       entry_queue_event
);

  localparam int READ_CW = $clog2(READ_DEPTH + 1);

  typedef struct packed {
    bank_entry_t entry;
    slot_seq_t   seq;
    logic        last;
  } fetched_t;

  typedef struct packed {
    slot_seq_t   seq;
    logic        bank;
    logic        last;
  } read_tag_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  sched_time_t                          now;
  logic                                 advance;

  // horizon of each prepared cycle
  logic        [15:0]                   lead_q;
  time_part_t                           horizon_part_q;
  sched_time_t                          horizon_q;
  time_diff_t  [1:0]                    reach_part_q;
  offset_t     [1:0]                    reach_q;
  logic        [1:0][1:0]               slot_age_q;

  // reads ahead
  slot_seq_t                            read_seq_q;
  entry_index_t                         read_index_q;
  logic                                 read_slot;
  logic                                 read_ok;
  logic                                 read_issue;
  logic                                 read_last;
  logic                                 inflight_q;
  read_tag_t                            inflight_tag_q;
  fetched_t    [READ_DEPTH-1:0]         fetched_q;
  logic        [READ_CW-1:0]            fetched_count_q;
  logic                                 fetched_pop;
  logic                                 fetched_push;
  fetched_t                             fetched_in;

  // entry walk
  slot_seq_t                            walk_seq_q;
  offset_t                              walk_off_q;
  logic                                 walk_skip_q;
  logic                                 walk_fresh_q;
  logic                                 walk_emitted_q;
  logic                                 walk_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  cycle_slot_t                          slot;                // its length is used by the reads
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 slot_ok;
  fetched_t                             head;
  logic                                 head_valid;
  logic                                 head_stale;
  logic                                 skip_now;
  logic                                 in_reach;
  logic                                 take;
  logic                                 zero;
  logic                                 emit;
  logic                                 end_by_skip;
  logic                                 end_by_last;
  offset_t                              walk_next_off;

  // close pipeline
  logic                                 s1_valid_q;
  offset_t                              s1_off_q;
  entry_state_t                         s1_state_q;
  logic                                 s1_swap_q;
  logic                                 s1_aware_q;
  class_mask_t                          s1_to_end_q;
  offset_t     [NUM_CLASSES-1:0]        s1_close_q;
  offset_t                              s1_end_q;
  list_head_t                           s1_head_q;
  sched_time_t                          s1_start_q;

  logic                                 s2_valid_q;
  offset_t                              s2_off_q;
  offset_t                              s2_hold_q;
  entry_state_t                         s2_state_q;
  logic                                 s2_swap_q;
  logic                                 s2_aware_q;
  class_mask_t                          s2_unlimited_q;
  offset_t     [NUM_CLASSES-1:0]        s2_close_q;
  sched_time_t                          s2_start_q;

  logic                                 s3_valid_q;
  offset_sum_t                          s3_at_q;
  offset_sum_t                          s3_hold_q;
  close_off_t  [NUM_CLASSES-1:0]        s3_close_q;
  entry_state_t                         s3_state_q;
  logic                                 s3_swap_q;
  logic                                 s3_aware_q;
  class_mask_t                          s3_unlimited_q;

  logic                                 s4_valid_q;
  offset_fold_t                         s4_at_q;
  offset_fold_t                         s4_hold_q;
  close_off_t  [NUM_CLASSES-1:0]        s4_close_q;
  entry_state_t                         s4_state_q;
  logic                                 s4_swap_q;
  logic                                 s4_aware_q;
  class_mask_t                          s4_unlimited_q;

  logic                                 s5_valid_q;
  gate_event_t                          s5_event_q;

  assign now     = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};
  assign advance = !queue_entry_full;

  // ---------------------------------------------------------------------------
  // Reach of each prepared cycle
  // ---------------------------------------------------------------------------
  // The offset from a cycle's start up to which its entries may be sent,
  // PLAN_LEAD after the time. It is used two cycles after the cycle is
  // prepared, once the pipeline holds its start.
  //
  // The reach is extended by HOLD_ADVANCE, up to HOLD_LEAD, because the list
  // hold of an entry can only act once the entry is in the queue. The cap
  // keeps every entry sent ahead of a change that becomes pending later,
  // which lies at least 602 ns ahead.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lead_q         <= 16'(PLAN_LEAD);
      horizon_part_q <= '0;
      horizon_q      <= '0;
      reach_part_q   <= '0;
      reach_q        <= '0;
      slot_age_q     <= '0;
    end else begin
      lead_q         <= 16'(PLAN_LEAD) + ((gate_entry_hold_advance > 16'(HOLD_LEAD)) ? 16'(HOLD_LEAD)
                                                                                     : gate_entry_hold_advance);
      horizon_part_q <= time_add_start(now, NS_W'(lead_q));
      horizon_q      <= time_add_finish(horizon_part_q);
      for (int s = 0; s < 2; s++) begin
        reach_part_q[s] <= diff_start(horizon_q, cycle_entry_slot[s].start);
        reach_q[s]      <= diff_finish(reach_part_q[s]);
        if (!cycle_entry_valid[s] || gate_entry_flush) begin
          slot_age_q[s] <= '0;
        end else if (slot_age_q[s] != 2'd3) begin
          slot_age_q[s] <= slot_age_q[s] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads ahead
  // ---------------------------------------------------------------------------
  // Entries are read in list order, running on into the next prepared
  // cycle. Room is judged from registers only, so that the RAM enable does
  // not wait for the walk.
  assign read_slot  = read_seq_q[0];
  assign read_ok    = cycle_entry_valid[read_slot] && (cycle_entry_slot[read_slot].seq == read_seq_q);
  assign read_issue = read_ok && !gate_entry_flush
                      && ((READ_CW + 1)'(fetched_count_q) + (READ_CW + 1)'(inflight_q) < (READ_CW + 1)'(READ_DEPTH));
  assign read_last  = (LENGTH_W'(read_index_q) + 1'b1) >= cycle_entry_slot[read_slot].length;

  assign entry_gate_rd_en   = read_issue;
  assign entry_gate_rd_bank = cycle_entry_slot[read_slot].bank;
  assign entry_gate_rd_addr = read_index_q;

  assign fetched_push = inflight_q && !gate_entry_flush;
  assign fetched_in   = '{entry: gate_entry_rd_data[inflight_tag_q.bank],
                          seq:   inflight_tag_q.seq,
                          last:  inflight_tag_q.last};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_seq_q      <= '0;
      read_index_q    <= '0;
      inflight_q      <= 1'b0;
      inflight_tag_q  <= '0;
      fetched_q       <= '0;
      fetched_count_q <= '0;
    end else if (gate_entry_flush) begin
      read_seq_q      <= '0;
      read_index_q    <= '0;
      inflight_q      <= 1'b0;
      fetched_count_q <= '0;
    end else begin
      inflight_q <= read_issue;
      if (read_issue) begin
        inflight_tag_q <= '{seq: read_seq_q, bank: cycle_entry_slot[read_slot].bank, last: read_last};
        if (read_last) begin
          read_seq_q   <= read_seq_q + 1'b1;
          read_index_q <= '0;
        end else begin
          read_index_q <= read_index_q + 1'b1;
        end
      end
      // a cycle cut short drops the rest of its reads
      if (end_by_skip && (read_seq_q == walk_seq_q)) begin
        read_seq_q   <= walk_seq_q + 1'b1;
        read_index_q <= '0;
      end

      // FIFO of fetched entries
      for (int p = 0; p < READ_DEPTH; p++) begin
        if (fetched_pop) begin
          if (p + 1 < READ_DEPTH) begin
            fetched_q[p] <= fetched_q[p+1];
          end
        end
      end
      if (fetched_push) begin
        fetched_q[READ_CW'(fetched_count_q - READ_CW'(fetched_pop))] <= fetched_in;
      end
      fetched_count_q <= fetched_count_q - READ_CW'(fetched_pop) + READ_CW'(fetched_push);
    end
  end

  // ---------------------------------------------------------------------------
  // Entry walk
  // ---------------------------------------------------------------------------
  // The walk sends one entry a cycle while the entry starts within the
  // reach. An entry at or after the end of its cycle ends the cycle, and
  // an interval of 0 is dropped unless it is the last entry, which holds
  // its states to the end of the cycle.
  assign walk_slot     = walk_seq_q[0];
  assign slot          = cycle_entry_slot[walk_slot];
  assign slot_ok       = cycle_entry_valid[walk_slot] && (slot.seq == walk_seq_q);
  assign head          = fetched_q[0];
  assign head_valid    = (fetched_count_q != '0);
  assign head_stale    = head_valid && (head.seq != walk_seq_q);
  assign skip_now      = walk_fresh_q ? (slot.end_off <= 0) : walk_skip_q;
  assign in_reach      = (slot_age_q[walk_slot] >= 2'd2) && (walk_off_q <= reach_q[walk_slot]);
  assign walk_next_off = walk_off_q + OFF_W'(head.entry.entry.interval);

  assign end_by_skip = !cycle_entry_cut && !head_stale && slot_ok && skip_now;
  assign take        = !cycle_entry_cut && !head_stale && slot_ok && !skip_now && head_valid
                       && in_reach && advance;
  assign zero        = (head.entry.entry.interval == '0) && !head.last;
  assign emit        = take && !zero;
  assign end_by_last = take && head.last;
  assign fetched_pop = head_stale || take;

  assign entry_cycle_release      = end_by_skip || end_by_last;
  assign entry_cycle_release_slot = walk_slot;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      walk_seq_q     <= '0;
      walk_off_q     <= '0;
      walk_skip_q    <= 1'b0;
      walk_fresh_q   <= 1'b1;
      walk_emitted_q <= 1'b0;
    end else if (gate_entry_flush) begin
      walk_seq_q     <= '0;
      walk_off_q     <= '0;
      walk_skip_q    <= 1'b0;
      walk_fresh_q   <= 1'b1;
      walk_emitted_q <= 1'b0;
    end else if (cycle_entry_cut) begin
      // the end of the cycle moved earlier
      walk_skip_q <= !walk_fresh_q && (walk_off_q >= slot.end_off);
    end else if (end_by_skip || end_by_last) begin
      walk_seq_q     <= walk_seq_q + 1'b1;
      walk_off_q     <= '0;
      walk_skip_q    <= 1'b0;
      walk_fresh_q   <= 1'b1;
      walk_emitted_q <= 1'b0;
    end else if (take) begin
      walk_off_q     <= walk_next_off;
      walk_skip_q    <= walk_next_off >= slot.end_off;
      walk_fresh_q   <= 1'b0;
      walk_emitted_q <= walk_emitted_q || emit;
    end
  end

  // ---------------------------------------------------------------------------
  // Close offsets
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_valid_q  <= 1'b0;
      s1_off_q    <= '0;
      s1_state_q  <= '0;
      s1_swap_q   <= 1'b0;
      s1_aware_q  <= 1'b0;
      s1_to_end_q <= '0;
      s1_close_q  <= '0;
      s1_end_q    <= '0;
      s1_head_q   <= '0;
      s1_start_q  <= '0;
    end else if (gate_entry_flush) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= emit;
      if (emit) begin
        s1_off_q    <= walk_off_q;
        s1_state_q  <= head.entry.entry.state;
        s1_swap_q   <= slot.swap_start && !walk_emitted_q;
        s1_aware_q  <= slot.swap_end;
        s1_to_end_q <= head.entry.to_end;
        s1_end_q    <= slot.end_off;
        s1_head_q   <= gate_entry_heads[slot.bank ^ slot.swap_end];
        s1_start_q  <= slot.start;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          s1_close_q[c] <= walk_off_q + OFF_W'(head.entry.follow[c]);
        end
      end
    end
  end

  // A class open past the end of the cycle closes in the list of the next
  // cycle, after the open time that follows its entry 0.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_valid_q     <= 1'b0;
      s2_off_q       <= '0;
      s2_hold_q      <= '0;
      s2_state_q     <= '0;
      s2_swap_q      <= 1'b0;
      s2_aware_q     <= 1'b0;
      s2_unlimited_q <= '0;
      s2_close_q     <= '0;
      s2_start_q     <= '0;
    end else if (gate_entry_flush) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
      s2_off_q   <= s1_off_q;
      s2_hold_q  <= s1_off_q - OFF_W'(gate_entry_hold_advance);
      s2_state_q <= s1_state_q;
      s2_swap_q  <= s1_swap_q;
      s2_aware_q <= s1_aware_q;
      s2_start_q <= s1_start_q;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        s2_close_q[c]     <= s1_close_q[c];
        s2_unlimited_q[c] <= 1'b0;
        if (s1_to_end_q[c] || (s1_close_q[c] >= s1_end_q)) begin
          s2_close_q[c]     <= s1_head_q.gates[c] ? s1_end_q + OFF_W'(s1_head_q.follow[c]) : s1_end_q;
          s2_unlimited_q[c] <= s1_head_q.gates[c] && s1_head_q.unlimited[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event times and closes after the event
  // ---------------------------------------------------------------------------
  // A close lies less than a cycle time plus its extension and one open
  // time after its entry, so below 3 s.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s3_valid_q     <= 1'b0;
      s3_at_q        <= '0;
      s3_hold_q      <= '0;
      s3_close_q     <= '0;
      s3_state_q     <= '0;
      s3_swap_q      <= 1'b0;
      s3_aware_q     <= 1'b0;
      s3_unlimited_q <= '0;
      s4_valid_q     <= 1'b0;
      s4_at_q        <= '0;
      s4_hold_q      <= '0;
      s4_close_q     <= '0;
      s4_state_q     <= '0;
      s4_swap_q      <= 1'b0;
      s4_aware_q     <= 1'b0;
      s4_unlimited_q <= '0;
      s5_valid_q     <= 1'b0;
      s5_event_q     <= '0;
    end else if (gate_entry_flush) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q     <= s2_valid_q;
      s3_at_q        <= offset_add(s2_start_q, s2_off_q);
      s3_hold_q      <= offset_add(s2_start_q, s2_hold_q);
      s3_state_q     <= s2_state_q;
      s3_swap_q      <= s2_swap_q;
      s3_aware_q     <= s2_aware_q;
      s3_unlimited_q <= s2_unlimited_q;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        s3_close_q[c] <= CLOSE_W'(s2_close_q[c] - s2_off_q);
      end

      s4_valid_q     <= s3_valid_q;
      s4_at_q        <= offset_fold(s3_at_q);
      s4_hold_q      <= offset_fold(s3_hold_q);
      s4_state_q     <= s3_state_q;
      s4_swap_q      <= s3_swap_q;
      s4_aware_q     <= s3_aware_q;
      s4_unlimited_q <= s3_unlimited_q;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        s4_close_q[c] <= s3_close_q[c];
      end

      s5_valid_q                <= s4_valid_q;
      s5_event_q.at             <= offset_finish(s4_at_q);
      s5_event_q.hold_at        <= offset_finish(s4_hold_q);
      s5_event_q.state          <= s4_state_q;
      s5_event_q.swap           <= s4_swap_q;
      s5_event_q.aware          <= s4_aware_q;
      s5_event_q.unlimited      <= s4_unlimited_q;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        s5_event_q.close[c] <= s4_close_q[c];
      end
    end
  end

  assign entry_queue_valid = s5_valid_q;
  assign entry_queue_event = s5_event_q;

endmodule
