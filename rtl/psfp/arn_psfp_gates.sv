// =============================================================================
// arn_psfp_gates.sv : stream gate schedules and verdicts
// =============================================================================

module arn_psfp_gates
  import arn_pkg::*;
  import arn_psfp_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,
  // Schedules run on whole nanoseconds.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ptp_time_t                         tb_ptp_time,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                              tb_discontinuity,
  output logic                              gates_init_done,

  // verdict at lookup
  input  gate_query_t                       fwd_psfp_gate_query,
  output gate_verdict_t                     psfp_fwd_gate_verdict,

  // GateClosedDueToInvalidRx
  input  logic                              cmp_gates_close_valid,
  input  gate_id_t                          cmp_gates_close_gate,
  input  logic                              regs_gates_clear_valid,
  input  logic [$clog2(GATE_WORDS)-1:0]     regs_gates_clear_word,
  input  logic [31:0]                       regs_gates_clear_mask,
  output logic [NUM_STREAM_GATES-1:0]       gates_closed,

  // gate window
  input  logic                              regs_gate_cmd_valid,
  input  gate_cmd_t                         regs_gate_cmd,
  input  gate_id_t                          regs_gate_index,
  input  gate_admin_t                       regs_gate_admin,
  output logic                              gates_regs_busy,
  output logic                              gates_regs_done,
  output logic                              gates_regs_refused,
  output gate_admin_t                       gates_regs_admin,
  output gate_state_t                       gates_regs_oper,
  output logic                              gates_regs_pending,

  // pool window
  input  logic                              regs_pool_cmd_valid,
  input  logic                              regs_pool_write,
  input  pool_index_t                       regs_pool_index,
  input  pool_entry_t                       regs_pool_wdata,
  output logic                              pool_regs_done,
  output pool_entry_t                       pool_regs_rdata
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  timestamp_t                  now;
  logic                        init_active_q;
  gate_id_t                    init_index_q;
  logic [NUM_STREAM_GATES-1:0] pending_q;
  logic [NUM_STREAM_GATES-1:0] resync_q;
  logic                        step;
  logic                        step_q;

  logic                        view_rd_en;
  gate_id_t                    view_rd_addr;
  gate_view_t                  view_rd_data;
  logic                        view_wr_en;
  gate_id_t                    view_wr_addr;
  gate_view_t                  view_wr_data;

  gate_oper_t                  oper_rd_data;
  logic                        oper_wr_en;
  gate_id_t                    oper_wr_addr;
  gate_oper_t                  oper_wr_data;

  logic                        pend_rd_en;
  gate_pending_t               pend_rd_data;
  logic                        pend_wr_en;
  gate_id_t                    pend_wr_addr;
  gate_pending_t               pend_wr_data;

  logic                        pool_eng_rd_en;
  pool_index_t                 pool_eng_rd_addr;
  pool_entry_t                 pool_eng_rd_data;
  logic                        pool_wr_en;

  assign now             = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};
  assign step            = tb_discontinuity;
  assign gates_init_done = !init_active_q;

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------
  arn_ram_1r1w #(
    .WIDTH ($bits(gate_view_t)),
    .DEPTH (NUM_STREAM_GATES)
  ) u_view_ram (
    .clk     (core_clk),
    .rd_en   (view_rd_en),
    .rd_addr (view_rd_addr),
    .rd_data (view_rd_data),
    .wr_en   (view_wr_en),
    .wr_addr (view_wr_addr),
    .wr_data (view_wr_data)
  );

  gate_id_t eng_gate_q;
  logic     eng_run;

  arn_ram_1r1w #(
    .WIDTH ($bits(gate_oper_t)),
    .DEPTH (NUM_STREAM_GATES)
  ) u_oper_ram (
    .clk     (core_clk),
    .rd_en   (eng_run),
    .rd_addr (eng_gate_q),
    .rd_data (oper_rd_data),
    .wr_en   (oper_wr_en),
    .wr_addr (oper_wr_addr),
    .wr_data (oper_wr_data)
  );

  arn_ram_1r1w #(
    .WIDTH ($bits(gate_pending_t)),
    .DEPTH (NUM_STREAM_GATES)
  ) u_pending_ram (
    .clk     (core_clk),
    .rd_en   (pend_rd_en),
    .rd_addr (eng_gate_q),
    .rd_data (pend_rd_data),
    .wr_en   (pend_wr_en),
    .wr_addr (pend_wr_addr),
    .wr_data (pend_wr_data)
  );

  // The pool is held twice, one copy for the engine and one for the window
  // and the commit check, so that neither waits for the other.
  arn_ram_1r1w #(
    .WIDTH ($bits(pool_entry_t)),
    .DEPTH (POOL_ENTRIES)
  ) u_pool_engine_ram (
    .clk     (core_clk),
    .rd_en   (pool_eng_rd_en),
    .rd_addr (pool_eng_rd_addr),
    .rd_data (pool_eng_rd_data),
    .wr_en   (pool_wr_en),
    .wr_addr (regs_pool_index),
    .wr_data (regs_pool_wdata)
  );

  assign pool_wr_en = regs_pool_cmd_valid && regs_pool_write;

  // ---------------------------------------------------------------------------
  // Initialisation sweep
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (&init_index_q) begin
        init_active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict, Q0 read, Q1 compare, Q2 answer
  // ---------------------------------------------------------------------------
  logic          query_q;
  timestamp_t    query_time_q;
  logic          query_closed_q;
  logic          query_resync_q;
  logic          query_pend_q;
  logic          query_held;
  gate_state_t   verdict_state;
  logic          mgmt_view_read;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      query_q <= 1'b0;
    end else begin
      query_q <= fwd_psfp_gate_query.valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (fwd_psfp_gate_query.valid) begin
      query_time_q   <= fwd_psfp_gate_query.timestamp;
      query_closed_q <= gates_closed[fwd_psfp_gate_query.gate];
      query_resync_q <= resync_q[fwd_psfp_gate_query.gate];
      query_pend_q   <= pending_q[fwd_psfp_gate_query.gate];
    end
  end

  // A gate waiting for its place after a time step is closed, unless it
  // holds one state for good and has no change pending. A stamp older than
  // the states kept is judged closed.
  assign query_held = view_rd_data.t_next == TIME_NEVER && !query_pend_q;

  always_comb begin
    if (time_before(query_time_q, view_rd_data.t_older)) begin
      verdict_state = GATE_CLOSED;
    end else if (time_before(query_time_q, view_rd_data.t_prev)) begin
      verdict_state = view_rd_data.older;
    end else if (time_before(query_time_q, view_rd_data.t_cur)) begin
      verdict_state = view_rd_data.prev;
    end else if (time_before(query_time_q, view_rd_data.t_next)) begin
      verdict_state = view_rd_data.cur;
    end else begin
      verdict_state = view_rd_data.next;
    end
    if (query_resync_q && query_held) begin
      verdict_state = view_rd_data.cur;
    end
    if (query_closed_q || (query_resync_q && !query_held)) begin
      verdict_state = '0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      psfp_fwd_gate_verdict <= '{open: 1'b1, default: '0};
    end else if (query_q) begin
      psfp_fwd_gate_verdict <= '{open:      verdict_state.open,
                                 ipv_valid: verdict_state.ipv_valid,
                                 ipv:       verdict_state.ipv};
    end
  end

  assign view_rd_en   = fwd_psfp_gate_query.valid || mgmt_view_read;
  assign view_rd_addr = fwd_psfp_gate_query.valid ? fwd_psfp_gate_query.gate : regs_gate_index;

  // ---------------------------------------------------------------------------
  // Closed latch
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gates_closed <= '0;
    end else begin
      for (int g = 0; g < NUM_STREAM_GATES; g++) begin
        if (cmp_gates_close_valid && cmp_gates_close_gate == gate_id_t'(g)) begin
          gates_closed[g] <= 1'b1;
        end else if (regs_gates_clear_valid && regs_gates_clear_word == ($clog2(GATE_WORDS))'(g / 32)
                     && regs_gates_clear_mask[g % 32]) begin
          gates_closed[g] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gate engine, one gate a cycle
  // ---------------------------------------------------------------------------
  // E0 reads the schedule and the pending change, E1 compares with the PTP
  // time and starts the additions, E3 picks the next entry and reads it from
  // the pool, E4 writes the schedule back. A gate comes round again only
  // after 256 cycles, so the stages never hold one gate twice.
  logic          e1_valid_q;
  logic          e2_valid_q;
  logic          e3_valid_q;
  logic          e4_valid_q;
  gate_id_t      e1_gate_q;
  gate_id_t      e2_gate_q;
  gate_id_t      e3_gate_q;
  gate_id_t      e4_gate_q;
  logic          e1_pend_q;
  logic          e1_resync_q;
  logic          e1_found_q;
  timestamp_t    e1_now_q;
  gate_oper_t    e2_oper_q;
  gate_oper_t    e3_oper_q;
  gate_oper_t    e4_oper_q;
  gate_pending_t e2_pend_q;
  gate_pending_t e3_pend_q;
  gate_pending_t e4_pend_q;
  logic          e2_replace_q;
  logic          e3_replace_q;
  logic          e4_replace_q;
  logic          e2_advance_q;
  logic          e3_advance_q;
  logic          e4_advance_q;
  logic          e2_catch_q;
  logic          e3_catch_q;
  logic          e4_catch_q;
  logic          e2_restart_q;
  logic          e3_restart_q;
  logic          e4_restart_q;
  logic          e2_change_q;
  logic          e3_change_q;
  logic          e4_change_q;
  logic          e2_settled_q;
  logic          e3_settled_q;
  logic          e4_settled_q;
  logic          e2_rebase_q;
  logic          e3_rebase_q;
  logic          e4_rebase_q;
  pool_index_t   e4_following_q;
  timestamp_t    e4_t_following_q;
  timestamp_t    e4_cycle_end_q;
  timestamp_t    e4_change_end_q;
  timestamp_t    e4_ext_next_q;

  logic          due;
  logic          catch_up;
  logic          replace;
  logic          starts_cycle;
  logic          change_held;
  logic          restart;
  logic          search_go;
  logic          settle;
  gate_pending_t pend_eff;
  timestamp_t    entry_end;
  timestamp_t    cycle_next;
  timestamp_t    change_plus;
  timestamp_t    ext_plus;
  logic          wrap;
  pool_index_t   following;

  logic          search_owned_q;
  logic          search_found_q;
  gate_id_t      search_gate_q;
  // The busy flag is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          search_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          search_done;
  timestamp_t    search_start;

  assign eng_run    = !init_active_q;
  assign pend_rd_en = eng_run;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eng_gate_q <= '0;
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e4_valid_q <= 1'b0;
    end else begin
      if (eng_run) begin
        eng_gate_q <= eng_gate_q + 1'b1;
      end
      e1_valid_q <= eng_run;
      e2_valid_q <= e1_valid_q;
      e3_valid_q <= e2_valid_q;
      e4_valid_q <= e3_valid_q;
    end
  end

  // E1 decision
  // A gate waiting for its place after a time step takes no other action. A
  // change that is committed or loaded but not yet started is searched
  // instead of the running list, which it would replace anyway.
  always_comb begin
    change_held  = e1_pend_q || oper_rd_data.view.change_next;
    due          = !time_before(e1_now_q, oper_rd_data.view.t_next);
    catch_up     = !e1_resync_q && e1_pend_q && !time_before(e1_now_q, pend_rd_data.change_time);
    starts_cycle = !oper_rd_data.hold && oper_rd_data.next_index == oper_rd_data.base;
    replace      = !e1_resync_q && e1_pend_q && !catch_up
                   && (!time_before(oper_rd_data.view.t_next, pend_rd_data.change_time)
                       || (starts_cycle
                           && !time_before(oper_rd_data.view.t_next, pend_rd_data.ext_time)));
    restart      = e1_resync_q && e1_found_q && search_found_q;
    settle       = e1_resync_q && !e1_found_q && !change_held && oper_rd_data.hold;
    search_go    = e1_resync_q && !e1_found_q && !settle && !search_owned_q && !step_q;

    pend_eff = pend_rd_data;
    if (e1_resync_q && !change_held) begin
      pend_eff            = '0;
      pend_eff.base       = oper_rd_data.base;
      pend_eff.last       = oper_rd_data.last;
      pend_eff.cycle_time = oper_rd_data.cycle_time;
      pend_eff.cycle_ext  = oper_rd_data.view.ext;
    end
    if (restart) begin
      pend_eff.change_time = search_start;
    end
  end

  always_ff @(posedge core_clk) begin
    if (eng_run) begin
      e1_gate_q   <= eng_gate_q;
      e1_pend_q   <= pending_q[eng_gate_q];
      e1_resync_q <= resync_q[eng_gate_q];
      e1_found_q  <= search_found_q && search_gate_q == eng_gate_q;
      e1_now_q    <= now;
    end
    if (e1_valid_q) begin
      e2_gate_q    <= e1_gate_q;
      e2_oper_q    <= oper_rd_data;
      e2_pend_q    <= pend_eff;
      e2_replace_q <= replace || restart;
      e2_advance_q <= !e1_resync_q && !replace && due;
      e2_catch_q   <= catch_up;
      e2_restart_q <= restart;
      e2_change_q  <= !restart || change_held;
      e2_rebase_q  <= settle;
    end
    if (e2_valid_q) begin
      e3_gate_q    <= e2_gate_q;
      e3_oper_q    <= e2_oper_q;
      e3_pend_q    <= e2_pend_q;
      e3_replace_q <= e2_replace_q;
      e3_advance_q <= e2_advance_q;
      e3_catch_q   <= e2_catch_q;
      e3_restart_q <= e2_restart_q;
      e3_change_q  <= e2_change_q;
      e3_rebase_q  <= e2_rebase_q;
    end
  end

  // A step while a gate is settled in the pipeline, or in the cycle of its
  // read, keeps its flag set.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      step_q       <= 1'b0;
      e2_settled_q <= 1'b0;
      e3_settled_q <= 1'b0;
      e4_settled_q <= 1'b0;
    end else begin
      step_q       <= step;
      e2_settled_q <= e1_valid_q && (restart || settle) && !step && !step_q;
      e3_settled_q <= e2_valid_q && e2_settled_q && !step;
      e4_settled_q <= e3_valid_q && e3_settled_q && !step;
    end
  end

  // additions, started in E1 and done in E3
  // The engine stages carry their own valid flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] add_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  arn_psfp_time_add u_add_entry_end (
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .in_valid   (e1_valid_q),
    .in_time    (oper_rd_data.view.t_next),
    .in_delta   (oper_rd_data.next_interval),
    .out_valid  (add_valid[0]),
    .out_time   (entry_end)
  );

  arn_psfp_time_add u_add_cycle_next (
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .in_valid   (e1_valid_q),
    .in_time    (oper_rd_data.cycle_end),
    .in_delta   (oper_rd_data.cycle_time),
    .out_valid  (add_valid[1]),
    .out_time   (cycle_next)
  );

  arn_psfp_time_add u_add_change (
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .in_valid   (e1_valid_q),
    .in_time    (pend_eff.change_time),
    .in_delta   (pend_eff.cycle_time),
    .out_valid  (add_valid[2]),
    .out_time   (change_plus)
  );

  arn_psfp_time_add u_add_ext (
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .in_valid   (e1_valid_q),
    .in_time    (pend_rd_data.ext_time),
    .in_delta   (pend_rd_data.cycle_time),
    .out_valid  (add_valid[3]),
    .out_time   (ext_plus)
  );

  // E3 next entry
  always_comb begin
    wrap      = !time_before(entry_end, e3_oper_q.cycle_end)
                || e3_oper_q.next_index == e3_oper_q.last;
    following = wrap ? e3_oper_q.base : e3_oper_q.next_index + 1'b1;
  end

  assign pool_eng_rd_en   = e3_valid_q && (e3_replace_q || (e3_advance_q && !e3_oper_q.hold));
  assign pool_eng_rd_addr = e3_replace_q ? e3_pend_q.base : following;

  always_ff @(posedge core_clk) begin
    if (e3_valid_q) begin
      e4_gate_q        <= e3_gate_q;
      e4_oper_q        <= e3_oper_q;
      e4_pend_q        <= e3_pend_q;
      e4_replace_q     <= e3_replace_q;
      e4_advance_q     <= e3_advance_q;
      e4_catch_q       <= e3_catch_q;
      e4_restart_q     <= e3_restart_q;
      e4_change_q      <= e3_change_q;
      e4_rebase_q      <= e3_rebase_q;
      e4_following_q   <= following;
      e4_t_following_q <= wrap ? e3_oper_q.cycle_end : entry_end;
      e4_cycle_end_q   <= wrap ? cycle_next : e3_oper_q.cycle_end;
      e4_change_end_q  <= change_plus;
      e4_ext_next_q    <= ext_plus;
    end
  end

  // E4 write back
  // A restart after a time step holds the gate closed until the found cycle
  // start, where the list begins again with its first entry.
  gate_oper_t new_oper;

  always_comb begin
    new_oper = e4_oper_q;
    if (e4_replace_q) begin
      new_oper.view.next        = e4_pend_q.hold ? e4_pend_q.state : pool_eng_rd_data.state;
      new_oper.view.t_next      = e4_pend_q.change_time;
      new_oper.view.change_next = e4_change_q;
      new_oper.next_index       = e4_pend_q.base;
      new_oper.next_interval    = pool_eng_rd_data.interval;
      new_oper.cycle_end        = e4_change_end_q;
      new_oper.hold             = e4_pend_q.hold;
      new_oper.base             = e4_pend_q.base;
      new_oper.last             = e4_pend_q.last;
      new_oper.cycle_time       = e4_pend_q.cycle_time;
      new_oper.view.ext         = e4_pend_q.cycle_ext;
      if (e4_restart_q) begin
        new_oper.view.older   = GATE_CLOSED;
        new_oper.view.prev    = GATE_CLOSED;
        new_oper.view.cur     = GATE_CLOSED;
        new_oper.view.t_older = '0;
        new_oper.view.t_prev  = '0;
        new_oper.view.t_cur   = '0;
      end
    end else if (e4_rebase_q) begin
      new_oper.view.t_older = '0;
      new_oper.view.t_prev  = '0;
      new_oper.view.t_cur   = '0;
    end else if (e4_advance_q) begin
      new_oper.view.older       = e4_oper_q.view.prev;
      new_oper.view.t_older     = e4_oper_q.view.t_prev;
      new_oper.view.prev        = e4_oper_q.view.cur;
      new_oper.view.t_prev      = e4_oper_q.view.t_cur;
      new_oper.view.cur         = e4_oper_q.view.next;
      new_oper.view.t_cur       = e4_oper_q.view.t_next;
      new_oper.view.change_next = 1'b0;
      if (e4_oper_q.hold) begin
        new_oper.view.t_next = TIME_NEVER;
      end else begin
        new_oper.view.next     = pool_eng_rd_data.state;
        new_oper.view.t_next   = e4_t_following_q;
        new_oper.next_index    = e4_following_q;
        new_oper.next_interval = pool_eng_rd_data.interval;
        new_oper.cycle_end     = e4_cycle_end_q;
      end
    end
  end

  always_comb begin
    oper_wr_en   = 1'b0;
    oper_wr_addr = e4_gate_q;
    oper_wr_data = new_oper;
    if (init_active_q) begin
      oper_wr_en        = 1'b1;
      oper_wr_addr      = init_index_q;
      oper_wr_data      = '0;
      oper_wr_data.view = '{older:       GATE_OPEN,
                            prev:        GATE_OPEN,
                            cur:         GATE_OPEN,
                            next:        GATE_OPEN,
                            t_older:     '0,
                            t_prev:      '0,
                            t_cur:       '0,
                            t_next:      TIME_NEVER,
                            change_next: 1'b0,
                            ext:         '0};
      oper_wr_data.hold = 1'b1;
    end else if (e4_valid_q && (e4_replace_q || e4_advance_q || e4_rebase_q)) begin
      oper_wr_en = 1'b1;
    end
  end

  assign view_wr_en   = oper_wr_en;
  assign view_wr_addr = oper_wr_addr;
  assign view_wr_data = oper_wr_data.view;

  // ---------------------------------------------------------------------------
  // Time step resynchronisation
  // ---------------------------------------------------------------------------
  // A step flags every gate. The search takes one flagged gate at its visit
  // and is done before the gate comes round again, when the restart is
  // written. A further step drops the search in progress.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      resync_q <= '0;
    end else if (step) begin
      resync_q <= '1;
    end else if (e4_valid_q && e4_settled_q) begin
      resync_q[e4_gate_q] <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      search_owned_q <= 1'b0;
      search_found_q <= 1'b0;
      search_gate_q  <= '0;
    end else if (step) begin
      search_owned_q <= 1'b0;
      search_found_q <= 1'b0;
    end else if (e1_valid_q && search_go) begin
      search_owned_q <= 1'b1;
      search_found_q <= 1'b0;
      search_gate_q  <= e1_gate_q;
    end else if (e1_valid_q && restart) begin
      search_owned_q <= 1'b0;
      search_found_q <= 1'b0;
    end else if (search_done) begin
      search_found_q <= 1'b1;
    end
  end

  arn_psfp_gate_search u_search (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .gates_search_start (e1_valid_q && search_go && !step),
    .gates_search_abort (step),
    .gates_search_now   (e1_now_q),
    .gates_search_base  (change_held ? pend_rd_data.change_time : oper_rd_data.cycle_end),
    .gates_search_cycle (change_held ? pend_rd_data.cycle_time : oper_rd_data.cycle_time),
    .gates_search_back  (!change_held),
    .search_gates_busy  (search_busy),
    .search_gates_done  (search_done),
    .search_gates_start (search_start)
  );

  // ---------------------------------------------------------------------------
  // Gate window and commit check
  // ---------------------------------------------------------------------------
  logic          commit_pend_write;
  gate_pending_t commit_pend_data;
  logic          engine_pend_write;

  arn_psfp_gate_commit u_commit (
    .core_clk                  (core_clk),
    .core_rst_n                (core_rst_n),
    .gates_commit_now          (now),
    .gates_commit_step         (step),
    .gates_commit_query        (fwd_psfp_gate_query.valid),
    .gates_commit_cur          (view_rd_data.cur),
    .gates_commit_t_next       (view_rd_data.t_next),
    .gates_commit_change_next  (view_rd_data.change_next),
    .gates_commit_ext          (view_rd_data.ext),
    .gates_commit_pending      (pending_q[regs_gate_index]),
    .gates_commit_resync       (resync_q[regs_gate_index]),
    .commit_gates_view_read    (mgmt_view_read),
    .commit_gates_pend_write   (commit_pend_write),
    .commit_gates_pend_data    (commit_pend_data),
    .regs_gate_cmd_valid       (regs_gate_cmd_valid),
    .regs_gate_cmd             (regs_gate_cmd),
    .regs_gate_index           (regs_gate_index),
    .regs_gate_admin           (regs_gate_admin),
    .gates_regs_busy           (gates_regs_busy),
    .gates_regs_done           (gates_regs_done),
    .gates_regs_refused        (gates_regs_refused),
    .gates_regs_admin          (gates_regs_admin),
    .gates_regs_oper           (gates_regs_oper),
    .gates_regs_pending        (gates_regs_pending),
    .regs_pool_cmd_valid       (regs_pool_cmd_valid),
    .regs_pool_write           (regs_pool_write),
    .regs_pool_index           (regs_pool_index),
    .regs_pool_wdata           (regs_pool_wdata),
    .pool_regs_done            (pool_regs_done),
    .pool_regs_rdata           (pool_regs_rdata)
  );

  // The commit writes first. A catch-up write that meets it is dropped and
  // made again at the next visit, because its change time stays behind.
  assign engine_pend_write = e4_valid_q && e4_catch_q && !commit_pend_write;

  always_comb begin
    pend_wr_en   = engine_pend_write || commit_pend_write;
    pend_wr_addr = e4_gate_q;
    pend_wr_data = e4_pend_q;
    pend_wr_data.change_time = e4_change_end_q;
    pend_wr_data.ext_time    = e4_ext_next_q;
    if (commit_pend_write) begin
      pend_wr_addr = regs_gate_index;
      pend_wr_data = commit_pend_data;
    end
  end

  // pending flags: set by a commit, cleared when the engine takes the change
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pending_q <= '0;
    end else begin
      if (e4_valid_q && e4_replace_q) begin
        pending_q[e4_gate_q] <= 1'b0;
      end
      if (commit_pend_write) begin
        pending_q[regs_gate_index] <= 1'b1;
      end
    end
  end

endmodule
