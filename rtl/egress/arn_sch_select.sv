// =============================================================================
// arn_sch_select.sv : eligibility, class selection and dequeue request
// =============================================================================

module arn_sch_select
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input  logic                                    core_clk,
  input  logic                                    core_rst_n,

  // configuration and gate state
  input  sch_config_t                             regs_sel_config,
  input  class_mask_t                             gate_sel_open,
  input  open_ns_t    [NUM_CLASSES-1:0]           gate_sel_open_ns,
  input  class_mask_t                             gate_sel_unlimited,
  input  logic                                    mac_sch_preempt_active,
  input  logic        [1:0]                       mac_sch_add_frag_size,
  input  logic                                    hold_sel_pmac_stop,

  // queue heads and dequeue
  input  logic        [NUM_CLASSES-1:0]           qm_sch_head_valid,
  input  frame_len_t  [NUM_CLASSES-1:0]           qm_sch_head_len,
  output logic                                    sch_qm_deq_valid,
  output tclass_t                                 sch_qm_deq_class,
  output logic                                    sch_qm_deq_pmac,
  output logic                                    sch_qm_deq_discard,
  input  logic                                    qm_sch_deq_ready,
  input  logic        [1:0]                       bm_sch_job_done,
  output logic                                    sch_mgmt_sdu_drop,

  // status
  output credit_t     [NUM_CLASSES-1:0]           sel_regs_credit,
  output deficit_t    [NUM_CLASSES-1:0]           sel_regs_deficit,
  output logic        [1:0][1:0]                  sel_regs_jobs,
  output logic        [15:0]                      sel_regs_owed
);

  localparam int EXPRESS = 0;
  localparam int PMAC    = 1;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // line model
  logic        [OWED_W-1:0]               owed_q       [2];
  logic        [OWED_W-1:0]               owed_added   [2];
  logic        [1:0]                      owed_drain;
  logic        [16:0]                     owed_sum;
  logic        [15:0]                     owed_cut;
  logic        [15:0]                     owed_total_q;
  logic        [15:0]                     owed_express_q;
  logic        [15:0]                     owed_lead_q;
  logic        [15:0]                     owed_lead_cut;
  logic        [15:0]                     lead_bytes_q;
  logic        [15:0]                     cut_bytes_q;
  frame_len_t                             preempt_fit_q;
  logic                                   charge_pmac_q;

  // jobs and request
  logic        [1:0][1:0]                 jobs_q;
  logic        [1:0]                      chan_room;
  logic                                   handshake;
  logic        [2:0]                      settle_q;
  logic                                   select_idle;

  // eligibility, registered
  logic        [NUM_CLASSES-1:0]          class_pmac;
  logic        [NUM_CLASSES-1:0]          credit_ok;
  credit_t     [NUM_CLASSES-1:0]          credit;
  logic        [NUM_CLASSES-1:0]          fit;
  frame_len_t  [NUM_CLASSES-1:0]          fit_len;
  logic        [FIT_SUM_W-1:0]            fit_sum_q    [NUM_CLASSES];
  logic        [FIT_SUM_W+BYTE_TIME_W-1:0] fit_product [NUM_CLASSES];
  logic        [FIT_NS_W-1:0]             fit_ns_q     [NUM_CLASSES];
  logic        [NUM_CLASSES-1:0]          fit_head_q   [2];
  logic        [NUM_CLASSES-1:0]          oversize;
  logic        [NUM_CLASSES-1:0]          base_ok;
  logic        [NUM_CLASSES-1:0]          strict_ready_q;
  logic        [NUM_CLASSES-1:0]          best_ready_q;
  logic        [NUM_CLASSES-1:0]          discard_ready_q;
  logic        [1:0]                      near_free_q;

  // selection
  logic        [NUM_CLASSES-1:0]          sel_set      [2];
  logic        [NUM_CLASSES-1:0]          sel_strict   [2];
  logic        [NUM_CLASSES-1:0]          sel_best     [2];
  tclass_t     [1:0]                      ring_q;
  tclass_t     [1:0]                      ring_next;
  logic        [1:0]                      ring_send;
  logic        [1:0]                      ring_advance;
  deficit_t    [NUM_CLASSES-1:0]          deficit_q;
  logic                                   pick_valid;
  tclass_t                                pick_class;
  logic                                   pick_discard;
  logic                                   pick_charge;
  logic                                   advance_valid;
  logic                                   advance_ring;
  logic                                   charge_q;
  tclass_t                                charge_class_q;
  frame_len_t                             charge_len_q;
  logic        [WIRE_W-1:0]               charge_wire_q;
  logic        [NUM_CLASSES-1:0]          backlog;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic tclass_t highest(logic [NUM_CLASSES-1:0] mask);
    tclass_t c = '0;
    for (int i = 0; i < NUM_CLASSES; i++) begin
      if (mask[i]) begin
        c = tclass_t'(i);
      end
    end
    return c;
  endfunction

  // first set bit after start, wrapping round to start itself last
  function automatic tclass_t next_after(logic [NUM_CLASSES-1:0] mask, tclass_t start);
    logic [2*NUM_CLASSES-1:0] doubled;
    logic [2*NUM_CLASSES-1:0] upper;
    logic [2*NUM_CLASSES-1:0] first;
    tclass_t                  c;
    doubled = {mask, mask};
    upper   = doubled & ({(2*NUM_CLASSES){1'b1}} << (32'(start) + 1));
    first   = upper & (~upper + 1'b1);
    c       = '0;
    for (int i = 0; i < 2 * NUM_CLASSES; i++) begin
      if (first[i]) begin
        c = tclass_t'(i % NUM_CLASSES);
      end
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Line model
  // ---------------------------------------------------------------------------
  // Bytes owed to the line by frames already selected, per channel, drained
  // at line rate. The express bytes drain first. The preemptable bytes drain
  // once no express byte is owed, a cycle late at most, and stand still while
  // the MAC merge sublayer holds them.
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      owed_added[ch] = (charge_q && (charge_pmac_q == ch[0]))
                       ? OWED_W'({charge_wire_q, FRAC_W'(0)}) : '0;
    end
    owed_drain[EXPRESS] = 1'b1;
    owed_drain[PMAC]    = (owed_q[EXPRESS] == '0) && !(mac_sch_preempt_active && hold_sel_pmac_stop);
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owed_q[EXPRESS] <= '0;
      owed_q[PMAC]    <= '0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (owed_drain[ch] && (owed_q[ch] != '0)) begin
          owed_q[ch] <= ((owed_q[ch] > OWED_W'(regs_sel_config.line_rate))
                         ? owed_q[ch] - OWED_W'(regs_sel_config.line_rate) : '0) + owed_added[ch];
        end else if (owed_added[ch] != '0) begin
          owed_q[ch] <= owed_q[ch] + owed_added[ch];
        end
      end
    end
  end

  // With preemption in use an express frame waits for the preemptable frame
  // on the line only up to its first permitted cut, so the express view
  // counts at most that part of the preemptable bytes.
  assign owed_sum = 17'(owed_q[EXPRESS][OWED_W-1:FRAC_W]) + 17'(owed_q[PMAC][OWED_W-1:FRAC_W]);
  assign owed_cut = (owed_q[PMAC][OWED_W-1:FRAC_W] > cut_bytes_q) ? cut_bytes_q
                    : owed_q[PMAC][OWED_W-1:FRAC_W];

  // The pick of an express frame is timed for the shortest part before a cut,
  // so that it reaches the MAC while the frame on the line can still be cut.
  // Only the fit takes the longer part of a larger addFragSize.
  assign owed_lead_cut = (owed_q[PMAC][OWED_W-1:FRAC_W] > lead_bytes_q) ? lead_bytes_q
                         : owed_q[PMAC][OWED_W-1:FRAC_W];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cut_bytes_q    <= '0;
      lead_bytes_q   <= '0;
      owed_total_q   <= '0;
      owed_express_q <= '0;
      owed_lead_q    <= '0;
    end else begin
      cut_bytes_q    <= 16'(preempt_fit_q) + 16'(regs_sel_config.overhead);
      lead_bytes_q   <= 16'(PREEMPT_FIT) + 16'(regs_sel_config.overhead);
      owed_total_q   <= owed_sum[16] ? '1 : owed_sum[15:0];
      owed_express_q <= mac_sch_preempt_active
                        ? owed_q[EXPRESS][OWED_W-1:FRAC_W] + owed_cut
                        : (owed_sum[16] ? '1 : owed_sum[15:0]);
      owed_lead_q    <= mac_sch_preempt_active
                        ? owed_q[EXPRESS][OWED_W-1:FRAC_W] + owed_lead_cut
                        : (owed_sum[16] ? '1 : owed_sum[15:0]);
    end
  end

  assign sel_regs_owed = owed_total_q;

  // ---------------------------------------------------------------------------
  // Outstanding jobs per channel
  // ---------------------------------------------------------------------------
  assign handshake = sch_qm_deq_valid && qm_sch_deq_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      jobs_q <= '0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if ((handshake && (sch_qm_deq_pmac == ch[0])) != bm_sch_job_done[ch]) begin
          jobs_q[ch] <= bm_sch_job_done[ch] ? jobs_q[ch] - 1'b1 : jobs_q[ch] + 1'b1;
        end
      end
    end
  end

  assign chan_room[EXPRESS] = (jobs_q[EXPRESS] < 2'(JOB_LIMIT));
  assign chan_room[PMAC]    = (jobs_q[PMAC] < 2'(JOB_LIMIT));
  assign sel_regs_jobs      = jobs_q;

  // ---------------------------------------------------------------------------
  // Credit-based shapers
  // ---------------------------------------------------------------------------
  // The class just dequeued counts as waiting until its next head shows.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      backlog[c] = qm_sch_head_valid[c]
                   || ((sch_qm_deq_valid || (settle_q != '0)) && (sch_qm_deq_class == tclass_t'(c)));
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit
    arn_sch_credit u_credit (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .regs_credit_enable     (regs_sel_config.mode[c] == MODE_CBS),
      .regs_credit_idle_slope (regs_sel_config.idle_slope[c]),
      .regs_credit_hi         (regs_sel_config.hi_credit[c]),
      .regs_credit_lo         (regs_sel_config.lo_credit[c]),
      .sel_credit_backlog     (backlog[c]),
      .sel_credit_gate_open   (gate_sel_open[c]),
      .sel_credit_charge      (charge_q && (charge_class_q == tclass_t'(c))),
      .sel_credit_wire        (charge_wire_q),
      .credit_sel_credit      (credit[c]),
      .credit_sel_ok          (credit_ok[c])
    );
  end

  assign sel_regs_credit = credit;

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------
  assign class_pmac = regs_sel_config.pmac_mask;

  // ---------------------------------------------------------------------------
  // Fit test
  // ---------------------------------------------------------------------------
  // A preemptable frame with preemption in use must fit only up to its first
  // permitted cut. The guard hold covers the rest. The part before that cut
  // grows by 128 bytes with every step of the MAC's addFragSize.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      preempt_fit_q <= frame_len_t'(PREEMPT_FIT);
    end else begin
      preempt_fit_q <= frame_len_t'(PREEMPT_FIT)
                       + frame_len_t'({mac_sch_add_frag_size, FRAG_STEP_W'(0)});
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fit_len[c] = qm_sch_head_len[c];
      if (class_pmac[c] && mac_sch_preempt_active && (qm_sch_head_len[c] > preempt_fit_q)) begin
        fit_len[c] = preempt_fit_q;
      end
      fit_product[c] = fit_sum_q[c] * (FIT_SUM_W + BYTE_TIME_W)'(regs_sel_config.byte_time);
    end
  end

  // Bytes, then their line time in whole ns rounded up. A head counts only
  // once its own length has passed both stages.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        fit_sum_q[c] <= '0;
        fit_ns_q[c]  <= '0;
      end
      fit_head_q[0] <= '0;
      fit_head_q[1] <= '0;
    end else begin
      fit_head_q[0] <= qm_sch_head_valid;
      fit_head_q[1] <= fit_head_q[0] & qm_sch_head_valid;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        fit_sum_q[c] <= FIT_SUM_W'(class_pmac[c] ? owed_total_q : owed_express_q)
                        + FIT_SUM_W'(fit_len[c])
                        + FIT_SUM_W'(regs_sel_config.overhead)
                        + FIT_SUM_W'(regs_sel_config.guard_band);
        fit_ns_q[c]  <= fit_product[c][FIT_SUM_W+BYTE_TIME_W-1:FRAC_W]
                        + FIT_NS_W'(fit_product[c][FRAC_W-1:0] != '0);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      oversize[c] = qm_sch_head_valid[c] && (qm_sch_head_len[c] > regs_sel_config.max_sdu[c]);
      fit[c]      = fit_head_q[1][c]
                    && (gate_sel_unlimited[c] || (OPEN_W'(fit_ns_q[c]) <= gate_sel_open_ns[c]));
      base_ok[c]  = qm_sch_head_valid[c] && gate_sel_open[c] && fit[c] && !oversize[c]
                    && chan_room[class_pmac[c]] && !(class_pmac[c] && hold_sel_pmac_stop);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      strict_ready_q  <= '0;
      best_ready_q    <= '0;
      discard_ready_q <= '0;
      near_free_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        unique case (regs_sel_config.mode[c])
          MODE_CBS: begin
            strict_ready_q[c] <= base_ok[c] && credit_ok[c];
            best_ready_q[c]   <= 1'b0;
          end
          MODE_BEST: begin
            strict_ready_q[c] <= 1'b0;
            best_ready_q[c]   <= base_ok[c];
          end
          default: begin
            strict_ready_q[c] <= base_ok[c];
            best_ready_q[c]   <= 1'b0;
          end
        endcase
        discard_ready_q[c] <= oversize[c] && chan_room[class_pmac[c]];
      end
      near_free_q[EXPRESS] <= (owed_lead_q <= regs_sel_config.lead);
      near_free_q[PMAC]    <= (owed_total_q <= regs_sel_config.lead);
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  // A new pick waits for the previous request, its charge and the head reload
  // of its queue, so every registered eligibility bit is current.
  assign select_idle = !sch_qm_deq_valid && !charge_q && (settle_q == '0);

  always_comb begin
    sel_set[EXPRESS]    = ~class_pmac;
    sel_set[PMAC]       = class_pmac;
    for (int r = 0; r < 2; r++) begin
      sel_strict[r] = strict_ready_q & sel_set[r];
      sel_best[r]   = best_ready_q & sel_set[r];
    end
  end

  // Deficit round robin, one visit step a cycle per ring. The ring searches
  // while the line is busy and stops at a class that can send, so small
  // quanta cost no selection time once the line frees.
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ring_send[r]    = sel_best[r][ring_q[r]]
                        && (deficit_q[ring_q[r]] >= DEFICIT_W'(qm_sch_head_len[ring_q[r]]));
      ring_advance[r] = (sel_best[r] != '0) && !ring_send[r];
      ring_next[r]    = next_after(sel_best[r], ring_q[r]);
    end
  end

  always_comb begin
    pick_valid    = 1'b0;
    pick_class    = '0;
    pick_discard  = 1'b0;
    pick_charge   = 1'b0;
    advance_valid = 1'b0;
    advance_ring  = 1'b0;
    if (select_idle) begin
      if (discard_ready_q != '0) begin
        pick_valid   = 1'b1;
        pick_class   = highest(discard_ready_q);
        pick_discard = 1'b1;
      end else if (near_free_q[EXPRESS] && (sel_strict[EXPRESS] != '0)) begin
        pick_valid = 1'b1;
        pick_class = highest(sel_strict[EXPRESS]);
      end else if (sel_best[EXPRESS] != '0) begin
        pick_valid    = near_free_q[EXPRESS] && ring_send[EXPRESS];
        pick_class    = ring_q[EXPRESS];
        advance_valid = ring_advance[EXPRESS];
        advance_ring  = 1'(EXPRESS);
      end else if (near_free_q[PMAC] && (sel_strict[PMAC] != '0)) begin
        pick_valid = 1'b1;
        pick_class = highest(sel_strict[PMAC]);
      end else if (sel_best[PMAC] != '0) begin
        pick_valid    = near_free_q[PMAC] && ring_send[PMAC];
        pick_class    = ring_q[PMAC];
        advance_valid = ring_advance[PMAC];
        advance_ring  = 1'(PMAC);
      end
      pick_charge = pick_valid && !pick_discard;
    end
  end

  // ---------------------------------------------------------------------------
  // Deficit counters and ring pointers
  // ---------------------------------------------------------------------------
  // On leaving a class whose queue is empty its deficit is cleared. A class
  // whose gate is closed or whose frame does not fit keeps its deficit.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_q    <= '0;
      deficit_q <= '0;
    end else begin
      if (advance_valid) begin
        ring_q[advance_ring] <= ring_next[advance_ring];
        if (!qm_sch_head_valid[ring_q[advance_ring]] && sel_set[advance_ring][ring_q[advance_ring]]) begin
          deficit_q[ring_q[advance_ring]] <= '0;
        end
        deficit_q[ring_next[advance_ring]] <= deficit_q[ring_next[advance_ring]]
          + DEFICIT_W'(regs_sel_config.quantum[ring_next[advance_ring]]);
      end
      if (charge_q && (regs_sel_config.mode[charge_class_q] == MODE_BEST)) begin
        deficit_q[charge_class_q] <= deficit_q[charge_class_q] - DEFICIT_W'(charge_len_q);
      end
    end
  end

  assign sel_regs_deficit = deficit_q;

  // ---------------------------------------------------------------------------
  // Request and charge
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sch_qm_deq_valid   <= 1'b0;
      sch_qm_deq_class   <= '0;
      sch_qm_deq_pmac    <= 1'b0;
      sch_qm_deq_discard <= 1'b0;
      charge_q           <= 1'b0;
      settle_q           <= '0;
      sch_mgmt_sdu_drop  <= 1'b0;
    end else begin
      if (pick_valid || handshake) begin
        sch_qm_deq_valid <= pick_valid;
      end
      if (pick_valid) begin
        sch_qm_deq_class   <= pick_class;
        sch_qm_deq_pmac    <= class_pmac[pick_class];
        sch_qm_deq_discard <= pick_discard;
      end
      charge_q <= pick_charge;
      if (handshake) begin
        settle_q <= 3'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      sch_mgmt_sdu_drop <= handshake && sch_qm_deq_discard;
    end
  end

  always_ff @(posedge core_clk) begin
    if (pick_charge) begin
      charge_class_q <= pick_class;
      charge_pmac_q  <= class_pmac[pick_class];
      charge_len_q   <= qm_sch_head_len[pick_class];
      charge_wire_q  <= WIRE_W'(qm_sch_head_len[pick_class]) + WIRE_W'(regs_sel_config.overhead);
    end
  end

endmodule
