// =============================================================================
// tb_frer.sv : FRER unit testbench
// =============================================================================

module tb_frer;

  import arn_pkg::*;

  localparam int  WATCHDOG      = 2_000_000;
  localparam int  ADMIT_DELAY   = 2;
  localparam int  SWEEP_BOUND   = 2 * NUM_RECOVERY + 64;
  localparam int  UNIT_SHIFT    = 10;
  // Forwarding ends at most LOOKAHEAD_RUN frames in consecutive cycles.
  localparam int  SLOT_WINDOW   = 2 * NUM_CHANNELS + 2;
  localparam int  LOOKAHEAD_RUN = SLOT_WINDOW - 1;
  // a sweep round at full load, with some commands taking free slots
  localparam int  ROUND         = (NUM_RECOVERY + 16) * SLOT_WINDOW;
  localparam int  IDLE_FIRST    = 20;
  localparam int  BUSY_FIRST    = 24;
  parameter  int  SEED          = 1;

  // register offsets, from the FRER register map
  localparam logic [15:0] R_STATUS        = 16'h000;
  localparam logic [15:0] R_STRIP         = 16'h004;
  localparam logic [15:0] R_INDEX         = 16'h010;
  localparam logic [15:0] R_CONFIG        = 16'h014;
  localparam logic [15:0] R_RESET_PERIOD  = 16'h018;
  localparam logic [15:0] R_DIFFERENCE    = 16'h01C;
  localparam logic [15:0] R_LATENT_PERIOD = 16'h020;
  localparam logic [15:0] R_PATHS         = 16'h024;
  localparam logic [15:0] R_LATENT_RESET  = 16'h028;
  localparam logic [15:0] R_COMMAND       = 16'h02C;
  localparam logic [15:0] R_STATE         = 16'h030;
  localparam logic [15:0] R_HISTORY_LOW   = 16'h034;
  localparam logic [15:0] R_HISTORY_HIGH  = 16'h038;
  localparam logic [15:0] R_ACCUMULATOR   = 16'h03C;
  localparam logic [15:0] R_GEN_INDEX     = 16'h040;
  localparam logic [15:0] R_GEN_VALUE     = 16'h044;
  localparam logic [15:0] R_GEN_COMMAND   = 16'h048;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic          clk;
  logic          rst_n;
  logic          frer_init_done;
  cycle_count_t  cycle_count;
  logic          psfp_bm_rec_valid;
  frame_record_t psfp_bm_rec;
  logic          bm_frer_frame_valid;
  frame_record_t bm_frer_frame;
  logic          frer_qm_frame_valid;
  frame_record_t frer_qm_frame;
  logic          frer_bm_refund_valid;
  frame_record_t frer_bm_refund;
  frer_stat_t    frer_mgmt_stat;
  reg_req_t      mgmt_frer_req;
  reg_rsp_t      frer_mgmt_rsp;

  arn_frer u_dut (
    .core_clk             (clk),
    .core_rst_n           (rst_n),
    .frer_init_done       (frer_init_done),
    .tb_cycle_count       (cycle_count),
    .psfp_bm_rec_valid    (psfp_bm_rec_valid),
    .psfp_bm_rec          (psfp_bm_rec),
    .bm_frer_frame_valid  (bm_frer_frame_valid),
    .bm_frer_frame        (bm_frer_frame),
    .frer_qm_frame_valid  (frer_qm_frame_valid),
    .frer_qm_frame        (frer_qm_frame),
    .frer_bm_refund_valid (frer_bm_refund_valid),
    .frer_bm_refund       (frer_bm_refund),
    .frer_mgmt_stat       (frer_mgmt_stat),
    .mgmt_frer_req        (mgmt_frer_req),
    .frer_mgmt_rsp        (frer_mgmt_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // The cycle counter starts near the top of its range in some runs, so the
  // deadline arithmetic is also seen across the counter's wrap.
  cycle_count_t count_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= count_start;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    $fatal(1, "mismatch");
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of 802.1CB recovery, from the FRER specification
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          match;
    bit          individual;
    bit          take_no_sequence;
    bit          latent_enable;
    int          history;
    longint      reset_period;
    longint      difference;
    longint      latent_period;
    int          paths;
    longint      latent_reset_period;
  } config_t;

  typedef struct {
    bit          take_any;
    int          newest;
    bit          accepted[int];                                // numbers accepted in the window
    bit          armed;
    longint      deadline;                                     // cycles since reset of the counter
    longint      accumulator;
    longint      test_time;
    longint      latent_reset_time;
  } function_t;

  typedef struct {
    longint passed;
    longint discarded;
    longint out_of_order;
    longint rogue;
    longint tagless;
    longint lost;
    longint resets;
    longint latent_resets;
    longint latent_errors;
  } counters_t;

  config_t   cfg   [NUM_RECOVERY];
  function_t fn    [NUM_RECOVERY];
  counters_t model_count [NUM_RECOVERY];
  counters_t dut_count   [NUM_RECOVERY];
  int        gen   [int];
  port_mask_t strip_mask;
  longint    time_base;                                        // model time of cycle_count == count_start

  // model time: cycles since reset, never wrapping
  longint    now_model;

  function automatic int wrap16(int value);
    return value & 16'hFFFF;
  endfunction

  function automatic int signed16(int value);
    int v = value & 16'hFFFF;
    return (v >= 32768) ? v - 65536 : v;
  endfunction

  function automatic longint unit_of(longint t);
    return (t + longint'(count_start)) >>> UNIT_SHIFT;
  endfunction

  function automatic void reset_function(int f, longint t);
    fn[f].take_any          = 1'b1;
    fn[f].newest            = 0;
    fn[f].accepted.delete();
    fn[f].armed             = 1'b0;
    fn[f].deadline          = 0;
    fn[f].accumulator       = 0;
    fn[f].test_time         = unit_of(t);
    fn[f].latent_reset_time = unit_of(t);
  endfunction

  // timeout, as the decision stage applies it
  function automatic bit timeout_due(int f, longint t);
    return fn[f].armed && (t >= fn[f].deadline);
  endfunction

  function automatic void apply_timeout(int f);
    fn[f].take_any = 1'b1;
    fn[f].accepted.delete();
    fn[f].armed    = 1'b0;
    model_count[f].resets++;
  endfunction

  function automatic bit test_due(int f, longint t);
    return cfg[f].latent_enable && cfg[f].latent_period != 0
           && ((unit_of(t) - fn[f].test_time) & 64'hFFFF_FFFF) >= cfg[f].latent_period;
  endfunction

  function automatic bit latent_reset_due(int f, longint t);
    return cfg[f].latent_enable && cfg[f].latent_reset_period != 0
           && ((unit_of(t) - fn[f].latent_reset_time) & 64'hFFFF_FFFF) >= cfg[f].latent_reset_period;
  endfunction

  function automatic void restart_timer(int f, longint t);
    fn[f].armed    = (cfg[f].reset_period != 0);
    fn[f].deadline = t + cfg[f].reset_period;
  endfunction

  typedef struct {
    bit  pass;
    bit  passed;
    bit  discarded;
    bit  out_of_order;
    bit  rogue;
    bit  tagless;
    int  lost;
  } outcome_t;

  // one frame through a recovery function whose timers were applied
  function automatic outcome_t recover(int f, bit rtag, int seq, longint t);
    outcome_t o;
    int       delta;
    int       h;
    o = '{default: 0};
    h = cfg[f].history;
    if (!rtag) begin
      o.tagless = 1'b1;
      o.pass    = cfg[f].take_no_sequence;
      return o;
    end
    if (fn[f].take_any) begin
      fn[f].take_any = 1'b0;
      fn[f].newest   = seq;
      fn[f].accepted.delete();
      fn[f].accepted[seq] = 1'b1;
      o.pass   = 1'b1;
      o.passed = 1'b1;
    end else begin
      delta = signed16(seq - fn[f].newest);
      if (cfg[f].match) begin
        if (delta == 0) begin
          o.discarded = 1'b1;
        end else begin
          o.pass         = 1'b1;
          o.passed       = 1'b1;
          o.out_of_order = (delta != 1);
          fn[f].newest   = seq;
        end
      end else if (delta >= h || delta <= -h) begin
        o.rogue = 1'b1;
      end else if (delta <= 0) begin
        if (fn[f].accepted.exists(seq)) begin
          o.discarded = 1'b1;
        end else begin
          fn[f].accepted[seq] = 1'b1;
          o.pass         = 1'b1;
          o.passed       = 1'b1;
          o.out_of_order = 1'b1;
        end
      end else begin
        // numbers that leave the window of the h newest
        for (int k = h - delta; k < h; k++) begin
          int n = wrap16(fn[f].newest - k);
          if (!fn[f].accepted.exists(n)) begin
            o.lost++;
          end
        end
        fn[f].newest = seq;
        fn[f].accepted[seq] = 1'b1;
        begin
          bit keep[int];
          foreach (fn[f].accepted[n]) begin
            if (wrap16(fn[f].newest - n) < h) keep[n] = 1'b1;
          end
          fn[f].accepted = keep;
        end
        o.pass   = 1'b1;
        o.passed = 1'b1;
      end
    end
    if (cfg[f].latent_enable) begin
      if (o.passed) begin
        fn[f].accumulator = fn[f].accumulator + ((cfg[f].paths == 0) ? 0 : cfg[f].paths - 1);
        if (fn[f].accumulator > 64'sh7FFF_FFFF) fn[f].accumulator = 64'sh7FFF_FFFF;
      end else if (o.discarded) begin
        fn[f].accumulator = fn[f].accumulator - 1;
        if (fn[f].accumulator < -64'sh8000_0000) fn[f].accumulator = -64'sh8000_0000;
      end
    end
    if (o.passed || (o.discarded && cfg[f].individual)) begin
      restart_timer(f, t);
    end
    return o;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Record source and admission
  // ---------------------------------------------------------------------------
  typedef struct {
    bit            valid;
    frame_record_t rec;
    bit            admit;
  } offer_t;

  offer_t offer_q [$];
  offer_t pipe    [ADMIT_DELAY];
  int unsigned head_count;
  int          offer_run;

  function automatic frame_record_t make_rec(int f, bit rtag, int seq, bit use_gen = 1'b0,
                                             int gen_id = 0, bit use_rcvy = 1'b1);
    frame_record_t r;
    r                              = '0;
    head_count++;
    r.head                         = cell_addr_t'(head_count);
    r.length                       = frame_len_t'($urandom_range(1500, 60));
    r.cells                        = cell_count_t'(2);
    r.lookup.dest_mask             = port_mask_t'({$urandom(), $urandom()}) | port_mask_t'(1);
    r.lookup.frer.rtag_present     = rtag;
    r.lookup.frer.rtag_seq         = rtag ? 16'(seq) : 16'($urandom());
    r.lookup.frer.recovery_valid   = use_rcvy;
    r.lookup.frer.recovery_id      = recovery_id_t'(f);
    r.lookup.frer.seqgen_valid     = use_gen;
    r.lookup.frer.seqgen_id        = stream_handle_t'(gen_id);
    r.lookup.frer.rtag_insert_mask = port_mask_t'({$urandom(), $urandom()});
    r.admit_mask                   = r.lookup.dest_mask;
    return r;
  endfunction

  task automatic offer(frame_record_t rec, bit admit = 1'b1);
    offer_t o;
    o.valid = 1'b1;
    o.rec   = rec;
    o.admit = admit;
    offer_q.push_back(o);
  endtask

  task automatic gap(int cycles);
    offer_t o;
    o = '{valid: 1'b0, rec: '0, admit: 1'b0};
    repeat (cycles) offer_q.push_back(o);
  endtask

  always @(negedge clk) begin
    offer_t o;
    if (!rst_n) begin
      psfp_bm_rec_valid   <= 1'b0;
      bm_frer_frame_valid <= 1'b0;
      foreach (pipe[i]) pipe[i].valid = 1'b0;
    end else begin
      o = '{valid: 1'b0, rec: '0, admit: 1'b0};
      if (offer_q.size() > 0 && offer_run < LOOKAHEAD_RUN) o = offer_q.pop_front();
      offer_run = o.valid ? offer_run + 1 : 0;
      bm_frer_frame_valid <= pipe[ADMIT_DELAY-1].valid && pipe[ADMIT_DELAY-1].admit;
      bm_frer_frame       <= pipe[ADMIT_DELAY-1].rec;
      for (int i = ADMIT_DELAY - 1; i > 0; i--) pipe[i] = pipe[i-1];
      pipe[0]             = o;
      psfp_bm_rec_valid   <= o.valid;
      psfp_bm_rec         <= o.rec;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor: every decision is checked two cycles after it, in decision order
  // ---------------------------------------------------------------------------
  typedef struct {
    bit            frame;
    frame_record_t rec;
    longint        t;
    bit            refund;
    frame_record_t refund_rec;
    bit            out_valid;
    frame_record_t out_rec;
  } decision_t;

  decision_t pending [3];
  bit        clear_watch;
  longint    clear_time;
  longint    last_decision [NUM_RECOVERY];
  longint    frames_decided;
  longint    frames_passed;
  longint    frames_refunded;
  longint    sweep_resets;
  longint    frame_resets;
  longint    assigned_numbers;
  longint    bypass_pairs;
  int        last_frame_fn;
  longint    last_frame_t;
  int        delivered [int];                                  // per function and number, test view
  bit        delivery_log;

  always @(posedge clk) begin
    if (rst_n && frer_init_done) begin
      // collect this cycle
      pending[2] = pending[1];
      pending[1] = pending[0];
      pending[0] = '{frame: bm_frer_frame_valid, rec: bm_frer_frame, t: now_model,
                     refund: frer_bm_refund_valid, refund_rec: frer_bm_refund,
                     out_valid: 1'b0, out_rec: '0};
      pending[1].out_valid = frer_qm_frame_valid;
      pending[1].out_rec   = frer_qm_frame;
      if (frer_bm_refund_valid && !bm_frer_frame_valid) fail("refund without a frame");
      // the command's decision was in the cycle before its answer
      if (clear_watch && frer_mgmt_rsp.ready) clear_time = now_model - 1;
      check_decision(pending[2], frer_mgmt_stat);
      now_model++;
    end
  end

  task automatic check_decision(decision_t d, frer_stat_t s);
    outcome_t    o;
    int          f;
    bit          rtag;
    int          seq;
    frame_record_t expect_rec;
    port_mask_t  carry;
    bit          assigned;

    // a statistics event without a frame is a sweep visit
    if (!d.frame || !d.rec.lookup.frer.recovery_valid) begin
      if (s.valid) begin
        f = int'(s.id);
        if (s.passed || s.discarded || s.out_of_order || s.rogue || s.tagless || s.lost != 0) begin
          fail($sformatf("frame counters on an event without a frame, function %0d", f));
        end
        sweep_step(f, d.t, s);
      end
    end

    if (!d.frame) return;
    frames_decided++;
    rtag = d.rec.lookup.frer.rtag_present;
    seq  = int'(d.rec.lookup.frer.rtag_seq);
    o    = '{default: 0};
    o.pass = 1'b1;

    if (d.rec.lookup.frer.recovery_valid) begin
      f = int'(d.rec.lookup.frer.recovery_id);
      if (!s.valid || s.id != recovery_id_t'(f)) begin
        fail($sformatf("no statistics event for the frame of function %0d", f));
      end
      if (last_frame_fn == f && last_frame_t == d.t - 1) bypass_pairs++;
      last_frame_fn    = f;
      last_frame_t     = d.t;
      last_decision[f] = d.t;
      timers_at_frame(f, d.t, s);
      o = recover(f, rtag, seq, d.t);
      if (s.passed != o.passed || s.discarded != o.discarded || s.out_of_order != o.out_of_order
          || s.rogue != o.rogue || s.tagless != o.tagless || int'(s.lost) != o.lost) begin
        fail($sformatf("function %0d number %0d: event p%0d d%0d o%0d r%0d t%0d l%0d, expected p%0d d%0d o%0d r%0d t%0d l%0d",
                       f, seq, s.passed, s.discarded, s.out_of_order, s.rogue, s.tagless, s.lost,
                       o.passed, o.discarded, o.out_of_order, o.rogue, o.tagless, o.lost));
      end
      model_count[f].passed       += o.passed;
      model_count[f].discarded    += o.discarded;
      model_count[f].out_of_order += o.out_of_order;
      model_count[f].rogue        += o.rogue;
      model_count[f].tagless      += o.tagless;
      model_count[f].lost         += o.lost;
      if (o.pass && rtag) begin
        int k = f * 65536 + seq;
        if (delivery_log) delivered[k] = delivered.exists(k) ? delivered[k] + 1 : 1;
      end
    end

    // outcome on the two paths
    if (d.refund == o.pass) begin
      fail($sformatf("frame %0d: refund %0d, expected pass %0d", d.rec.head, d.refund, o.pass));
    end
    if (d.out_valid != o.pass) begin
      fail($sformatf("frame %0d: passed on %0d, expected %0d", d.rec.head, d.out_valid, o.pass));
    end
    if (d.refund) begin
      if (d.refund_rec != d.rec) fail("refund record differs from the admitted record");
      if (d.refund_rec.admit_mask != d.rec.admit_mask) fail("refund admit mask");
      frames_refunded++;
    end else begin
      assigned = d.rec.lookup.frer.seqgen_valid && !rtag;
      expect_rec = d.rec;
      if (assigned) begin
        int g = int'(d.rec.lookup.frer.seqgen_id);
        if (!gen.exists(g)) gen[g] = 0;
        expect_rec.lookup.frer.rtag_seq = 16'(gen[g]);
        gen[g] = wrap16(gen[g] + 1);
        assigned_numbers++;
      end
      expect_rec.lookup.frer.seq_assigned = assigned;
      if (rtag) begin
        carry = d.rec.lookup.frer.rtag_insert_mask | ~strip_mask;
      end else if (assigned) begin
        carry = d.rec.lookup.frer.rtag_insert_mask;
      end else begin
        carry = '0;
      end
      expect_rec.lookup.frer.rtag_insert_mask = carry;
      if (d.out_rec != expect_rec) begin
        fail($sformatf("frame %0d: output record %h, expected %h", d.rec.head, d.out_rec, expect_rec));
      end
      frames_passed++;
    end
  endtask

  // timers at a frame: the model applies what is due, the event must agree
  task automatic timers_at_frame(int f, longint t, frer_stat_t s);
    bit exp_reset;
    bit exp_test;
    bit exp_lreset;
    exp_reset  = timeout_due(f, t);
    exp_test   = test_due(f, t);
    exp_lreset = latent_reset_due(f, t);
    if (s.reset != exp_reset) fail($sformatf("function %0d: reset %0d at a frame, expected %0d", f, s.reset, exp_reset));
    if (s.latent_reset != exp_lreset) fail($sformatf("function %0d: latent reset %0d at a frame, expected %0d", f, s.latent_reset, exp_lreset));
    latent_and_reset(f, t, s, exp_reset, exp_test, exp_lreset);
    if (exp_reset) frame_resets++;
  endtask

  // sweep visit: whatever it applied must be due
  task automatic sweep_step(int f, longint t, frer_stat_t s);
    if (!s.reset && !s.latent_reset && !s.latent_error && !test_due(f, t)) begin
      fail($sformatf("function %0d: event without a frame and without a cause", f));
    end
    if (s.reset && !timeout_due(f, t)) fail($sformatf("function %0d reset by the sweep before its deadline", f));
    if (s.latent_reset && !latent_reset_due(f, t)) fail($sformatf("function %0d latent reset before its period", f));
    latent_and_reset(f, t, s, s.reset, s.latent_error || test_due(f, t), s.latent_reset);
    if (s.reset) sweep_resets++;
  endtask

  task automatic latent_and_reset(int f, longint t, frer_stat_t s, bit do_reset, bit do_test,
                                  bit do_lreset);
    bit error;
    if (do_reset) apply_timeout(f);
    if (do_test) begin
      if (!test_due(f, t)) fail($sformatf("function %0d latent test before its period", f));
      error = magnitude(fn[f].accumulator) > cfg[f].difference;
      if (s.latent_error != error) begin
        fail($sformatf("function %0d: latent error %0d with A %0d, expected %0d", f, s.latent_error,
                       fn[f].accumulator, error));
      end
      fn[f].test_time = unit_of(t);
      model_count[f].latent_errors += error;
    end else if (s.latent_error) begin
      fail($sformatf("function %0d: latent error without a due test", f));
    end
    if (do_lreset) begin
      fn[f].accumulator       = 0;
      fn[f].latent_reset_time = unit_of(t);
      model_count[f].latent_resets++;
    end
  endtask

  // counts of the DUT events, per function
  always @(posedge clk) begin
    int f;
    if (rst_n && frer_mgmt_stat.valid) begin
      f = int'(frer_mgmt_stat.id);
      dut_count[f].passed        += frer_mgmt_stat.passed;
      dut_count[f].discarded     += frer_mgmt_stat.discarded;
      dut_count[f].out_of_order  += frer_mgmt_stat.out_of_order;
      dut_count[f].rogue         += frer_mgmt_stat.rogue;
      dut_count[f].tagless       += frer_mgmt_stat.tagless;
      dut_count[f].lost          += frer_mgmt_stat.lost;
      dut_count[f].resets        += frer_mgmt_stat.reset;
      dut_count[f].latent_resets += frer_mgmt_stat.latent_reset;
      dut_count[f].latent_errors += frer_mgmt_stat.latent_error;
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    int waited = 0;
    @(negedge clk);
    mgmt_frer_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    @(negedge clk);
    while (!frer_mgmt_rsp.ready) begin
      waited++;
      if (waited > REG_TIMEOUT) fail($sformatf("register %h not answered", addr));
      @(negedge clk);
    end
    rdata = frer_mgmt_rsp.rdata;
    error = frer_mgmt_rsp.error;
    mgmt_frer_req <= '0;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] value);
    logic [31:0] d;
    logic        e;
    reg_access(1'b1, addr, value, d, e);
    if (e) fail($sformatf("write of %h answered with error", addr));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] value);
    logic e;
    reg_access(1'b0, addr, '0, value, e);
    if (e) fail($sformatf("read of %h answered with error", addr));
  endtask

  task automatic reg_expect(logic [15:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] d;
    reg_read(addr, d);
    if ((d & mask) != (value & mask)) fail($sformatf("register %h reads %h, expected %h", addr, d, value));
  endtask

  // settings of a function, through the staging registers and command 1
  task automatic configure(int f, config_t c);
    logic [31:0] word;
    word = {17'd0, 7'(c.history), 4'd0, 1'(c.latent_enable), 1'(c.take_no_sequence),
            1'(c.individual), 1'(c.match)};
    reg_write(R_INDEX, 32'(f));
    reg_write(R_CONFIG, word);
    reg_write(R_RESET_PERIOD, 32'(c.reset_period));
    reg_write(R_DIFFERENCE, 32'(c.difference));
    reg_write(R_LATENT_PERIOD, 32'(c.latent_period));
    reg_write(R_PATHS, 32'(c.paths));
    reg_write(R_LATENT_RESET, 32'(c.latent_reset_period));
    reg_write(R_COMMAND, 32'd1);
    c.history = (c.history < 2) ? 2 : (c.history > 64) ? 64 : c.history;
    cfg[f] = c;
  endtask

  // clear a function's state; the model follows at the command's decision
  task automatic clear_function(int f);
    reg_write(R_INDEX, 32'(f));
    idle_until_quiet();
    clear_watch = 1'b1;
    reg_write(R_COMMAND, 32'd3);
    repeat (3) @(negedge clk);
    clear_watch = 1'b0;
    reset_function(f, clear_time);
  endtask

  function automatic config_t vector_config(int history, longint reset_period);
    config_t c;
    c = '{default: 0};
    c.history      = history;
    c.reset_period = reset_period;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic idle_until_quiet();
    while (offer_q.size() > 0) @(negedge clk);
    repeat (ADMIT_DELAY + 6) @(negedge clk);
  endtask

  task automatic compare_counts(string where);
    repeat (SWEEP_BOUND) @(negedge clk);
    for (int f = 0; f < NUM_RECOVERY; f++) begin
      if (dut_count[f].passed != model_count[f].passed || dut_count[f].discarded != model_count[f].discarded
          || dut_count[f].out_of_order != model_count[f].out_of_order || dut_count[f].rogue != model_count[f].rogue
          || dut_count[f].tagless != model_count[f].tagless || dut_count[f].lost != model_count[f].lost
          || dut_count[f].resets != model_count[f].resets || dut_count[f].latent_resets != model_count[f].latent_resets
          || dut_count[f].latent_errors != model_count[f].latent_errors) begin
        fail($sformatf("%s: function %0d counters p%0d d%0d o%0d r%0d t%0d l%0d rs%0d lr%0d le%0d, model p%0d d%0d o%0d r%0d t%0d l%0d rs%0d lr%0d le%0d",
                       where, f, dut_count[f].passed, dut_count[f].discarded, dut_count[f].out_of_order,
                       dut_count[f].rogue, dut_count[f].tagless, dut_count[f].lost, dut_count[f].resets,
                       dut_count[f].latent_resets, dut_count[f].latent_errors,
                       model_count[f].passed, model_count[f].discarded, model_count[f].out_of_order,
                       model_count[f].rogue, model_count[f].tagless, model_count[f].lost, model_count[f].resets,
                       model_count[f].latent_resets, model_count[f].latent_errors));
      end
      // a timeout due for longer than a sweep round must have been applied
      if (fn[f].armed && now_model - fn[f].deadline > SWEEP_BOUND) begin
        fail($sformatf("%s: function %0d timeout due since %0d cycles not applied", where, f,
                       now_model - fn[f].deadline));
      end
    end
  endtask

  function automatic int delivered_count(int f, int seq);
    int k = f * 65536 + wrap16(seq);
    return delivered.exists(k) ? delivered[k] : 0;
  endfunction

  task automatic start_log();
    delivered.delete();
    delivery_log = 1'b1;
  endtask

  task automatic expect_delivered(int f, int seq, int times, string what);
    if (delivered_count(f, seq) != times) begin
      fail($sformatf("%s: number %0d of function %0d delivered %0d times, expected %0d", what, seq, f,
                     delivered_count(f, seq), times));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases from the protocol models
  // ---------------------------------------------------------------------------
  // Copies A and B of 7 in consecutive cycles, every destination of A refused
  task automatic case_frer_a();
    clear_function(1);
    start_log();
    offer(make_rec(1, 1, 6));
    gap(3);
    offer(make_rec(1, 1, 7), 1'b0);
    offer(make_rec(1, 1, 7));
    idle_until_quiet();
    expect_delivered(1, 7, 1, "FRER-A");
    $display("case FRER-A: B of 7 delivered once after A was refused");
  endtask

  // A admitted, B in the next cycle eliminated in the cycle after A
  task automatic case_frer_b();
    clear_function(1);
    start_log();
    offer(make_rec(1, 1, 6));
    gap(3);
    offer(make_rec(1, 1, 7));
    offer(make_rec(1, 1, 7));
    idle_until_quiet();
    expect_delivered(1, 7, 1, "FRER-B");
    $display("case FRER-B: 7 delivered once, B eliminated");
  endtask

  // 7 then 0 on one path in consecutive cycles, then the other copy of 7
  task automatic case_frer_c();
    clear_function(1);
    start_log();
    offer(make_rec(1, 1, 6));
    gap(3);
    offer(make_rec(1, 1, 7));
    offer(make_rec(1, 1, 8));
    offer(make_rec(1, 1, 7));
    idle_until_quiet();
    expect_delivered(1, 7, 1, "FRER-C");
    expect_delivered(1, 8, 1, "FRER-C");
    $display("case FRER-C: second copy of 7 eliminated after 7, 8 back to back");
  endtask

  // 7 refused on every destination, 8 admitted next cycle, then 7 on the other path
  task automatic case_frer_d();
    clear_function(1);
    start_log();
    offer(make_rec(1, 1, 6));
    gap(3);
    offer(make_rec(1, 1, 7), 1'b0);
    offer(make_rec(1, 1, 8));
    offer(make_rec(1, 1, 7));
    idle_until_quiet();
    expect_delivered(1, 7, 1, "FRER-D");
    expect_delivered(1, 8, 1, "FRER-D");
    $display("case FRER-D: copy of 7 on the other path delivered");
  endtask

  // The refund of a duplicate is given in the cycle the next record is admitted
  logic watch_refund;
  longint refund_cycle;
  longint next_admit_cycle;

  always @(posedge clk) begin
    if (watch_refund && frer_bm_refund_valid) refund_cycle = cycle;
    if (watch_refund && psfp_bm_rec_valid && psfp_bm_rec.lookup.frer.recovery_id == recovery_id_t'(3))
      next_admit_cycle = cycle + 1;
  end

  task automatic case_frer_e();
    clear_function(1);
    clear_function(3);
    offer(make_rec(1, 1, 6));
    gap(3);
    offer(make_rec(1, 1, 7));
    gap(1);
    refund_cycle     = -1;
    next_admit_cycle = -1;
    watch_refund     = 1'b1;
    offer(make_rec(1, 1, 7));
    offer(make_rec(3, 1, 100));
    idle_until_quiet();
    watch_refund = 1'b0;
    if (refund_cycle < 0) fail("FRER-E: duplicate not refunded");
    // the next record is in the first admission stage one cycle after it
    // arrives, which is the decision cycle of the duplicate before it
    if (refund_cycle != next_admit_cycle) begin
      fail($sformatf("FRER-E: refund in cycle %0d, next record admitted in %0d", refund_cycle,
                     next_admit_cycle));
    end
    $display("case FRER-E: refund in the admission cycle of the next record");
  endtask

  // Reset timeout in the same cycle as a frame, numbers around the wrap
  task automatic case_frer_f();
    longint deadline;
    longint pushed;
    longint latency;
    configure(2, vector_config(8, 40));
    clear_function(2);
    clear_function(3);
    // latency from a push to the decision, measured on another function
    pushed = now_model;
    offer(make_rec(3, 1, 1));
    idle_until_quiet();
    latency = last_decision[3] - pushed;
    start_log();
    offer(make_rec(2, 1, 65534));
    offer(make_rec(2, 1, 65535));
    idle_until_quiet();
    deadline = fn[2].deadline;
    while (now_model < deadline - latency) @(negedge clk);
    offer(make_rec(2, 1, 65535));
    idle_until_quiet();
    if (last_decision[2] != deadline) begin
      fail($sformatf("FRER-F: frame decided in cycle %0d, deadline %0d", last_decision[2], deadline));
    end
    expect_delivered(2, 65535, 2, "FRER-F");
    offer(make_rec(2, 1, 0));
    offer(make_rec(2, 1, 65534));
    idle_until_quiet();
    expect_delivered(2, 0, 1, "FRER-F");
    expect_delivered(2, 65534, 2, "FRER-F");
    $display("case FRER-F: frame decided at its deadline taken as the first after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic over two paths
  // ---------------------------------------------------------------------------
  // Each number is sent on two paths with random skew, loss and refusal. A
  // number whose copies were all refused must leave no trace (R2-1).
  task automatic case_two_paths(string name, int f, config_t c, int count, int first, int skew,
                                int loss, int refuse, int idle_max, int extra_functions, bit exact);
    int path_q [2][$];
    bit admitted [int];
    int sent;
    configure(f, c);
    clear_function(f);
    start_log();
    for (int n = 0; n < count; n++) begin
      for (int p = 0; p < 2; p++) path_q[p].push_back(wrap16(first + n));
    end
    sent = 0;
    while (path_q[0].size() > 0 || path_q[1].size() > 0) begin
      int p;
      p = $urandom_range(1);
      if (path_q[p].size() == 0) p = 1 - p;
      if (path_q[1-p].size() > 0 && path_q[p].size() + skew < path_q[1-p].size()) p = 1 - p;
      begin
        int seq = path_q[p].pop_front();
        if ($urandom_range(99) >= loss) begin
          bit admit = ($urandom_range(99) >= refuse);
          offer(make_rec(f, 1, seq), admit);
          if (admit) admitted[seq] = 1'b1;
          sent++;
        end
      end
      if (extra_functions > 0 && $urandom_range(3) == 0) begin
        int g = $urandom_range(extra_functions);
        offer(make_rec(g == f ? f + 1 : g, 1, $urandom_range(65535), 1'b0, 0,
                       1'b1), $urandom_range(1));
      end
      if (idle_max > 0 && $urandom_range(3) == 0) gap($urandom_range(idle_max));
      if (offer_q.size() > 64) begin
        while (offer_q.size() > 8) @(negedge clk);
      end
    end
    idle_until_quiet();
    compare_counts(name);
    // every number with an admitted copy leaves exactly once
    for (int n = 0; n < count && exact; n++) begin
      int seq = wrap16(first + n);
      if (delivered_count(f, seq) != (admitted.exists(seq) ? 1 : 0)) begin
        fail($sformatf("%s: number %0d delivered %0d times, admitted copies %0d", name, seq,
                       delivered_count(f, seq), admitted.exists(seq)));
      end
    end
    $display("case %s: %0d copies sent, %0d passed, %0d discarded, %0d lost, %0d out of order, %0d rogue",
             name, sent, model_count[f].passed, model_count[f].discarded, model_count[f].lost,
             model_count[f].out_of_order, model_count[f].rogue);
  endtask

  // Wraparound with a short reset timeout and bursts around it
  task automatic case_wrap_timeout();
    configure(4, vector_config(16, 24));
    clear_function(4);
    for (int n = 0; n < 400; n++) begin
      int seq = wrap16(65500 + n / 2 + ($urandom_range(3) == 0 ? $urandom_range(20) : 0));
      offer(make_rec(4, 1, seq), $urandom_range(9) != 0);
      if ($urandom_range(5) == 0) gap($urandom_range(40, 18));
    end
    idle_until_quiet();
    repeat (SWEEP_BOUND) @(negedge clk);
    compare_counts("wrap and timeout");
    if (model_count[4].resets == 0) fail("wrap and timeout: no reset timeout reached");
    $display("case wrap and timeout: %0d resets of the function, %0d passed, %0d resets at frames and %0d by the sweep so far",
             model_count[4].resets, model_count[4].passed, frame_resets, sweep_resets);
  endtask

  // Latent error with one path failed, then its reset
  task automatic case_latent();
    config_t c;
    logic [31:0] d;
    c = vector_config(32, 0);
    c.latent_enable       = 1'b1;
    c.paths               = 2;
    c.difference          = 10;
    c.latent_period       = 2;
    c.latent_reset_period = 12;
    configure(5, c);
    clear_function(5);
    // both paths working
    for (int n = 0; n < 60; n++) begin
      offer(make_rec(5, 1, n));
      offer(make_rec(5, 1, n));
      gap(60);
    end
    idle_until_quiet();
    if (model_count[5].latent_errors != 0) fail("latent error with both paths working");
    // one path failed
    for (int n = 60; n < 200; n++) begin
      offer(make_rec(5, 1, n));
      gap(60);
    end
    idle_until_quiet();
    repeat (4 << UNIT_SHIFT) @(negedge clk);
    compare_counts("latent");
    if (model_count[5].latent_errors == 0) fail("latent error not found with one path failed");
    if (model_count[5].latent_resets == 0) fail("no latent reset");
    reg_write(R_INDEX, 32'd5);
    reg_write(R_COMMAND, 32'd2);
    reg_read(R_ACCUMULATOR, d);
    $display("case latent: %0d latent errors, %0d latent resets, accumulator %0d",
             model_count[5].latent_errors, model_count[5].latent_resets, $signed(d));
  endtask

  // Tagless frames, with and without take-no-sequence, and individual recovery
  task automatic case_tagless_individual();
    config_t c;
    c = vector_config(4, 0);
    configure(6, c);
    clear_function(6);
    for (int n = 0; n < 10; n++) offer(make_rec(6, 0, 0));
    idle_until_quiet();
    c.take_no_sequence = 1'b1;
    configure(6, c);
    for (int n = 0; n < 10; n++) offer(make_rec(6, 0, 0));
    c = vector_config(8, 300);
    c.individual = 1'b1;
    configure(7, c);
    clear_function(7);
    // a babbling member stream keeps its individual function alive
    for (int n = 0; n < 20; n++) begin
      offer(make_rec(7, 1, 1));
      gap(200);
    end
    idle_until_quiet();
    repeat (SWEEP_BOUND) @(negedge clk);
    compare_counts("tagless and individual");
    if (model_count[6].tagless != 20) fail("tagless count");
    if (model_count[7].resets != 1) fail("individual recovery: one reset expected after the last duplicate");
    $display("case tagless and individual: %0d tagless, individual resets %0d", model_count[6].tagless,
             model_count[7].resets);
  endtask

  // Sequence generation, splitting to several ports and the strip setting
  task automatic case_generation();
    frame_record_t r;
    logic [31:0]   d;
    strip_mask = '0;
    for (int p = 0; p < NUM_PORTS; p += 2) strip_mask[p] = 1'b1;
    reg_write(R_STRIP, 32'(strip_mask));
    reg_expect(R_STRIP, 32'(strip_mask));
    reg_write(R_GEN_INDEX, 32'd9);
    reg_write(R_GEN_VALUE, 32'd65530);
    reg_write(R_GEN_COMMAND, 32'd1);
    gen[9] = 65530;
    for (int n = 0; n < 40; n++) begin
      r = make_rec(0, 0, 0, 1'b1, 9, 1'b0);
      offer(r, $urandom_range(4) != 0);
      if ($urandom_range(1)) begin
        r = make_rec(0, 1, $urandom_range(65535), 1'b1, 9, 1'b0);
        offer(r);
      end
      r = make_rec(0, $urandom_range(1), 5, 1'b0, 0, 1'b0);
      offer(r);
    end
    // bursts of one generator in consecutive cycles, and one cycle apart
    for (int b = 0; b < 12; b++) begin
      for (int n = 0; n < 4; n++) begin
        offer(make_rec(0, 0, 0, 1'b1, 9, 1'b0), $urandom_range(5) != 0);
        if (b % 3 == 1) gap(1);
        if (b % 3 == 2 && n == 1) offer(make_rec(0, 0, 0, 1'b1, 10, 1'b0));
      end
      gap(4);
    end
    idle_until_quiet();
    reg_write(R_GEN_COMMAND, 32'd2);
    reg_read(R_GEN_VALUE, d);
    if (d != 32'(gen[9])) fail($sformatf("generator reads %0d, model %0d", d, gen[9]));
    strip_mask = '0;
    reg_write(R_STRIP, 32'h0);
    $display("case generation: %0d numbers assigned, generator at %0d after the wrap", assigned_numbers, d);
  endtask

  // Every channel ends frames back to back: runs of LOOKAHEAD_RUN lookaheads
  // with one free slot between them, for three sweep rounds. Idle functions
  // must still time out within one round, and commands keep their bound.
  task automatic case_full_load();
    int     seq [8];
    int     frames;
    int     worst_wait;
    int     commands;
    longint worst_late;
    bit     loading;

    for (int f = IDLE_FIRST; f < BUSY_FIRST + 8; f++) begin
      configure(f, vector_config(8, f < BUSY_FIRST ? 60 : 0));
      clear_function(f);
    end
    foreach (seq[c]) seq[c] = $urandom_range(65535);
    worst_wait = 0;
    worst_late = 0;
    commands   = 0;
    frames     = 0;
    loading    = 1'b1;
    fork
      // the records, two copies of every number on each function
      begin
        for (int n = 0; n < 3 * ROUND; n++) begin
          int c = n % 8;
          if (n % ROUND == 0) begin
            for (int f = IDLE_FIRST; f < BUSY_FIRST; f++) offer(make_rec(f, 1, n));
          end
          offer(make_rec(BUSY_FIRST + c, 1, seq[c]));
          if ((n / 8) % 2 == 1) seq[c] = wrap16(seq[c] + 1);
          frames++;
          while (offer_q.size() > 2 * SLOT_WINDOW) @(negedge clk);
        end
        while (offer_q.size() > 0) @(negedge clk);
        loading = 1'b0;
      end
      // commands, well apart, timed from the request to the answer
      begin
        while (loading) begin
          int started;
          repeat ($urandom_range(400, 900)) @(negedge clk);
          if (!loading) break;
          reg_write(R_INDEX, 32'(BUSY_FIRST + $urandom_range(7)));
          started = cycle;
          reg_write(R_COMMAND, 32'd2);
          worst_wait = (int'(cycle) - started > worst_wait) ? int'(cycle) - started : worst_wait;
          commands++;
        end
      end
      // idle functions time out within one round of their deadline
      begin
        while (loading) begin
          @(negedge clk);
          for (int f = IDLE_FIRST; f < BUSY_FIRST; f++) begin
            if (fn[f].armed && now_model - fn[f].deadline > worst_late) begin
              worst_late = now_model - fn[f].deadline;
            end
          end
          if (worst_late > ROUND) begin
            fail($sformatf("full load: a timeout is %0d cycles late, bound %0d", worst_late, ROUND));
          end
        end
      end
    join
    idle_until_quiet();
    compare_counts("full load");
    // a command is answered two cycles after its slot, and the write takes two
    if (worst_wait > SLOT_WINDOW + 6) begin
      fail($sformatf("full load: a command took %0d cycles, bound %0d", worst_wait, SLOT_WINDOW + 6));
    end
    for (int f = IDLE_FIRST; f < BUSY_FIRST; f++) begin
      if (model_count[f].resets == 0) fail($sformatf("full load: function %0d never timed out", f));
    end
    $display("case full load: %0d frames in runs of %0d, %0d commands, slowest %0d cycles, latest timeout %0d cycles after its deadline (bound %0d)",
             frames, LOOKAHEAD_RUN, commands, worst_wait, worst_late, ROUND);
  endtask

  // Register map: reset values, staging, read back, unknown offsets
  task automatic case_registers();
    logic [31:0] d;
    logic        e;
    config_t     c;
    reg_expect(R_STATUS, 32'h1);
    reg_expect(R_CONFIG, 32'h200);
    reg_expect(R_STRIP, 32'h0);
    reg_access(1'b0, 16'h100, '0, d, e);
    if (!e) fail("unknown offset answered without error");
    reg_access(1'b1, R_COMMAND, 32'd7, d, e);
    if (!e) fail("unknown command answered without error");
    c = vector_config(70, 1234);
    c.match = 1'b1;
    c.latent_enable = 1'b1;
    c.difference = 77;
    c.latent_period = 5;
    c.paths = 3;
    c.latent_reset_period = 9;
    configure(200, c);
    reg_write(R_CONFIG, 32'h0000_0100);
    reg_expect(R_CONFIG, 32'h0000_0200);
    reg_write(R_COMMAND, 32'd2);
    reg_expect(R_CONFIG, 32'h0000_4009);
    reg_expect(R_RESET_PERIOD, 32'd1234);
    reg_expect(R_DIFFERENCE, 32'd77);
    reg_expect(R_PATHS, 32'd3);
    reg_expect(R_STATE, 32'h0001_0000, 32'h0003_0000);
    configure(200, vector_config(2, 0));
    $display("case registers: done");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  int seed;

  initial begin
    config_t c;
    seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    rst_n             = 1'b0;
    cycle             = 0;
    count_start       = (seed % 2 == 0) ? cycle_count_t'(0) : ~cycle_count_t'(3000);
    mgmt_frer_req     = '0;
    psfp_bm_rec_valid = 1'b0;
    psfp_bm_rec       = '0;
    bm_frer_frame     = '0;
    strip_mask        = '0;
    head_count        = 0;
    offer_run         = 0;
    now_model         = 0;
    delivery_log      = 1'b0;
    watch_refund      = 1'b0;
    last_frame_fn     = -1;
    last_frame_t      = -10;
    clear_watch       = 1'b0;
    clear_time        = 0;
    foreach (last_decision[f]) last_decision[f] = -1;
    for (int f = 0; f < NUM_RECOVERY; f++) begin
      cfg[f] = vector_config(2, 0);
      model_count[f] = '{default: 0};
      dut_count[f]   = '{default: 0};
    end
    foreach (pending[i]) pending[i] = '{frame: 1'b0, rec: '0, t: 0, refund: 1'b0, refund_rec: '0,
                                        out_valid: 1'b0, out_rec: '0};
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!frer_init_done) @(negedge clk);
    $display("init sweep: %0d cycles", cycle - 5);
    // the model's clock starts with the first monitored cycle
    now_model = longint'(cycle_count_t'(cycle_count - count_start));
    for (int f = 0; f < NUM_RECOVERY; f++) reset_function(f, now_model);

    case_registers();
    configure(1, vector_config(8, 0));
    configure(3, vector_config(8, 0));
    case_frer_a();
    case_frer_b();
    case_frer_c();
    case_frer_d();
    case_frer_e();
    case_frer_f();
    case_two_paths("vector history 8", 10, vector_config(8, 0), 3000, 65000, 3, 10, 10, 3, 4, 1'b1);
    case_two_paths("vector history 64", 11, vector_config(64, 0), 3000, 100, 30, 10, 10, 2, 0, 1'b1);
    c = vector_config(2, 0);
    c.match = 1'b1;
    case_two_paths("match", 12, c, 2000, 65500, 0, 5, 5, 2, 0, 1'b0);
    case_two_paths("buffer exhaustion", 13, vector_config(16, 0), 2000, 0, 4, 0, 70, 0, 0, 1'b1);
    case_two_paths("back to back", 14, vector_config(8, 0), 3000, 30000, 2, 5, 20, 0, 3, 1'b1);
    case_wrap_timeout();
    case_latent();
    case_tagless_individual();
    case_generation();
    case_full_load();

    idle_until_quiet();
    compare_counts("end");
    if (bypass_pairs == 0) fail("no frames of one function decided in consecutive cycles");
    $display("frames decided %0d, passed %0d, refunded %0d, consecutive pairs of one function %0d",
             frames_decided, frames_passed, frames_refunded, bypass_pairs);
    $display("PASS");
    $finish;
  end

endmodule
