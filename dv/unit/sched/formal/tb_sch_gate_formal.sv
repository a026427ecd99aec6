// =============================================================================
// tb_sch_gate_formal.sv : proof that no byte crosses a closed gate
// =============================================================================

// The port scheduler runs with its gate engine replaced by the engine's
// contract (arn_sch_gate_contract.sv). Queue heads of every class and length
// arrive freely. Picked frames reach an abstract MAC merge sublayer on a
// path from which the latency registers are derived, and the MAC sends them
// at the line rate, cuts at the permitted points only and reports its
// progress with a free lag. A byte slot belongs to a frame from its preamble
// to its last check byte. The gap belongs to no class.
module tb_sch_gate_formal
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input logic                          core_clk,
  input logic  [NUM_CLASSES-1:0]       free_head_valid,
  input frame_len_t [NUM_CLASSES-1:0]  free_head_len,
  input logic                          free_ready,
  input logic  [4:0]                   free_wait,
  input logic  [3:0]                   free_hold_lag,
  input logic  [4:0]                   free_report_lag,
  input class_mask_t                   free_pmac_mask,
  input logic  [15:0]                  free_guard_band,
  input logic                          free_preempt_active,
  input logic  [1:0]                   free_add_frag_size,

  // read by the gate contract
  input tclass_t                       free_watch_class,
  input logic                          free_start_open,
  input logic  [19:0]                  free_interval,
  input logic  [1:0]                   free_late,
  input logic  [31:0]                  free_open_ns,
  input logic                          free_list_hold
);

  // ---------------------------------------------------------------------------
  // Sizes and the configuration written at the start
  // ---------------------------------------------------------------------------
  localparam int TICKS_PER_NS    = 45;
  localparam int TICKS_PER_CYCLE = 100;
  localparam int TICKS_PER_BYTE  = 36;
  // Latency terms derived from the paths of this harness (Egress Scheduler,
  // section 10.1). HOLD_ADVANCE keeps its reset value, which covers them.
  localparam int MIN_LATENCY_NS  = 24;
  localparam int SPREAD_NS       = 8;
  localparam int OPEN_LEAD_NS    = 13;
  localparam int HOLD_ADVANCE_NS = 142;                        // reset value
  localparam int LATENCY_TICKS   = MIN_LATENCY_NS * TICKS_PER_NS;
  // A frame reaches the MAC 8 to 10 cycles after its request rises.
  localparam int ARRIVE_MIN      = 8;
  localparam int ARRIVE_MAX      = 10;
  localparam int GRANT_MAX       = 3;
  localparam int LEN_MIN         = 60;
`ifdef ARN_FORMAL_SHORT_FRAMES
  localparam int LEN_MAX         = 128;
`else
  localparam int LEN_MAX         = 1500;
`endif
  localparam int GUARD_MAX       = 40;
  localparam int PREAMBLE_BYTES  = 8;
  localparam int TRAILER_BYTES   = 16;                         // check and gap
  localparam int GAP_BYTES       = 12;
  localparam int HOLD_LAG_MIN    = 3;
  localparam int HOLD_LAG_MAX    = 8;
  localparam int REPORT_LAG_MAX  = 28;
  localparam int MAC_DEPTH       = 4;
  localparam int SLOTS           = 3;
  localparam int HOLD_ADVANCE_COVER = 20;                      // hold cover only
  localparam int BYTE_TIME_COVER = 'h01000;                    // 1/16 ns, hold cover only
`ifdef ARN_FORMAL_COVER_HOLD
  localparam int CONFIG_WRITES   = 7;
`else
  localparam int CONFIG_WRITES   = 5;
`endif

  localparam int WATCH_SMALL     = 1;
  localparam int SENDERS_SMALL   = 3;
`ifdef ARN_FORMAL_SMALL
  localparam int SENDERS         = SENDERS_SMALL;
`else
  localparam int SENDERS         = NUM_CLASSES;
