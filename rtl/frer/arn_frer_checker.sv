// =============================================================================
// arn_frer_checker.sv : assertions bound into arn_frer
// =============================================================================

module arn_frer_checker
  import arn_pkg::*;
  import arn_frer_pkg::*;
(
  // Whole records and events come in, and each check reads only its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic          core_clk,
  input logic          core_rst_n,
  input logic          frer_init_done,
  input logic          lookahead_need,
  input logic          regs_cmd_valid,
  input logic          cmd_issued_q,
  input frer_op_t      op_d,
  input logic          bm_frer_frame_valid,
  input frame_record_t bm_frer_frame,
  input logic          frer_bm_refund_valid,
  input logic          decide_frame,
  input logic          decide_clear,
  input frer_event_t   decide_event,
  input logic          state_take_any,
  input frer_config_t  config_d
  /* verilator lint_on UNUSEDSIGNAL */
);

  /* verilator lint_off SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Lookahead alignment
  // ---------------------------------------------------------------------------
  logic needs_state;

  assign needs_state = bm_frer_frame.lookup.frer.recovery_valid
                       || bm_frer_frame.lookup.frer.seqgen_valid;

  a_no_frame_in_init :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    lookahead_need || bm_frer_frame_valid |-> frer_init_done)
  else $error("frame record during the FRER initialisation sweep");

  // The RAM read was issued ADMISSION_LATENCY cycles ahead from the lookahead.
  a_lookahead_matches :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    bm_frer_frame_valid && needs_state |->
      op_d.kind == OP_FRAME && op_d.head == bm_frer_frame.head
      && op_d.rcvy_valid == bm_frer_frame.lookup.frer.recovery_valid
      && (!op_d.rcvy_valid || op_d.rcvy_id == bm_frer_frame.lookup.frer.recovery_id)
      && op_d.rtag_present == bm_frer_frame.lookup.frer.rtag_present
      && (!op_d.rtag_present || op_d.seq == bm_frer_frame.lookup.frer.rtag_seq)
      && op_d.gen_valid == bm_frer_frame.lookup.frer.seqgen_valid
      && (!op_d.gen_valid || op_d.gen_id == bm_frer_frame.lookup.frer.seqgen_id))
  else $error("admitted frame does not match the lookahead of %0d cycles", ADMISSION_LATENCY);

  a_lookahead_slot :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    lookahead_need |-> ##ADMISSION_LATENCY
      (!bm_frer_frame_valid || op_d.kind == OP_FRAME))
  else $error("lookahead lost its slot");

  a_refund_has_frame :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    frer_bm_refund_valid |-> bm_frer_frame_valid)
  else $error("refund without a frame");

  a_one_outcome :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    decide_event.valid && decide_frame |->
      $onehot0({decide_event.passed, decide_event.discarded, decide_event.rogue,
                decide_event.tagless}))
  else $error("frame counted in two outcomes");

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------
  // Forwarding ends at most 2 x NUM_CHANNELS + 1 frames in consecutive cycles,
  // so every window of SLOT_WINDOW cycles leaves one slot to commands and the
  // sweep, and a command waits at most one window for its slot.
  localparam int SLOT_WINDOW = 2 * NUM_CHANNELS + 2;
  localparam int RUN_W       = $clog2(SLOT_WINDOW + 1);

  logic [RUN_W-1:0] lookahead_run_q;
  logic [RUN_W-1:0] command_wait_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lookahead_run_q <= '0;
      command_wait_q  <= '0;
    end else begin
      if (!lookahead_need) begin
        lookahead_run_q <= '0;
      end else if (lookahead_run_q != RUN_W'(SLOT_WINDOW)) begin
        lookahead_run_q <= lookahead_run_q + 1'b1;
      end
      if (!regs_cmd_valid || cmd_issued_q || !lookahead_need) begin
        command_wait_q <= '0;
      end else if (command_wait_q != RUN_W'(SLOT_WINDOW)) begin
        command_wait_q <= command_wait_q + 1'b1;
      end
    end
  end

  a_free_slot :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    lookahead_need |-> lookahead_run_q < RUN_W'(SLOT_WINDOW - 1))
  else $error("lookaheads took %0d slots in a row", lookahead_run_q + 1);

  a_command_slot :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    command_wait_q < RUN_W'(SLOT_WINDOW))
  else $error("register command waited %0d cycles for its slot", command_wait_q);

  // ---------------------------------------------------------------------------
  // History rule
  // ---------------------------------------------------------------------------
  // Shadow of the numbers passed by each vector function since its last reset.
  // A number passed again while it lies within the history of the newest
  // number passed is a duplicate the history should have eliminated.
  int unsigned  epoch      [NUM_RECOVERY];
  logic [15:0]  newest     [NUM_RECOVERY];
  int unsigned  passed_in  [int unsigned];
  logic         repeat_q;
  recovery_id_t repeat_id_q;
  logic [15:0]  repeat_seq_q;

  function automatic int unsigned key(recovery_id_t id, logic [15:0] seq);
    return {8'd0, 8'(id), 16'(seq)};
  endfunction

  // A shadow model, so its updates are blocking.
  /* verilator lint_off BLKSEQ */
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NUM_RECOVERY; f++) begin
        epoch[f]  = 0;
        newest[f] = '0;
      end
      passed_in.delete();
      repeat_q <= 1'b0;
    end else begin
      logic [15:0]  seq;
      logic [15:0]  behind;
      int unsigned  run;
      seq      = bm_frer_frame.lookup.frer.rtag_seq;
      run      = epoch[decide_event.id];
      repeat_q <= 1'b0;
      if (decide_clear || (decide_event.valid && decide_event.reset)) begin
        run = run + 1;
      end
      if (decide_frame && decide_event.passed && !config_d.algorithm) begin
        if (state_take_any || decide_event.reset) begin
          run = run + 1;
          newest[decide_event.id] = seq;
        end else begin
          behind = newest[decide_event.id] - seq;
          if (passed_in.exists(key(decide_event.id, seq))
              && passed_in[key(decide_event.id, seq)] == run
              && behind < 16'(config_d.history_length)) begin
            repeat_q     <= 1'b1;
            repeat_id_q  <= decide_event.id;
            repeat_seq_q <= seq;
          end
          if (behind[15] && behind != 16'h8000) begin
            newest[decide_event.id] = seq;
          end
        end
        passed_in[key(decide_event.id, seq)] = run;
      end
      epoch[decide_event.id] = run;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Each sequence number passes at most once within its history, seen one
  // cycle after the decision.
  a_history_rule :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !repeat_q)
  else $error("function %0d passed sequence number %0d twice within its history", repeat_id_q,
              repeat_seq_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
