// =============================================================================
// arn_egress_scheduler.sv : port scheduler with its registers
// =============================================================================

module arn_egress_scheduler
  import arn_pkg::*;
  import arn_sch_pkg::*;
#(
  // The port index only names the instance.
  /* verilator lint_off UNUSEDPARAM */
  parameter int PORT = 0
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  // queue heads and dequeue
  input  logic       [NUM_CLASSES-1:0]      qm_sch_head_valid,
  input  frame_len_t [NUM_CLASSES-1:0]      qm_sch_head_len,
  output logic                              sch_qm_deq_valid,
  output tclass_t                           sch_qm_deq_class,
  output logic                              sch_qm_deq_pmac,
  output logic                              sch_qm_deq_discard,
  input  logic                              qm_sch_deq_ready,
  output class_mask_t                       sch_qm_pmac_mask,
  input  logic       [1:0]                  bm_sch_job_done,

  // time base
  input  ptp_time_t                         tb_ptp_time,
  input  logic                              tb_discontinuity,
  // The shapers count core cycles themselves.
  /* verilator lint_off UNUSEDSIGNAL */
  input  cycle_count_t                      tb_cycle_count,
  /* verilator lint_on UNUSEDSIGNAL */

  // MAC merge sublayer of the port
  input  logic                              mac_sch_preempt_active,
  input  logic                              mac_sch_pmac_busy,
  input  frame_len_t                        mac_sch_pmac_sent,
  input  pmac_ended_t                       mac_sch_pmac_ended,
  input  logic       [1:0]                  mac_sch_add_frag_size,
  input  logic                              mac_sch_pmac_flush,
  output logic                              sch_mac_hold,

  output class_mask_t                       sch_mgmt_sdu_drop,

  // register bus
  input  reg_req_t                          mgmt_sch_req,
  output reg_rsp_t                          sch_mgmt_rsp
);

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [REG_AW-1:0] REG_CLASS_MODE      = 16'h0000;
  localparam logic [REG_AW-1:0] REG_PMAC_MASK       = 16'h0004;
  localparam logic [REG_AW-1:0] REG_LINE_RATE       = 16'h0008;
  localparam logic [REG_AW-1:0] REG_LEAD            = 16'h000C;
  localparam logic [REG_AW-1:0] REG_GUARD_BAND      = 16'h0010;
  localparam logic [REG_AW-1:0] REG_ADMIN_GATE      = 16'h0014;
  localparam logic [REG_AW-1:0] REG_OVERHEAD        = 16'h0018;
  localparam logic [REG_AW-1:0] REG_STATUS          = 16'h001C;
  localparam logic [REG_AW-1:0] REG_GATE_ENABLED    = 16'h0200;
  localparam logic [REG_AW-1:0] REG_CONFIG_CHANGE   = 16'h0204;
  localparam logic [REG_AW-1:0] REG_GATE_STATUS     = 16'h0208;
  localparam logic [REG_AW-1:0] REG_CHANGE_ERRORS   = 16'h020C;
  localparam logic [REG_AW-1:0] REG_BASE_SEC_HIGH   = 16'h0210;
  localparam logic [REG_AW-1:0] REG_BASE_SEC_LOW    = 16'h0214;
  localparam logic [REG_AW-1:0] REG_BASE_NS         = 16'h0218;
  localparam logic [REG_AW-1:0] REG_CYCLE_TIME      = 16'h021C;
  localparam logic [REG_AW-1:0] REG_CYCLE_EXTENSION = 16'h0220;
  localparam logic [REG_AW-1:0] REG_LIST_LENGTH     = 16'h0224;
  localparam logic [REG_AW-1:0] REG_CHANGE_SEC_HIGH = 16'h0228;
  localparam logic [REG_AW-1:0] REG_CHANGE_SEC_LOW  = 16'h022C;
  localparam logic [REG_AW-1:0] REG_CHANGE_NS       = 16'h0230;
  localparam logic [REG_AW-1:0] REG_OPER_GATES      = 16'h0234;
  localparam logic [REG_AW-1:0] REG_OPER_LENGTH     = 16'h0238;
  localparam logic [REG_AW-1:0] REG_OPER_CYCLE      = 16'h023C;
  localparam logic [REG_AW-1:0] REG_OPER_EXTENSION  = 16'h0240;
  localparam logic [REG_AW-1:0] REG_OPER_SEC_HIGH   = 16'h0244;
  localparam logic [REG_AW-1:0] REG_OPER_SEC_LOW    = 16'h0248;
  localparam logic [REG_AW-1:0] REG_OPER_NS         = 16'h024C;
  localparam logic [REG_AW-1:0] REG_TIME_SEC_HIGH   = 16'h0250;
  localparam logic [REG_AW-1:0] REG_TIME_SEC_LOW    = 16'h0254;
  localparam logic [REG_AW-1:0] REG_TIME_NS         = 16'h0258;
  localparam logic [REG_AW-1:0] REG_MIN_LATENCY     = 16'h0260;
  localparam logic [REG_AW-1:0] REG_SPREAD          = 16'h0264;
  localparam logic [REG_AW-1:0] REG_HOLD_ADVANCE    = 16'h0268;
  localparam logic [REG_AW-1:0] REG_BYTE_TIME       = 16'h026C;
  localparam logic [REG_AW-1:0] REG_OPEN_LEAD       = 16'h0270;
  localparam logic [REG_AW-6:0] TABLE_QUANTUM       = 11'h001;   // 0x020 + 4 x class
  localparam logic [REG_AW-6:0] TABLE_SLOPE         = 11'h002;   // 0x040 + 4 x class
  localparam logic [REG_AW-6:0] TABLE_MAX_SDU       = 11'h003;   // 0x060 + 4 x class
  localparam logic [REG_AW-6:0] TABLE_CREDIT        = 11'h004;   // 0x080 + 4 x class
  localparam logic [REG_AW-6:0] TABLE_DEFICIT       = 11'h005;   // 0x0A0 + 4 x class
  localparam logic [REG_AW-6:0] TABLE_SDU_DROPS     = 11'h006;   // 0x0C0 + 4 x class
  localparam logic [REG_AW-6:0] TABLE_HI_CREDIT     = 11'h007;   // 0x0E0 + 4 x class
  localparam logic [REG_AW-6:0] TABLE_LO_CREDIT     = 11'h008;   // 0x100 + 4 x class
  localparam logic [3:0]        WINDOW_LIST         = 4'h1;      // 0x1000 to 0x1FFF

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  sch_config_t                        config_q;
  gate_config_t                       gate_config_q;
  logic                               sdu_drop;
  tclass_t                            sdu_drop_class_q;
  logic        [NUM_CLASSES-1:0][31:0] sdu_drops_q;

  class_mask_t                        gate_open;
  class_mask_t                        gate_states;
  open_ns_t    [NUM_CLASSES-1:0]      gate_open_ns;
  class_mask_t                        gate_unlimited;
  logic                               hold_list;
  logic                               hold_resync;
  logic                               hold_guard;
  logic                               hold_push;
  logic                               pmac_stop;
  logic                               gate_busy;
  logic                               gate_pending;
  logic                               gate_locked;
  logic                               gate_planning;
  logic                               gate_running;
  sched_time_t                        change_time;
  logic        [31:0]                 change_errors;
  schedule_t                          oper;
  logic                               commit;
  logic        [SEC_W-33:0]           time_sec_high;
  logic        [31:0]                 time_sec_low_q;
  ns_t                                time_ns_q;

  credit_t     [NUM_CLASSES-1:0]      status_credit;
  deficit_t    [NUM_CLASSES-1:0]      status_deficit;
  logic        [1:0][1:0]             status_jobs;
  logic        [15:0]                 status_owed;

  logic                               reg_accept;
  logic                               reg_write;
  logic        [REG_AW-1:0]           reg_addr;
  logic        [31:0]                 reg_wdata;
  logic        [REG_AW-6:0]           reg_table;
  tclass_t                            reg_class;
  logic                               reg_aligned;
  logic                               reg_list;
  logic        [31:0]                 reg_rdata;
  logic                               reg_error;
  logic                               list_wait_q;
  logic                               list_done;
  logic                               list_error;
  logic        [31:0]                 list_rdata;

  assign time_sec_high = tb_ptp_time.sec[SEC_W-1:32];

  // ---------------------------------------------------------------------------
  // Gate control engine
  // ---------------------------------------------------------------------------
  arn_sch_gate u_gate (
    .core_clk                (core_clk),
    .core_rst_n              (core_rst_n),
    .regs_gate_config        (gate_config_q),
    .regs_gate_commit        (commit),
    .regs_gate_list_valid    (reg_accept && reg_list && !reg_error),
    .regs_gate_list_write    (mgmt_sch_req.write),
    .regs_gate_list_oper     (reg_addr[11]),
    .regs_gate_list_index    (reg_addr[10:3]),
    .regs_gate_list_word     (reg_addr[2]),
    .regs_gate_list_wdata    (reg_wdata[NS_W-1:0]),
    .gate_regs_list_done     (list_done),
    .gate_regs_list_error    (list_error),
    .gate_regs_list_rdata    (list_rdata),
    .tb_ptp_time             (tb_ptp_time),
    .tb_discontinuity        (tb_discontinuity),
    .gate_sel_open           (gate_open),
    .gate_sel_open_ns        (gate_open_ns),
    .gate_sel_unlimited      (gate_unlimited),
    .gate_hold_list          (hold_list),
    .gate_hold_resync        (hold_resync),
    .gate_regs_states        (gate_states),
    .gate_regs_busy          (gate_busy),
    .gate_regs_pending       (gate_pending),
    .gate_regs_locked        (gate_locked),
    .gate_regs_planning      (gate_planning),
    .gate_regs_running       (gate_running),
    .gate_regs_change_time   (change_time),
    .gate_regs_change_errors (change_errors),
    .gate_regs_oper          (oper)
  );

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  arn_sch_select u_select (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n),
    .regs_sel_config        (config_q),
    .gate_sel_open          (gate_open),
    .gate_sel_open_ns       (gate_open_ns),
    .gate_sel_unlimited     (gate_unlimited),
    .mac_sch_preempt_active (mac_sch_preempt_active),
    .mac_sch_add_frag_size  (mac_sch_add_frag_size),
    .hold_sel_pmac_stop     (pmac_stop),
    .qm_sch_head_valid      (qm_sch_head_valid),
    .qm_sch_head_len        (qm_sch_head_len),
    .sch_qm_deq_valid       (sch_qm_deq_valid),
    .sch_qm_deq_class       (sch_qm_deq_class),
    .sch_qm_deq_pmac        (sch_qm_deq_pmac),
    .sch_qm_deq_discard     (sch_qm_deq_discard),
    .qm_sch_deq_ready       (qm_sch_deq_ready),
    .bm_sch_job_done        (bm_sch_job_done),
    .sch_mgmt_sdu_drop      (sdu_drop),
    .sel_regs_credit        (status_credit),
    .sel_regs_deficit       (status_deficit),
    .sel_regs_jobs          (status_jobs),
    .sel_regs_owed          (status_owed)
  );

  // The queue manager expands copies of the express classes first.
  assign sch_qm_pmac_mask = config_q.pmac_mask;

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  // No preemptable frame is picked while the MAC's preemptable channel is in
  // its joint reset, because such a frame may or may not be sent.
  assign pmac_stop = sch_mac_hold || mac_sch_pmac_flush;

  assign hold_push = sch_qm_deq_valid && qm_sch_deq_ready && sch_qm_deq_pmac && !sch_qm_deq_discard;

  arn_sch_hold u_hold (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n),
    .regs_hold_overhead     (config_q.overhead),
    .regs_hold_guard_band   (config_q.guard_band),
    .regs_hold_byte_time    (config_q.byte_time),
    .regs_hold_advance      (gate_config_q.hold_advance),
    .sel_hold_push          (hold_push),
    .sel_hold_class         (sch_qm_deq_class),
    .sel_hold_length        (qm_sch_head_len[sch_qm_deq_class]),
    .gate_hold_open         (gate_open),
    .gate_hold_open_ns      (gate_open_ns),
    .gate_hold_unlimited    (gate_unlimited),
    .mac_sch_preempt_active (mac_sch_preempt_active),
    .mac_sch_pmac_busy      (mac_sch_pmac_busy),
    .mac_sch_pmac_sent      (mac_sch_pmac_sent),
    .mac_sch_pmac_ended     (mac_sch_pmac_ended),
    .mac_sch_add_frag_size  (mac_sch_add_frag_size),
    .mac_sch_pmac_flush     (mac_sch_pmac_flush),
    .hold_sch_guard         (hold_guard)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sch_mac_hold <= 1'b0;
    end else begin
      sch_mac_hold <= hold_list || hold_guard || hold_resync;
    end
  end

  // ---------------------------------------------------------------------------
  // SDU discards by class
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sdu_drop_class_q <= '0;
    end else if (sch_qm_deq_valid && qm_sch_deq_ready) begin
      sdu_drop_class_q <= sch_qm_deq_class;
    end
  end

  always_comb begin
    sch_mgmt_sdu_drop = '0;
    sch_mgmt_sdu_drop[sdu_drop_class_q] = sdu_drop;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sdu_drops_q <= '0;
    end else if (sdu_drop) begin
      sdu_drops_q[sdu_drop_class_q] <= sdu_drops_q[sdu_drop_class_q] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Register decode
  // ---------------------------------------------------------------------------
  // A commit waits while the engine plans a change, so that a replacement
  // never meets a half-made plan.
  assign reg_accept  = mgmt_sch_req.valid && !sch_mgmt_rsp.ready && !list_wait_q
                       && !(gate_planning && mgmt_sch_req.write && (mgmt_sch_req.addr == REG_CONFIG_CHANGE));
  assign reg_write   = reg_accept && mgmt_sch_req.write;
  assign reg_addr    = mgmt_sch_req.addr;
  assign reg_wdata   = mgmt_sch_req.wdata;
  assign reg_table   = reg_addr[REG_AW-1:5];
  assign reg_class   = reg_addr[4:2];
  assign reg_aligned = (reg_addr[1:0] == 2'b00);
  assign reg_list    = (reg_addr[REG_AW-1:12] == WINDOW_LIST);

  assign commit = reg_write && !reg_error && (reg_addr == REG_CONFIG_CHANGE) && reg_wdata[0];

  always_comb begin
    reg_rdata = '0;
    reg_error = 1'b0;
    if (!reg_aligned) begin
      reg_error = 1'b1;
    end else if (reg_list) begin
      // the window answers later, from the list RAMs
      reg_error = mgmt_sch_req.write
                  && (reg_addr[11] || (reg_addr[2] && (reg_wdata[NS_W-1:0] > NS_W'(NS_MAX)))
                      || (reg_wdata[31:NS_W] != '0 && reg_addr[2]));
    end else if (reg_table == '0) begin
      unique case (reg_addr)
        REG_CLASS_MODE: reg_rdata = 32'(config_q.mode);
        REG_PMAC_MASK:  reg_rdata = 32'(config_q.pmac_mask);
        REG_LINE_RATE:  reg_rdata = 32'(config_q.line_rate);
        REG_LEAD:       reg_rdata = 32'(config_q.lead);
        REG_GUARD_BAND: reg_rdata = 32'(config_q.guard_band);
        REG_ADMIN_GATE: reg_rdata = 32'(gate_config_q.admin_gate);
        REG_OVERHEAD:   reg_rdata = 32'(config_q.overhead);
        REG_STATUS: begin
          reg_rdata = {status_owed, 12'h0, status_jobs[1], status_jobs[0]};
          reg_error = mgmt_sch_req.write;
        end
        default:        reg_error = 1'b1;
      endcase
    end else if (reg_addr < REG_GATE_ENABLED) begin
      unique case (reg_table)
        TABLE_QUANTUM:   reg_rdata = 32'(config_q.quantum[reg_class]);
        TABLE_SLOPE:     reg_rdata = config_q.idle_slope[reg_class];
        TABLE_MAX_SDU:   reg_rdata = 32'(config_q.max_sdu[reg_class]);
        TABLE_HI_CREDIT: reg_rdata = 32'(config_q.hi_credit[reg_class]);
        TABLE_LO_CREDIT: reg_rdata = 32'(config_q.lo_credit[reg_class]);
        TABLE_CREDIT: begin
          reg_rdata = 32'(signed'(status_credit[reg_class][CREDIT_W-1:FRAC_W]));
          reg_error = mgmt_sch_req.write;
        end
        TABLE_DEFICIT: begin
          reg_rdata = 32'(status_deficit[reg_class]);
          reg_error = mgmt_sch_req.write;
        end
        TABLE_SDU_DROPS: begin
          reg_rdata = sdu_drops_q[reg_class];
          reg_error = mgmt_sch_req.write;
        end
        default:         reg_error = 1'b1;
      endcase
    end else begin
      unique case (reg_addr)
        REG_GATE_ENABLED:    reg_rdata = 32'(gate_config_q.enabled);
        REG_CONFIG_CHANGE: begin
          reg_rdata = '0;
          reg_error = mgmt_sch_req.write && reg_wdata[0]
                      && (!gate_config_q.enabled || gate_busy || gate_locked
                          || (gate_config_q.admin.length == '0));
        end
        REG_BASE_SEC_HIGH: begin
          reg_rdata = 32'(gate_config_q.admin.base.sec[SEC_W-1:32]);
          reg_error = mgmt_sch_req.write && gate_busy;
        end
        REG_BASE_SEC_LOW: begin
          reg_rdata = gate_config_q.admin.base.sec[31:0];
          reg_error = mgmt_sch_req.write && gate_busy;
        end
        REG_BASE_NS: begin
          reg_rdata = 32'(gate_config_q.admin.base.ns);
          reg_error = mgmt_sch_req.write && (gate_busy || (reg_wdata > 32'(NS_MAX)));
        end
        REG_CYCLE_TIME: begin
          reg_rdata = 32'(gate_config_q.admin.cycle);
          reg_error = mgmt_sch_req.write
                      && (gate_busy || (reg_wdata > 32'(NS_MAX)) || (reg_wdata == '0));
        end
        REG_CYCLE_EXTENSION: begin
          reg_rdata = 32'(gate_config_q.admin.extension);
          reg_error = mgmt_sch_req.write && (gate_busy || (reg_wdata > 32'(NS_MAX)));
        end
        REG_LIST_LENGTH: begin
          reg_rdata = 32'(gate_config_q.admin.length);
          reg_error = mgmt_sch_req.write && (gate_busy || (reg_wdata > 32'(ENTRIES)));
        end
        REG_MIN_LATENCY:     reg_rdata = 32'(gate_config_q.min_latency);
        REG_SPREAD:          reg_rdata = 32'(gate_config_q.spread);
        REG_HOLD_ADVANCE: begin
          reg_rdata = 32'(gate_config_q.hold_advance);
          reg_error = mgmt_sch_req.write && (reg_wdata > 32'(ADVANCE_MAX));
        end
        REG_BYTE_TIME:       reg_rdata = 32'(config_q.byte_time);
        REG_OPEN_LEAD:       reg_rdata = 32'(gate_config_q.open_lead);
        default: begin
          reg_error = mgmt_sch_req.write;
          unique case (reg_addr)
            REG_GATE_STATUS:     reg_rdata = 32'({sch_mac_hold, hold_resync, gate_running,
                                                  gate_busy, gate_pending});
            REG_CHANGE_ERRORS:   reg_rdata = change_errors;
            REG_CHANGE_SEC_HIGH: reg_rdata = 32'(change_time.sec[SEC_W-1:32]);
            REG_CHANGE_SEC_LOW:  reg_rdata = change_time.sec[31:0];
            REG_CHANGE_NS:       reg_rdata = 32'(change_time.ns);
            REG_OPER_GATES:      reg_rdata = 32'(gate_states);
            REG_OPER_LENGTH:     reg_rdata = 32'(oper.length);
            REG_OPER_CYCLE:      reg_rdata = 32'(oper.cycle);
            REG_OPER_EXTENSION:  reg_rdata = 32'(oper.extension);
            REG_OPER_SEC_HIGH:   reg_rdata = 32'(oper.base.sec[SEC_W-1:32]);
            REG_OPER_SEC_LOW:    reg_rdata = oper.base.sec[31:0];
            REG_OPER_NS:         reg_rdata = 32'(oper.base.ns);
            REG_TIME_SEC_HIGH:   reg_rdata = 32'(time_sec_high);
            REG_TIME_SEC_LOW:    reg_rdata = time_sec_low_q;
            REG_TIME_NS:         reg_rdata = 32'(time_ns_q);
            default:             reg_error = 1'b1;
          endcase
        end
      endcase
    end
  end

  // CurrentTime is captured by the read of its high word
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      time_sec_low_q <= '0;
      time_ns_q      <= '0;
    end else if (reg_accept && !mgmt_sch_req.write && (reg_addr == REG_TIME_SEC_HIGH)) begin
      time_sec_low_q <= tb_ptp_time.sec[31:0];
      time_ns_q      <= tb_ptp_time.ns;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      config_q.mode       <= {NUM_CLASSES{MODE_STRICT}};
      config_q.pmac_mask  <= '0;
      config_q.line_rate  <= LINE_RATE_RESET;
      config_q.lead       <= LEAD_RESET;
      config_q.guard_band <= '0;
      config_q.overhead   <= OVERHEAD_RESET;
      config_q.quantum    <= {NUM_CLASSES{QUANTUM_RESET}};
      config_q.idle_slope <= '0;
      config_q.max_sdu    <= {NUM_CLASSES{MAX_SDU_RESET}};
      config_q.hi_credit  <= {NUM_CLASSES{LIMIT_RESET}};
      config_q.lo_credit  <= {NUM_CLASSES{LIMIT_RESET}};
      config_q.byte_time  <= BYTE_TIME_RESET;
    end else if (reg_write && !reg_error && !reg_list) begin
      if (reg_table == '0) begin
        unique case (reg_addr)
          REG_CLASS_MODE: config_q.mode       <= reg_wdata[2*NUM_CLASSES-1:0];
          REG_PMAC_MASK:  config_q.pmac_mask  <= reg_wdata[NUM_CLASSES-1:0];
          REG_LINE_RATE:  config_q.line_rate  <= reg_wdata[RATE_W-1:0];
          REG_LEAD:       config_q.lead       <= reg_wdata[15:0];
          REG_GUARD_BAND: config_q.guard_band <= reg_wdata[15:0];
          REG_OVERHEAD:   config_q.overhead   <= reg_wdata[7:0];
          default: ;
        endcase
      end else if (reg_addr == REG_BYTE_TIME) begin
        config_q.byte_time <= reg_wdata[BYTE_TIME_W-1:0];
      end else begin
        unique case (reg_table)
          TABLE_QUANTUM:   config_q.quantum[reg_class]    <= reg_wdata[QUANTUM_W-1:0];
          TABLE_SLOPE:     config_q.idle_slope[reg_class] <= reg_wdata;
          TABLE_MAX_SDU:   config_q.max_sdu[reg_class]    <= reg_wdata[LEN_W-1:0];
          TABLE_HI_CREDIT: config_q.hi_credit[reg_class]  <= reg_wdata[LIMIT_W-1:0];
          TABLE_LO_CREDIT: config_q.lo_credit[reg_class]  <= reg_wdata[LIMIT_W-1:0];
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gate_config_q.enabled         <= 1'b0;
      gate_config_q.admin.base      <= '0;
      gate_config_q.admin.cycle     <= CYCLE_RESET;
      gate_config_q.admin.extension <= '0;
      gate_config_q.admin.length    <= '0;
      gate_config_q.admin_gate      <= '1;
      gate_config_q.min_latency     <= LATENCY_RESET;
      gate_config_q.spread          <= SPREAD_RESET;
      gate_config_q.open_lead       <= OPEN_LEAD_RESET;
      gate_config_q.hold_advance    <= ADVANCE_RESET;
    end else if (reg_write && !reg_error && !reg_list) begin
      unique case (reg_addr)
        REG_ADMIN_GATE:      gate_config_q.admin_gate            <= reg_wdata[NUM_CLASSES-1:0];
        REG_GATE_ENABLED:    gate_config_q.enabled               <= reg_wdata[0];
        REG_BASE_SEC_HIGH:   gate_config_q.admin.base.sec[SEC_W-1:32] <= reg_wdata[SEC_W-33:0];
        REG_BASE_SEC_LOW:    gate_config_q.admin.base.sec[31:0]  <= reg_wdata;
        REG_BASE_NS:         gate_config_q.admin.base.ns         <= reg_wdata[NS_W-1:0];
        REG_CYCLE_TIME:      gate_config_q.admin.cycle           <= reg_wdata[NS_W-1:0];
        REG_CYCLE_EXTENSION: gate_config_q.admin.extension       <= reg_wdata[NS_W-1:0];
        REG_LIST_LENGTH:     gate_config_q.admin.length          <= reg_wdata[LENGTH_W-1:0];
        REG_MIN_LATENCY:     gate_config_q.min_latency           <= reg_wdata[15:0];
        REG_SPREAD:          gate_config_q.spread                <= reg_wdata[15:0];
        REG_OPEN_LEAD:       gate_config_q.open_lead             <= reg_wdata[15:0];
        REG_HOLD_ADVANCE:    gate_config_q.hold_advance          <= reg_wdata[15:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  // A list window access answers when the engine has done it.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sch_mgmt_rsp <= '0;
      list_wait_q  <= 1'b0;
    end else begin
      sch_mgmt_rsp.ready <= (reg_accept && !(reg_list && !reg_error)) || list_done;
      if (reg_accept && reg_list && !reg_error) begin
        list_wait_q <= 1'b1;
      end else if (list_done) begin
        list_wait_q <= 1'b0;
      end
      if (list_done) begin
        sch_mgmt_rsp.error <= list_error;
        sch_mgmt_rsp.rdata <= list_rdata;
      end else if (reg_accept) begin
        sch_mgmt_rsp.error <= reg_error;
        sch_mgmt_rsp.rdata <= mgmt_sch_req.write ? '0 : reg_rdata;
      end
    end
  end

endmodule