`endif

  localparam int EXPRESS = 0;
  localparam int PMAC    = 1;

  typedef enum logic [1:0] {
    LINE_IDLE,
    LINE_EXPRESS,
    LINE_PMAC
  } line_kind_t;

  typedef enum logic [1:0] {
    PART_PREAMBLE,
    PART_DATA,
    PART_TRAILER
  } line_part_t;

  typedef struct packed {
    line_kind_t kind;
    line_part_t part;
    logic [LEN_W-1:0] left;
    tclass_t    tclass;
    frame_len_t express_len;
    logic       pmac_open;
    tclass_t    pmac_class;
    frame_len_t pmac_len;
    frame_len_t pmac_sent;
    frame_len_t pmac_start;
    logic       pmac_whole;
  } line_t;

  // ---------------------------------------------------------------------------
  // Reset and configuration through the register port
  // ---------------------------------------------------------------------------
  logic                      core_rst_n = 1'b0;
  logic [2:0]                config_step = '0;
  logic                      config_done;
  reg_req_t                  mgmt_sch_req;
  reg_rsp_t                  sch_mgmt_rsp;
  class_mask_t               pmac_mask;
  logic [15:0]               guard_band;
  logic                      preempt_active;
  logic [1:0]                add_frag_size;
  frame_len_t                fragment_min;

  always_ff @(posedge core_clk) begin
    core_rst_n <= 1'b1;
  end

  // held from the first cycle
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      pmac_mask      <= free_pmac_mask;
      guard_band     <= free_guard_band;
      preempt_active <= free_preempt_active;
      add_frag_size  <= free_add_frag_size;
    end
  end

  // 64 x (1 + ADD_FRAG_SIZE) - 4 data bytes
  assign fragment_min = frame_len_t'({add_frag_size, 6'd0}) + frame_len_t'(60);

  always_comb begin
    if (!core_rst_n) begin
      assume (free_guard_band <= 16'(GUARD_MAX));
    end
  end

  assign config_done = (config_step == 3'(CONFIG_WRITES));

  always_comb begin
    mgmt_sch_req       = '0;
    mgmt_sch_req.valid = core_rst_n && !config_done;
    mgmt_sch_req.write = 1'b1;
    unique case (config_step)
      3'd0: begin
        mgmt_sch_req.addr  = 16'h0004;
        mgmt_sch_req.wdata = 32'(pmac_mask);
      end
      3'd1: begin
        mgmt_sch_req.addr  = 16'h0010;
        mgmt_sch_req.wdata = 32'(guard_band);
      end
      3'd2: begin
        mgmt_sch_req.addr  = 16'h0260;
        mgmt_sch_req.wdata = 32'(MIN_LATENCY_NS);
      end
      3'd3: begin
        mgmt_sch_req.addr  = 16'h0264;
        mgmt_sch_req.wdata = 32'(SPREAD_NS);
      end
      3'd4: begin
        mgmt_sch_req.addr  = 16'h0270;
        mgmt_sch_req.wdata = 32'(OPEN_LEAD_NS);
      end
`ifdef ARN_FORMAL_COVER_HOLD
      3'd5: begin
        mgmt_sch_req.addr  = 16'h0268;
        mgmt_sch_req.wdata = 32'(HOLD_ADVANCE_COVER);
      end
      3'd6: begin
        mgmt_sch_req.addr  = 16'h026C;
        mgmt_sch_req.wdata = 32'(BYTE_TIME_COVER);
      end
