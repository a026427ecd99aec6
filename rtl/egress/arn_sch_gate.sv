// =============================================================================
// arn_sch_gate.sv : gate control engine of one port
// =============================================================================

module arn_sch_gate
  import arn_pkg::*;
  import arn_sch_pkg::*;
  import arn_sch_gate_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  // configuration
  input  gate_config_t                      regs_gate_config,
  input  logic                              regs_gate_commit,

  // list windows
  input  logic                              regs_gate_list_valid,
  input  logic                              regs_gate_list_write,
  input  logic                              regs_gate_list_oper,
  input  entry_index_t                      regs_gate_list_index,
  input  logic                              regs_gate_list_word,
  input  ns_t                               regs_gate_list_wdata,
  output logic                              gate_regs_list_done,
  output logic                              gate_regs_list_error,
  output logic       [31:0]                 gate_regs_list_rdata,

  // time base, whose fraction is below every comparison
  /* verilator lint_off UNUSEDSIGNAL */
  input  ptp_time_t                         tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                              tb_discontinuity,

  // gate state to the selection
  output class_mask_t                       gate_sel_open,
  output open_ns_t   [NUM_CLASSES-1:0]      gate_sel_open_ns,
  output class_mask_t                       gate_sel_unlimited,
  output logic                              gate_hold_list,
  output logic                              gate_hold_resync,

  // status
  output class_mask_t                       gate_regs_states,
  output logic                              gate_regs_busy,
  output logic                              gate_regs_pending,
  output logic                              gate_regs_locked,
  output logic                              gate_regs_planning,
  output logic                              gate_regs_running,
  output sched_time_t                       gate_regs_change_time,
  output logic       [31:0]                 gate_regs_change_errors,
  output schedule_t                         gate_regs_oper
);

  typedef enum logic [1:0] {
    CTL_IDLE,
    CTL_SWEEP,
    CTL_SEARCH
  } control_state_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  sched_time_t                        now;
  logic        [15:0]                 latency;

  // control
  control_state_t                     ctl_q;
  logic                               search_for_commit_q;
  logic                               running_q;
  logic                               pending_q;
  logic                               resync_q;
  logic                               bank_q;
  sched_time_t                        change_time_q;
  sched_time_t                        change_adj_q;
  logic        [31:0]                 change_errors_q;
  logic                               change_load;
  logic                               restart;
  logic                               restart_q;
  logic                               restart_q2;
  time_part_t                         point_part_q;
  ns_t                                point_lead_q;
  logic signed [33:0]                 second_less_spread_q;
  logic signed [33:0]                 spread_cycle_q;
  logic                               disable_all;
  logic                               replace;
  logic                               drop_prefetch;
  logic                               flush;
  logic                               search_end;
  logic                               seed;

  // per bank schedule and list head
  schedule_t   [1:0]                  bank_sched_q;
  list_head_t  [1:0]                  bank_head_q;

  // commit and search
  logic                               commit_start;
  logic                               commit_busy;
  logic                               commit_done;
  class_mask_t                        commit_head_gates;
  class_mask_t                        commit_head_to_end;
  ns_t         [NUM_CLASSES-1:0]      commit_head_follow;
  logic                               commit_admin_rd_en;
  entry_index_t                       commit_admin_rd_addr;
  logic                               commit_bank_wr_en;
  entry_index_t                       commit_bank_wr_addr;
  bank_entry_t                        commit_bank_wr_data;
  logic                               search_start;
  logic                               search_loaded;
  logic                               search_abort;
  sched_time_t                        search_point;
  sched_time_t                        search_base;
  ns_t                                search_cycle;
  logic                               search_busy;
  logic                               search_done;
  sched_time_t                        search_result;
  sched_time_t                        search_result_adj;
  logic                               search_moved;

  // cycle planner, entry prefetch and event queue
  cycle_slot_t [1:0]                  cycle_slot;
  logic        [1:0]                  cycle_valid;
  logic                               cycle_cut;
  logic                               cycle_idle;
  logic                               swap_planned;
  logic                               cycle_planning;
  logic                               entry_release;
  logic                               entry_release_slot;
  logic                               entry_rd_en;
  logic                               entry_rd_bank;
  entry_index_t                       entry_rd_addr;
  logic                               entry_valid;
  gate_event_t                        entry_event;
  logic                               queue_full;
  logic                               nx_valid_q;
  sched_time_t                        nx_time_q;
  /* verilator lint_off UNUSEDSIGNAL */
  gate_event_t [1:0]                  nx_pair;                // closes are taken with their terms
  /* verilator lint_on UNUSEDSIGNAL */
  close_off_t  [RING-1:0][NUM_CLASSES-1:0] ring_close;
  offset_t     [RING-1:0]             ring_elapsed;
  step_t                              ring_step;
  class_mask_t [RING-1:0]             ring_clamp;
  ring_index_t                        ring_read;
  ring_index_t                        ring_second;
  ring_index_t                        ring_active;
  logic                               nx_swap;
  class_mask_t                        fired_gates;
  class_mask_t                        fired_unlimited;
  class_mask_t                        active_unlimited;
  logic                               fire;
  logic                               skip;
  logic                               hold_event;
  logic                               swap_fire;
  class_mask_t                        gate_q;

  // swap in the next few cycles
  time_part_t                         near_part_q;
  sched_time_t                        near_time_q;
  logic                               swap_near_q;

  // RAM ports
  logic                               admin_en;
  entry_index_t                       admin_addr;
  entry_state_t                       admin_state_rdata;
  ns_t                                admin_interval_rdata;
  gate_entry_t                        admin_rdata;
  logic                               admin_state_we;
  logic                               admin_interval_we;
  logic        [1:0]                  bank_en;
  logic        [1:0]                  bank_we;
  entry_index_t [1:0]                 bank_addr;
  bank_entry_t  [1:0]                 bank_rdata;

  // list window access
  logic                               list_wait_q;
  logic                               list_write_q;
  logic                               list_oper_q;
  entry_index_t                       list_index_q;
  logic                               list_word_q;
  ns_t                                list_wdata_q;
  logic                               list_data_q;
  logic                               list_issue;
  logic                               list_refuse;
  gate_entry_t                        list_entry;
  entry_state_t                       list_state;

  assign now     = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};
  assign latency = regs_gate_config.min_latency;

  // ---------------------------------------------------------------------------
  // List RAMs
  // ---------------------------------------------------------------------------
  // The administrative list is split by register word so that a word write
  // needs no read-modify-write.
  arn_ram_1rw #(
    .WIDTH ($bits(entry_state_t)),
    .DEPTH (ENTRIES)
  ) u_admin_state (
    .clk   (core_clk),
    .en    (admin_en),
    .we    (admin_state_we),
    .addr  (admin_addr),
    .wdata (list_state),
    .rdata (admin_state_rdata)
  );

  arn_ram_1rw #(
    .WIDTH (NS_W),
    .DEPTH (ENTRIES)
  ) u_admin_interval (
    .clk   (core_clk),
    .en    (admin_en),
    .we    (admin_interval_we),
    .addr  (admin_addr),
    .wdata (list_wdata_q),
    .rdata (admin_interval_rdata)
  );

  assign admin_rdata = '{state: admin_state_rdata, interval: admin_interval_rdata};

  // register word: gate states in bits 7:0, operation in bits 9:8
  assign list_state  = '{gates: list_wdata_q[NUM_CLASSES-1:0],
                         op: gate_op_t'(list_wdata_q[NUM_CLASSES+1:NUM_CLASSES])};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    arn_ram_1rw #(
      .WIDTH ($bits(bank_entry_t)),
      .DEPTH (ENTRIES)
    ) u_bank (
      .clk   (core_clk),
      .en    (bank_en[b]),
      .we    (bank_we[b]),
      .addr  (bank_addr[b]),
      .wdata (commit_bank_wr_data),
      .rdata (bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // RAM port owners
  // ---------------------------------------------------------------------------
  // The sweep owns the administrative list while the engine is busy, when
  // register accesses to it are refused. The prefetch has the banks
  // first, and a register read of it waits for a free cycle.
  assign list_refuse = list_wait_q && !list_oper_q && (ctl_q != CTL_IDLE);

  always_comb begin
    list_issue = 1'b0;
    if (list_wait_q && !list_data_q && !list_refuse) begin
      if (!list_oper_q) begin
        list_issue = 1'b1;
      end else begin
        list_issue = !(entry_rd_en && (entry_rd_bank == bank_q));
      end
    end
  end

  always_comb begin
    admin_en          = commit_admin_rd_en;
    admin_addr        = commit_admin_rd_addr;
    admin_state_we    = 1'b0;
    admin_interval_we = 1'b0;
    if (list_issue && !list_oper_q) begin
      admin_en          = 1'b1;
      admin_addr        = list_index_q;
      admin_state_we    = list_write_q && !list_word_q;
      admin_interval_we = list_write_q && list_word_q;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = entry_rd_addr;
      if (commit_bank_wr_en && (b[0] == !bank_q)) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = commit_bank_wr_addr;
      end else if (entry_rd_en && (b[0] == entry_rd_bank)) begin
        bank_en[b]   = 1'b1;
      end else if (list_issue && list_oper_q && (b[0] == bank_q)) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = list_index_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List window access
  // ---------------------------------------------------------------------------
  assign list_entry = list_oper_q ? bank_rdata[bank_q].entry : admin_rdata;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      list_wait_q          <= 1'b0;
      list_write_q         <= 1'b0;
      list_oper_q          <= 1'b0;
      list_index_q         <= '0;
      list_word_q          <= 1'b0;
      list_wdata_q         <= '0;
      list_data_q          <= 1'b0;
      gate_regs_list_done  <= 1'b0;
      gate_regs_list_error <= 1'b0;
      gate_regs_list_rdata <= '0;
    end else begin
      gate_regs_list_done <= 1'b0;
      if (regs_gate_list_valid) begin
        list_wait_q  <= 1'b1;
        list_write_q <= regs_gate_list_write;
        list_oper_q  <= regs_gate_list_oper;
        list_index_q <= regs_gate_list_index;
        list_word_q  <= regs_gate_list_word;
        list_wdata_q <= regs_gate_list_wdata[NS_W-1:0];
      end else if (list_refuse) begin
        list_wait_q          <= 1'b0;
        gate_regs_list_done  <= 1'b1;
        gate_regs_list_error <= 1'b1;
        gate_regs_list_rdata <= '0;
      end else if (list_issue && list_write_q) begin
        list_wait_q          <= 1'b0;
        gate_regs_list_done  <= 1'b1;
        gate_regs_list_error <= 1'b0;
        gate_regs_list_rdata <= '0;
      end else if (list_issue) begin
        list_data_q <= 1'b1;
      end else if (list_data_q) begin
        list_data_q          <= 1'b0;
        list_wait_q          <= 1'b0;
        gate_regs_list_done  <= 1'b1;
        gate_regs_list_error <= 1'b0;
        gate_regs_list_rdata <= list_word_q ? 32'(list_entry.interval)
                                : 32'({list_entry.state.op, list_entry.state.gates});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit sweep and cycle start search
  // ---------------------------------------------------------------------------
  arn_sch_commit u_commit (
    .core_clk                (core_clk),
    .core_rst_n              (core_rst_n),
    .gate_commit_start       (commit_start),
    .gate_commit_abort       (disable_all),
    .gate_commit_length      (regs_gate_config.admin.length),
    .commit_admin_rd_en      (commit_admin_rd_en),
    .commit_admin_rd_addr    (commit_admin_rd_addr),
    .admin_commit_rd_data    (admin_rdata),
    .commit_bank_wr_en       (commit_bank_wr_en),
    .commit_bank_wr_addr     (commit_bank_wr_addr),
    .commit_bank_wr_data     (commit_bank_wr_data),
    .commit_gate_busy        (commit_busy),
    .commit_gate_done        (commit_done),
    .commit_gate_head_gates  (commit_head_gates),
    .commit_gate_head_to_end (commit_head_to_end),
    .commit_gate_head_follow (commit_head_follow)
  );

  arn_sch_search u_search (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_n),
    .gate_search_start   (search_start),
    .gate_search_abort   (search_abort),
    .gate_search_point   (search_point),
    .gate_search_base    (search_base),
    .gate_search_cycle   (search_cycle),
    .gate_search_latency (latency),
    .search_gate_busy    (search_busy),
    .search_gate_done    (search_done),
    .search_gate_start   (search_result),
    .search_gate_start_adj (search_result_adj),
    .search_gate_moved   (search_moved)
  );

  // The search starts one margin after the comparison time, so its result
  // is still ahead when it ends. The point lags the time by one cycle, which
  // the margin covers.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      point_lead_q <= '0;
      point_part_q <= '0;
      search_point <= '0;
    end else begin
      point_lead_q <= NS_W'(latency) + NS_W'(START_MARGIN);
      point_part_q <= time_add_start(now, point_lead_q);
      search_point <= time_add_finish(point_part_q);
    end
  end


  // The loaded bank's schedule is searched for a commit and for a pending
  // change, the running one otherwise.
  assign search_loaded = pending_q || search_for_commit_q || (ctl_q == CTL_SWEEP);
  assign search_base   = search_loaded ? bank_sched_q[!bank_q].base : bank_sched_q[bank_q].base;
  assign search_cycle  = search_loaded ? bank_sched_q[!bank_q].cycle : bank_sched_q[bank_q].cycle;

  assign disable_all  = !regs_gate_config.enabled;
  assign commit_start = regs_gate_commit && (ctl_q == CTL_IDLE) && !disable_all;
  assign restart      = tb_discontinuity && (running_q || pending_q || (ctl_q != CTL_IDLE));
  assign search_abort = disable_all;

  // A commit replaces a pending change. Before a list runs the first start
  // may already be prepared, and it is dropped. While a list runs the
  // registers refuse a replacement once the cycle of the change is prepared.
  assign replace       = commit_start && pending_q;
  assign drop_prefetch = replace && !running_q;
  assign flush         = disable_all || restart || drop_prefetch;

  // The search after a step starts two cycles later, once the search point
  // has the new time. A step during the sweep is taken up by the search that
  // follows it.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      restart_q  <= 1'b0;
      restart_q2 <= 1'b0;
    end else begin
      restart_q  <= restart && (ctl_q != CTL_SWEEP) && !disable_all;
      restart_q2 <= restart_q && !restart && !disable_all;
    end
  end

  assign search_start = !disable_all
                        && (((ctl_q == CTL_SWEEP) && commit_done) || restart_q2);
  assign search_end   = (ctl_q == CTL_SEARCH) && search_done && !restart && !restart_q && !restart_q2;
  assign change_load  = search_end && (search_for_commit_q || pending_q) && !disable_all;

  // A list starts at the found time with entry 0. A commit while a list
  // runs is planned into its cycles instead.
  assign seed = search_end && !disable_all && cycle_idle
                && !(search_for_commit_q && running_q && !resync_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ctl_q               <= CTL_IDLE;
      search_for_commit_q <= 1'b0;
      pending_q           <= 1'b0;
      change_time_q       <= '0;
      change_adj_q        <= '0;
      change_errors_q     <= '0;
      bank_sched_q        <= '0;
      bank_head_q         <= '0;
    end else if (disable_all) begin
      ctl_q     <= CTL_IDLE;
      pending_q <= 1'b0;
    end else begin
      unique case (ctl_q)
        CTL_IDLE: begin
          if (commit_start) begin
            ctl_q                 <= CTL_SWEEP;
            pending_q             <= 1'b0;
            bank_sched_q[!bank_q] <= regs_gate_config.admin;
          end else if (restart) begin
            ctl_q <= CTL_SEARCH;
          end
        end
        CTL_SWEEP: begin
          if (commit_done) begin
            ctl_q               <= CTL_SEARCH;
            search_for_commit_q <= 1'b1;
            for (int c = 0; c < NUM_CLASSES; c++) begin
              bank_head_q[!bank_q].gates[c]     <= commit_head_gates[c];
              bank_head_q[!bank_q].follow[c]    <= commit_head_follow[c];
              bank_head_q[!bank_q].unlimited[c] <= commit_head_gates[c]
                                                   && (commit_head_to_end[c]
                                                       || (commit_head_follow[c]
                                                           >= bank_sched_q[!bank_q].cycle));
            end
          end
        end
        CTL_SEARCH: begin
          if (search_end) begin
            ctl_q               <= CTL_IDLE;
            search_for_commit_q <= 1'b0;
            if (search_for_commit_q || pending_q) begin
              pending_q     <= 1'b1;
              change_time_q <= search_result;
              change_adj_q  <= search_result_adj;
            end
            if (search_for_commit_q && search_moved && running_q) begin
              change_errors_q <= change_errors_q + 1'b1;
            end
          end
        end
        default: ctl_q <= CTL_IDLE;
      endcase
      if (swap_fire) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      second_less_spread_q <= '0;
      spread_cycle_q       <= '0;
    end else begin
      second_less_spread_q <= 34'(NS_PER_SEC) - 34'(regs_gate_config.spread) - 34'(CYCLE_BOUND);
      spread_cycle_q       <= 34'(regs_gate_config.spread) + 34'(CYCLE_BOUND);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle planner
  // ---------------------------------------------------------------------------
  arn_sch_gate_cycle u_cycle (
    .core_clk                 (core_clk),
    .core_rst_n               (core_rst_n),
    .gate_cycle_flush         (flush),
    .gate_cycle_seed          (seed),
    .gate_cycle_seed_start    (search_result_adj),
    .gate_cycle_seed_bank     ((search_for_commit_q || pending_q) ? !bank_q : bank_q),
    .gate_cycle_seed_swap     (search_for_commit_q || pending_q),
    .gate_cycle_sched         (bank_sched_q),
    .gate_cycle_pending       (pending_q),
    .gate_cycle_change_load   (change_load),
    .gate_cycle_change        (change_adj_q),
    .gate_cycle_swap_fired    (swap_fire),
    .tb_ptp_time              (tb_ptp_time),
    .entry_cycle_release      (entry_release),
    .entry_cycle_release_slot (entry_release_slot),
    .cycle_entry_slot         (cycle_slot),
    .cycle_entry_valid        (cycle_valid),
    .cycle_entry_cut          (cycle_cut),
    .cycle_gate_idle          (cycle_idle),
    .cycle_gate_swap_planned  (swap_planned),
    .cycle_gate_planning      (cycle_planning)
  );

  // ---------------------------------------------------------------------------
  // Entry prefetch
  // ---------------------------------------------------------------------------
  arn_sch_gate_entry u_entry (
    .core_clk                 (core_clk),
    .core_rst_n               (core_rst_n),
    .gate_entry_flush         (flush),
    .gate_entry_heads         (bank_head_q),
    .gate_entry_hold_advance  (regs_gate_config.hold_advance),
    .tb_ptp_time              (tb_ptp_time),
    .cycle_entry_slot         (cycle_slot),
    .cycle_entry_valid        (cycle_valid),
    .cycle_entry_cut          (cycle_cut),
    .entry_cycle_release      (entry_release),
    .entry_cycle_release_slot (entry_release_slot),
    .entry_gate_rd_en         (entry_rd_en),
    .entry_gate_rd_bank       (entry_rd_bank),
    .entry_gate_rd_addr       (entry_rd_addr),
    .gate_entry_rd_data       (bank_rdata),
    .queue_entry_full         (queue_full),
    .entry_queue_valid        (entry_valid),
    .entry_queue_event        (entry_event)
  );

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------
  arn_sch_gate_queue u_queue (
    .core_clk                      (core_clk),
    .core_rst_n                    (core_rst_n),
    .gate_queue_flush              (flush),
    .gate_queue_pending            (pending_q),
    .gate_queue_change             (change_adj_q),
    .gate_queue_change_load        (change_load),
    .gate_queue_spread_cycle       (spread_cycle_q),
    .tb_ptp_time                   (tb_ptp_time),
    .entry_queue_valid             (entry_valid),
    .entry_queue_event             (entry_event),
    .queue_entry_full              (queue_full),
    .queue_gate_valid              (nx_valid_q),
    .queue_gate_event              (nx_pair),
    .queue_gate_fire               (fire),
    .queue_gate_skip               (skip),
    .queue_gate_hold_event         (hold_event),
    .queue_gate_ring_close         (ring_close),
    .queue_gate_ring_elapsed       (ring_elapsed),
    .queue_gate_step               (ring_step),
    .queue_gate_ring_clamp         (ring_clamp),
    .queue_gate_read               (ring_read),
    .queue_gate_second             (ring_second),
    .queue_gate_active             (ring_active),
    .queue_gate_active_unlimited   (active_unlimited)
  );

  assign nx_time_q       = nx_pair[0].at;
  assign nx_swap         = nx_pair[0].swap || nx_pair[1].swap;
  assign swap_fire       = (fire && nx_pair[0].swap) || (skip && nx_pair[1].swap);
  assign fired_gates     = skip ? nx_pair[1].state.gates : nx_pair[0].state.gates;
  assign fired_unlimited = skip ? nx_pair[1].unlimited : nx_pair[0].unlimited;

  // ---------------------------------------------------------------------------
  // Running list and resynchronisation
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      running_q <= 1'b0;
      resync_q  <= 1'b0;
      bank_q    <= 1'b0;
    end else if (disable_all) begin
      running_q <= 1'b0;
      resync_q  <= 1'b0;
    end else begin
      if (restart && running_q) begin
        resync_q <= 1'b1;
      end else if (fire) begin
        resync_q <= 1'b0;
      end
      if (fire) begin
        running_q <= 1'b1;
      end
      if (swap_fire) begin
        bank_q <= !bank_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gate states and open times
  // ---------------------------------------------------------------------------
  arn_sch_gate_open u_open (
    .core_clk                     (core_clk),
    .core_rst_n                   (core_rst_n),
    .gate_open_disable            (disable_all),
    .gate_open_admin_gate         (regs_gate_config.admin_gate),
    .gate_open_running            (running_q),
    .gate_open_resync             (resync_q),
    .gate_open_pending            (pending_q),
    .gate_open_change             (change_adj_q),
    .gate_open_min_latency        (regs_gate_config.min_latency),
    .gate_open_lead               (regs_gate_config.open_lead),
    .gate_open_spread_cycle       (spread_cycle_q),
    .gate_open_second_less_spread (second_less_spread_q),
    .tb_ptp_time                  (tb_ptp_time),
    .queue_open_fire              (fire),
    .queue_open_skip              (skip),
    .queue_open_hold_event        (hold_event),
    .queue_open_hold_op           (nx_pair[0].state.op),
    .queue_open_gates             (fired_gates),
    .queue_open_unlimited         (fired_unlimited),
    .queue_open_ring_close        (ring_close),
    .queue_open_ring_elapsed      (ring_elapsed),
    .queue_open_step              (ring_step),
    .queue_open_ring_clamp        (ring_clamp),
    .queue_open_read              (ring_read),
    .queue_open_second            (ring_second),
    .queue_open_active            (ring_active),
    .queue_open_active_unlimited  (active_unlimited),
    .open_gate_states             (gate_q),
    .gate_sel_open                (gate_sel_open),
    .gate_sel_open_ns             (gate_sel_open_ns),
    .gate_sel_unlimited           (gate_sel_unlimited),
    .gate_hold_list               (gate_hold_list),
    .gate_regs_states             (gate_regs_states)
  );

  // ---------------------------------------------------------------------------
  // Swap ahead
  // ---------------------------------------------------------------------------
  // A commit waits while a swap is due within 16 ns, from registered terms
  // only, so that it never meets the swap in the same cycle.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      near_part_q <= '0;
      near_time_q <= '0;
      swap_near_q <= 1'b0;
    end else begin
      near_part_q <= time_add_start(now, NS_W'(16));
      near_time_q <= time_add_finish(near_part_q);
      swap_near_q <= nx_valid_q && nx_swap && time_ge(near_time_q, nx_time_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign gate_hold_resync        = resync_q;
  assign gate_regs_busy          = (ctl_q != CTL_IDLE) || commit_busy || search_busy;
  assign gate_regs_pending       = pending_q;
  // A running list's change can no longer be replaced once the cycle that
  // ends at it is prepared, nor while the list resynchronises.
  assign gate_regs_locked        = pending_q && ((running_q && swap_planned) || resync_q);
  assign gate_regs_planning      = cycle_planning || swap_near_q;
  assign gate_regs_running       = running_q;
  assign gate_regs_change_time   = change_time_q;
  assign gate_regs_change_errors = change_errors_q;
  assign gate_regs_oper          = running_q ? bank_sched_q[bank_q] : '0;

endmodule
