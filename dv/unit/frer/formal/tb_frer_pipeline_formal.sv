// =============================================================================
// tb_frer_pipeline_formal.sv : history rule proof on the FRER pipeline
// =============================================================================

// arn_frer runs as built, with its state RAM, the merge and decision stages
// and both forwarding paths. Every function is set to the vector algorithm
// with a history of 8 through the registers, after which records of any
// function arrive in any cycle, with any received number, and each is
// admitted or refused two cycles later. The cycle counter starts anywhere.
module tb_frer_pipeline_formal
  import arn_pkg::*;
  import arn_frer_pkg::*;
(
  input logic         clk,
  input logic         rec_valid,
  input recovery_id_t rec_id,
  input logic         rec_rtag,
  input seq_t         rec_seq,
  input logic         admit,
  input recovery_id_t watched_id_in,
  input seq_t         watched_in,
  input logic         individual_in,
  input logic [3:0]   period_in,
  input cycle_count_t count_in
);

  localparam int HISTORY  = 8;
  localparam int STEPS    = 2 + 2 * NUM_RECOVERY;
  localparam int STEP_W   = $clog2(STEPS + 1);
  localparam int SETTLE   = 3;

  // ---------------------------------------------------------------------------
  // Reset and the values held from the start
  // ---------------------------------------------------------------------------
  logic         init_q = 1'b1;
  recovery_id_t watched_id;
  seq_t         watched;
  logic         individual;
  logic [3:0]   period;
  cycle_count_t cycle_count;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (init_q) begin
      watched_id  <= watched_id_in;
      watched     <= watched_in;
      individual  <= individual_in;
      period      <= period_in;
      cycle_count <= count_in;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration through the registers
  // ---------------------------------------------------------------------------
  logic [STEP_W-1:0] step_q;
  logic [1:0]        settle_q;
  logic              settled;
  logic              frer_init_done;
  reg_req_t          request;
  reg_rsp_t          response;

  // settings and reset period, then command 1 for every function
  always_comb begin
    request       = '0;
    request.valid = !init_q && frer_init_done && (step_q != STEP_W'(STEPS));
    request.write = 1'b1;
    if (step_q == '0) begin
      request.addr  = 16'h014;
      request.wdata = {17'd0, 7'(HISTORY), 6'd0, individual, 1'b0};
    end else if (step_q == STEP_W'(1)) begin
      request.addr  = 16'h018;
      request.wdata = 32'(period);
    end else if (step_q[0] == 1'b0) begin
      request.addr  = 16'h010;
      request.wdata = 32'((step_q - 2'd2) >> 1);
    end else begin
      request.addr  = 16'h02C;
      request.wdata = 32'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      step_q   <= '0;
      settle_q <= '0;
    end else begin
      if (response.ready && step_q != STEP_W'(STEPS)) begin
        step_q <= step_q + 1'b1;
      end
      if (step_q == STEP_W'(STEPS) && settle_q != 2'(SETTLE)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign settled = (step_q == STEP_W'(STEPS)) && (settle_q == 2'(SETTLE));

  // ---------------------------------------------------------------------------
  // Records, admitted or refused two cycles after the lookahead
  // ---------------------------------------------------------------------------
  frame_record_t lookahead;
  frame_record_t record_q1;
  frame_record_t record_q2;
  logic          valid_q1;
  logic          valid_q2;

  always_comb begin
    lookahead                             = '0;
    lookahead.lookup.frer.recovery_valid  = 1'b1;
    lookahead.lookup.frer.recovery_id     = rec_id;
    lookahead.lookup.frer.rtag_present    = rec_rtag;
    lookahead.lookup.frer.rtag_seq        = rec_seq;
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
    end else begin
      valid_q1 <= rec_valid;
      valid_q2 <= valid_q1;
    end
    record_q1 <= lookahead;
    record_q2 <= record_q1;
  end

  always_comb begin
    if (!settled) begin
      assume (!rec_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  // The outputs are read through the decision stage below.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          qm_valid;
  frame_record_t qm_frame;
  logic          refund_valid;
  frame_record_t refund_frame;
  frer_stat_t    stat;
  /* verilator lint_on UNUSEDSIGNAL */

  arn_frer u_frer (
    .core_clk             (clk),
    .core_rst_n           (!init_q),
    .frer_init_done       (frer_init_done),
    .tb_cycle_count       (cycle_count),
    .psfp_bm_rec_valid    (rec_valid),
    .psfp_bm_rec          (lookahead),
    .bm_frer_frame_valid  (valid_q2 && admit),
    .bm_frer_frame        (record_q2),
    .frer_qm_frame_valid  (qm_valid),
    .frer_qm_frame        (qm_frame),
    .frer_bm_refund_valid (refund_valid),
    .frer_bm_refund       (refund_frame),
    .frer_mgmt_stat       (stat),
    .mgmt_frer_req        (request),
    .frer_mgmt_rsp        (response)
  );

  // ---------------------------------------------------------------------------
  // Views of the pipeline and the RAMs
  // ---------------------------------------------------------------------------
  logic         running;
  logic         write_watched;
  frer_op_t     op_m;
  frer_op_t     op_d;
  frer_state_t  state_m;
  frer_state_t  state_cur;
  frer_state_t  next;
  frer_event_t  outcome;
  frer_state_t  stored;
  frer_state_t  stored_m;
  frer_state_t  stored_d;
  frer_state_t  stored_write;

  assign running       = !init_q && !u_frer.init_active_q;
  assign op_m          = u_frer.op_m;
  assign op_d          = u_frer.op_d;
  assign state_m       = u_frer.state_m;
  assign state_cur     = u_frer.state_cur;
  assign next          = u_frer.decide_next;
  assign outcome       = u_frer.decide_event;
  assign stored        = u_frer.u_state_ram.g_flops.mem[watched_id];
  assign stored_m      = u_frer.u_state_ram.g_flops.mem[op_m.rcvy_id];
  assign stored_d      = u_frer.u_state_ram.g_flops.mem[op_d.rcvy_id];
  assign stored_write  = u_frer.u_state_ram.g_flops.mem[u_frer.state_write_id_q];
  assign write_watched = running && u_frer.state_we && (op_d.rcvy_id == watched_id);

  // ---------------------------------------------------------------------------
  // Shadow of the watched number of the watched function
  // ---------------------------------------------------------------------------
  // passed_q: the number passed since the function's last reset and has
  // stayed within the history of its newest number since.
  logic passed_q;
  logic watched_passes;
  logic first_pass;
  logic within_before;
  logic within_after;
  logic within_stored;
  seq_t behind_before;
  seq_t behind_after;
  seq_t behind_stored;

  assign behind_before  = state_cur.recov_seq - watched;
  assign behind_after   = next.recov_seq - watched;
  assign behind_stored  = stored.recov_seq - watched;
  assign within_before  = !state_cur.take_any && (behind_before < seq_t'(HISTORY));
  assign within_after   = !next.take_any && (behind_after < seq_t'(HISTORY));
  assign within_stored  = !stored.take_any && (behind_stored < seq_t'(HISTORY));
  assign watched_passes = write_watched && u_frer.decide_frame && outcome.passed
                          && (op_d.seq == watched);
  assign first_pass     = outcome.passed && (state_cur.take_any || outcome.reset);

  always_ff @(posedge clk) begin
    if (init_q) begin
      passed_q <= 1'b0;
    end else if (write_watched) begin
      if (u_frer.decide_clear) begin
        passed_q <= 1'b0;
      end else if (outcome.reset || first_pass) begin
        passed_q <= watched_passes;
      end else if (watched_passes) begin
        passed_q <= 1'b1;
      end else if (!within_after) begin
        passed_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Property and the invariants that make it inductive
  // ---------------------------------------------------------------------------
  frer_config_t expected;
  frer_config_t expected_first;
  frer_config_t reset_config;
  history_t     window;

  always_comb begin
    expected                    = '0;
    expected.individual         = individual;
    expected.history_length     = history_len_t'(HISTORY);
    expected.reset_period       = 32'(period);
    expected_first              = expected;
    expected_first.reset_period = '0;
    reset_config                = '0;
    reset_config.history_length = history_len_t'(MIN_HISTORY);
    window                      = history_mask(history_len_t'(HISTORY));
  end

  // configuration sequence, as far as it has gone
  always_comb begin
    if (!init_q) begin
      assert (step_q <= STEP_W'(STEPS));
      assert (!u_frer.regs_cmd_valid);
      if (settle_q != '0) begin
        assert (step_q == STEP_W'(STEPS));
      end
      if (settled || valid_q1 || valid_q2) begin
        assert (settled);
      end
      if (u_frer.init_active_q) begin
        assert (step_q == '0 && settle_q == '0 && !response.ready);
        assert (op_m.kind == OP_NONE && op_d.kind == OP_NONE && !passed_q);
      end
      if (step_q == '0 && !response.ready) begin
        assert (u_frer.u_regs.config_q == reset_config);
      end
      if ((step_q == STEP_W'(1) && !response.ready) || (step_q == '0 && response.ready)) begin
        assert (u_frer.u_regs.config_q == expected_first);
      end
      if (step_q >= STEP_W'(2) || (step_q == STEP_W'(1) && response.ready)) begin
        assert (u_frer.u_regs.config_q == expected);
      end
      for (int f = 0; f < NUM_RECOVERY; f++) begin
        if (step_q == STEP_W'(3 + 2 * f) || (step_q == STEP_W'(2 + 2 * f) && response.ready)) begin
          assert (u_frer.u_regs.rcvy_index_q == recovery_id_t'(f));
        end
        if (step_q > STEP_W'(3 + 2 * f) || (step_q == STEP_W'(3 + 2 * f) && response.ready)) begin
          assert (u_frer.u_config_ram.g_flops.mem[f] == expected);
        end
      end
      if (u_frer.state_write_q) begin
        assert (stored_write == u_frer.state_write_q_data);
      end
    end
  end

  always_comb begin
    if (running) begin
      // the rule: a number passes at most once while it stays within the history
      if (watched_passes && !first_pass) begin
        assert (!(passed_q && within_before));
      end

      // the stored state holds exactly the passed numbers of the window
      if (within_stored) begin
        assert (stored.history[behind_stored[5:0]] == passed_q);
      end
      if (passed_q) begin
        assert (within_stored);
      end
      if (!stored.take_any) begin
        assert (stored.history[0]);
        assert ((stored.history & ~window) == '0);
      end else begin
        assert (stored.history == '0);
      end

      // the RAM write is seen by both later stages
      if (op_m.kind != OP_NONE && op_m.rcvy_valid) begin
        assert (state_m == stored_m);
      end
      if (op_d.kind != OP_NONE && op_d.rcvy_valid) begin
        assert (state_cur == stored_d);
      end

      // admitted records meet their own lookahead
      if (valid_q1) begin
        assert (op_m.kind == OP_FRAME && op_m.rcvy_valid
                && op_m.rcvy_id == record_q1.lookup.frer.recovery_id
                && op_m.rtag_present == record_q1.lookup.frer.rtag_present
                && op_m.seq == record_q1.lookup.frer.rtag_seq);
      end
      if (valid_q2) begin
        assert (op_d.kind == OP_FRAME && op_d.rcvy_valid
                && op_d.rcvy_id == record_q2.lookup.frer.recovery_id
                && op_d.rtag_present == record_q2.lookup.frer.rtag_present
                && op_d.seq == record_q2.lookup.frer.rtag_seq);
      end

      // settings stay as configured
      if (settled) begin
        assert (u_frer.config_rd_m == expected);
        if (op_d.kind != OP_NONE) begin
          assert (u_frer.config_d == expected);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (running) begin
      // a duplicate of the watched number eliminated with the state forwarded
      cover (write_watched && u_frer.decide_frame && u_frer.state_bypass && passed_q
             && op_d.seq == watched && outcome.discarded);
      // a missing older number passed
      cover (watched_passes && !first_pass && !passed_q && behind_before != '0);
      // a new number across the wrap of the sequence numbers
      cover (watched_passes && !first_pass && watched < state_cur.recov_seq
             && seq_t'(watched - state_cur.recov_seq) < seq_t'(HISTORY));
      // a reset timeout of the watched function with a frame of it
      cover (write_watched && u_frer.decide_frame && outcome.reset && passed_q);
      // frames of both functions in consecutive cycles
      cover (write_watched && u_frer.decide_frame && valid_q1 && op_m.rcvy_id != watched_id);
    end
  end

endmodule