`endif
      default: begin
        mgmt_sch_req.addr  = '0;
        mgmt_sch_req.wdata = '0;
      end
    endcase
  end

  always_ff @(posedge core_clk) begin
    if (core_rst_n && mgmt_sch_req.valid && sch_mgmt_rsp.ready) begin
      config_step <= config_step + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler under proof
  // ---------------------------------------------------------------------------
  logic       [NUM_CLASSES-1:0] qm_sch_head_valid;
  frame_len_t [NUM_CLASSES-1:0] qm_sch_head_len;
  logic                         sch_qm_deq_valid;
  tclass_t                      sch_qm_deq_class;
  logic                         sch_qm_deq_pmac;
  logic                         sch_qm_deq_discard;
  logic                         qm_sch_deq_ready;
  logic       [1:0]             bm_sch_job_done;
  logic                         mac_sch_pmac_busy;
  frame_len_t                   mac_sch_pmac_sent;
  pmac_ended_t                  mac_sch_pmac_ended;
  logic                         sch_mac_hold;
  class_mask_t                  sch_mgmt_sdu_drop;

  arn_egress_scheduler u_sched (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n),
    .qm_sch_head_valid      (qm_sch_head_valid),
    .qm_sch_head_len        (qm_sch_head_len),
    .sch_qm_deq_valid       (sch_qm_deq_valid),
    .sch_qm_deq_class       (sch_qm_deq_class),
    .sch_qm_deq_pmac        (sch_qm_deq_pmac),
    .sch_qm_deq_discard     (sch_qm_deq_discard),
    .qm_sch_deq_ready       (qm_sch_deq_ready),
    .bm_sch_job_done        (bm_sch_job_done),
    .tb_ptp_time            ('0),
    .tb_discontinuity       (1'b0),
    .tb_cycle_count         ('0),
    .mac_sch_preempt_active (preempt_active),
    .mac_sch_pmac_busy      (mac_sch_pmac_busy),
    .mac_sch_pmac_sent      (mac_sch_pmac_sent),
    .mac_sch_pmac_ended     (mac_sch_pmac_ended),
    .mac_sch_add_frag_size  (add_frag_size),
    .mac_sch_pmac_flush     (1'b0),
    .sch_mac_hold           (sch_mac_hold),
    .sch_mgmt_sdu_drop      (sch_mgmt_sdu_drop),
    .mgmt_sch_req           (mgmt_sch_req),
    .sch_mgmt_rsp           (sch_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Queue heads
  // ---------------------------------------------------------------------------
  // A head stays with its length until it is granted, is absent for the two
  // cycles after its grant, and may then show again with any length.
  logic                     grant;
  logic [NUM_CLASSES-1:0][1:0] reload_q;
  logic [1:0]               request_age_q;

  assign grant = sch_qm_deq_valid && qm_sch_deq_ready;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      qm_sch_head_valid <= '0;
      qm_sch_head_len   <= '0;
      reload_q          <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (grant && (sch_qm_deq_class == tclass_t'(c))) begin
          qm_sch_head_valid[c] <= 1'b0;
          reload_q[c]          <= 2'd2;
        end else if (reload_q[c] != '0) begin
          reload_q[c] <= reload_q[c] - 1'b1;
        end else if (!qm_sch_head_valid[c] && config_done && free_head_valid[c] && (c < SENDERS)) begin
          qm_sch_head_valid[c] <= 1'b1;
          qm_sch_head_len[c]   <= free_head_len[c];
        end
      end
    end
  end

  // The small tasks watch class 1, and only classes 0 to 2 send, one on
  // either side of it in priority. Both are fixed in the netlist rather than
  // assumed, so that the logic of the silent classes folds away.
  tclass_t watch_choice;

`ifdef ARN_FORMAL_SMALL
  assign watch_choice = tclass_t'(WATCH_SMALL);
