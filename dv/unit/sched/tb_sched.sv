// =============================================================================
// tb_sched.sv : egress scheduler unit testbench
// =============================================================================

module tb_sched;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Test constants
  // ---------------------------------------------------------------------------
  localparam int  SEED         = 11;
  localparam int  WATCHDOG     = 6000000;
  localparam real CORE_HZ      = 450.0e6;
  localparam real LINE_BYTES   = 10.0e9 / 8.0 / CORE_HZ;         // bytes a cycle
  localparam int  FCS_BYTES    = 4;
  localparam int  PREAMBLE     = 8;
  localparam int  GAP          = 12;
  localparam int  OVERHEAD     = FCS_BYTES + PREAMBLE + GAP;     // wire bytes beyond the edited length
  localparam int  MIN_DATA     = 60;                             // padded length before the FCS
  localparam int  LEAD         = 192;
  localparam int  SETTLE_SLACK = 8;                              // cycles, pick to handshake and back
  localparam int  MAX_LEN      = 9216 - FCS_BYTES + 4 + 6;       // longest frame with both tags added
  localparam int  BYTE_TIME    = 'h0CCCD;                        // 0.8 ns in 4.16

  localparam logic [15:0] REG_CLASS_MODE = 16'h0000;
  localparam logic [15:0] REG_PMAC_MASK  = 16'h0004;
  localparam logic [15:0] REG_LINE_RATE  = 16'h0008;
  localparam logic [15:0] REG_LEAD       = 16'h000C;
  localparam logic [15:0] REG_GUARD_BAND = 16'h0010;
  localparam logic [15:0] REG_ADMIN_GATE = 16'h0014;
  localparam logic [15:0] REG_OVERHEAD   = 16'h0018;
  localparam logic [15:0] REG_STATUS     = 16'h001C;
  localparam logic [15:0] REG_QUANTUM    = 16'h0020;
  localparam logic [15:0] REG_SLOPE      = 16'h0040;
  localparam logic [15:0] REG_MAX_SDU    = 16'h0060;
  localparam logic [15:0] REG_CREDIT     = 16'h0080;

  localparam logic [1:0] STRICT = 2'd0;
  localparam logic [1:0] CBS    = 2'd1;
  localparam logic [1:0] BEST   = 2'd2;

  // A queued frame as the queue manager holds it: stored length and edit
  typedef struct {
    int           length;
    vlan_action_t vlan;
    rtag_action_t rtag;
  } frame_t;

  typedef struct {
    longint cycle;
    int     tclass;
    int     length;                                            // after the edit, FCS excluded
    logic   pmac;
    logic   discard;
    real    idle_before;                                       // line idle cycles before this frame
    real    early;                                             // cycles selected before the line frees
    real    t_ns;                                              // time at the handshake
  } pick_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  logic       [NUM_CLASSES-1:0] qm_sch_head_valid;
  frame_len_t [NUM_CLASSES-1:0] qm_sch_head_len;
  logic                         sch_qm_deq_valid;
  tclass_t                      sch_qm_deq_class;
  logic                         sch_qm_deq_pmac;
  logic                         sch_qm_deq_discard;
  logic                         qm_sch_deq_ready;
  logic       [1:0]             bm_sch_job_done;
  ptp_time_t                    tb_ptp_time;
  logic                         tb_discontinuity;
  class_mask_t                  sch_mgmt_sdu_drop;
  logic                         sch_mac_hold;
  logic                         mac_preempt_active;
  logic                         mac_pmac_busy;
  frame_len_t                   mac_pmac_sent;
  pmac_ended_t                  mac_pmac_ended;
  logic       [1:0]             mac_add_frag_size;
  logic                         mac_pmac_flush;
  reg_req_t                     mgmt_sch_req;
  reg_rsp_t                     sch_mgmt_rsp;

  arn_egress_scheduler #(
    .PORT (0)
  ) dut (
    .core_clk           (clk),
    .core_rst_n         (rst_n),
    .qm_sch_head_valid  (qm_sch_head_valid),
    .qm_sch_head_len    (qm_sch_head_len),
    .sch_qm_deq_valid   (sch_qm_deq_valid),
    .sch_qm_deq_class   (sch_qm_deq_class),
    .sch_qm_deq_pmac    (sch_qm_deq_pmac),
    .sch_qm_deq_discard (sch_qm_deq_discard),
    .qm_sch_deq_ready   (qm_sch_deq_ready),
    .bm_sch_job_done    (bm_sch_job_done),
    .tb_ptp_time        (tb_ptp_time),
    .tb_discontinuity   (tb_discontinuity),
    .tb_cycle_count     ('0),
    .mac_sch_preempt_active (mac_preempt_active),
    .mac_sch_pmac_busy  (mac_pmac_busy),
    .mac_sch_pmac_sent  (mac_pmac_sent),
    .mac_sch_pmac_ended (mac_pmac_ended),
    .mac_sch_add_frag_size (mac_add_frag_size),
    .mac_sch_pmac_flush (mac_pmac_flush),
    .sch_mac_hold       (sch_mac_hold),
    .sch_mgmt_sdu_drop  (sch_mgmt_sdu_drop),
    .mgmt_sch_req       (mgmt_sch_req),
    .sch_mgmt_rsp       (sch_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Time base model: the reset increment of the time base, set and offset
  // ---------------------------------------------------------------------------
  localparam longint INC_FRAC = 64'h38E38E39;                  // 2.22222222225 ns a cycle
  localparam longint INC_NS   = 2;

  longint time_sec;
  longint time_ns;
  longint time_frac;
  bit     step_pending;
  longint step_sec;
  longint step_ns;

  always @(posedge clk) begin
    if (step_pending) begin
      time_sec         <= step_sec;
      time_ns          <= step_ns;
      time_frac        <= 0;
      tb_discontinuity <= 1'b1;
      step_pending     <= 1'b0;
    end else begin
      longint f;
      longint n;
      f = time_frac + INC_FRAC;
      n = time_ns + INC_NS + (f >> 32);
      time_frac <= f & 64'hFFFF_FFFF;
      if (n >= 1000000000) begin
        time_ns  <= n - 1000000000;
        time_sec <= time_sec + 1;
      end else begin
        time_ns <= n;
      end
      tb_discontinuity <= 1'b0;
    end
  end

  assign tb_ptp_time.sec  = 48'(time_sec);
  assign tb_ptp_time.ns   = 30'(time_ns);
  assign tb_ptp_time.frac = 32'(time_frac);

  // time of the present cycle in ns, fraction included
  function automatic real now_ns();
    return real'(time_sec) * 1.0e9 + real'(time_ns) + real'(time_frac) / 4294967296.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, watchdog
  // ---------------------------------------------------------------------------
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    $fatal(1, "mismatch");
  endtask

  // ---------------------------------------------------------------------------
  // Queue and reader model
  // ---------------------------------------------------------------------------
  frame_t tb_q        [NUM_CLASSES][$];
  int     reload      [NUM_CLASSES];
  bit     refill      [NUM_CLASSES];
  int     refill_min  [NUM_CLASSES];
  int     refill_max  [NUM_CLASSES];
  bit     refill_edit [NUM_CLASSES];                           // random edits on refilled frames
  bit     ready_random;
  int     job_latency;                                         // cycles per job in the reader
  longint job_due     [2][$];
  int     jobs_out    [2];
  int     sdu_drops;
  int     sdu_expected;
  bit     ready_allow;

  pick_t  picks [$];

  // Length on the wire without the FCS: a VLAN tag is 4 bytes, an R-tag 6,
  // and a short result is padded.
  function automatic int edited_len(frame_t f);
    int n = f.length;
    if (f.vlan == VLAN_ADD) n += 4;
    if (f.vlan == VLAN_STRIP) n -= 4;
    if (f.rtag == RTAG_INSERT) n += 6;
    if (f.rtag == RTAG_STRIP) n -= 6;
    return (n < MIN_DATA) ? MIN_DATA : n;
  endfunction

  function automatic frame_t plain(int length);
    frame_t f;
    f.length = length;
    f.vlan   = VLAN_NONE;
    f.rtag   = RTAG_KEEP;
    return f;
  endfunction

  function automatic frame_t random_edit(int length);
    frame_t f;
    f.length = length;
    f.vlan   = vlan_action_t'($urandom_range(3));
    f.rtag   = rtag_action_t'($urandom_range(2));
    return f;
  endfunction
  real    line_free;                                           // cycle at which the line model is idle

  assign qm_sch_deq_ready = sch_qm_deq_valid && ready_allow && qm_sch_head_valid[sch_qm_deq_class];

  always @(posedge clk) begin
    if (!rst_n) begin
      qm_sch_head_valid <= '0;
      qm_sch_head_len   <= '0;
      bm_sch_job_done   <= '0;
      ready_allow       <= 1'b1;
    end else begin
      // handshake
      if (sch_qm_deq_valid && qm_sch_deq_ready) begin
        pick_t p;
        int    c;
        c           = int'(sch_qm_deq_class);
        p.cycle     = cycle;
        p.tclass    = c;
        p.length    = edited_len(tb_q[c][0]);
        p.pmac      = sch_qm_deq_pmac;
        p.discard   = sch_qm_deq_discard;
        p.idle_before = 0.0;
        p.early       = 0.0;
        p.t_ns        = now_ns();
        if (!p.discard) begin
          // line model: the frame starts when the line is free
          if (real'(cycle) > line_free) begin
            p.idle_before = real'(cycle) - line_free;
            line_free     = real'(cycle);
          end
          p.early   = line_free - real'(cycle);
          line_free = line_free + real'(p.length + OVERHEAD) / LINE_BYTES;
        end
        picks.push_back(p);
        void'(tb_q[c].pop_front());
        reload[c] = 2;
        job_due[int'(p.pmac)].push_back(cycle + longint'(p.discard ? 4 : job_latency));
        jobs_out[int'(p.pmac)]++;
        if (jobs_out[int'(p.pmac)] > 2) fail("more than two jobs outstanding on a channel");
        if (p.discard) sdu_expected++;
      end

      // reader: one done pulse per channel when due. With the MAC model on,
      // a preemptable job waits while two frames are ahead of the MAC, as
      // the transmit FIFO would make it.
      for (int ch = 0; ch < 2; ch++) begin
        if (job_due[ch].size() != 0 && job_due[ch][0] <= cycle
            && !(ch == 1 && mac_preempt_active && mac_start.size() > 2)) begin
          void'(job_due[ch].pop_front());
          bm_sch_job_done[ch] <= 1'b1;
          jobs_out[ch]--;
        end else begin
          bm_sch_job_done[ch] <= 1'b0;
        end
      end

      if (|sch_mgmt_sdu_drop) sdu_drops++;

      // refill backlogged classes
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (refill[c] && tb_q[c].size() < 4) begin
          automatic int length = $urandom_range(refill_max[c], refill_min[c]);
          tb_q[c].push_back(refill_edit[c] ? random_edit(length) : plain(length));
        end
      end

      // head state, reloaded two cycles after a dequeue as the queue manager does
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (reload[c] > 0 && !(sch_qm_deq_valid && qm_sch_deq_ready && int'(sch_qm_deq_class) == c)) begin
          reload[c]--;
        end
        qm_sch_head_valid[c] <= (tb_q[c].size() != 0) && (reload[c] == 0);
        qm_sch_head_len[c]   <= (tb_q[c].size() != 0) ? frame_len_t'(edited_len(tb_q[c][0])) : '0;
      end

      ready_allow <= ready_random ? 1'($urandom_range(2) != 0) : 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Register access, stimulus at the falling edge
  // ---------------------------------------------------------------------------
  task automatic reg_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    mgmt_sch_req.valid = 1'b1;
    mgmt_sch_req.write = write;
    mgmt_sch_req.addr  = addr;
    mgmt_sch_req.wdata = wdata;
    do @(negedge clk); while (!sch_mgmt_rsp.ready);
    rdata = sch_mgmt_rsp.rdata;
    error = sch_mgmt_rsp.error;
    mgmt_sch_req.valid = 1'b0;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] wdata);
    logic [31:0] d;
    logic        e;
    reg_access(1'b1, addr, wdata, d, e);
    if (e) fail($sformatf("write of %h answered error", addr));
  endtask

  task automatic reg_read_expect(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] d;
    logic        e;
    reg_access(1'b0, addr, '0, d, e);
    if (e) fail($sformatf("read of %h answered error", addr));
    if (d != expected) fail($sformatf("register %h = %h, expected %h", addr, d, expected));
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_modes(logic [1:0] modes [NUM_CLASSES]);
    logic [31:0] v = '0;
    for (int c = 0; c < NUM_CLASSES; c++) v[2*c +: 2] = modes[c];
    reg_write(REG_CLASS_MODE, v);
  endtask

  // Wait until every queue is empty and every job is back.
  task automatic quiesce();
    int guard = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      refill[c]      = 1'b0;
      refill_edit[c] = 1'b0;
    end
    while (guard < 200000) begin
      bit busy = sch_qm_deq_valid || (job_due[0].size() != 0) || (job_due[1].size() != 0);
      for (int c = 0; c < NUM_CLASSES; c++) busy |= (tb_q[c].size() != 0);
      if (!busy) break;
      idle(1);
      guard++;
    end
    idle(8 + int'(real'(LEAD) / LINE_BYTES));
    if (guard >= 200000) begin
      for (int c = 0; c < NUM_CLASSES; c++) $display("class %0d queued %0d head %0d len %0d deficit %0d", c, tb_q[c].size(), qm_sch_head_valid[c], qm_sch_head_len[c], dut.u_select.deficit_q[c]);
      $display("valid %0d idle %0d near %0d strict %b best %b discard %b jobs %0d %0d ring %0d %0d owed %0d jobs_out %0d %0d due %0d %0d",
        sch_qm_deq_valid, dut.u_select.select_idle, dut.u_select.near_free_q, dut.u_select.strict_ready_q, dut.u_select.best_ready_q,
        dut.u_select.discard_ready_q, dut.u_select.jobs_q[0], dut.u_select.jobs_q[1], dut.u_select.ring_q[0], dut.u_select.ring_q[1], dut.u_select.owed_total_q,
        jobs_out[0], jobs_out[1], job_due[0].size(), job_due[1].size());
      fail("queues did not drain");
    end
  endtask

  // The line model and the design both start from an idle line.
  task automatic restart();
    quiesce();
    idle(4000);
    picks.delete();
    line_free = 0.0;
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_registers();
    logic [31:0] d;
    logic        e;
    reg_read_expect(REG_CLASS_MODE, 32'h0);
    reg_read_expect(REG_PMAC_MASK, 32'h0);
    reg_read_expect(REG_LINE_RATE, 32'h0002_C71C);
    reg_read_expect(REG_LEAD, LEAD);
    reg_read_expect(REG_GUARD_BAND, 32'h0);
    reg_read_expect(REG_ADMIN_GATE, 32'hFF);
    reg_read_expect(REG_OVERHEAD, OVERHEAD);
    reg_read_expect(REG_MIN_LATENCY, 32'(MIN_LATENCY));
    reg_read_expect(REG_SPREAD, 32'(SPREAD_NS));
    reg_read_expect(REG_OPEN_LEAD, 32'(OPEN_LEAD));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_read_expect(REG_QUANTUM + 16'(4 * c), 9216);
      reg_read_expect(REG_SLOPE + 16'(4 * c), 0);
      reg_read_expect(REG_MAX_SDU + 16'(4 * c), MAX_LEN);
    end
    reg_access(1'b0, 16'h0400, '0, d, e);
    if (!e) fail("unknown offset answered without error");
    reg_access(1'b1, REG_STATUS, 32'h1, d, e);
    if (!e) fail("write to the status register answered without error");
    reg_access(1'b1, REG_CREDIT, 32'h1, d, e);
    if (!e) fail("write to a credit register answered without error");
    reg_access(1'b0, REG_LEAD + 16'h2, '0, d, e);
    if (!e) fail("unaligned read answered without error");
    $display("case registers: done");
  endtask

  // Strict classes, loaded up front, are served highest class first with the
  // line busy back to back.
  task automatic case_strict();
    int counts [NUM_CLASSES];
    int remaining [NUM_CLASSES];
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      counts[c] = $urandom_range(20, 1);
      for (int i = 0; i < counts[c]; i++) tb_q[c].push_back(plain($urandom_range(1500, 60)));
      remaining[c] = counts[c];
    end
    quiesce();
    foreach (picks[i]) begin
      int expected = -1;
      for (int c = 0; c < NUM_CLASSES; c++) if (remaining[c] > 0) expected = c;
      if (picks[i].tclass != expected) fail($sformatf("strict pick %0d is class %0d, expected %0d", i, picks[i].tclass, expected));
      if (i > 0 && picks[i].idle_before > 0.0) fail($sformatf("line idle %0.1f cycles before strict pick %0d", picks[i].idle_before, i));
      if (picks[i].pmac) fail("express class sent on the preemptable channel");
      remaining[picks[i].tclass]--;
    end
    $display("case strict: %0d frames in priority order, line busy throughout", picks.size());
  endtask

  // A preemptable class waits for every express class, whatever its number.
  task automatic case_express_first();
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    reg_write(REG_PMAC_MASK, 32'h80);
    restart();
    for (int i = 0; i < 3; i++) tb_q[7].push_back(plain(200));
    for (int i = 0; i < 3; i++) tb_q[0].push_back(plain(200));
    quiesce();
    foreach (picks[i]) begin
      if (picks[i].tclass != ((i < 3) ? 0 : 7)) fail("preemptable class served before an express one");
      if (picks[i].pmac != (picks[i].tclass == 7)) fail("wrong channel");
    end
    reg_write(REG_PMAC_MASK, 32'h0);
    $display("case express first: express class 0 ahead of preemptable class 7");
  endtask

  // Minimum frames back to back: no gap, and no pick earlier than the lead.
  task automatic case_back_to_back();
    real worst_early = 0.0;
    real worst_idle  = 0.0;
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    refill[2] = 1'b1;
    refill_min[2] = 60;
    refill_max[2] = 60;
    refill[5] = 1'b1;
    refill_min[5] = 60;
    refill_max[5] = 200;
    idle(20000);
    quiesce();
    foreach (picks[i]) begin
      if (i == 0) continue;
      if (picks[i].idle_before > worst_idle) worst_idle = picks[i].idle_before;
      if (picks[i].early > worst_early) worst_early = picks[i].early;
    end
    $display("case back to back: %0d frames, longest line gap %0.2f cycles, earliest pick %0.1f cycles ahead (lead %0.1f)",
             picks.size(), worst_idle, worst_early, real'(LEAD) / LINE_BYTES);
    if (worst_idle > 0.0) fail("line idle between back-to-back frames");
    if (worst_early > real'(LEAD) / LINE_BYTES + real'(SETTLE_SLACK)) fail("frame selected earlier than the lead");
  endtask

  // Frames of 64 bytes on the wire, whatever their edit, keep the line busy at
  // exactly its rate over a long run. Wire bytes selected per cycle are
  // measured against 10 Gb/s at 450 MHz, leaving out the first picks, which
  // come faster while the selection lead fills.
  task automatic case_line_rate_64();
    localparam int  RUN       = 300000;
    localparam real TOLERANCE = 1.0e-4;                        // relative
    localparam int  SKIP      = 16;                            // picks while the lead builds up
    frame_t shapes [5];
    longint start;
    longint wire_bytes;
    longint span;
    real    rate;
    real    worst_idle = 0.0;
    logic [1:0] modes [NUM_CLASSES];
    shapes[0] = plain(60);
    shapes[1] = '{length: 64, vlan: VLAN_STRIP, rtag: RTAG_KEEP};
    shapes[2] = '{length: 60, vlan: VLAN_STRIP, rtag: RTAG_KEEP};   // padded back to 60
    shapes[3] = '{length: 60, vlan: VLAN_REWRITE, rtag: RTAG_KEEP};
    shapes[4] = '{length: 70, vlan: VLAN_STRIP, rtag: RTAG_STRIP};
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    start = cycle;
    while (cycle - start < longint'(RUN)) begin
      if (tb_q[1].size() < 4) tb_q[1].push_back(shapes[$urandom_range(4)]);
      if (tb_q[4].size() < 4) tb_q[4].push_back(shapes[$urandom_range(4)]);
      idle(1);
    end
    quiesce();
    wire_bytes = 0;
    foreach (picks[i]) begin
      if (picks[i].discard) fail("64-byte frame discarded");
      if (picks[i].length + FCS_BYTES != 64) fail($sformatf("frame of %0d bytes in the 64-byte run", picks[i].length + FCS_BYTES));
      if (i > 0 && picks[i].idle_before > worst_idle) worst_idle = picks[i].idle_before;
      if (i >= SKIP && i < picks.size() - 1) wire_bytes += longint'(64 + PREAMBLE + GAP);
    end
    span = picks[picks.size() - 1].cycle - picks[SKIP].cycle;
    rate = real'(wire_bytes) / real'(span);
    $display("case line rate 64: %0d frames, %0d wire bytes in %0d cycles, %0.5f bytes a cycle (line %0.5f), longest gap %0.2f cycles",
             picks.size(), wire_bytes, span, rate, LINE_BYTES, worst_idle);
    if (worst_idle > 0.0) fail("line idle between 64-byte frames");
    if (rate < LINE_BYTES * (1.0 - TOLERANCE) || rate > LINE_BYTES * (1.0 + TOLERANCE)) begin
      fail("64-byte frames not selected at line rate");
    end
  endtask

  // Best-effort classes share by their quanta, checked at round boundaries.
  task automatic case_dwrr();
    int quanta [4] = '{2000, 4000, 6000, 9216};
    int classes [4] = '{0, 1, 3, 4};
    longint bytes [NUM_CLASSES];
    longint snap  [NUM_CLASSES];
    int rounds;
    longint backlog_end;
    int first;
    int last;
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    foreach (classes[i]) modes[classes[i]] = BEST;
    set_modes(modes);
    foreach (classes[i]) reg_write(REG_QUANTUM + 16'(4 * classes[i]), quanta[i]);
    restart();
    foreach (classes[i]) begin
      refill[classes[i]]     = 1'b1;
      refill_min[classes[i]] = 60;
      refill_max[classes[i]] = 1514;
    end
    // a strict class on top keeps its precedence
    refill[7] = 1'b0;
    for (int i = 0; i < 5; i++) tb_q[7].push_back(plain(100));
    idle(250000);
    backlog_end = cycle;
    quiesce();

    // Rounds start where the first class served starts a new visit. Only
    // rounds with every class backlogged are counted.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bytes[c] = 0;
      snap[c]  = 0;
    end
    first  = -1;
    last   = -1;
    rounds = -1;
    foreach (picks[i]) begin
      int c = picks[i].tclass;
      if (picks[i].cycle >= backlog_end) break;
      if (c == 7) begin
        if (i >= 5) fail("strict class waited behind best-effort classes");
        continue;
      end
      if (first < 0) first = c;
      if (c == first && last != first) begin
        rounds++;
        foreach (classes[k]) snap[classes[k]] = bytes[classes[k]];
        if (rounds > 0) begin
          foreach (classes[k]) begin
            longint ideal = longint'(rounds) * quanta[k];
            longint diff  = snap[classes[k]] - ideal;
            if (diff < 0) diff = -diff;
            if (diff > 1514) fail($sformatf("class %0d served %0d bytes after %0d rounds, ideal %0d",
                                               classes[k], snap[classes[k]], rounds, ideal));
          end
        end
      end
      bytes[c] += picks[i].length;
      last = c;
    end
    $display("case dwrr: %0d rounds, bytes per class %0d %0d %0d %0d for quanta %0d %0d %0d %0d",
             rounds, snap[0], snap[1], snap[3], snap[4], quanta[0], quanta[1], quanta[2], quanta[3]);
    if (rounds < 20) fail("too few DWRR rounds");
    foreach (classes[i]) reg_write(REG_QUANTUM + 16'(4 * classes[i]), 9216);
  endtask

  // A credit-based class takes its idleSlope of a busy line.
  task automatic case_cbs_rate();
    real    slope_bits = 2.0e9 / CORE_HZ;
    longint bits6;
    longint span;
    real    expected;
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    modes[6] = CBS;
    set_modes(modes);
    reg_write(REG_SLOPE + 16'(4 * 6), int'(slope_bits * 65536.0 + 0.5));
    restart();
    refill[6] = 1'b1;
    refill_min[6] = 1000;
    refill_max[6] = 1000;
    refill[1] = 1'b1;
    refill_min[1] = 60;
    refill_max[1] = 1514;
    idle(200000);
    quiesce();
    bits6 = 0;
    foreach (picks[i]) if (picks[i].tclass == 6) bits6 += 8 * (picks[i].length + OVERHEAD);
    span     = picks[picks.size() - 1].cycle - picks[0].cycle;
    expected = slope_bits * real'(span);
    $display("case cbs rate: %0d bits in %0d cycles, idleSlope gives %0.0f", bits6, span, expected);
    if (real'(bits6) > expected + 2.0 * 8192.0 || real'(bits6) < expected - 2.0 * 8192.0) begin
      fail("credit-based class away from its idleSlope");
    end
    reg_write(REG_SLOPE + 16'(4 * 6), 0);
  endtask

  // A class sending exactly its reservation is never held by old debt.
  task automatic case_cbs_idle_recovery();
    localparam int PERIOD = 45000;                             // 100 us
    logic [1:0] modes [NUM_CLASSES];
    longint arrival;
    longint worst;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    modes[3] = CBS;
    set_modes(modes);
    // 100 Mb/s, rounded up so that one period refills one frame
    reg_write(REG_SLOPE + 16'(4 * 3), int'($ceil(100.0e6 / CORE_HZ * 65536.0)));
    restart();
    worst = 0;
    for (int n = 0; n < 10; n++) begin
      arrival = cycle;
      tb_q[3].push_back(plain(1250 - OVERHEAD));
      while (picks.size() <= n) idle(1);
      if (picks[n].cycle - arrival > worst) worst = picks[n].cycle - arrival;
      idle(PERIOD - int'(cycle - arrival));
    end
    $display("case cbs idle recovery: 10 frames of 1250 wire bytes every 100 us, longest wait %0d cycles", worst);
    if (worst > longint'(LEAD / LINE_BYTES)) fail("frame delayed by the previous frame's credit");
    reg_write(REG_SLOPE + 16'(4 * 3), 0);
  endtask

  // With the queue empty a negative credit recovers at idleSlope and stops at
  // zero. The credit is sampled every cycle because the step onto zero lasts
  // one cycle.
  task automatic case_cbs_empty_recovery();
    localparam int CLASS = 4;
    logic [1:0] modes [NUM_CLASSES];
    longint slope;
    longint previous;
    longint current;
    longint expected;
    int     steps;
    int     settled;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    modes[CLASS] = CBS;
    set_modes(modes);
    slope = longint'($ceil(5.0e9 / CORE_HZ * 65536.0));
    reg_write(REG_SLOPE + 16'(4 * CLASS), 32'(slope));
    restart();
    tb_q[CLASS].push_back(plain(1000));
    while (picks.size() < 1) idle(1);
    idle(SETTLE_SLACK + 4);
    if (tb_q[CLASS].size() != 0 || qm_sch_head_valid[CLASS]) fail("class still queued");
    previous = longint'($signed(dut.status_credit[CLASS]));
    if (previous >= 0) fail("credit not negative after a frame");
    steps   = 0;
    settled = 0;
    while (settled < 64) begin
      idle(1);
      current  = longint'($signed(dut.status_credit[CLASS]));
      expected = (previous + slope < 0) ? previous + slope : 0;
      if (current != expected) begin
        fail($sformatf("empty class credit %0d after %0d, expected %0d", current, previous, expected));
      end
      if (current == 0) settled++;
      previous = current;
      steps++;
      if (steps > 100000) fail("credit did not recover");
    end
    reg_read_expect(REG_CREDIT + 16'(4 * CLASS), '0);
    $display("case cbs empty recovery: credit back to zero in %0d cycles at %0d/65536 bits a cycle",
             steps - settled, slope);
    reg_write(REG_SLOPE + 16'(4 * CLASS), 0);
  endtask

  // A closed gate holds the credit, negative or not.
  task automatic case_cbs_gate();
    logic [1:0] modes [NUM_CLASSES];
    logic [31:0] credit_closed;
    logic [31:0] credit_later;
    logic        e;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    modes[5] = CBS;
    set_modes(modes);
    reg_write(REG_SLOPE + 16'(4 * 5), int'($ceil(1.0e9 / CORE_HZ * 65536.0)));
    restart();
    tb_q[5].push_back(plain(1000));
    while (picks.size() < 1) idle(1);
    idle(10);
    force dut.gate_open = 8'b1101_1111;
    tb_q[5].push_back(plain(1000));
    idle(10);
    reg_access(1'b0, REG_CREDIT + 16'(4 * 5), '0, credit_closed, e);
    idle(2000);
    reg_access(1'b0, REG_CREDIT + 16'(4 * 5), '0, credit_later, e);
    if (e) fail("credit read answered error");
    if ($signed(credit_closed) >= 0) fail("credit not negative after a frame");
    if (credit_closed != credit_later) fail($sformatf("credit moved from %0d to %0d with the gate closed", $signed(credit_closed), $signed(credit_later)));
    if (picks.size() != 1) fail("frame sent through a closed gate");
    release dut.gate_open;
    quiesce();
    if (picks.size() != 2) fail("frame not sent after the gate opened");
    // recovery takes the frame's bits at idleSlope once the gate is open again
    if (real'(picks[1].cycle - picks[0].cycle) < 2000.0 + 0.9 * 8192.0 / (1.0e9 / CORE_HZ)) begin
      fail("credit recovered while the gate was closed");
    end
    $display("case cbs gate: credit held at %0d bits for 2000 cycles with the gate closed", $signed(credit_closed));
    reg_write(REG_SLOPE + 16'(4 * 5), 0);
  endtask

  // Oversize heads are discarded and counted, the queue keeps moving. The
  // limit applies to the length after the edit.
  task automatic case_max_sdu();
    frame_t frames [9];
    int     drops;
    logic [1:0] modes [NUM_CLASSES];
    frames[0] = plain(500);
    frames[1] = plain(1500);
    frames[2] = plain(800);
    frames[3] = plain(1001);
    frames[4] = plain(1000);
    frames[5] = plain(60);
    frames[6] = '{length: 998, vlan: VLAN_ADD, rtag: RTAG_KEEP};       // 1,002 after the edit
    frames[7] = '{length: 1004, vlan: VLAN_STRIP, rtag: RTAG_KEEP};    // 1,000
    frames[8] = '{length: 995, vlan: VLAN_REWRITE, rtag: RTAG_INSERT}; // 1,001
    drops = 0;
    foreach (frames[i]) drops += int'(edited_len(frames[i]) > 1000);
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    reg_write(REG_MAX_SDU + 16'(4 * 3), 1000);
    restart();
    sdu_drops    = 0;
    sdu_expected = 0;
    foreach (frames[i]) tb_q[3].push_back(frames[i]);
    quiesce();
    if (picks.size() != 9) fail("max SDU: wrong number of dequeues");
    foreach (picks[i]) begin
      if (picks[i].discard != (edited_len(frames[i]) > 1000)) fail($sformatf("max SDU: frame %0d discard %0d", i, picks[i].discard));
      if (picks[i].tclass != 3) fail("max SDU: wrong class");
    end
    if (sdu_drops != drops || sdu_expected != drops) fail($sformatf("max SDU: %0d drop pulses", sdu_drops));
    reg_write(REG_MAX_SDU + 16'(4 * 3), MAX_LEN);
    $display("case max SDU: %0d of 9 frames discarded and counted", drops);
  endtask

  // line time of a byte count at the reset BYTE_TIME, rounded up
  function automatic longint fit_ns(longint bytes);
    return (bytes * longint'(BYTE_TIME) + 65535) >>> 16;
  endfunction

  // one class with a limited open time, the others unlimited
  task automatic force_window(int c, longint open_ns);
    logic [NUM_CLASSES-1:0][31:0] windows;
    class_mask_t                  unlimited;
    windows      = '1;
    unlimited    = '1;
    windows[c]   = 32'(open_ns);
    unlimited[c] = 1'b0;
    force dut.gate_open_ns   = windows;
    force dut.gate_unlimited = unlimited;
  endtask

  task automatic release_window();
    release dut.gate_open_ns;
    release dut.gate_unlimited;
  endtask

  // Gate and fit inputs of the selection, driven directly.
  task automatic case_gate_and_fit();
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();

    // closed gate: class 5 waits, class 2 goes
    force dut.gate_open = 8'b1101_1111;
    tb_q[5].push_back(plain(300));
    tb_q[2].push_back(plain(300));
    idle(200);
    if (picks.size() != 1 || picks[0].tclass != 2) fail("closed gate: wrong class served");
    release dut.gate_open;
    idle(200);
    if (picks.size() != 2 || picks[1].tclass != 5) fail("gate opened: class 5 not served");

    // fit: a 996-byte frame tagged to 1,000, with a guard band of 100, needs
    // its 1,124 bytes of line time rounded up to whole ns
    restart();
    reg_write(REG_GUARD_BAND, 100);
    force_window(4, fit_ns(1000 + OVERHEAD + 100) - 1);
    tb_q[4].push_back('{length: 996, vlan: VLAN_ADD, rtag: RTAG_KEEP});
    idle(300);
    if (picks.size() != 0) fail("frame selected although it does not fit");
    force_window(4, fit_ns(1000 + OVERHEAD + 100));
    idle(50);
    if (picks.size() != 1) fail("frame that fits was not selected");
    release_window();
    reg_write(REG_GUARD_BAND, 0);

    // fit counts the bytes still owed to the line
    restart();
    force_window(6, fit_ns(600));
    tb_q[1].push_back(plain(1500));
    idle(4);
    tb_q[6].push_back(plain(500));
    while (picks.size() < 2) idle(1);
    if (picks[0].tclass != 1 || picks[1].tclass != 6) fail("fit with owed bytes: wrong order");
    if (picks[1].early > (600.0 - real'(500 + OVERHEAD)) / LINE_BYTES + 1.0) fail("frame selected before it fits behind the line");
    release_window();
    $display("case gate and fit: closed gate held, oversize window refused, fit waits for the line");
  endtask

  // Jobs: never more than two a channel, and one channel does not hold the other.
  task automatic case_job_limit();
    logic [1:0] modes [NUM_CLASSES];
    int pm;
    int ex;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    reg_write(REG_PMAC_MASK, 32'h0F);
    restart();
    job_latency = 3000;
    refill[6] = 1'b1;
    refill_min[6] = 60;
    refill_max[6] = 60;
    refill[2] = 1'b1;
    refill_min[2] = 60;
    refill_max[2] = 60;
    idle(2000);
    pm = 0;
    ex = 0;
    foreach (picks[i]) begin
      if (picks[i].pmac) pm++; else ex++;
      if (picks[i].pmac != (picks[i].tclass < 4)) fail("channel does not follow the preemptable mask");
    end
    $display("case job limit: %0d express and %0d preemptable jobs issued with the reader stalled", ex, pm);
    if (ex != 2 || pm != 2) fail("job limit not reached on both channels");
    job_latency = 20;
    quiesce();
    reg_write(REG_PMAC_MASK, 32'h0);
  endtask

  // Express classes go ahead of preemptable ones, and random handshakes hold.
  task automatic case_mixed_random();
    logic [1:0] modes [NUM_CLASSES];
    int count;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = (c % 3 == 0) ? BEST : STRICT;
    set_modes(modes);
    reg_write(REG_PMAC_MASK, 32'h33);
    ready_random = 1'b1;
    restart();
    count = 0;
    for (int n = 0; n < 1200; n++) begin
      int c = $urandom_range(NUM_CLASSES - 1);
      tb_q[c].push_back(random_edit($urandom_range(2000, 60)));
      idle($urandom_range(700));
    end
    quiesce();
    foreach (picks[i]) if (!picks[i].discard) count++;
    $display("case mixed random: %0d frames", count);
    ready_random = 1'b0;
    reg_write(REG_PMAC_MASK, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Gate control: registers and reference model
  // ---------------------------------------------------------------------------
  localparam logic [15:0] REG_HI_CREDIT      = 16'h00E0;
  localparam logic [15:0] REG_LO_CREDIT      = 16'h0100;
  localparam logic [15:0] REG_SDU_DROPS      = 16'h00C0;
  localparam logic [15:0] REG_GATE_ENABLED   = 16'h0200;
  localparam logic [15:0] REG_CONFIG_CHANGE  = 16'h0204;
  localparam logic [15:0] REG_GATE_STATUS    = 16'h0208;
  localparam logic [15:0] REG_CHANGE_ERRORS  = 16'h020C;
  localparam logic [15:0] REG_BASE_SEC_HIGH  = 16'h0210;
  localparam logic [15:0] REG_BASE_SEC_LOW   = 16'h0214;
  localparam logic [15:0] REG_BASE_NS        = 16'h0218;
  localparam logic [15:0] REG_CYCLE_TIME     = 16'h021C;
  localparam logic [15:0] REG_CYCLE_EXT      = 16'h0220;
  localparam logic [15:0] REG_LIST_LENGTH    = 16'h0224;
  localparam logic [15:0] REG_CHANGE_SEC_LOW = 16'h022C;
  localparam logic [15:0] REG_CHANGE_NS      = 16'h0230;
  localparam logic [15:0] REG_OPER_GATES     = 16'h0234;
  localparam logic [15:0] REG_OPER_LENGTH    = 16'h0238;
  localparam logic [15:0] REG_OPER_CYCLE     = 16'h023C;
  localparam logic [15:0] REG_MIN_LATENCY    = 16'h0260;
  localparam logic [15:0] REG_SPREAD         = 16'h0264;
  localparam logic [15:0] REG_HOLD_ADVANCE   = 16'h0268;
  localparam logic [15:0] REG_OPEN_LEAD      = 16'h0270;
  localparam logic [15:0] REG_ADMIN_ENTRY    = 16'h1000;
  localparam logic [15:0] REG_OPER_ENTRY     = 16'h1800;

  // LATENCY_SPREAD at reset for each port count, Egress Scheduler section 6.2.3
  function automatic longint spread_reset(int ports);
    case (ports)
      4:       return 115;
      5:       return 138;
      6:       return 160;
      7:       return 182;
      8:       return 209;
      9:       return 231;
      10:      return 253;
      11:      return 16342;
      default: return 16347;
    endcase
  endfunction

  localparam longint MIN_LATENCY = 56;                         // reset values
  localparam longint SPREAD_NS   = spread_reset(NUM_PORTS);
  localparam longint OPEN_LEAD   = 23;
  localparam real    OPEN_SLACK  = 5.0 * (2.0 + real'(INC_FRAC) / 4294967296.0);
  localparam longint HOLD_ADV    = 142;
  localparam longint HOLD_ADV_MAX = 512;                       // largest HOLD_ADVANCE accepted
  localparam longint MARGIN_NS   = 1024;
  localparam longint PLAN_LEAD_NS = 256;                       // cycles prepared ahead of the evaluation time
  localparam longint CYCLE_BOUND = 3;                          // ns, the period the open time lags
  localparam real    PERIOD_NS   = 2.0 + real'(INC_FRAC) / 4294967296.0;
  localparam int     LISTS       = 4;

  typedef struct {
    int     gates;
    int     op;
    longint interval;
  } gate_entry_t;

  // lists known to the model, by number
  gate_entry_t gm_list  [LISTS][$];
  longint      gm_cycle [LISTS];
  longint      gm_ext   [LISTS];
  longint      gm_base  [LISTS];

  // model state, plain fields so that a copy can be run ahead
  typedef struct {
    bit     started;                                           // a list has fired
    bit     waiting;                                           // an event is scheduled
    bit     resync;
    bit     pending;
    int     oper;
    int     admin;
    longint change;
    longint cyc_start;
    longint cyc_end;
    bit     cyc_swap;
    int     idx;
    longint next;
    bit     next_cycle;                                        // next event starts a cycle
    bit     next_swap;
    int     gates;
    longint last_event;
    longint decided_until;                                     // cycles starting by then were prepared before the change
  } gate_model_t;

  gate_model_t gm;
  bit          gm_check;                                       // compare every cycle
  int          gm_admin_gate;
  longint      gm_latency;
  real         gm_worst;                                       // worst transition error, ns
  int          gm_transitions;
  int          gm_mismatches;
  longint      prev_int;                                       // T(m-1) in whole ns
  longint      prev2_int;                                      // T(m-2)
  bit          prev2_step;
  int          gm_open_checks;
  bit          gm_open_on;                                     // check the open times too
  int          gm_late_checks;                                 // open times taken at the change
  int          pending_age;                                    // cycles since ConfigPending rose
  bit          pending_seen;
  longint      pending_rise_int;                               // T when ConfigPending rose
  int          gm_open_skipped;
  real         prev_exact;
  bit          prev_step;
  longint      gm_open_at   [NUM_CLASSES];                     // scheduled time of the last opening
  bit          gm_open_known[NUM_CLASSES];
  bit          open_shown_q [NUM_CLASSES];
  int          gm_openings;
  real         gm_open_early;                                  // least margin to the opening lead
  real         gm_open_late;
  longint      gm_open_lead;

  function automatic longint now_int();
    return time_sec * 1000000000 + time_ns;
  endfunction

  // first cycle start base + k x cycle at or after point
  function automatic longint next_start(longint base, longint cyc, longint point);
    longint k;
    if (base >= point) return base;
    k = (point - base + cyc - 1) / cyc;
    return base + k * cyc;
  endfunction

  // one event of the model
  function automatic void gm_step(ref gate_model_t m);
    longint t;
    t = m.next;
    m.last_event = t;
    if (m.next_cycle) begin
      longint natural;
      if (m.next_swap) begin
        m.oper    = m.admin;
        m.pending = 1'b0;
      end
      m.started   = 1'b1;
      m.resync    = 1'b0;
      m.cyc_start = t;
      natural    = t + gm_cycle[m.oper];
      if (m.pending && t <= m.decided_until) begin
        // prepared before the change was pending: cut only if the change
        // falls inside it
        m.cyc_end  = (m.change <= natural) ? m.change : natural;
        m.cyc_swap = (m.change <= natural);
      end else if (m.pending && m.change <= natural + gm_ext[m.oper]) begin
        m.cyc_end  = (m.change > t) ? m.change : t;
        m.cyc_swap = 1'b1;
      end else begin
        m.cyc_end  = natural;
        m.cyc_swap = 1'b0;
      end
      m.idx = 0;
    end else begin
      m.idx++;
    end
    m.gates = gm_list[m.oper][m.idx].gates;
    t = t + gm_list[m.oper][m.idx].interval;
    if ((m.idx + 1 < gm_list[m.oper].size()) && (t < m.cyc_end)) begin
      m.next       = t;
      m.next_cycle = 1'b0;
    end else begin
      m.next       = m.cyc_end;
      m.next_cycle = 1'b1;
      m.next_swap  = m.cyc_swap;
    end
  endfunction

  function automatic int gm_gates_now(gate_model_t m);
    if (m.resync) return 0;
    if (!m.started) return gm_admin_gate;
    return m.gates;
  endfunction

  // The time at which class c next closes, running a copy of the model ahead
  // from time t. Returns -1 for a gate that is closed at t, and a large value
  // when no close is found within the horizon.
  function automatic longint gm_close(gate_model_t m, int c, longint t);
    gate_model_t r = m;
    while (r.waiting && r.next <= t) gm_step(r);
    if (((gm_gates_now(r) >> c) & 1) == 0) return -1;
    for (int n = 0; n < 4096; n++) begin
      if (!r.waiting) return 64'h7FFF_FFFF_FFFF_FFFF;
      gm_step(r);
      if (((gm_gates_now(r) >> c) & 1) == 0) return r.last_event;
    end
    return 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // open time shown when the pending change is taken as the close
  function automatic longint open_at_change(longint from_ns);
    longint left;
    left = gm.change - (from_ns + gm_latency) - CYCLE_BOUND - SPREAD_NS;
    return (left < 0) ? 0 : left;
  endfunction

  // Per cycle: advance the model to the previous cycle's evaluation time and
  // compare with the gate state the engine shows now.
  always @(posedge clk) begin
    if (rst_n && gm_check) begin
      longint e;
      int     gates_before;
      int     gates_after;
      e            = prev_int + gm_latency;
      gates_before = gm_gates_now(gm);
      if (prev_step) begin
        // the list stops and starts again at the next cycle start found
        int id;
        id = gm.pending ? gm.admin : gm.oper;
        gm.resync     = gm.started;
        gm.waiting    = 1'b1;
        gm.next       = next_start(gm_base[id], gm_cycle[id], prev_int + gm_latency + MARGIN_NS);
        gm.next_cycle = 1'b1;
        gm.next_swap  = gm.pending;
        if (gm.pending) gm.change = gm.next;
      end else begin
        // An opening counts only if the class was closed before the events
        // of this cycle, since an interval of 0 never takes effect.
        while (gm.waiting && gm.next <= e) begin
          int gates_step;
          gates_step = gm_gates_now(gm);
          gm_step(gm);
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (((gm_gates_now(gm) >> c) & 1) == 1 && ((gates_step >> c) & 1) == 0
                && ((gates_before >> c) & 1) == 0) begin
              gm_open_at[c]    = gm.last_event;
              gm_open_known[c] = 1'b1;
            end
          end
        end
        gates_after = gm_gates_now(gm);
        if (gates_after != gates_before) begin
          real err;
          err = prev_exact + real'(gm_latency) - real'(gm.last_event);
          gm_transitions++;
          if (err > gm_worst) gm_worst = err;
          if (err < 0.0 || err >= PERIOD_NS) begin
            $display("transition at %0d ns decided at %0.3f ns", gm.last_event, prev_exact + real'(gm_latency));
            fail("gate transition outside one core cycle of its time");
          end
        end
      end
      // The open time the engine shows now was formed in the cycle before from
      // the time of the cycle before that.
      if (gm_open_on && cycle % 8 == 0 && !prev_step && !prev2_step && !gm.resync) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (dut.gate_states[c]) begin
            longint close;
            longint expected;
            close    = gm_close(gm, c, e);
            expected = close - (prev2_int + gm_latency) - CYCLE_BOUND - SPREAD_NS;
            if (expected < 0) expected = 0;
            if (expected > 64'hFFFF_FFFF) expected = 64'hFFFF_FFFF;
            if (pending_age < 4 || (dut.u_gate.gate_regs_pending != gm.pending)) begin
              // The clamp to a new change settles two cycles after it, and
              // the model learns of a commit once the new time is read.
              gm_open_skipped++;
            end else if (dut.gate_unlimited[c]) begin
              if (expected < 64'hFFFF_FFFF) begin
                $display("cycle %0d class %0d unlimited, schedule %0d ns (close %0d)", cycle, c, expected, close);
                fail("open time unlimited before a close");
              end
              gm_open_checks++;
            end else if (longint'(dut.gate_open_ns[c]) != expected
                         && !(gm.pending && close > gm.change
                              && longint'(dut.gate_open_ns[c]) == open_at_change(prev2_int))) begin
              // A class open past a pending change may show the change as
              // its close, which is earlier than the schedule's.
              $display("cycle %0d class %0d open %0d ns, schedule %0d ns (close %0d)", cycle, c,
                       dut.gate_open_ns[c], expected, close);
              fail("open time differs from the schedule");
            end else begin
              gm_open_checks++;
              if (longint'(dut.gate_open_ns[c]) != expected) gm_late_checks++;
            end
          end
        end
      end
      // An opening reaches the selection no earlier than OPEN_LEAD ahead of
      // its scheduled time, and at most OPEN_SLACK later. A close reaches it
      // with the gate state.
      for (int c = 0; c < NUM_CLASSES; c++) begin
        real lead_at;
        lead_at = now_ns() + real'(gm_open_lead);
        if (!gm.started || gm.resync || prev_step || tb_discontinuity) gm_open_known[c] = 1'b0;
        if (dut.gate_open[c] && !dut.gate_states[c]) begin
          fail($sformatf("class %0d open to the selection while its gate is closed", c));
        end
        if (gm_open_known[c] && dut.gate_states[c]) begin
          if (dut.gate_open[c] && lead_at < real'(gm_open_at[c])) begin
            $display("cycle %0d class %0d shown open %0.3f ns before its lead", cycle, c,
                     real'(gm_open_at[c]) - lead_at);
            fail("gate opening shown to the selection before its lead");
          end
          if (!dut.gate_open[c] && lead_at >= real'(gm_open_at[c]) + OPEN_SLACK) begin
            $display("cycle %0d class %0d not yet open %0.3f ns after its lead", cycle, c,
                     lead_at - real'(gm_open_at[c]));
            fail("gate opening shown to the selection late");
          end
          if (dut.gate_open[c] && !open_shown_q[c]) begin
            gm_openings++;
            if (lead_at - real'(gm_open_at[c]) < gm_open_early) gm_open_early = lead_at - real'(gm_open_at[c]);
            if (lead_at - real'(gm_open_at[c]) > gm_open_late) gm_open_late = lead_at - real'(gm_open_at[c]);
          end
        end
        open_shown_q[c] = dut.gate_open[c];
      end
      if (int'(dut.gate_states) != gm_gates_now(gm)) begin
        $display("cycle %0d eval %0d ns: gates %02h, model %02h (resync %0d next %0d cycle %0d)", cycle, e,
                 dut.gate_states, gm_gates_now(gm), gm.resync, gm.next, gm.next_cycle);
        gm_mismatches++;
        fail("gate state differs from the schedule");
      end
    end
    prev_int   <= now_int();
    prev2_int  <= prev_int;
    prev_exact <= now_ns();
    prev_step  <= tb_discontinuity;
    prev2_step <= prev_step;
    pending_seen <= dut.u_gate.gate_regs_pending;
    pending_age  <= (dut.u_gate.gate_regs_pending && !pending_seen) ? 0 : pending_age + 1;
    if (dut.u_gate.gate_regs_pending && !pending_seen) pending_rise_int <= prev_int;
  end

  // ---------------------------------------------------------------------------
  // Gate control: register helpers
  // ---------------------------------------------------------------------------
  task automatic write_list(int id);
    foreach (gm_list[id][k]) begin
      reg_write(REG_ADMIN_ENTRY + 16'(8 * k), 32'(gm_list[id][k].gates | (gm_list[id][k].op << 8)));
      reg_write(REG_ADMIN_ENTRY + 16'(8 * k + 4), 32'(gm_list[id][k].interval));
    end
    reg_write(REG_LIST_LENGTH, 32'(gm_list[id].size()));
    reg_write(REG_CYCLE_TIME, 32'(gm_cycle[id]));
    reg_write(REG_CYCLE_EXT, 32'(gm_ext[id]));
    reg_write(REG_BASE_SEC_HIGH, 32'(gm_base[id] / 1000000000 >> 32));
    reg_write(REG_BASE_SEC_LOW, 32'(gm_base[id] / 1000000000));
    reg_write(REG_BASE_NS, 32'(gm_base[id] % 1000000000));
  endtask

  task automatic wait_idle_engine();
    logic [31:0] d;
    logic        e;
    int          n = 0;
    do begin
      reg_access(1'b0, REG_GATE_STATUS, '0, d, e);
      n++;
      if (n > 1000) fail("gate engine stays busy");
    end while (d[1]);
  endtask

  // Commits list id and returns ConfigChangeTime. The model takes the change
  // time from the register, and the caller checks it.
  task automatic commit_list(int id, output longint change);
    write_list(id);
    commit_written(id, change);
  endtask

  task automatic commit_written(int id, output longint change);
    logic [31:0] sec;
    logic [31:0] ns;
    logic        e;
    reg_write(REG_CONFIG_CHANGE, 1);
    wait_idle_engine();
    reg_access(1'b0, REG_CHANGE_SEC_LOW, '0, sec, e);
    reg_access(1'b0, REG_CHANGE_NS, '0, ns, e);
    change = longint'(sec) * 1000000000 + longint'(ns);
    // The engine prepared the cycles that start up to PLAN_LEAD after the
    // evaluation time of the commit's end without the change, and cuts the
    // one that holds it.
    @(posedge clk);
    gm.admin         = id;
    gm.pending       = 1'b1;
    gm.change        = change;
    gm.decided_until = gm.started ? pending_rise_int + gm_latency + PLAN_LEAD_NS - 6 : 0;
    if (gm.started && !gm.cyc_swap && gm.change <= gm.cyc_end) begin
      gm.cyc_end  = gm.change;
      gm.cyc_swap = 1'b1;
      if (gm.next_cycle || gm.next >= gm.change) begin
        gm.next       = gm.change;
        gm.next_cycle = 1'b1;
        gm.next_swap  = 1'b1;
      end
    end
    // before a list runs, a new change replaces the start of a pending one
    if (!gm.started) begin
      gm.waiting    = 1'b1;
      gm.next       = change;
      gm.next_cycle = 1'b1;
      gm.next_swap  = 1'b1;
    end
  endtask

  task automatic gates_off();
    gm_check = 1'b0;
    reg_write(REG_GATE_ENABLED, 0);
    gm = '{default: 0};
    gm.oper = 0;
    idle(4);
  endtask

  task automatic gates_on();
    gm_open_on = 1'b1;
    gm = '{default: 0};
    gm_admin_gate = 'hFF;
    reg_write(REG_GATE_ENABLED, 1);
    idle(2);
    gm_check = 1'b1;
  endtask

  task automatic step_time(longint new_ns);
    @(negedge clk);
    step_sec     = new_ns / 1000000000;
    step_ns      = new_ns % 1000000000;
    step_pending = 1'b1;
    @(negedge clk);
  endtask

  function automatic void random_list(int id, int entries, longint lo, longint hi);
    longint sum = 0;
    gm_list[id].delete();
    for (int k = 0; k < entries; k++) begin
      gate_entry_t g;
      g.gates    = $urandom_range(255);
      g.op       = 0;
      g.interval = longint'($urandom_range(int'(hi), int'(lo)));
      sum += g.interval;
      gm_list[id].push_back(g);
    end
    gm_cycle[id] = sum;
    gm_ext[id]   = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Gate control: cases
  // ---------------------------------------------------------------------------
  // Random intervals across a swap with a cycle time extension, and a forward
  // and a backward step of the time. Every transition against its time.
  task automatic case_gate_timing();
    longint change;
    longint natural;
    gm_worst        = 0.0;
    gm_transitions  = 0;
    gm_open_checks  = 0;
    gm_open_skipped = 0;
    gm_late_checks  = 0;
    gm_openings     = 0;
    gm_open_early   = 1.0e18;
    gm_open_late    = -1.0e18;
    restart();
    gates_on();

    // list 0: ten entries of 40 ns to 1 us, its cycle 300 ns longer than the
    // entries, base time 20 us ahead
    random_list(0, 10, 40, 1000);
    gm_cycle[0] += 300;
    gm_ext[0]    = 500;
    gm_base[0]   = now_int() + 20000;
    commit_list(0, change);
    if (change != gm_base[0]) fail($sformatf("ConfigChangeTime %0d, base time %0d", change, gm_base[0]));
    idle(100000);

    // list 1: a truncated cycle, its change 200 ns after a natural cycle
    // end of list 0 and within the extension of 500 ns
    random_list(1, 12, 40, 800);
    gm_cycle[1] -= 250;
    gm_ext[1]    = 0;
    natural      = next_start(gm_base[0], gm_cycle[0], now_int() + 50000);
    gm_base[1]   = natural + 200;
    commit_list(1, change);
    if (change != gm_base[1]) fail("ConfigChangeTime is not the base time ahead");
    idle(60000);
    if (gm.pending) fail("change not applied");
    if (gm.oper != 1) fail("model did not swap");

    // forward and backward steps in the middle of the schedule
    step_time(now_int() + 123456789);
    idle(40000);
    step_time(now_int() - 5000321);
    idle(40000);
    step_time(now_int() + 777);
    idle(20000);
    if (gm_transitions < 500) fail($sformatf("only %0d transitions seen", gm_transitions));
    if (gm_open_checks < 1000) fail($sformatf("only %0d open times checked", gm_open_checks));
    if (gm_openings < 200) fail($sformatf("only %0d openings seen", gm_openings));
    $display("case gate timing: %0d openings shown %0.3f to %0.3f ns after their time less OPEN_LEAD (make unit-sched)",
             gm_openings, gm_open_early, gm_open_late);
    $display("case gate timing: %0d transitions, worst error %0.3f ns (target one core cycle, %0.3f ns; make unit-sched), %0d open times checked, %0d at a pending change, %0d skipped around a commit",
             gm_transitions, gm_worst, PERIOD_NS, gm_open_checks, gm_late_checks, gm_open_skipped);
    gates_off();
  endtask

  // A new change replaces a pending one, before the first list starts and
  // while a list runs, until the cycle that ends at the change is prepared.
  task automatic case_replace_pending();
    longint      change;
    longint      start;
    logic [31:0] d;
    logic        e;
    restart();
    gates_on();

    // first list pending, replaced by one that starts later
    random_list(0, 4, 300, 600);
    gm_base[0] = now_int() + 20000;
    commit_list(0, change);
    if (change != gm_base[0]) fail("first change time is not its base time");
    idle(1000);
    random_list(1, 5, 200, 700);
    gm_base[1] = now_int() + 40000;
    commit_list(1, change);
    if (change != gm_base[1]) fail("replacing change time is not its base time");
    reg_read_expect(REG_GATE_STATUS, 32'h1);
    while (now_int() < gm_base[0] + 2000) idle(100);
    if (gm.started) fail("model started the replaced list");
    reg_read_expect(REG_GATE_STATUS, 32'h1);
    while (now_int() < gm_base[1] + 10 * gm_cycle[1]) idle(100);
    if (!gm.started || gm.oper != 1 || gm.pending) fail("replacing list did not start");

    // list 1 runs: a change 12 cycles ahead, replaced by one 6 cycles ahead
    random_list(2, 6, 100, 400);
    gm_base[2] = next_start(gm_base[1], gm_cycle[1], now_int() + 12 * gm_cycle[1]);
    commit_list(2, change);
    if (change != gm_base[2]) fail("running list: change time is not its base time");
    random_list(3, 3, 300, 900);
    gm_base[3] = next_start(gm_base[1], gm_cycle[1], now_int() + 6 * gm_cycle[1]) + 123;
    if (gm_base[3] >= gm_base[2] - 2 * gm_cycle[1]) fail("test setup: replacing change too late");
    commit_list(3, change);
    if (change != gm_base[3]) fail("running list: replacing change time is not its base time");
    while (now_int() < gm_base[2] + 4 * gm_cycle[3]) idle(100);
    if (gm.oper != 3 || gm.pending) fail("running list: replacing list did not take over");

    // A change whose cycle is being run can no longer be replaced: the
    // write is refused and the change takes place as committed.
    gm_base[2] = next_start(gm_base[3], gm_cycle[3], now_int() + 3 * gm_cycle[3] + 2000);
    commit_list(2, change);
    if (change != gm_base[2]) fail("locked case: change time is not its base time");
    start = change - gm_cycle[3];
    while (now_int() < start + 20) idle(1);
    write_list(1);
    reg_access(1'b1, REG_CONFIG_CHANGE, 32'h1, d, e);
    if (!e) fail("a change replaced after its cycle was prepared");
    reg_read_expect(REG_CHANGE_NS, 32'(gm_base[2] % 1000000000));
    reg_read_expect(REG_GATE_STATUS, 32'h5);
    while (now_int() < gm_base[2] + 4 * gm_cycle[2]) idle(100);
    if (gm.oper != 2 || gm.pending) fail("locked case: committed list did not take over");
    $display("case replace pending: changes replaced before the start and while running, one refused in its last cycle (%0d transitions checked)",
             gm_transitions);
    gates_off();
  endtask

  // A class open to the end of a cycle stays open into the next one, which a
  // pending change truncates and whose new list closes the class. The close
  // shown before the change is the change time, checked against the model
  // every eighth cycle.
  task automatic case_wrap_before_change();
    longint change;
    longint start;
    int     checks_before;
    restart();
    gates_on();
    gm_list[0].delete();
    gm_list[0].push_back('{gates: 'h08, op: 0, interval: 500});
    gm_list[0].push_back('{gates: 'h01, op: 0, interval: 500});
    gm_list[0].push_back('{gates: 'h08, op: 0, interval: 500});
    gm_cycle[0] = 1500;
    gm_ext[0]   = 0;
    gm_base[0]  = now_int() + 10000;
    commit_list(0, change);
    while (now_int() < gm_base[0] + 3000) idle(100);

    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'h01, op: 0, interval: 1000});
    gm_cycle[1] = 1000;
    gm_ext[1]   = 0;
    start       = next_start(gm_base[0], gm_cycle[0], now_int() + 6 * gm_cycle[0]);
    gm_base[1]  = start + 200;
    commit_list(1, change);
    if (change != gm_base[1]) fail("wrap case: change time is not its base time");

    // Class 3 is open from start - 500 ns and closes at the change. The
    // change is planned from start - 580 ns, so every open time in between is
    // compared exactly.
    while (now_int() < start - 480) idle(1);
    checks_before = gm_open_checks;
    if (!dut.gate_states[3] || dut.gate_unlimited[3]) fail("wrap case: class 3 not open with a close");
    while (now_int() < gm_base[1]) idle(1);
    if (gm_open_checks - checks_before < 20) fail("wrap case: too few open times checked");
    checks_before = gm_open_checks - checks_before;
    while (now_int() < gm_base[1] + 3000) idle(100);
    if (gm.oper != 1 || gm.pending) fail("wrap case: change not applied");
    $display("case wrap before change: close of a class open across the cycle end taken at the change, %0d open times exact before it",
             checks_before);
    gates_off();
  endtask

  // A base time in the past moves to the next cycle start, and counts as a
  // ConfigChangeError while a list runs.
  task automatic case_base_time_past();
    longint change;
    longint time_before;
    logic [31:0] d;
    logic        e;
    restart();
    gates_on();
    // List 0 has a cycle far shorter than the search margin, so the commit
    // below ends before the cycle that the change ends is prepared.
    random_list(0, 4, 40, 60);
    gm_base[0] = 0;
    time_before = now_int();
    commit_list(0, change);
    if (change < time_before + MIN_LATENCY + MARGIN_NS || change % gm_cycle[0] != 0
        || change >= now_int() + MIN_LATENCY + MARGIN_NS + gm_cycle[0]) begin
      fail($sformatf("base time 0 moved to %0d, cycle %0d, time %0d", change, gm_cycle[0], time_before));
    end
    reg_read_expect(REG_CHANGE_ERRORS, 0);
    idle(3000);

    // With list 0 running, a base time about 3.7 ms in the past and in phase
    // with list 0, so the change falls on a cycle start of list 0.
    random_list(1, 6, 100, 700);
    gm_cycle[1] = (2400 + gm_cycle[0] - 1) / gm_cycle[0] * gm_cycle[0];
    gm_base[1]  = (now_int() - 3700000) / gm_cycle[0] * gm_cycle[0];
    time_before = now_int();
    commit_list(1, change);
    if (change < time_before + MIN_LATENCY + MARGIN_NS || (change - gm_base[1]) % gm_cycle[1] != 0
        || change >= now_int() + MIN_LATENCY + MARGIN_NS + gm_cycle[1]) begin
      fail($sformatf("base time in the past moved to %0d", change));
    end
    reg_read_expect(REG_CHANGE_ERRORS, 1);
    idle(4000);
    if (gm.pending) fail("change from a past base time not applied");
    reg_read_expect(REG_OPER_CYCLE, 32'(gm_cycle[1]));
    reg_read_expect(REG_OPER_LENGTH, 32'(gm_list[1].size()));
    reg_read_expect(REG_OPER_ENTRY + 16'(8 * 2 + 4), 32'(gm_list[1][2].interval));
    reg_read_expect(REG_OPER_ENTRY + 16'(8 * 3), 32'(gm_list[1][3].gates));

    // A late change: list 2, in phase with list 1 and its base in the past,
    // committed just after a cycle of list 1 started, which was prepared
    // before. The swap comes at the end of that cycle, and the open times
    // of that cycle may only be shorter than the schedule's.
    random_list(2, 5, 100, 600);
    gm_cycle[2]    = gm_cycle[1];
    gm_base[2]     = gm_base[1];
    gm_late_checks  = 0;
    gm_open_skipped = 0;
    write_list(2);
    while (!(gm.idx == 0 && !gm.pending && now_int() + MIN_LATENCY - gm.last_event < 50)) idle(1);
    commit_written(2, change);
    idle(4000);
    if (gm.pending || gm.oper != 2) fail("late change not applied");
    reg_read_expect(REG_CHANGE_ERRORS, 2);
    if (gm_late_checks == 0) fail("no open time checked after a late change");
    $display("case base time past: moved to the next cycle start, ConfigChangeError counted, %0d open times after a late change no later than the schedule, %0d not checked before it was found late",
             gm_late_checks, gm_open_skipped);
    gates_off();
  endtask

  // A list of one entry, and an interval shorter than a frame. A frame longer
  // than every window of its class waits, and one longer than MAX_SDU is
  // discarded and counted for its class.
  task automatic case_short_lists();
    longint change;
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    gates_on();

    // one entry: classes 0 to 3 open for good, 4 to 7 closed
    gm_list[0].delete();
    gm_list[0].push_back('{gates: 'h0F, op: 0, interval: 1000});
    gm_cycle[0] = 1000;
    gm_ext[0]   = 0;
    gm_base[0]  = now_int() + 5000;
    commit_list(0, change);
    idle(3000);
    if (dut.gate_states != 8'h0F) fail("one-entry list: wrong gates");
    if (dut.gate_unlimited[3:0] != 4'hF) fail("one-entry list: an open class has a limited open time");
    tb_q[2].push_back(plain(9000));
    tb_q[6].push_back(plain(60));
    idle(8000);
    if (picks.size() != 1 || picks[0].tclass != 2) fail("one-entry list: wrong frames sent");

    // class 6 opens for 100 ns of every 3 us: shorter than its 64-byte frame
    // (67.2 ns) with the spread of 64 ns, so it waits, and a 1500-byte frame
    // of class 5 with a MAX_SDU of 1000 is discarded
    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'h40, op: 0, interval: 100});
    gm_list[1].push_back('{gates: 'h20, op: 0, interval: 2900});
    gm_cycle[1] = 3000;
    gm_ext[1]   = 0;
    gm_base[1]  = now_int() + 30000;
    reg_write(REG_MAX_SDU + 16'(4 * 5), 1000);
    commit_list(1, change);
    tb_q[5].push_back(plain(1500));
    idle(40000);
    if (tb_q[6].size() != 1) fail("frame sent in a window shorter than it");
    if (picks.size() != 2 || !picks[1].discard || picks[1].tclass != 5) begin
      foreach (picks[i]) $display("pick %0d class %0d discard %0d length %0d", i, picks[i].tclass, picks[i].discard, picks[i].length);
      fail("oversize frame not discarded");
    end
    reg_read_expect(REG_SDU_DROPS + 16'(4 * 5), 1);
    reg_read_expect(REG_SDU_DROPS + 16'(4 * 6), 0);

    // The window fits the frame once the spread and the opening lead are
    // taken away, so the open times no longer follow the reset values.
    gm_open_on = 1'b0;
    reg_write(REG_SPREAD, 0);
    reg_write(REG_OPEN_LEAD, 32'(MIN_LATENCY));
    gm_open_lead = MIN_LATENCY;
    idle(20000);
    if (tb_q[6].size() != 0) fail("frame not sent once it fits its window");
    reg_write(REG_SPREAD, 32'(SPREAD_NS));
    reg_write(REG_OPEN_LEAD, 32'(OPEN_LEAD));
    gm_open_lead = OPEN_LEAD;
    reg_write(REG_MAX_SDU + 16'(4 * 5), MAX_LEN);
    $display("case short lists: one entry open for good, short window waits, oversize discarded per class");
    gates_off();
    quiesce();
  endtask

  // ---------------------------------------------------------------------------
  // Gate control: short entries, late changes and the prefetch queue
  // ---------------------------------------------------------------------------
  task automatic gate_stats_clear();
    gm_worst        = 0.0;
    gm_transitions  = 0;
    gm_open_checks  = 0;
    gm_open_skipped = 0;
    gm_late_checks  = 0;
  endtask

  function automatic void gate_stats_show(string name);
    $display("case %s: %0d transitions, worst error %0.3f ns (target one core cycle, %0.3f ns; make unit-sched), %0d open times checked, %0d at a pending change, %0d skipped around a commit",
             name, gm_transitions, gm_worst, PERIOD_NS, gm_open_checks, gm_late_checks, gm_open_skipped);
  endfunction

  // Intervals of 1, 2, 3 and 5 core cycles (3, 5, 7 and 12 ns) with random
  // gates, mixed with long entries
  function automatic void short_list(int id, int entries, int long_share);
    longint sum = 0;
    longint shorts [4] = '{3, 5, 7, 12};
    gm_list[id].delete();
    for (int k = 0; k < entries; k++) begin
      gate_entry_t g;
      g.gates = $urandom_range(255);
      g.op    = 0;
      if ($urandom_range(99) < long_share) g.interval = longint'($urandom_range(400, 150));
      else g.interval = shorts[$urandom_range(3)];
      sum += g.interval;
      gm_list[id].push_back(g);
    end
    gm_cycle[id] = sum;
    gm_ext[id]   = 0;
  endfunction

  // Entries of one to five core cycles, first among long ones, then all
  // short across a change, and time steps while the queue runs ahead.
  task automatic case_gate_short_entries();
    longint change;
    restart();
    gates_on();
    gate_stats_clear();

    short_list(0, 24, 30);
    gm_base[0] = now_int() + 8000;
    commit_list(0, change);
    if (change != gm_base[0]) fail("short entries: change time is not the base time");
    idle(30000);
    if (!gm.started) fail("short entries: list did not start");

    short_list(1, 12, 0);
    gm_cycle[1] += 5;
    gm_base[1]   = next_start(gm_base[0], gm_cycle[0], now_int() + 20000) + 2;
    commit_list(1, change);
    idle(30000);
    if (gm.pending || gm.oper != 1) fail("short entries: change to the short list not applied");

    step_time(now_int() + 3_000_000);
    idle(10000);
    step_time(now_int() - 77_777);
    idle(10000);
    if (gm_transitions < 10000) fail($sformatf("short entries: only %0d transitions seen", gm_transitions));
    gate_stats_show("gate short entries");
    gates_off();
  endtask

  // One entry with cycle times of 12 and 13 ns, two entries in a 12 ns
  // cycle, and entries cut by a 20 ns cycle.
  task automatic case_gate_one_entry();
    longint change;
    restart();
    gates_on();
    gate_stats_clear();

    gm_list[0].delete();
    gm_list[0].push_back('{gates: 'h0F, op: 0, interval: 12});
    gm_cycle[0] = 12;
    gm_ext[0]   = 0;
    gm_base[0]  = now_int() + 5000;
    commit_list(0, change);
    idle(4000);
    if (dut.gate_states != 8'h0F) fail("one entry: wrong gates");

    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'hF0, op: 0, interval: 13});
    gm_cycle[1] = 13;
    gm_ext[1]   = 0;
    gm_base[1]  = now_int() + 5003;
    commit_list(1, change);
    idle(4000);
    if (gm.oper != 1 || dut.gate_states != 8'hF0) fail("one entry: change not applied");

    gm_list[2].delete();
    gm_list[2].push_back('{gates: 'h55, op: 0, interval: 3});
    gm_list[2].push_back('{gates: 'hAA, op: 0, interval: 9});
    gm_cycle[2] = 12;
    gm_ext[2]   = 0;
    gm_base[2]  = now_int() + 5001;
    commit_list(2, change);
    idle(8000);
    if (gm.oper != 2) fail("one entry: two-entry list not applied");

    gm_list[3].delete();
    for (int k = 0; k < 5; k++) gm_list[3].push_back('{gates: 1 << k, op: 0, interval: 5});
    gm_cycle[3] = 20;
    gm_ext[3]   = 0;
    gm_base[3]  = now_int() + 5000;
    commit_list(3, change);
    idle(8000);
    if (gm.oper != 3) fail("one entry: cut list not applied");
    if (gm_transitions < 4000) fail($sformatf("one entry: only %0d transitions seen", gm_transitions));
    gate_stats_show("gate one entry");
    gates_off();
  endtask

  // Intervals of 0 first, in the middle and last. A last entry of 0 holds
  // its states to the end of the cycle.
  task automatic case_gate_zero_intervals();
    longint change;
    restart();
    gates_on();
    gate_stats_clear();
    gm_list[0].delete();
    gm_list[0].push_back('{gates: 'h01, op: 0, interval: 0});
    gm_list[0].push_back('{gates: 'h03, op: 0, interval: 100});
    gm_list[0].push_back('{gates: 'h80, op: 0, interval: 0});
    gm_list[0].push_back('{gates: 'h0C, op: 0, interval: 7});
    gm_list[0].push_back('{gates: 'h40, op: 0, interval: 0});
    gm_list[0].push_back('{gates: 'h30, op: 0, interval: 200});
    gm_list[0].push_back('{gates: 'hC1, op: 0, interval: 0});
    gm_cycle[0] = 450;
    gm_ext[0]   = 0;
    gm_base[0]  = now_int() + 6000;
    commit_list(0, change);
    idle(20000);
    if (gm_transitions < 300) fail($sformatf("zero intervals: only %0d transitions seen", gm_transitions));
    gate_stats_show("gate zero intervals");
    gates_off();
  endtask

  // A change committed while the cycle that holds it runs: a base time
  // ahead inside the cycle, and one in the past moved into it.
  task automatic case_gate_late_change();
    longint      change;
    longint      start;
    logic [31:0] errors;
    logic        e;
    restart();
    gates_on();
    gate_stats_clear();

    random_list(0, 5, 500, 900);
    gm_cycle[0] = 5000;
    gm_base[0]  = now_int() + 6000;
    commit_list(0, change);
    while (now_int() < gm_base[0] + 3 * gm_cycle[0]) idle(10);

    // base time ahead, 3,517 ns into the running cycle
    random_list(1, 4, 300, 800);
    while (!(gm.idx == 0 && gm.next_cycle == 0 && now_int() + MIN_LATENCY - gm.last_event < 100)) idle(1);
    start      = gm.last_event;
    gm_base[1] = start + 3517;
    commit_list(1, change);
    if (change != gm_base[1]) fail("late change: change time is not the base time");
    if (gm.cyc_end != change || !gm.cyc_swap) fail("late change: test setup, change not inside the running cycle");
    while (now_int() < change + 2 * gm_cycle[1]) idle(10);
    if (gm.pending || gm.oper != 1) fail("late change: not applied");
    reg_read_expect(REG_OPER_CYCLE, 32'(gm_cycle[1]));

    // base time in the past, in phase so the change falls 1,701 ns after
    // a cycle start of list 2, which runs cycles of 6 us
    random_list(2, 6, 400, 900);
    gm_cycle[2] = 6000;
    gm_base[2]  = next_start(gm_base[1], gm_cycle[1], now_int() + 4000);
    commit_list(2, change);
    while (now_int() < change + 2 * gm_cycle[2]) idle(10);
    if (gm.oper != 2) fail("late change: list 2 not applied");
    reg_access(1'b0, REG_CHANGE_ERRORS, '0, errors, e);
    random_list(3, 3, 500, 1000);
    gm_cycle[3] = 2500;
    while (!(gm.idx == 0 && gm.next_cycle == 0 && now_int() + MIN_LATENCY - gm.last_event < 100)) idle(1);
    start      = gm.last_event;
    gm_base[3] = (start + 1701) % 2500 + 2500;
    commit_list(3, change);
    if (change != start + 1701) fail($sformatf("late change: past base moved to %0d, expected %0d", change, start + 1701));
    if (gm.cyc_end != change || !gm.cyc_swap) fail("late change: test setup, moved change not inside the running cycle");
    reg_read_expect(REG_CHANGE_ERRORS, errors + 1);
    while (now_int() < change + 3 * gm_cycle[3]) idle(10);
    if (gm.pending || gm.oper != 3) fail("late change: past base not applied");
    if (gm_transitions < 40) fail($sformatf("late change: only %0d transitions seen", gm_transitions));
    gate_stats_show("gate late change");
    gates_off();
  endtask

  // The cycle that ends at a pending change is prepared in the first core
  // cycle n with T(n-3) + MIN_LATENCY + PLAN_LEAD at or after its start. A
  // replacement written 20 ns before that is accepted, one written 20 ns
  // after is refused and the change takes place as committed.
  task automatic case_gate_replace_edge();
    longint      change;
    longint      prepare;
    logic [31:0] d;
    logic        e;
    restart();
    gates_on();
    gate_stats_clear();

    random_list(0, 4, 300, 700);
    gm_cycle[0] = 2000;
    gm_base[0]  = now_int() + 6000;
    commit_list(0, change);
    while (now_int() < gm_base[0] + 2 * gm_cycle[0]) idle(10);

    // last accepted moment
    random_list(1, 3, 200, 500);
    gm_base[1] = next_start(gm_base[0], gm_cycle[0], now_int() + 10 * gm_cycle[0]);
    commit_list(1, change);
    prepare = change - gm_cycle[0] - MIN_LATENCY - PLAN_LEAD_NS;
    random_list(2, 5, 200, 500);
    gm_base[2] = next_start(gm_base[0], gm_cycle[0], now_int() + 20 * gm_cycle[0]);
    write_list(2);
    while (now_int() < prepare - 20) idle(1);
    reg_access(1'b1, REG_CONFIG_CHANGE, 32'h1, d, e);
    if (e) fail("replace edge: replacement 20 ns before the preparation refused");
    gm.pending = 1'b0;
    wait_idle_engine();
    reg_read_expect(REG_CHANGE_NS, 32'(gm_base[2] % 1000000000));
    @(posedge clk);
    gm.admin         = 2;
    gm.pending       = 1'b1;
    gm.change        = gm_base[2];
    gm.decided_until = pending_rise_int + gm_latency + PLAN_LEAD_NS - 6;
    while (now_int() < gm_base[1] + 2 * gm_cycle[0]) idle(10);
    if (gm.oper != 0 || !gm.pending) fail("replace edge: replaced change took place");

    // just after the preparation
    prepare = gm_base[2] - gm_cycle[0] - MIN_LATENCY - PLAN_LEAD_NS;
    write_list(1);
    while (now_int() < prepare + 20) idle(1);
    reg_access(1'b1, REG_CONFIG_CHANGE, 32'h1, d, e);
    if (!e) fail("replace edge: replacement 20 ns after the preparation accepted");
    reg_read_expect(REG_CHANGE_NS, 32'(gm_base[2] % 1000000000));
    while (now_int() < gm_base[2] + 3 * gm_cycle[2]) idle(10);
    if (gm.oper != 2 || gm.pending) fail("replace edge: committed change did not take place");
    gate_stats_show("gate replace edge");
    gates_off();
  endtask

  // A list that runs across a whole second S of the PTP time. List 0 starts
  // 6,877 ns before S, so its cycle starts and entry times carry into the
  // seconds, and classes 2 and 3 open 48 ns after S, while their opening
  // lead counts down across S. List 1 has its base one second back and is
  // committed 2.5 us before S, so its change time is found 2.5 us after S.
  task automatic case_gate_second_boundary();
    longint      second = 64'd3_000_000_000;
    longint      change;
    logic [31:0] errors;
    logic        e;
    int          transitions_before;
    int          checks_before;
    restart();
    step_time(second - 16000);
    idle(4);
    gates_on();
    gate_stats_clear();

    // cycle starts S - 1,677 and S + 923, entries at S + 48 and S + 548
    gm_list[0].delete();
    gm_list[0].push_back('{gates: 'h0F, op: 0, interval: 600});
    gm_list[0].push_back('{gates: 'hF0, op: 0, interval: 1125});
    gm_list[0].push_back('{gates: 'h3C, op: 0, interval: 500});
    gm_list[0].push_back('{gates: 'hC3, op: 0, interval: 375});
    gm_cycle[0] = 2600;
    gm_ext[0]   = 0;
    gm_base[0]  = second - 6877;
    commit_list(0, change);
    if (change != gm_base[0]) fail("second boundary: change time is not the base time");
    reg_access(1'b0, REG_CHANGE_ERRORS, '0, errors, e);

    // change found from a base time one second back
    random_list(1, 5, 400, 900);
    gm_list[1][4].interval += 5000 - gm_cycle[1];
    gm_cycle[1] = 5000;
    gm_base[1]  = second - 64'd1_000_000_000 + 2500;
    write_list(1);
    while (now_int() < second - 3000) idle(1);
    transitions_before = gm_transitions;
    checks_before      = gm_open_checks;
    while (now_int() < second - 2500) idle(1);
    commit_written(1, change);
    if (change != second + 2500) fail($sformatf("second boundary: change time %0d, expected %0d", change, second + 2500));
    reg_read_expect(REG_CHANGE_ERRORS, errors + 1);

    // classes 2 and 3 shown open from S + 32 ns
    while (now_int() < second + 60) idle(1);
    if (!gm_open_known[2] || gm_open_at[2] != second + 48 || !dut.gate_open[2] || !dut.gate_open[3]) begin
      fail("second boundary: opening after the second not shown");
    end
    while (now_int() < second + 3000) idle(10);
    if (gm_transitions - transitions_before < 5) fail("second boundary: too few transitions across the second");
    if (gm_open_checks - checks_before < 100) fail("second boundary: too few open times across the second");
    while (now_int() < change + 3 * gm_cycle[1]) idle(10);
    if (gm.pending || gm.oper != 1) fail("second boundary: change after the second not applied");
    reg_read_expect(REG_OPER_CYCLE, 32'(gm_cycle[1]));
    gate_stats_show("gate second boundary");
    gates_off();
  endtask

  // ---------------------------------------------------------------------------
  // Close time of every pick, from the model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    int     tclass;
    longint close;
  } pick_close_t;

  pick_close_t pick_closes [$];
  real         time_ring   [16];                               // T of recent cycles, exact

  always @(posedge clk) begin
    time_ring[cycle % 16] <= now_ns();
    if (rst_n && gm_check && sch_qm_deq_valid && qm_sch_deq_ready && !sch_qm_deq_discard) begin
      pick_closes.push_back('{cycle: cycle, tclass: int'(sch_qm_deq_class),
                              close: gm_close(gm, int'(sch_qm_deq_class), now_int() + gm_latency)});
    end
  end

  // The projected end of every frame at the pins against the close of its
  // gate. The latency counts from the comparison two cycles before the
  // handshake at the latest.
  task automatic check_pick_ends(int c, output int count, output real worst_slack);
    count       = 0;
    worst_slack = 1.0e30;
    foreach (picks[i]) begin
      if (picks[i].discard || picks[i].tclass != c || picks[i].pmac) continue;
      foreach (pick_closes[k]) begin
        if (pick_closes[k].cycle == picks[i].cycle) begin
          real end_pin;
          real slack;
          end_pin = picks[i].t_ns + real'(MIN_LATENCY + SPREAD_NS)
                    + (picks[i].early + real'(picks[i].length + OVERHEAD) / LINE_BYTES - 2.0) * PERIOD_NS;
          if (pick_closes[k].close < 0) fail($sformatf("class %0d picked with its gate closed", c));
          slack = real'(pick_closes[k].close) - end_pin;
          if (slack < worst_slack) worst_slack = slack;
          if (slack < 0.0) fail($sformatf("class %0d frame ends %0.1f ns after its gate closes", c, -slack));
          count++;
        end
      end
    end
  endtask

  // Express frames against their windows, and a swap while a frame waits in
  // its guard band: the old list would have let it through, the new list
  // closes the class at the change.
  task automatic case_guard_band();
    longint change;
    longint start;
    int     count;
    real    slack;
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    pick_closes.delete();
    gates_on();

    gm_list[0].delete();
    gm_list[0].push_back('{gates: 'h02, op: 0, interval: 3000});
    gm_list[0].push_back('{gates: 'h00, op: 0, interval: 7000});
    gm_cycle[0] = 10000;
    gm_ext[0]   = 0;
    gm_base[0]  = now_int() + 10000;
    commit_list(0, change);
    refill[1]     = 1'b1;
    refill_min[1] = 60;
    refill_max[1] = 1500;
    idle(40000);

    // list 1 starts closed for class 1, its change 2,500 ns into a window
    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'h00, op: 0, interval: 2000});
    gm_list[1].push_back('{gates: 'h02, op: 0, interval: 4000});
    gm_cycle[1] = 6000;
    gm_ext[1]   = 0;
    start       = next_start(gm_base[0], gm_cycle[0], now_int() + 30000);
    gm_base[1]  = start + 2500;
    commit_list(1, change);
    idle(40000);
    refill[1] = 1'b0;
    quiesce();
    check_pick_ends(1, count, slack);
    if (count < 20) fail("too few express frames in their windows");
    if (slack > 100.0) fail("no frame came close to its gate's close");
    $display("case guard band: %0d express frames end before their gates close, least slack %0.1f ns",
             count, slack);
    gates_off();
  endtask

  // ---------------------------------------------------------------------------
  // MAC merge model: a preemptable frame starts after its handshake, sends
  // 2.7778 bytes a cycle at the minimum latency, and stops at a permitted cut
  // two cycles after hold rises. A frame started while preemption is off is
  // sent whole. Busy, sent and the ended count reach the scheduler together
  // as a snapshot every report_period cycles, or at random intervals between
  // report_min and report_max when report_period is 0.
  // ---------------------------------------------------------------------------
  longint mac_start [$];
  int     mac_len   [$];
  int     mac_class [$];
  real    mac_sent;
  real    mac_fragment;
  bit     mac_suspended;
  bit     mac_busy;
  bit     mac_cuttable;
  int     mac_ended;
  logic   hold_sync1;
  logic   hold_sync2;
  int     mac_bytes_closed;
  int     mac_frames_done;
  int     mac_cuts;
  int     mac_start_delay = 20;
  int     report_period   = 1;
  int     report_min      = 4;
  int     report_max      = 10;
  int     report_wait;
  int     report_ended;                                        // ended count of the last snapshot

  function automatic real min_fragment();
    return real'(64 * (1 + int'(mac_add_frag_size)) - 4);
  endfunction

  always @(posedge clk) begin
    hold_sync1 <= sch_mac_hold;
    hold_sync2 <= hold_sync1;
    if (!rst_n || mac_pmac_flush) begin
      mac_pmac_busy  <= 1'b0;
      mac_pmac_sent  <= '0;
      mac_pmac_ended <= '0;
      mac_busy       = 1'b0;
      mac_sent       = 0.0;
      mac_suspended  = 1'b0;
      mac_ended      = 0;
      report_ended   = 0;
      report_wait    = 0;
      mac_start.delete();
      mac_len.delete();
      mac_class.delete();
    end else begin
      if (sch_qm_deq_valid && qm_sch_deq_ready && sch_qm_deq_pmac && !sch_qm_deq_discard) begin
        mac_start.push_back(cycle + mac_start_delay);
        mac_len.push_back(int'(qm_sch_head_len[sch_qm_deq_class]));
        mac_class.push_back(int'(sch_qm_deq_class));
      end
      if (!mac_busy) begin
        if (mac_start.size() != 0 && mac_start[0] <= cycle && !hold_sync2) begin
          mac_busy      = 1'b1;
          mac_cuttable  = mac_preempt_active;
          mac_sent      = 0.0;
          mac_fragment  = 0.0;
          mac_suspended = 1'b0;
        end
      end else begin
        if (mac_suspended && !hold_sync2) begin
          mac_suspended = 1'b0;
          mac_fragment  = mac_sent;
        end
        if (!mac_suspended && mac_cuttable && hold_sync2 && (mac_sent - mac_fragment >= min_fragment())
            && (real'(mac_len[0]) - mac_sent >= min_fragment() + 4.0)) begin
          mac_suspended = 1'b1;
          mac_cuts++;
        end
        if (!mac_suspended) begin
          // bytes at the pins now, against the gate of the frame's class
          if (((gm_gates_now(gm) >> mac_class[0]) & 1) == 0) mac_bytes_closed++;
          mac_sent += LINE_BYTES;
          if (mac_sent >= real'(mac_len[0])) begin
            mac_busy = 1'b0;
            mac_sent = 0.0;
            void'(mac_start.pop_front());
            void'(mac_len.pop_front());
            void'(mac_class.pop_front());
            mac_frames_done++;
            mac_ended++;
          end
        end
      end

      // snapshot to the scheduler
      if (report_wait > 0) begin
        report_wait--;
      end else begin
        mac_pmac_busy  <= mac_busy;
        mac_pmac_sent  <= frame_len_t'(int'($floor(mac_sent)));
        mac_pmac_ended <= pmac_ended_t'(mac_ended);
        report_ended    = mac_ended;
        report_wait     = (report_period > 0) ? report_period - 1
                          : $urandom_range(report_max, report_min) - 1;
      end
    end
  end

  // List hold edges against their entries less the given HOLD_ADVANCE. The
  // hold and release entries start 2,000 and 3,000 ns into a 5,000-ns cycle,
  // after entries of 2,000 and 1,000 ns.
  task automatic check_hold_edges(longint advance, string name);
    longint change;
    int     edges;
    real    worst;
    logic   hold_before;
    gates_on();

    gm_list[0].delete();
    gm_list[0].push_back('{gates: 'hFF, op: 0, interval: 2000});
    gm_list[0].push_back('{gates: 'h01, op: 1, interval: 1000});
    gm_list[0].push_back('{gates: 'hFF, op: 2, interval: 2000});
    gm_cycle[0] = 5000;
    gm_ext[0]   = 0;
    gm_base[0]  = now_int() + 8000;
    commit_list(0, change);
    idle(1000);
    // Each edge of the hold is decided in the cycle two before it shows.
    edges       = 0;
    worst       = 0.0;
    hold_before = sch_mac_hold;
    for (int n = 0; n < 20000; n++) begin
      @(posedge clk);
      if (sch_mac_hold != hold_before) begin
        real    decided = time_ring[(cycle - 2) % 16] + real'(MIN_LATENCY);
        longint k       = (longint'($floor(decided)) - change) / gm_cycle[0];
        longint target  = change + k * gm_cycle[0] + (sch_mac_hold ? 2000 : 3000) - advance;
        real    err;
        if (real'(target) > decided) target -= gm_cycle[0];
        err = decided - real'(target);
        if (err < 0.0 || err >= PERIOD_NS) begin
          fail($sformatf("hold %0d decided %0.3f ns after its time", sch_mac_hold, err));
        end
        if (err > worst) worst = err;
        edges++;
        hold_before = sch_mac_hold;
      end
    end
    if (edges < 10) fail("list hold did not follow the list");
    $display("case %s: %0d list hold edges, HOLD_ADVANCE %0d ns ahead of their entries, worst error %0.3f ns",
             name, edges, advance, worst);
    gates_off();
  endtask

  // HOLD_ADVANCE at its limit acts on time, and one past it is refused.
  task automatic case_hold_advance_limit();
    logic [31:0] d;
    logic        e;
    logic [1:0]  modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    reg_write(REG_HOLD_ADVANCE, 32'(HOLD_ADV_MAX));
    reg_read_expect(REG_HOLD_ADVANCE, 32'(HOLD_ADV_MAX));
    check_hold_edges(HOLD_ADV_MAX, "hold advance limit");
    reg_access(1'b1, REG_HOLD_ADVANCE, 32'(HOLD_ADV_MAX + 1), d, e);
    if (!e) fail("HOLD_ADVANCE past its limit answered without error");
    reg_read_expect(REG_HOLD_ADVANCE, 32'(HOLD_ADV_MAX));
    reg_access(1'b1, REG_HOLD_ADVANCE, 32'hFFFF, d, e);
    if (!e) fail("HOLD_ADVANCE of 65,535 ns answered without error");
    reg_read_expect(REG_HOLD_ADVANCE, 32'(HOLD_ADV_MAX));
    reg_write(REG_HOLD_ADVANCE, 32'(HOLD_ADV));
    $display("case hold advance limit: %0d ns accepted, %0d ns refused", HOLD_ADV_MAX, HOLD_ADV_MAX + 1);
  endtask

  // Set-And-Hold-MAC and Set-And-Release-MAC ahead by HOLD_ADVANCE, then the
  // guard hold of preemptable frames in short windows.
  task automatic case_hold();
    longint     change;
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    check_hold_edges(HOLD_ADV, "hold");

    // guard hold: class 1 preemptable, open 3,000 ns of every 5,000 ns
    run_guard_hold(3000, 40, "hold");

    // Frames that reach the MAC 700 ns after their pick wait there behind
    // Set-And-Hold-MAC, and the release comes while their gate is still
    // closed. The guard hold keeps them until the gate opens again.
    mac_start_delay  = 315;
    mac_bytes_closed = 0;
    mac_frames_done  = 0;
    gates_on();
    gm_list[2].delete();
    gm_list[2].push_back('{gates: 'h02, op: 0, interval: 3000});
    gm_list[2].push_back('{gates: 'h01, op: 1, interval: 1000});
    gm_list[2].push_back('{gates: 'h01, op: 2, interval: 1000});
    gm_cycle[2] = 5000;
    gm_ext[2]   = 0;
    gm_base[2]  = now_int() + 8000;
    commit_list(2, change);
    for (int i = 0; i < 40; i++) tb_q[1].push_back(plain(200));
    while (tb_q[1].size() != 0 || mac_pmac_busy || mac_start.size() != 0) begin
      idle(1);
      if (cycle > WATCHDOG - 10) fail("held preemptable frames did not finish");
    end
    if (mac_bytes_closed != 0) fail($sformatf("%0d preemptable byte times sent after a release into a closed gate", mac_bytes_closed));
    if (mac_frames_done != 40) fail("held preemptable frames lost");
    $display("case hold: 40 preemptable frames waiting in the MAC past a release, no byte in a closed window");
    gates_off();
    mac_start_delay = 20;
    mac_preempt_active = 1'b0;
    reg_write(REG_PMAC_MASK, 32'h00);
    quiesce();
  endtask

  // Preemptable frames of 1,500 bytes on class 1, open for open_ns of every
  // 5,000 ns. The guard hold cuts them at each close. Preemption stays on.
  task automatic run_guard_hold(int open_ns, int frames, string name);
    longint change;
    reg_write(REG_PMAC_MASK, 32'h02);
    mac_preempt_active = 1'b1;
    mac_bytes_closed   = 0;
    mac_frames_done    = 0;
    mac_cuts           = 0;
    gates_on();
    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'h02, op: 0, interval: open_ns});
    gm_list[1].push_back('{gates: 'h00, op: 0, interval: 5000 - open_ns});
    gm_cycle[1] = 5000;
    gm_ext[1]   = 0;
    gm_base[1]  = now_int() + 8000;
    commit_list(1, change);
    for (int i = 0; i < frames; i++) tb_q[1].push_back(plain(1500));
    while (tb_q[1].size() != 0 || mac_pmac_busy || mac_start.size() != 0) begin
      idle(1);
      if (cycle > WATCHDOG - 10) fail("preemptable frames did not finish");
    end
    if (mac_bytes_closed != 0) fail($sformatf("%0d preemptable byte times sent while the gate was closed", mac_bytes_closed));
    if (mac_cuts == 0) fail("guard hold never cut a preemptable frame");
    if (mac_frames_done != frames) fail("preemptable frames lost");
    $display("case %s: %0d preemptable frames, %0d cut by the guard hold, no byte in a closed window",
             name, frames, mac_cuts);
    gates_off();
  endtask

  // Windows of 2,000 ns are shorter than a frame of 1,500 bytes plus its
  // length again. A frame that has not started is released on its overhead
  // alone, so every frame starts and finishes in fragments.
  task automatic case_hold_short_window();
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    run_guard_hold(2000, 20, "hold_short_window");
    mac_preempt_active = 1'b0;
    reg_write(REG_PMAC_MASK, 32'h00);
    quiesce();
  endtask

  // hiCredit and loCredit stop the credit, and the charge uses WIRE_OVERHEAD
  task automatic case_cbs_limits();
    logic [1:0]  modes [NUM_CLASSES];
    logic [31:0] credit;
    logic        e;
    int          first;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    modes[3] = CBS;
    set_modes(modes);
    reg_write(REG_SLOPE + 16'(4 * 3), 32'h10000);              // one bit a cycle
    reg_write(REG_HI_CREDIT + 16'(4 * 3), 5000);
    reg_write(REG_LO_CREDIT + 16'(4 * 3), 3000);
    for (int pass = 0; pass < 2; pass++) begin
      restart();
      if (pass == 1) begin
        reg_write(REG_LO_CREDIT + 16'(4 * 3), 32'h7FFFFF);
        reg_write(REG_OVERHEAD, 40);
      end
      refill[7]     = 1'b1;
      refill_min[7] = 1500;
      refill_max[7] = 1500;
      tb_q[3].push_back(plain(1000));
      idle(9000);
      reg_read_expect(REG_CREDIT + 16'(4 * 3), 5000);
      refill[7] = 1'b0;
      first = picks.size();
      while (picks.size() == first || picks[picks.size() - 1].tclass != 3) idle(1);
      // the charge lands within a few cycles of the handshake
      idle(4);
      reg_access(1'b0, REG_CREDIT + 16'(4 * 3), '0, credit, e);
      if (pass == 0) begin
        if ($signed(credit) < -3000 || $signed(credit) > -2950) fail($sformatf("credit %0d, loCredit -3000", $signed(credit)));
      end else begin
        if ($signed(credit) < -3320 || $signed(credit) > -3270) fail($sformatf("credit %0d, charge with 40 bytes of overhead -3320", $signed(credit)));
      end
      $display("case cbs limits: pass %0d credit %0d after the frame", pass, $signed(credit));
      quiesce();
    end
    reg_write(REG_OVERHEAD, OVERHEAD);
    reg_write(REG_SLOPE + 16'(4 * 3), 0);
    reg_write(REG_HI_CREDIT + 16'(4 * 3), 32'h7FFFFF);
    reg_write(REG_LO_CREDIT + 16'(4 * 3), 32'h7FFFFF);
  endtask

  // A quantum of 64 bytes keeps the line full with short and long frames
  task automatic case_dwrr_64();
    int          classes [4] = '{0, 1, 3, 4};
    int          lengths [2] = '{60, 1500};
    logic [1:0]  modes [NUM_CLASSES];
    real         worst;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    foreach (classes[i]) modes[classes[i]] = BEST;
    set_modes(modes);
    foreach (classes[i]) reg_write(REG_QUANTUM + 16'(4 * classes[i]), 64);
    foreach (lengths[l]) begin
      restart();
      foreach (classes[i]) begin
        refill[classes[i]]     = 1'b1;
        refill_min[classes[i]] = lengths[l];
        refill_max[classes[i]] = lengths[l];
      end
      idle(60000);
      quiesce();
      worst = 0.0;
      for (int i = 16; i < picks.size(); i++) if (picks[i].idle_before > worst) worst = picks[i].idle_before;
      $display("case dwrr 64: %0d frames of %0d bytes, longest line gap %0.2f cycles", picks.size(), lengths[l], worst);
      if (worst > 0.0) fail("line idle with a quantum of 64 bytes");
    end
    foreach (classes[i]) reg_write(REG_QUANTUM + 16'(4 * classes[i]), 9216);
  endtask


  // With preemption in use, an express frame is picked while a long
  // preemptable frame is on the line, which owes it only up to its first cut.
  task automatic case_express_over_preemptable();
    logic [1:0] modes [NUM_CLASSES];
    longint     queued;
    longint     waited;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    reg_write(REG_PMAC_MASK, 32'h80);
    mac_preempt_active = 1'b1;
    restart();
    tb_q[7].push_back(plain(9000));
    while (!mac_pmac_busy) idle(1);
    idle(500);
    tb_q[0].push_back(plain(60));
    queued = cycle;
    while (picks.size() < 2) idle(1);
    waited = picks[1].cycle - queued;
    if (picks[1].tclass != 0 || picks[1].pmac) fail("express frame not picked on the express channel");
    if (!mac_pmac_busy) fail("express frame waited for the whole preemptable frame");
    if (waited > 20) fail($sformatf("express frame waited %0d cycles behind a preemptable frame", waited));
    $display("case express preempts: express frame picked %0d cycles after it queued, preemptable frame still on the line", waited);
    while (mac_pmac_busy || mac_start.size() != 0) idle(1);
    mac_preempt_active = 1'b0;
    reg_write(REG_PMAC_MASK, 32'h00);
    quiesce();
  endtask

  // ---------------------------------------------------------------------------
  // Guard hold model: every preemptable pick in order, the frame of each
  // snapshot found from its ended count, and the remainder rule of the
  // Egress Scheduler document (section 7.2) five cycles before the hold
  // register. The gate inputs are taken from the engine, whose outputs the
  // gate cases check against the list model.
  // ---------------------------------------------------------------------------
  typedef struct {
    int  tclass;
    int  length;
    int  wire_bytes;                                           // with overhead and guard band
  } hm_pick_t;

  hm_pick_t hm_picks [$];
  int       hm_ended;
  int       hm_ended_last;
  int       hm_guard_band;
  int       hm_advance   = HOLD_ADV;
  bit       hm_check;
  int       hm_checked;
  int       hm_skipped;
  int       hm_raised;
  int       hm_retired_max;
  int       hm_level_max;
  bit       hm_valid_q  [2][4];
  int       hm_class_q  [2][4];
  longint   hm_need_q   [2][4];
  bit       hm_judge_q  [4];
  bit       hm_expect;
  bit       hm_expect_known;

  always @(posedge clk) begin
    bit       valid;
    bit       judge;
    int       remain;
    longint   need;
    int       index;
    int       c;
    hm_pick_t head;

    // ended count of the snapshot, unwrapped
    hm_ended      = hm_ended + int'(pmac_ended_t'(mac_pmac_ended - pmac_ended_t'(hm_ended_last)));
    hm_ended_last = int'(mac_pmac_ended);

    if (!rst_n || mac_pmac_flush) begin
      hm_picks.delete();
      hm_ended      = 0;
      hm_ended_last = 0;
    end

    // remainder of the frame of this snapshot, and of the next frame during
    // the last 64 x (1 + addFragSize) + 76 bytes reported unsent
    index = hm_ended;
    judge = 1'b1;
    for (int k = 0; k < 2; k++) begin
      valid = rst_n && !mac_pmac_flush && (index + k < hm_picks.size());
      need  = 0;
      c     = 0;
      if (valid) begin
        head = hm_picks[index + k];
        c    = head.tclass;
        if (k == 1) begin
          remain = hm_picks[index].length - int'(mac_pmac_sent);
          valid  = mac_pmac_busy && (remain < 140 + 64 * int'(mac_add_frag_size));
        end
        if ((k == 1 || !mac_pmac_busy) && !mac_preempt_active) begin
          // sent whole: the frame, no advance
          need = (longint'(head.wire_bytes) * longint'(BYTE_TIME) + 65535) / 65536;
        end else begin
          remain = (k == 0 && mac_pmac_busy) ? head.length - int'(mac_pmac_sent) : 0;
          if (remain < 0) remain = 0;
          remain += head.wire_bytes - head.length + 128 * int'(mac_add_frag_size);
          need    = (longint'(remain) * longint'(BYTE_TIME) + 65535) / 65536 + longint'(hm_advance);
        end
      end
      hm_valid_q[k][0] <= valid;
      hm_class_q[k][0] <= c;
      hm_need_q[k][0]  <= need;
      for (int i = 3; i > 0; i--) begin
        hm_valid_q[k][i] <= hm_valid_q[k][i-1];
        hm_class_q[k][i] <= hm_class_q[k][i-1];
        hm_need_q[k][i]  <= hm_need_q[k][i-1];
      end
    end

    // expected hold register after this edge, from the gates now
    hm_expect_known <= rst_n && hm_judge_q[3];
    hm_expect       <= 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (hm_valid_q[k][3]
          && !(dut.gate_open[hm_class_q[k][3]]
               && (dut.gate_unlimited[hm_class_q[k][3]]
                   || (hm_need_q[k][3] <= longint'(dut.gate_open_ns[hm_class_q[k][3]]))))) begin
        hm_expect <= 1'b1;
      end
    end
    for (int i = 3; i > 0; i--) hm_judge_q[i] <= hm_judge_q[i-1];
    hm_judge_q[0] <= judge && rst_n;

    if (hm_check && rst_n) begin
      if (!hm_expect_known) begin
        hm_skipped++;
      end else begin
        if (dut.hold_guard !== hm_expect) begin
          fail($sformatf("guard hold %0b, remainder rule gives %0b", dut.hold_guard, hm_expect));
        end
        hm_checked++;
        if (hm_expect) hm_raised++;
      end
      if (int'(dut.u_hold.retire) > hm_retired_max) hm_retired_max = int'(dut.u_hold.retire);
      if (int'(dut.u_hold.level) > hm_level_max) hm_level_max = int'(dut.u_hold.level);
    end

    // record the pick after this edge's judgement
    if (rst_n && !mac_pmac_flush && sch_qm_deq_valid && qm_sch_deq_ready && sch_qm_deq_pmac
        && !sch_qm_deq_discard) begin
      hm_pick_t p;
      p.tclass  = int'(sch_qm_deq_class);
      p.length  = int'(qm_sch_head_len[sch_qm_deq_class]);
      p.wire_bytes = p.length + OVERHEAD + hm_guard_band;
      hm_picks.push_back(p);
    end
  end

  // The express view of the bytes owed counts at most the first-cut length
  // plus WIRE_OVERHEAD of the preemptable count while preemption is active
  // (sections 3 and 6.1), one cycle after the counts.
  int  hm_owed_expect;
  bit  hm_owed_known;
  int  hm_owed_checked;
  int  hm_owed_capped;

  always @(posedge clk) begin
    int express_bytes;
    int pmac_bytes;
    int cap;
    if (hm_check && rst_n && hm_owed_known) begin
      if (int'(dut.u_select.owed_express_q) != hm_owed_expect) begin
        fail($sformatf("express view of the bytes owed %0d, expected %0d", dut.u_select.owed_express_q,
                       hm_owed_expect));
      end
      hm_owed_checked++;
    end
    express_bytes  = int'(dut.u_select.owed_q[0] >> 16);
    pmac_bytes     = int'(dut.u_select.owed_q[1] >> 16);
    cap            = 128 * (1 + int'(mac_add_frag_size)) - 4 + OVERHEAD;
    if (pmac_bytes > cap) hm_owed_capped++;
    hm_owed_expect <= express_bytes + ((pmac_bytes > cap) ? cap : pmac_bytes);
    hm_owed_known  <= mac_preempt_active && hm_afs_steady;
  end

  bit [1:0] hm_afs_q [3];
  bit       hm_afs_steady;

  always @(posedge clk) begin
    hm_afs_q[2]   <= hm_afs_q[1];
    hm_afs_q[1]   <= hm_afs_q[0];
    hm_afs_q[0]   <= mac_add_frag_size;
    hm_afs_steady  = (hm_afs_q[0] == mac_add_frag_size) && (hm_afs_q[1] == mac_add_frag_size)
                     && (hm_afs_q[2] == mac_add_frag_size);
  end

  task automatic hm_start();
    hm_checked     = 0;
    hm_skipped     = 0;
    hm_raised      = 0;
    hm_retired_max = 0;
    hm_level_max   = 0;
    hm_owed_checked = 0;
    hm_owed_capped  = 0;
    hm_check       = 1'b1;
  endtask

  // Preemptable traffic through a gate of class 1, open open_ns of every
  // 5,000 ns, until frames have ended. No byte may leave in a closed window.
  task automatic run_pmac_flood(int open_ns, int min_len, int max_len, int frames, string name);
    longint change;
    reg_write(REG_PMAC_MASK, 32'h02);
    mac_bytes_closed = 0;
    mac_frames_done  = 0;
    mac_cuts         = 0;
    gates_on();
    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'h02, op: 0, interval: open_ns});
    gm_list[1].push_back('{gates: 'h00, op: 0, interval: 5000 - open_ns});
    gm_cycle[1] = 5000;
    gm_ext[1]   = 0;
    gm_base[1]  = now_int() + 8000;
    commit_list(1, change);
    refill[1]     = 1'b1;
    refill_min[1] = min_len;
    refill_max[1] = max_len;
    while (mac_frames_done < frames) begin
      idle(1);
      if (cycle > WATCHDOG - 10) fail($sformatf("%s: preemptable frames did not finish", name));
    end
    refill[1] = 1'b0;
    while (tb_q[1].size() != 0 || mac_busy || mac_start.size() != 0) begin
      idle(1);
      if (cycle > WATCHDOG - 10) fail($sformatf("%s: preemptable frames did not drain", name));
    end
    if (mac_bytes_closed != 0) begin
      fail($sformatf("%s: %0d preemptable byte times in a closed window", name, mac_bytes_closed));
    end
    gates_off();
  endtask

  task automatic end_pmac_case();
    hm_check           = 1'b0;
    report_period      = 1;
    mac_preempt_active = 1'b0;
    mac_add_frag_size  = '0;
    reg_write(REG_PMAC_MASK, 32'h00);
    quiesce();
  endtask

  // Back-to-back 64-byte preemptable frames reported every 4 to 10 cycles,
  // then every 120 cycles so that several frames end between two reports.
  task automatic case_hold_back_to_back();
    logic [1:0] modes [NUM_CLASSES];
    int         frames;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    mac_preempt_active = 1'b1;
    report_period      = 0;
    hm_start();
    run_pmac_flood(3000, 60, 60, 400, "hold_back_to_back");
    frames = mac_frames_done;
    if (hm_checked < 10000) fail("hold_back_to_back: too few cycles checked");
    if (hm_raised == 0) fail("hold_back_to_back: the guard hold never rose");
    $display("case hold back to back: %0d frames of 64 bytes, reports every 4 to 10 cycles, hold checked in %0d cycles (high in %0d), at most %0d frames tracked",
             frames, hm_checked, hm_raised, hm_level_max);

    report_period = 120;
    hm_start();
    run_pmac_flood(3000, 60, 60, 300, "hold_back_to_back");
    if (hm_retired_max < 3) fail($sformatf("hold_back_to_back: at most %0d frames ended between reports", hm_retired_max));
    $display("case hold back to back: %0d frames reported every 120 cycles, up to %0d ended between two reports, at most %0d tracked, hold checked in %0d cycles",
             mac_frames_done, hm_retired_max, hm_level_max, hm_checked);
    end_pmac_case();
  endtask

  // Preemption switched off and on while frames of 1,000 to 1,500 bytes are
  // queued, then a flush of the preemptable channel in mid-traffic.
  task automatic case_hold_preempt_switch();
    logic [1:0] modes [NUM_CLASSES];
    longint     change;
    int         switches;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    reg_write(REG_PMAC_MASK, 32'h02);
    mac_preempt_active = 1'b1;
    report_period      = 0;
    mac_bytes_closed   = 0;
    mac_frames_done    = 0;
    hm_start();
    gates_on();
    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'h02, op: 0, interval: 3000});
    gm_list[1].push_back('{gates: 'h00, op: 0, interval: 2000});
    gm_cycle[1] = 5000;
    gm_ext[1]   = 0;
    gm_base[1]  = now_int() + 8000;
    commit_list(1, change);
    refill[1]     = 1'b1;
    refill_min[1] = 1000;
    refill_max[1] = 1500;
    switches = 0;
    for (int n = 0; n < 16; n++) begin
      idle(1500 + $urandom_range(1500));
      @(negedge clk);
      mac_preempt_active = !mac_preempt_active;
      switches++;
    end
    mac_preempt_active = 1'b1;
    idle(3000);

    // joint reset of the preemptable channel
    @(negedge clk);
    mac_pmac_flush = 1'b1;
    idle(20);
    @(negedge clk);
    mac_pmac_flush = 1'b0;
    if (dut.u_hold.level != '0) fail("hold_preempt_switch: frames still tracked after a flush");
    mac_frames_done = 0;
    while (mac_frames_done < 20) begin
      idle(1);
      if (cycle > WATCHDOG - 10) fail("hold_preempt_switch: no frame after the flush");
    end
    refill[1] = 1'b0;
    while (tb_q[1].size() != 0 || mac_busy || mac_start.size() != 0) idle(1);
    if (mac_bytes_closed != 0) begin
      fail($sformatf("hold_preempt_switch: %0d preemptable byte times in a closed window", mac_bytes_closed));
    end
    gates_off();
    $display("case hold preempt switch: %0d switches with frames queued and a flush, hold checked in %0d cycles, no byte in a closed window",
             switches, hm_checked);
    end_pmac_case();
  endtask

  // addFragSize 1 to 3: the longer first fragment is fitted and held for.
  task automatic case_hold_frag_size();
    logic [1:0] modes [NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    for (int size = 1; size <= 3; size++) begin
      restart();
      mac_add_frag_size  = 2'(size);
      mac_preempt_active = 1'b1;
      report_period      = 0;
      hm_start();
      run_pmac_flood(2500, 60, 1500, 60, "hold_frag_size");
      if (mac_cuts == 0) fail($sformatf("hold_frag_size: no cut with addFragSize %0d", size));
      if (dut.u_select.preempt_fit_q != frame_len_t'(128 * (1 + size) - 4)) fail("hold_frag_size: fit length");
      if (hm_owed_capped == 0) fail("hold_frag_size: the express view was never capped");
      $display("case hold frag size: addFragSize %0d, %0d frames, %0d cut, hold checked in %0d cycles, express view of the bytes owed checked in %0d (capped in %0d), no byte in a closed window",
               size, mac_frames_done, mac_cuts, hm_checked, hm_owed_checked, hm_owed_capped);
      end_pmac_case();
    end
  endtask

  // Frames of classes 1 and 2 alternate while the window of class 1 closes
  // and class 2 stays open. The hold must follow the frame on the line
  // exactly as each one ends, with no pulse from the frame before.
  task automatic case_hold_completion();
    logic [1:0] modes [NUM_CLASSES];
    longint     change;
    for (int c = 0; c < NUM_CLASSES; c++) modes[c] = STRICT;
    set_modes(modes);
    restart();
    reg_write(REG_PMAC_MASK, 32'h06);
    mac_preempt_active = 1'b1;
    report_period      = 0;
    mac_bytes_closed   = 0;
    mac_frames_done    = 0;
    hm_start();
    gates_on();
    gm_list[1].delete();
    gm_list[1].push_back('{gates: 'h06, op: 0, interval: 2000});
    gm_list[1].push_back('{gates: 'h04, op: 0, interval: 1500});
    gm_cycle[1] = 3500;
    gm_ext[1]   = 0;
    gm_base[1]  = now_int() + 8000;
    commit_list(1, change);
    for (int i = 0; i < 150; i++) begin
      tb_q[1].push_back(plain(60 + $urandom_range(300)));
      tb_q[2].push_back(plain(60 + $urandom_range(300)));
    end
    while (tb_q[1].size() != 0 || tb_q[2].size() != 0 || mac_busy || mac_start.size() != 0) begin
      idle(1);
      if (cycle > WATCHDOG - 10) fail("hold_completion: frames did not finish");
    end
    if (mac_frames_done != 300) fail("hold_completion: frames lost");
    if (mac_bytes_closed != 0) begin
      fail($sformatf("hold_completion: %0d preemptable byte times in a closed window", mac_bytes_closed));
    end
    gates_off();
    $display("case hold completion: 300 frames of two classes, hold equal to the remainder rule in %0d cycles (high in %0d)",
             hm_checked, hm_raised);
    end_pmac_case();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    time_sec     = 0;
    time_ns      = 0;
    time_frac    = 0;
    step_pending = 1'b0;
    tb_discontinuity   = 1'b0;
    mac_preempt_active = 1'b0;
    mac_pmac_busy      = 1'b0;
    mac_pmac_sent      = '0;
    mac_pmac_ended     = '0;
    mac_add_frag_size  = '0;
    mac_pmac_flush     = 1'b0;
    hm_check           = 1'b0;
    hm_ended           = 0;
    hm_ended_last      = 0;
    hm_guard_band      = 0;
    gm_check     = 1'b0;
    gm_open_on   = 1'b0;
    gm_latency   = MIN_LATENCY;
    gm_open_lead = OPEN_LEAD;
    gm_admin_gate = 'hFF;
    prev_step    = 1'b0;
    prev2_step   = 1'b0;
    rst_n        = 1'b0;
    cycle        = 0;
    mgmt_sch_req = '0;
    ready_random = 1'b0;
    job_latency  = 20;
    sdu_drops    = 0;
    sdu_expected = 0;
    line_free    = 0.0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reload[c] = 0;
      refill[c] = 1'b0;
      refill_min[c] = 60;
      refill_max[c] = 60;
      refill_edit[c] = 1'b0;
    end
    jobs_out[0] = 0;
    jobs_out[1] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    case_registers();
    case_strict();
    case_back_to_back();
    case_line_rate_64();
    case_express_first();
    case_max_sdu();
    case_gate_and_fit();
    case_job_limit();
    case_dwrr();
    case_cbs_rate();
    case_cbs_idle_recovery();
    case_cbs_gate();
    case_cbs_empty_recovery();
    case_dwrr_64();
    case_cbs_limits();
    case_gate_timing();
    case_base_time_past();
    case_replace_pending();
    case_wrap_before_change();
    case_short_lists();
    case_guard_band();
    case_gate_short_entries();
    case_gate_one_entry();
    case_gate_zero_intervals();
    case_gate_late_change();
    case_gate_replace_edge();
    case_gate_second_boundary();
    case_hold();
    case_hold_advance_limit();
    case_hold_short_window();
    case_express_over_preemptable();
    case_hold_back_to_back();
    case_hold_preempt_switch();
    case_hold_frag_size();
    case_hold_completion();
    case_mixed_random();

    $display("PASS");
    $finish;
  end

endmodule