`else
  assign watch_choice = free_watch_class;
`endif

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      assume (free_head_len[c] >= frame_len_t'(LEN_MIN));
      assume (free_head_len[c] <= frame_len_t'(LEN_MAX));
    end
  end

  // The request is granted only while its head shows, within GRANT_MAX cycles.
  assign qm_sch_deq_ready = sch_qm_deq_valid && qm_sch_head_valid[sch_qm_deq_class]
                            && (free_ready || (request_age_q == 2'(GRANT_MAX)));

  always_ff @(posedge core_clk) begin
    if (!core_rst_n || !sch_qm_deq_valid || grant) begin
      request_age_q <= '0;
    end else if (request_age_q != 2'(GRANT_MAX)) begin
      request_age_q <= request_age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Frames on their way to the MAC, one queue per channel
  // ---------------------------------------------------------------------------
  tclass_t    [1:0][MAC_DEPTH-1:0] mac_class_q;
  frame_len_t [1:0][MAC_DEPTH-1:0] mac_len_q;
  logic       [1:0][MAC_DEPTH-1:0][4:0] mac_wait_q;
  logic       [1:0][2:0]           mac_count_q;
  logic       [1:0]                mac_push;
  logic       [1:0]                mac_pop;
  logic       [1:0]                mac_head_here;
  logic       [1:0][2:0]           done_owed_q;
  logic       [1:0][1:0]           arrived;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      mac_push[ch]      = grant && !sch_qm_deq_discard && (sch_qm_deq_pmac == ch[0]);
      mac_head_here[ch] = (mac_count_q[ch] != '0) && (mac_wait_q[ch][0] == '0);
    end
  end

  // The wait counts from the grant. The request rose request_age_q cycles
  // before it.
  always_comb begin
    if (grant) begin
      assume (5'(free_wait) + 5'(request_age_q) >= 5'(ARRIVE_MIN));
      assume (5'(free_wait) + 5'(request_age_q) <= 5'(ARRIVE_MAX));
      assume (free_wait >= 5'd1);
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      mac_count_q <= '0;
      mac_wait_q  <= '0;
      done_owed_q <= '0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        automatic logic [2:0] count = mac_count_q[ch];
        automatic logic [2:0] owed  = done_owed_q[ch];
        for (int i = 0; i < MAC_DEPTH; i++) begin
          if (mac_wait_q[ch][i] == 5'd1) begin
            owed = owed + 1'b1;
          end
          if (mac_wait_q[ch][i] != '0) begin
            mac_wait_q[ch][i] <= mac_wait_q[ch][i] - 1'b1;
          end
        end
        if (mac_pop[ch]) begin
          for (int i = 0; i < MAC_DEPTH - 1; i++) begin
            mac_class_q[ch][i] <= mac_class_q[ch][i+1];
            mac_len_q[ch][i]   <= mac_len_q[ch][i+1];
            mac_wait_q[ch][i]  <= (mac_wait_q[ch][i+1] != '0) ? mac_wait_q[ch][i+1] - 1'b1 : '0;
          end
          count = count - 1'b1;
        end
        if (mac_push[ch]) begin
          mac_class_q[ch][count[1:0]] <= sch_qm_deq_class;
          mac_len_q[ch][count[1:0]]   <= qm_sch_head_len[sch_qm_deq_class];
          mac_wait_q[ch][count[1:0]]  <= free_wait;
          count = count + 1'b1;
        end
        mac_count_q[ch] <= count;
        done_owed_q[ch] <= (owed != '0) ? owed - 1'b1 : owed;
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      bm_sch_job_done[ch] = core_rst_n && (done_owed_q[ch] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Hold as the MAC sees it
  // ---------------------------------------------------------------------------
  // The lag may grow by one cycle a cycle and fall by any amount, as the
  // XGMII side samples the synchronized level. It stays shorter than the path
  // of a frame from its pick to the MAC, as the release path of the design is
  // shorter than its frame path, so a frame picked after a fall never finds
  // the hold still seen high.
  logic [HOLD_LAG_MAX:0] hold_history_q;
  logic [3:0]            hold_lag_q;
  logic                  mac_hold;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      hold_history_q <= '0;
      hold_lag_q     <= 4'(HOLD_LAG_MIN);
    end else begin
      hold_history_q <= {hold_history_q[HOLD_LAG_MAX-1:0], sch_mac_hold};
      hold_lag_q     <= free_hold_lag;
    end
  end

  always_comb begin
    if (core_rst_n) begin
      assume (free_hold_lag >= 4'(HOLD_LAG_MIN));
      assume (free_hold_lag <= 4'(HOLD_LAG_MAX));
      assume (free_hold_lag <= hold_lag_q + 1'b1);
    end
  end

  assign mac_hold = hold_history_q[hold_lag_q];

  // ---------------------------------------------------------------------------
  // Line, 25 byte slots in 9 cycles
  // ---------------------------------------------------------------------------
  line_t                line_q;
  line_t                line_next;
  logic [5:0]           phase_q;                              // ticks to the first slot
  logic [1:0]           slots;
  logic [SLOTS-1:0]     slot_counted;
  tclass_t [SLOTS-1:0]  slot_class;
  logic                 start_express;
  logic                 start_pmac;
  logic                 resume_pmac;
  logic                 cut_pmac;
  logic                 express_here;

  assign slots        = (phase_q < 6'(TICKS_PER_CYCLE - 2 * TICKS_PER_BYTE)) ? 2'd3 : 2'd2;
  assign express_here = mac_head_here[EXPRESS];

  always_comb begin
    automatic line_t l = line_q;
    slot_counted  = '0;
    slot_class    = '0;
    start_express = 1'b0;
    start_pmac    = 1'b0;
    resume_pmac   = 1'b0;
    cut_pmac      = 1'b0;
    mac_pop       = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (j < int'(slots)) begin
        // next mPacket
        if (l.kind == LINE_IDLE) begin
          if (express_here && !mac_pop[EXPRESS]) begin
            l.kind        = LINE_EXPRESS;
            l.part        = PART_PREAMBLE;
            l.left        = LEN_W'(PREAMBLE_BYTES);
            l.tclass      = mac_class_q[EXPRESS][0];
            l.express_len = mac_len_q[EXPRESS][0];
            mac_pop[EXPRESS] = 1'b1;
            start_express = 1'b1;
          end else if (l.pmac_open && !mac_hold) begin
            l.kind        = LINE_PMAC;
            l.part        = PART_PREAMBLE;
            l.left        = LEN_W'(PREAMBLE_BYTES);
            l.tclass      = l.pmac_class;
            l.pmac_start  = l.pmac_sent;
            resume_pmac   = 1'b1;
          end else if (!l.pmac_open && mac_head_here[PMAC] && !mac_pop[PMAC] && !mac_hold) begin
            l.kind        = LINE_PMAC;
            l.part        = PART_PREAMBLE;
            l.left        = LEN_W'(PREAMBLE_BYTES);
            l.tclass      = mac_class_q[PMAC][0];
            l.pmac_open   = 1'b1;
            l.pmac_class  = mac_class_q[PMAC][0];
            l.pmac_len    = mac_len_q[PMAC][0];
            l.pmac_sent   = '0;
            l.pmac_start  = '0;
            l.pmac_whole  = !preempt_active;
            mac_pop[PMAC] = 1'b1;
            start_pmac    = 1'b1;
          end
        end

        // a cut in place of the next data byte
        if ((l.kind == LINE_PMAC) && (l.part == PART_DATA) && !l.pmac_whole
            && (l.pmac_sent[2:0] == 3'd0)
            && (l.pmac_sent - l.pmac_start >= fragment_min)
            && (l.pmac_len - l.pmac_sent >= fragment_min)
            && (mac_hold || express_here)) begin
          l.part   = PART_TRAILER;
          l.left   = LEN_W'(TRAILER_BYTES);
          cut_pmac = 1'b1;
        end

        // this slot
        if (l.kind != LINE_IDLE) begin
          slot_class[j]   = l.tclass;
          slot_counted[j] = (l.part != PART_TRAILER) || (l.left > LEN_W'(GAP_BYTES));
          unique case (l.part)
            PART_PREAMBLE: begin
              l.left = l.left - 1'b1;
              if (l.left == '0) begin
                l.part = PART_DATA;
                l.left = (l.kind == LINE_EXPRESS) ? LEN_W'(l.express_len) : '0;
              end
            end
            PART_DATA: begin
              if (l.kind == LINE_EXPRESS) begin
                l.left = l.left - 1'b1;
                if (l.left == '0) begin
                  l.part = PART_TRAILER;
                  l.left = LEN_W'(TRAILER_BYTES);
                end
              end else begin
                l.pmac_sent = l.pmac_sent + 1'b1;
                if (l.pmac_sent == l.pmac_len) begin
                  l.pmac_open = 1'b0;
                  l.part      = PART_TRAILER;
                  l.left      = LEN_W'(TRAILER_BYTES);
                end
              end
            end
            default: begin
              l.left = l.left - 1'b1;
              if (l.left == '0) begin
                l.kind = LINE_IDLE;
              end
            end
          endcase
        end
      end
    end
    line_next = l;
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      line_q  <= '0;
      phase_q <= '0;
    end else begin
      line_q  <= line_next;
      phase_q <= (slots == 2'd3) ? phase_q + 6'(3 * TICKS_PER_BYTE - TICKS_PER_CYCLE)
                                 : phase_q - 6'(TICKS_PER_CYCLE - 2 * TICKS_PER_BYTE);
    end
  end

  // ---------------------------------------------------------------------------
  // Progress report
  // ---------------------------------------------------------------------------
  // busy, sent and the ended count equal the values at the pins of some
  // earlier cycle, at most 64 ns back, and that cycle never moves backwards.
  logic        [REPORT_LAG_MAX:0] busy_history_q;
  frame_len_t  [REPORT_LAG_MAX:0] sent_history_q;
  pmac_ended_t [REPORT_LAG_MAX:0] ended_history_q;
  pmac_ended_t                    ended_q;
  pmac_ended_t                    ended_next;
  logic        [4:0]              report_lag_q;

  assign ended_next = ended_q + pmac_ended_t'(line_q.pmac_open && !line_next.pmac_open);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      busy_history_q  <= '0;
      sent_history_q  <= '0;
      ended_history_q <= '0;
      ended_q         <= '0;
      report_lag_q    <= '0;
    end else begin
      ended_q         <= ended_next;
      ended_history_q <= {ended_history_q[REPORT_LAG_MAX-1:0], ended_next};
      busy_history_q <= {busy_history_q[REPORT_LAG_MAX-1:0], line_next.pmac_open};
      sent_history_q <= {sent_history_q[REPORT_LAG_MAX-1:0],
                         line_next.pmac_open ? line_next.pmac_sent : frame_len_t'(0)};
      report_lag_q   <= free_report_lag;
    end
  end

  always_comb begin
    if (core_rst_n) begin
      assume (free_report_lag <= 5'(REPORT_LAG_MAX));
      assume (free_report_lag <= report_lag_q + 1'b1);
    end
  end

  assign mac_sch_pmac_busy = busy_history_q[report_lag_q];
  assign mac_sch_pmac_sent  = sent_history_q[report_lag_q];
  assign mac_sch_pmac_ended = ended_history_q[report_lag_q];

  // ---------------------------------------------------------------------------
  // Gate of the watched class at the pins, T(n) = E(n) - MIN_LATENCY
  // ---------------------------------------------------------------------------
  tclass_t              watch_class;
  logic                 pin_open;
  logic [21:0]          pin_remain;
  logic [SLOTS-1:0]     slot_in_gate;

  assign watch_class = u_sched.u_gate.watch_class;

  // The cover tasks steer the traffic to their scene, so that it is reached
  // within their depth. The proof task leaves all of it free.
`ifdef ARN_FORMAL_COVER_HOLD
  always_comb begin
    assume (pmac_mask == class_mask_t'(1 << watch_class));
    assume (preempt_active);
    assume (guard_band == '0);
    assume (add_frag_size == '0);
    assume (free_head_len[watch_class] == frame_len_t'(128));
    assume (free_ready);
    assume (free_wait == 5'(ARRIVE_MIN));
    assume (free_late == '0);
    if (core_rst_n) begin
      assume (free_hold_lag == 4'(HOLD_LAG_MIN));
      assume (free_report_lag == '0);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (c != int'(watch_class)) begin
        assume (!free_head_valid[c]);
      end
    end
  end
`endif
`ifdef ARN_FORMAL_COVER_EXPRESS
  always_comb begin
    assume (!pmac_mask[watch_class]);
    assume (free_head_len[watch_class] <= frame_len_t'(64));
    assume (free_ready);
    assume (free_wait == 5'(ARRIVE_MAX));
    assume (free_late == '0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (c != int'(watch_class)) begin
        assume (!free_head_valid[c]);
      end
    end
  end
`endif

  always_comb begin
    if (u_sched.u_gate.lead_since < 21'(LATENCY_TICKS)) begin
      pin_open   = !u_sched.u_gate.lead_open;
      pin_remain = 22'(LATENCY_TICKS) - 22'(u_sched.u_gate.lead_since);
    end else begin
      pin_open   = u_sched.u_gate.lead_open;
      pin_remain = 22'(u_sched.u_gate.lead_remain) + 22'(LATENCY_TICKS);
    end
  end

  // Transitions are further apart than two cycles, so a slot inside one cycle
  // and the next meets at most one, and both of its ends decide. GUARD_BAND
  // byte times after the slot must still lie before the close. That margin
  // is checked while the gate is open at the start of the cycle, which
  // covers the last byte of every frame.
  logic [21:0] guard_ticks;

  assign guard_ticks = 22'(guard_band) * 22'(TICKS_PER_BYTE);

  function automatic logic open_at(logic [21:0] at);
    return pin_open ? (at < pin_remain) : (at >= pin_remain);
  endfunction

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      automatic logic [21:0] slot_end = 22'(phase_q) + 22'((j + 1) * TICKS_PER_BYTE - 1);
      slot_in_gate[j] = open_at(22'(phase_q) + 22'(j * TICKS_PER_BYTE)) && open_at(slot_end)
                        && (!pin_open || (slot_end + guard_ticks < pin_remain));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (core_rst_n && config_done) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (slot_counted[j] && (slot_class[j] == watch_class)) begin
`ifdef ARN_FORMAL_COVER_HOLD
          // HOLD_ADVANCE is below what the bound needs, so only compliant
          // traces are searched
          assume (slot_in_gate[j]);
`else
          assert (slot_in_gate[j]);
`endif
        end
      end
    end
  end

  // model limits
  always_comb begin
    if (core_rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        assert (!(mac_push[ch] && (mac_count_q[ch] == 3'(MAC_DEPTH)) && !mac_pop[ch]));
      end
      if (config_done) begin
        assert (u_sched.gate_config_q.min_latency == 16'(MIN_LATENCY_NS));
        assert (u_sched.gate_config_q.spread == 16'(SPREAD_NS));
        assert (u_sched.gate_config_q.open_lead == 16'(OPEN_LEAD_NS));
`ifdef ARN_FORMAL_COVER_HOLD
        assert (u_sched.gate_config_q.hold_advance == 16'(HOLD_ADVANCE_COVER));
        assert (u_sched.config_q.byte_time == BYTE_TIME_W'(BYTE_TIME_COVER));
`else
        assert (u_sched.gate_config_q.hold_advance == 16'(HOLD_ADVANCE_NS));
        assert (u_sched.config_q.byte_time == BYTE_TIME_RESET);
`endif
        assert (u_sched.config_q.pmac_mask == pmac_mask);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A preemptable frame of the watched class is cut at a hold and waits
  // while its gate is closed at the pins.
  logic held_q;
  logic held_closed_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      held_q        <= 1'b0;
      held_closed_q <= 1'b0;
    end else begin
      if (cut_pmac && mac_hold && !express_here && (line_q.pmac_class == watch_class)) begin
        held_q <= 1'b1;
      end
      if (held_q && line_q.pmac_open && (line_q.kind != LINE_PMAC) && !pin_open) begin
        held_closed_q <= 1'b1;
      end
    end
  end

`ifdef ARN_FORMAL_COVER_HOLD
  always_ff @(posedge core_clk) begin
    if (core_rst_n && config_done) begin
      cover (held_closed_q);
    end
  end
`endif

  // An express frame of the watched class whose last check byte leaves less
  // than 16 ns before the close. Its gap, 9.6 ns, and the latency terms that
  // the fit leaves out make up the rest.
`ifdef ARN_FORMAL_COVER_EXPRESS
  logic express_at_close;

  always_comb begin
    express_at_close = 1'b0;
    for (int j = 0; j < SLOTS - 1; j++) begin
      if (slot_counted[j] && (slot_class[j] == watch_class) && !slot_counted[j+1] && pin_open
          && (22'(phase_q) + 22'((j + 1) * TICKS_PER_BYTE) + 22'(16 * TICKS_PER_NS) > pin_remain)) begin
        express_at_close = 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (core_rst_n && config_done) begin
      cover (express_at_close);
    end
  end
`endif

endmodule
