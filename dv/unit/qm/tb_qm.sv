// =============================================================================
// tb_qm.sv : queue manager unit testbench
// =============================================================================

module tb_qm;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Test constants
  // ---------------------------------------------------------------------------
  localparam int SEED          = 7;                            // +seed= overrides
  localparam int WATCHDOG      = 400000;
  localparam int ADMIT_DELAY   = 2;                            // room seen 3 cycles before the frame
  localparam int TS_DEPTH      = 64;
  localparam int ROOM_MARGIN   = 4;
  localparam int FIFO_DEPTH    = 2 * NUM_PORTS + 1 + ROOM_MARGIN;
  localparam int LINK_LIMIT    = 6;                            // reserved or express copy, cycles to its head
  localparam int ROUND_LIMIT   = 8 + 2 * NUM_DEST;             // the same behind a round of all ports
  localparam int TURN_LIMIT    = ROUND_LIMIT + 2 * NUM_DEST;   // the same behind one more turn of its port
  localparam int CROWDED_LIMIT = ROUND_LIMIT + 4 * NUM_DEST;   // the same behind two more turns
  localparam int FILLING_LEVEL = (2 * NUM_PORTS + 1) / 2;      // reserved FIFO level of the turns
  localparam int ROOM_LEVEL    = FIFO_DEPTH - ROOM_MARGIN;     // highest level with room
  localparam int MIN_DATA      = 60;                           // padded length before the FCS

  localparam logic [15:0] REG_PRIORITY   = 16'h0000;
  localparam logic [15:0] REG_STATUS     = 16'h0004;
  localparam logic [15:0] REG_ERRORS     = 16'h0008;
  localparam logic [15:0] REG_FREE_DESC  = 16'h000C;
  localparam logic [15:0] REG_FIFO_LEVEL = 16'h0010;
  localparam logic [15:0] REG_FIFO_PEAK  = 16'h0014;
  localparam logic [15:0] REG_WINDOW     = 16'h1000;

  typedef struct {
    descriptor_t desc;
    timestamp_t  timestamp;
    logic        has_ts;
  } entry_t;

  typedef struct {
    int         port;
    int         tclass;
    logic       pmac;
    logic       discard;
    entry_t     entry;
  } grant_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  logic                                        qm_init_done;
  logic                                        frer_qm_frame_valid;
  frame_record_t                               frer_qm_frame;
  class_mask_t [NUM_DEST-1:0]                  qm_bm_reserved_map;
  class_mask_t [NUM_DEST-1:0]                  qm_bm_express_map;
  logic        [NUM_COPY_FIFOS-1:0]            qm_bm_fifo_room;
  class_mask_t [NUM_DEST-1:0]                  sch_qm_pmac_mask;
  logic        [NUM_DEST-1:0][NUM_CLASSES-1:0] qm_sch_head_valid;
  frame_len_t  [NUM_DEST-1:0][NUM_CLASSES-1:0] qm_sch_head_len;
  logic        [NUM_DEST-1:0]                  sch_qm_deq_valid;
  tclass_t     [NUM_DEST-1:0]                  sch_qm_deq_class;
  logic        [NUM_DEST-1:0]                  sch_qm_deq_pmac;
  logic        [NUM_DEST-1:0]                  sch_qm_deq_discard;
  logic        [NUM_DEST-1:0]                  qm_sch_deq_ready;
  logic                                        qm_bm_job_valid;
  egress_job_t                                 qm_bm_job;
  logic                                        qm_mgmt_cpu_meta_valid;
  cpu_meta_t                                   qm_mgmt_cpu_meta;
  reg_req_t                                    mgmt_qm_req;
  reg_rsp_t                                    qm_mgmt_rsp;

  arn_queue_manager dut (
    .core_clk               (clk),
    .core_rst_n             (rst_n),
    .qm_init_done           (qm_init_done),
    .frer_qm_frame_valid    (frer_qm_frame_valid),
    .frer_qm_frame          (frer_qm_frame),
    .qm_bm_reserved_map     (qm_bm_reserved_map),
    .qm_bm_express_map      (qm_bm_express_map),
    .qm_bm_fifo_room        (qm_bm_fifo_room),
    .qm_sch_head_valid      (qm_sch_head_valid),
    .qm_sch_head_len        (qm_sch_head_len),
    .sch_qm_deq_valid       (sch_qm_deq_valid),
    .sch_qm_deq_class       (sch_qm_deq_class),
    .sch_qm_deq_pmac        (sch_qm_deq_pmac),
    .sch_qm_deq_discard     (sch_qm_deq_discard),
    .qm_sch_deq_ready       (qm_sch_deq_ready),
    .sch_qm_pmac_mask       (sch_qm_pmac_mask),
    .qm_bm_job_valid        (qm_bm_job_valid),
    .qm_bm_job              (qm_bm_job),
    .qm_mgmt_cpu_meta_valid (qm_mgmt_cpu_meta_valid),
    .qm_mgmt_cpu_meta       (qm_mgmt_cpu_meta),
    .mgmt_qm_req            (mgmt_qm_req),
    .qm_mgmt_rsp            (qm_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Clock, watchdog
  // ---------------------------------------------------------------------------
  longint cycle;
  int     seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  entry_t model_q [NUM_DEST][NUM_CLASSES][$];
  grant_t grant_q [$];
  int     ts_held [NUM_CLASSES];                               // timestamp entries held
  longint jobs_checked;
  longint head_checks [4];                                     // per VLAN action
  longint pad_checks;                                          // heads padded after a strip
  longint rtag_checks [3];                                     // jobs per R-tag action
  longint metas_checked;
  longint copies_delivered;
  longint copies_linked;

  function automatic int popcount(port_mask_t mask);
    int n = 0;
    for (int i = 0; i < NUM_DEST; i++) begin
      n += int'(mask[i]);
    end
    return n;
  endfunction

  function automatic descriptor_t expect_desc(frame_record_t rec, int port);
    descriptor_t d;
    d.head         = rec.head;
    d.length       = rec.length;
    d.tclass       = rec.lookup.tclass;
    d.multicast    = popcount(rec.admit_mask) > 1;
    d.ingress_port = rec.ingress_port;
    d.trap_reason  = rec.lookup.trap_reason;
    if (port == CPU_PORT || rec.directed) begin
      d.edit.vlan_action = VLAN_NONE;
    end else if (rec.lookup.tagged_in) begin
      d.edit.vlan_action = rec.lookup.untagged_mask[port] ? VLAN_STRIP : VLAN_REWRITE;
    end else begin
      d.edit.vlan_action = rec.lookup.untagged_mask[port] ? VLAN_NONE : VLAN_ADD;
    end
    d.edit.vid         = rec.lookup.vid;
    d.edit.pcp         = rec.lookup.pcp;
    d.edit.dei         = rec.lookup.dei;
    // R-tag action from the carry mask, as the FRER specification tabulates it
    if (port == CPU_PORT || rec.directed) begin
      d.edit.rtag_action = RTAG_KEEP;
    end else if (rec.lookup.frer.rtag_present) begin
      d.edit.rtag_action = rec.lookup.frer.rtag_insert_mask[port] ? RTAG_KEEP : RTAG_STRIP;
    end else if (rec.lookup.frer.seq_assigned && rec.lookup.frer.rtag_insert_mask[port]) begin
      d.edit.rtag_action = RTAG_INSERT;
    end else begin
      d.edit.rtag_action = RTAG_KEEP;
    end
    d.edit.rtag_seq    = rec.lookup.frer.rtag_seq;
    d.edit.ts_request  = rec.ts_request;
    d.edit.ts_tag      = rec.ts_tag;
    return d;
  endfunction

  // Length on the wire without the FCS: a VLAN tag is 4 bytes, an R-tag 6,
  // and a short result is padded.
  function automatic int edited_len(int length, edit_t edit);
    int n = length;
    if (edit.vlan_action == VLAN_ADD) n += 4;
    if (edit.vlan_action == VLAN_STRIP) n -= 4;
    if (edit.rtag_action == RTAG_INSERT) n += 6;
    if (edit.rtag_action == RTAG_STRIP) n -= 6;
    return (n < MIN_DATA) ? MIN_DATA : n;
  endfunction

  function automatic int queued_total();
    int n = 0;
    for (int p = 0; p < NUM_DEST; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        n += model_q[p][c].size();
      end
    end
    return n;
  endfunction

  task automatic fail(string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    $fatal(1, "mismatch");
  endtask

  // ---------------------------------------------------------------------------
  // Copy FIFO rule, the bench's own copy
  // ---------------------------------------------------------------------------
  class_mask_t                priority_mask_model;
  class_mask_t [NUM_DEST-1:0] pmac_seen;
  class_mask_t                priority_seen;
  int                         rule_quiet;                      // cycles since the rule changed
  bit                         rule_changed;
  longint                     copies_refused [NUM_COPY_FIFOS];
  longint                     map_checks;

  function automatic copy_fifo_t fifo_of(int port, int tclass);
    if (priority_mask_model[tclass]) return COPY_RESERVED;
    if ((sch_qm_pmac_mask[port] != '0) && !sch_qm_pmac_mask[port][tclass]) return COPY_EXPRESS;
    return COPY_BULK;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame source, after the admission delay
  // ---------------------------------------------------------------------------
  frame_record_t pend_rec   [ADMIT_DELAY];
  logic          pend_valid [ADMIT_DELAY];
  frame_record_t next_rec;
  logic          next_valid;

  function automatic frame_record_t make_frame(int tclass, port_mask_t mask);
    frame_record_t r;
    r                             = '0;
    r.ingress_port                = port_t'($urandom_range(NUM_DEST - 1));
    r.channel                     = chan_t'($urandom_range(NUM_CHANNELS - 1));
    r.head                        = cell_addr_t'($urandom());
    r.length                      = frame_len_t'(($urandom_range(3) == 0) ? $urandom_range(70, 60)
                                                                           : $urandom_range(9212, 60));
    r.cells                       = cell_count_t'(1);
    r.timestamp                   = {$urandom(), $urandom(), 14'($urandom())};
    r.lookup.tclass               = tclass_t'(tclass);
    r.lookup.pcp                  = 3'($urandom());
    r.lookup.dei                  = 1'($urandom());
    r.lookup.vid                  = 12'($urandom());
    r.lookup.tagged_in            = 1'($urandom());
    r.lookup.untagged_mask        = port_mask_t'({$urandom(), $urandom()});
    r.lookup.trap_reason          = trap_reason_t'($urandom_range(3));
    r.lookup.frer.rtag_seq        = 16'($urandom());
    r.lookup.frer.rtag_present    = ($urandom_range(2) == 0);
    r.lookup.frer.seq_assigned    = !r.lookup.frer.rtag_present && ($urandom_range(1) == 0);
    r.lookup.frer.rtag_insert_mask = port_mask_t'({$urandom(), $urandom()});
    r.directed                    = ($urandom_range(7) == 0);
    r.ts_request                  = 1'($urandom());
    r.ts_tag                      = 8'($urandom());
    r.admit_mask                  = mask;
    return r;
  endfunction

  function automatic port_mask_t random_mask();
    port_mask_t m;
    if ($urandom_range(3) == 0) begin
      m = '1;
      m[$urandom_range(NUM_DEST - 1)] = 1'b0;
    end else if ($urandom_range(3) == 0) begin
      m = port_mask_t'({$urandom(), $urandom()});
      if (m == '0) m[0] = 1'b1;
    end else begin
      m = '0;
      m[$urandom_range(NUM_DEST - 1)] = 1'b1;
    end
    return m;
  endfunction

  // Queue a frame for the model and the DUT. A copy to a CPU queue carries a
  // timestamp while fewer than TS_DEPTH timestamp entries are held.
  task automatic model_push(frame_record_t rec);
    entry_t e;
    for (int p = 0; p < NUM_DEST; p++) begin
      if (rec.admit_mask[p]) begin
        e.desc      = expect_desc(rec, p);
        e.timestamp = rec.timestamp;
        e.has_ts    = 1'b0;
        if (p == CPU_PORT) begin
          e.has_ts = (ts_held[rec.lookup.tclass] < TS_DEPTH);
          if (e.has_ts) ts_held[rec.lookup.tclass]++;
        end
        model_q[p][rec.lookup.tclass].push_back(e);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------
  int  req_wait     [NUM_DEST];
  int  req_idle_max;                                           // 0 to 3, or negative: off
  bit  req_enable   [NUM_DEST];
  bit  allow_discard;

  // ---------------------------------------------------------------------------
  // Same-queue event counters
  // ---------------------------------------------------------------------------
  longint same_queue_events [3];                               // 1, 2, more entries at the grant

  // ---------------------------------------------------------------------------
  // Cycle process: checks, requesters, frame delivery
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      sch_qm_deq_valid   <= '0;
      sch_qm_deq_class   <= '0;
      sch_qm_deq_pmac    <= '0;
      sch_qm_deq_discard <= '0;
    end else begin
      // head state against the model
      for (int p = 0; p < NUM_DEST; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (qm_sch_head_valid[p][c]) begin
            if (model_q[p][c].size() == 0) begin
              fail($sformatf("head valid on empty queue %0d/%0d", p, c));
            end else if (int'(qm_sch_head_len[p][c])
                         != edited_len(model_q[p][c][0].desc.length, model_q[p][c][0].desc.edit)) begin
              fail($sformatf("queue %0d/%0d head length %0d, expected %0d", p, c, qm_sch_head_len[p][c],
                             edited_len(model_q[p][c][0].desc.length, model_q[p][c][0].desc.edit)));
            end else begin
              head_checks[int'(model_q[p][c][0].desc.edit.vlan_action)]++;
              if (int'(qm_sch_head_len[p][c]) == MIN_DATA
                  && model_q[p][c][0].desc.length > MIN_DATA) begin
                pad_checks++;
              end
            end
          end
        end
      end

      // class maps against the bench's rule, once a change has settled
      rule_changed = (sch_qm_pmac_mask != pmac_seen) || (priority_mask_model != priority_seen)
                     || (mgmt_qm_req.valid && mgmt_qm_req.write);
      rule_quiet    <= rule_changed ? 0 : rule_quiet + 1;
      pmac_seen     <= sch_qm_pmac_mask;
      priority_seen <= priority_mask_model;
      if (!rule_changed && (rule_quiet >= 3)) begin
        for (int p = 0; p < NUM_DEST; p++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (qm_bm_reserved_map[p][c] != (fifo_of(p, c) == COPY_RESERVED)
                || qm_bm_express_map[p][c] != (fifo_of(p, c) == COPY_EXPRESS)) begin
              fail($sformatf("class map of port %0d class %0d disagrees with the rule", p, c));
            end
          end
        end
        map_checks++;
      end

      // room of every FIFO from its own level
      for (int f = 0; f < NUM_COPY_FIFOS; f++) begin
        if (qm_bm_fifo_room[f] != (int'(dut.fifo_level[f]) <= ROOM_LEVEL)) begin
          fail($sformatf("room of FIFO %0d with %0d frames held", f, dut.fifo_level[f]));
        end
      end

      // same-queue link and grant in one cycle
      if (dut.enq_a_q && (qm_sch_deq_ready[dut.port_a_q])
          && (sch_qm_deq_class[dut.port_a_q] == dut.class_a_q)) begin
        int n;
        n = int'(dut.count_a);
        same_queue_events[(n >= 3) ? 2 : n - 1]++;
      end

      // handshakes
      for (int p = 0; p < NUM_DEST; p++) begin
        if (sch_qm_deq_valid[p] && qm_sch_deq_ready[p]) begin
          grant_t g;
          g.port    = p;
          g.tclass  = int'(sch_qm_deq_class[p]);
          g.pmac    = sch_qm_deq_pmac[p];
          g.discard = sch_qm_deq_discard[p];
          if (model_q[p][g.tclass].size() == 0) fail("dequeue granted on an empty model queue");
          g.entry   = model_q[p][g.tclass].pop_front();
          grant_q.push_back(g);
          sch_qm_deq_valid[p] <= 1'b0;
          req_wait[p]         <= (req_idle_max > 0) ? $urandom_range(req_idle_max) : 0;
        end
      end

      // jobs
      if (qm_bm_job_valid) begin
        grant_t  g;
        entry_t  e;
        chan_t   chan;
        if (grant_q.size() == 0) fail("job without a dequeue");
        g = grant_q.pop_front();
        e = g.entry;
        chan = (g.port == CPU_PORT) ? chan_t'(CPU_CHANNEL) : chan_t'(2 * g.port + int'(g.pmac));
        if (qm_bm_job.channel != chan) fail($sformatf("job channel %0d, expected %0d", qm_bm_job.channel, chan));
        if (qm_bm_job.discard != g.discard) fail("job discard flag");
        rtag_checks[int'(e.desc.edit.rtag_action)]++;
        if (qm_bm_job.desc != e.desc) begin
          fail($sformatf("queue %0d/%0d descriptor %h, expected %h", g.port, g.tclass, qm_bm_job.desc, e.desc));
        end
        if (g.port == CPU_PORT) begin
          if (!qm_mgmt_cpu_meta_valid) fail("CPU dequeue without sideband");
          if (qm_mgmt_cpu_meta.timestamp != (e.has_ts ? e.timestamp : '0)) fail($sformatf("CPU timestamp %h, expected %h (has %0d, held %0d, class %0d)", qm_mgmt_cpu_meta.timestamp, e.timestamp, e.has_ts, ts_held[g.tclass], g.tclass));
          if (qm_mgmt_cpu_meta.trap_reason != e.desc.trap_reason) fail("CPU trap reason");
          if (qm_mgmt_cpu_meta.ingress_port != e.desc.ingress_port) fail("CPU ingress port");
          if (e.has_ts) ts_held[g.tclass]--;
          metas_checked++;
        end else if (qm_mgmt_cpu_meta_valid) begin
          fail("sideband on a port dequeue");
        end
        jobs_checked++;
      end else if (qm_mgmt_cpu_meta_valid) begin
        fail("sideband without a job");
      end

      // new requests
      for (int p = 0; p < NUM_DEST; p++) begin
        if (!(sch_qm_deq_valid[p] && qm_sch_deq_ready[p]) && !sch_qm_deq_valid[p] && req_enable[p]
            && req_idle_max >= 0) begin
          if (req_wait[p] > 0) begin
            req_wait[p] <= req_wait[p] - 1;
          end else if (qm_sch_head_valid[p] != '0) begin
            int c;
            do c = $urandom_range(NUM_CLASSES - 1); while (!qm_sch_head_valid[p][c]);
            sch_qm_deq_valid[p]   <= 1'b1;
            sch_qm_deq_class[p]   <= tclass_t'(c);
            sch_qm_deq_pmac[p]    <= (p == CPU_PORT) ? 1'b0 : 1'($urandom());
            sch_qm_deq_discard[p] <= (p == CPU_PORT || !allow_discard) ? 1'b0 : ($urandom_range(7) == 0);
          end
        end
      end
    end

    // frame delivery after the admission delay
    if (!rst_n) begin
      frer_qm_frame_valid <= 1'b0;
      for (int i = 0; i < ADMIT_DELAY; i++) pend_valid[i] <= 1'b0;
    end else begin
      frer_qm_frame_valid <= pend_valid[ADMIT_DELAY-1];
      frer_qm_frame       <= pend_rec[ADMIT_DELAY-1];
      if (pend_valid[ADMIT_DELAY-1]) begin
        model_push(pend_rec[ADMIT_DELAY-1]);
        copies_delivered <= copies_delivered + popcount(pend_rec[ADMIT_DELAY-1].admit_mask);
      end
      copies_linked <= copies_linked + longint'(dut.enq_a_q);
      for (int i = ADMIT_DELAY - 1; i > 0; i--) begin
        pend_valid[i] <= pend_valid[i-1];
        pend_rec[i]   <= pend_rec[i-1];
      end
      pend_valid[0] <= next_valid;
      pend_rec[0]   <= next_rec;
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    mgmt_qm_req.valid = 1'b1;
    mgmt_qm_req.write = write;
    mgmt_qm_req.addr  = addr;
    mgmt_qm_req.wdata = wdata;
    do @(negedge clk); while (!qm_mgmt_rsp.ready);
    rdata = qm_mgmt_rsp.rdata;
    error = qm_mgmt_rsp.error;
    mgmt_qm_req.valid = 1'b0;
  endtask

  task automatic reg_read_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask);
    logic [31:0] d;
    logic        e;
    reg_access(1'b0, addr, '0, d, e);
    if (e) fail($sformatf("read of %h answered error", addr));
    if ((d & mask) != (expected & mask)) fail($sformatf("register %h = %h, expected %h", addr, d, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // Offer one frame this cycle with the copies whose FIFO has room, as
  // admission would, each copy placed by the bench's rule. Stimulus changes
  // at the falling edge, the design samples at the rising one.
  task automatic offer(frame_record_t rec);
    rec.reserved_mask = '0;
    rec.express_mask  = '0;
    for (int p = 0; p < NUM_DEST; p++) begin
      if (rec.admit_mask[p]) begin
        copy_fifo_t f;
        f = fifo_of(p, int'(rec.lookup.tclass));
        if (!qm_bm_fifo_room[f]) begin
          rec.admit_mask[p] = 1'b0;
          copies_refused[f]++;
        end else if (f == COPY_RESERVED) begin
          rec.reserved_mask[p] = 1'b1;
        end else if (f == COPY_EXPRESS) begin
          rec.express_mask[p] = 1'b1;
        end
      end
    end
    next_valid = (rec.admit_mask != '0);
    next_rec   = rec;
    @(negedge clk);
    next_valid = 1'b0;
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    req_idle_max = 0;
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b1;
    while ((queued_total() != 0 || grant_q.size() != 0 || pend_busy()) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    idle(8);
    if (queued_total() != 0) fail("queues did not drain");
  endtask

  function automatic bit pend_busy();
    bit b = next_valid || frer_qm_frame_valid;
    for (int i = 0; i < ADMIT_DELAY; i++) b |= pend_valid[i];
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_registers();
    logic [31:0] d;
    logic        e;
    reg_read_expect(REG_PRIORITY, 32'h0000_00C0, 32'hFFFF_FFFF);
    reg_read_expect(REG_STATUS, 32'h1, 32'h1);
    reg_read_expect(REG_FREE_DESC, NUM_DESC, 32'hFFFF_FFFF);
    reg_read_expect(REG_ERRORS, 32'h0, 32'h3);
    reg_access(1'b0, 16'h0100, '0, d, e);
    if (!e) fail("unknown offset answered without error");
    reg_access(1'b0, REG_WINDOW + 16'(4 * NUM_QUEUES), '0, d, e);
    if (!e) fail("window offset past the last queue answered without error");
    reg_access(1'b1, REG_FREE_DESC, 32'h5, d, e);
    if (!e) fail("write to a read-only register answered without error");
    priority_mask_model = 8'hE0;
    reg_access(1'b1, REG_PRIORITY, 32'h0000_00E0, d, e);
    reg_read_expect(REG_PRIORITY, 32'h0000_00E0, 32'hFF);
    idle(6);
    priority_mask_model = 8'hC0;
    reg_access(1'b1, REG_PRIORITY, 32'h0000_00C0, d, e);
    idle(6);
    if (map_checks == 0) fail("class maps never checked");
    $display("case registers: done");
  endtask

  // The design's edited length against the model for every VLAN and R-tag
  // action, over short, padded and the longest lengths.
  task automatic case_edit_length();
    edit_t e;
    int    n;
    int    got;
    e = '0;
    n = 0;
    for (int v = 0; v < 4; v++) begin
      for (int r = 0; r < 3; r++) begin
        e.vlan_action = vlan_action_t'(v);
        e.rtag_action = rtag_action_t'(r);
        for (int length = 0; length <= 9222; length++) begin
          if (length == 200) length = 9000;
          got = int'(arn_qm_pkg::edited_length(frame_len_t'(length), e.vlan_action, e.rtag_action));
          if (got != edited_len(length, e)) begin
            fail($sformatf("edited length of %0d bytes with VLAN %0d R-tag %0d is %0d, expected %0d",
                           length, v, r, got, edited_len(length, e)));
          end
          n++;
        end
      end
    end
    $display("case edit length: %0d lengths checked", n);
  endtask

  // CPU copies are refused, as admission would, before a CPU queue holds
  // more copies than its timestamp FIFO. The overflow has its own case.
  task automatic case_random(int frames, int idle_max, bit discard);
    frame_record_t rec;
    req_idle_max  = idle_max;
    allow_discard = discard;
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b1;
    for (int i = 0; i < frames; i++) begin
      rec = make_frame($urandom_range(NUM_CLASSES - 1), random_mask());
      if (model_q[CPU_PORT][rec.lookup.tclass].size() >= TS_DEPTH - 8) begin
        rec.admit_mask[CPU_PORT] = 1'b0;
      end
      offer(rec);
      if ($urandom_range(3) == 0) idle($urandom_range(6));
    end
    drain();
    $display("case random (%0d frames, idle %0d): %0d jobs checked", frames, idle_max, jobs_checked);
  endtask

  // One queue at a time, a link and a dequeue are brought together at every
  // offset, with one, two and many entries queued.
  task automatic case_same_queue();
    int port;
    int tclass;
    port_mask_t m;
    allow_discard = 1'b1;
    for (int n = 0; n < 400; n++) begin
      int depth  = $urandom_range(3);
      int gap    = $urandom_range(6);
      int offset = $urandom_range(12);
      port   = $urandom_range(NUM_DEST - 1);
      tclass = $urandom_range(NUM_CLASSES - 1);
      m      = '0;
      m[port] = 1'b1;
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
      req_idle_max = 0;
      for (int i = 0; i < depth; i++) offer(make_frame(tclass, m));
      idle(12);
      fork
        begin
          offer(make_frame(tclass, m));
          idle(gap);
          offer(make_frame(tclass, m));
        end
        begin
          idle(offset);
          req_enable[port] = 1'b1;
        end
      join
      idle(16);
      drain();
    end
    // Back-to-back frames on one queue with the requester always ready.
    for (int n = 0; n < 200; n++) begin
      port   = $urandom_range(NUM_DEST - 1);
      tclass = $urandom_range(NUM_CLASSES - 1);
      m      = '0;
      m[port] = 1'b1;
      req_idle_max = 0;
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = (p == port);
      repeat ($urandom_range(6, 1)) offer(make_frame(tclass, m));
      idle($urandom_range(5));
    end
    drain();
    $display("case same queue: link and grant together with 1/2/more entries: %0d/%0d/%0d",
             same_queue_events[0], same_queue_events[1], same_queue_events[2]);
    if (same_queue_events[0] == 0 || same_queue_events[1] == 0 || same_queue_events[2] == 0) begin
      fail("same-queue link and dequeue not reached for every depth");
    end
  endtask

  // The bulk FIFO is filled with broadcast frames until its room falls,
  // then one reserved unicast frame must reach its queue head at once.
  task automatic case_room_and_priority();
    logic [31:0] d;
    logic        e;
    bit          saw_low;
    int          waited;
    int          target;
    port_mask_t  bcast;
    port_mask_t  single;
    int          bulk_level;

    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    target  = NUM_DEST - 1;
    bcast   = '1;
    bcast[0] = 1'b0;
    saw_low = 1'b0;
    if (fifo_of(target, 1) != COPY_BULK || fifo_of(target, 7) != COPY_RESERVED) begin
      fail("room case configuration");
    end
    for (int i = 0; i < 4 * FIFO_DEPTH; i++) begin
      offer(make_frame(1, bcast));
      if (!qm_bm_fifo_room[COPY_BULK]) saw_low = 1'b1;
      if (!qm_bm_fifo_room[COPY_RESERVED] || !qm_bm_fifo_room[COPY_EXPRESS]) begin
        fail("reserved or express room fell with bulk traffic");
      end
    end
    if (!saw_low) fail("bulk room never fell");

    // the reserved copy overtakes the queued broadcast copies
    single  = '0;
    single[target] = 1'b1;
    bulk_level = int'(dut.fifo_level[COPY_BULK]);
    offer(make_frame(7, single));
    waited = 0;
    while (!qm_sch_head_valid[target][7]) begin
      @(negedge clk);
      waited++;
      if (waited > 200) fail("reserved copy never linked");
    end
    $display("case priority: %0d bulk frames (%0d copies) queued, reserved copy at its head %0d cycles after delivery",
             bulk_level, bulk_level * popcount(bcast), waited - ADMIT_DELAY);
    if (waited - ADMIT_DELAY > LINK_LIMIT) fail("reserved copy waited behind bulk copies");

    reg_access(1'b0, REG_FIFO_PEAK, '0, d, e);
    if (int'(d[15:8]) < ROOM_LEVEL) fail("bulk FIFO peak below the room threshold");
    $display("case room: bulk FIFO peak %0d of %0d entries", d[15:8], FIFO_DEPTH);
    drain();
    if (!qm_bm_fifo_room[COPY_BULK]) fail("bulk room did not return");
    reg_access(1'b1, REG_FIFO_PEAK, '0, d, e);
    reg_read_expect(REG_FIFO_PEAK, 32'h0, 32'hFF_FFFF);
  endtask

  // Cycles from the offer of a frame to its copy showing at a queue head
  task automatic link_wait(int port, int tclass, int limit, output int waited);
    waited = 0;
    while (!qm_sch_head_valid[port][tclass] && waited <= limit) begin
      @(negedge clk);
      waited++;
    end
    waited -= ADMIT_DELAY;
  endtask

  // Bulk broadcasts from every port but one, then express copies. The
  // express copies must be linked ahead of the bulk copies still waiting.
  task automatic case_express_copies();
    localparam int EXPRESS_PORT = 1;
    localparam int SOURCE_PORT  = 2;
    localparam int BULK_PORT    = 3;                           // no preemption
    localparam int SPLIT_PORT   = 4;                           // classes 4 to 7 preemptable
    localparam int LOW_PORT     = 5;                           // class 0 preemptable
    frame_record_t rec;
    port_mask_t    bcast;
    port_mask_t    split;
    int            bulk_copies;
    int            burst_start;
    int            pending;
    int            waited;
    int            tclass;

    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    sch_qm_pmac_mask[EXPRESS_PORT] = 8'h0F;
    idle(8);

    for (int trial = 0; trial < 2; trial++) begin
      tclass      = 4 + trial;
      bulk_copies = 0;
      burst_start = int'(cycle);
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (i == SOURCE_PORT) continue;
        bcast    = '1;
        bcast[i] = 1'b0;
        rec = make_frame($urandom_range(3), bcast);
        rec.ingress_port = port_t'(i);
        for (int p = 0; p < NUM_DEST; p++) begin
          if (bcast[p] && fifo_of(p, int'(rec.lookup.tclass)) != COPY_BULK) begin
            fail("broadcast copy is not bulk");
          end
          bulk_copies += int'(bcast[p]);
        end
        offer(rec);
      end
      if (fifo_of(EXPRESS_PORT, tclass) != COPY_EXPRESS) fail("express unicast is not an express copy");
      rec = make_frame(tclass, port_mask_t'(1) << EXPRESS_PORT);
      rec.ingress_port = port_t'(SOURCE_PORT);
      // at most one bulk copy is linked a cycle
      pending = bulk_copies - (int'(cycle) - burst_start);
      if (pending <= LINK_LIMIT) fail("too few bulk copies queued ahead of the express copy");
      offer(rec);
      link_wait(EXPRESS_PORT, tclass, 400, waited);
      $display("case express copies: class %0d copy at its head %0d cycles after delivery, %0d bulk copies waiting ahead",
               tclass, waited, pending);
      if (waited > LINK_LIMIT) fail("express copy waited behind bulk copies");
      drain();
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    end

    // One frame whose copies are express at two ports and preemptable or
    // without preemption at two others
    sch_qm_pmac_mask[SPLIT_PORT] = 8'hF0;
    sch_qm_pmac_mask[LOW_PORT]   = 8'h01;
    idle(8);
    bulk_copies = 0;
    burst_start = int'(cycle);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (i == SOURCE_PORT) continue;
      // class 0 is express at the two ports left out
      bcast    = '1;
      bcast[i] = 1'b0;
      bcast[SPLIT_PORT] = 1'b0;
      bcast[LOW_PORT]   = 1'b0;
      rec = make_frame(0, bcast);
      for (int p = 0; p < NUM_DEST; p++) begin
        if (bcast[p] && fifo_of(p, 0) != COPY_BULK) fail("broadcast copy is not bulk");
        bulk_copies += int'(bcast[p]);
      end
      offer(rec);
    end
    split = '0;
    split[EXPRESS_PORT] = 1'b1;
    split[BULK_PORT]    = 1'b1;
    split[SPLIT_PORT]   = 1'b1;
    split[LOW_PORT]     = 1'b1;
    if (fifo_of(EXPRESS_PORT, 4) != COPY_EXPRESS || fifo_of(LOW_PORT, 4) != COPY_EXPRESS
        || fifo_of(BULK_PORT, 4) != COPY_BULK || fifo_of(SPLIT_PORT, 4) != COPY_BULK) begin
      fail("split frame configuration");
    end
    pending = bulk_copies - (int'(cycle) - burst_start);
    if (pending <= LINK_LIMIT + 2) fail("too few bulk copies queued ahead of the split frame");
    offer(make_frame(4, split));
    link_wait(EXPRESS_PORT, 4, 400, waited);
    if (waited > LINK_LIMIT) fail("express copy of a split frame waited behind bulk copies");
    link_wait(LOW_PORT, 4, 400, waited);
    if (waited > LINK_LIMIT + 1) fail("second express copy of a split frame waited behind bulk copies");
    if (qm_sch_head_valid[BULK_PORT][4] || qm_sch_head_valid[SPLIT_PORT][4]) begin
      fail("bulk copy of a split frame linked ahead of earlier bulk copies");
    end
    $display("case express copies: split frame, express copies at their heads within %0d cycles, %0d bulk copies waiting ahead",
             LINK_LIMIT + 1, pending);
    drain();
    sch_qm_pmac_mask = '0;
    idle(8);
  endtask

  // Frames on their way to the FIFO of one kind, not yet in its level
  function automatic int in_flight(copy_fifo_t f);
    int n = 0;
    for (int i = 0; i < ADMIT_DELAY; i++) begin
      if (pend_valid[i] && (fifo_mask(pend_rec[i], f) != '0)) n++;
    end
    if (frer_qm_frame_valid && (fifo_mask(frer_qm_frame, f) != '0)) n++;
    return n;
  endfunction

  function automatic port_mask_t fifo_mask(frame_record_t rec, copy_fifo_t f);
    case (f)
      COPY_RESERVED: return rec.reserved_mask;
      COPY_EXPRESS:  return rec.express_mask;
      default:       return rec.admit_mask & ~(rec.reserved_mask | rec.express_mask);
    endcase
  endfunction

  // Express broadcasts flood the express FIFO while reserved unicasts keep
  // coming. No reserved copy may be refused, and a reserved copy offered
  // with the express FIFO past its room reaches its queue head at once.
  task automatic case_express_flood();
    localparam int SOURCE_PORT   = 0;
    localparam int RESERVED_PORT = 2;
    localparam int TARGET_PORT   = 3;
    port_mask_t  bcast;
    port_mask_t  single;
    logic [31:0] d;
    logic        e;
    longint      reserved_refused;
    int          reserved_offered;
    int          low_cycles;
    int          express_level;
    int          waited;

    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) sch_qm_pmac_mask[p] = 8'h0F;
    idle(8);
    bcast = '1;
    bcast[SOURCE_PORT] = 1'b0;
    bcast[CPU_PORT]    = 1'b0;
    single = port_mask_t'(1) << RESERVED_PORT;
    reserved_refused = copies_refused[COPY_RESERVED];
    reserved_offered = 0;
    low_cycles       = 0;
    for (int i = 0; i < 6 * FIFO_DEPTH; i++) begin
      for (int p = 0; p < NUM_DEST; p++) begin
        if (bcast[p] && fifo_of(p, 4 + i % 2) != COPY_EXPRESS) fail("flood copy is not an express copy");
      end
      offer(make_frame(4 + i % 2, bcast));
      if (!qm_bm_fifo_room[COPY_EXPRESS]) low_cycles++;
      if (i % 4 == 3) begin
        if (fifo_of(RESERVED_PORT, 6) != COPY_RESERVED) fail("class 6 copy is not a reserved copy");
        offer(make_frame(6, single));
        reserved_offered++;
      end
    end
    if (low_cycles == 0) fail("express room never fell");
    if (copies_refused[COPY_RESERVED] != reserved_refused) begin
      fail($sformatf("%0d reserved copies refused during an express flood",
                     copies_refused[COPY_RESERVED] - reserved_refused));
    end

    // a reserved copy behind the full express FIFO
    while (qm_bm_fifo_room[COPY_EXPRESS]) offer(make_frame(4, bcast));
    express_level = int'(dut.fifo_level[COPY_EXPRESS]);
    if (qm_sch_head_valid[TARGET_PORT][7]) fail("target queue not empty");
    offer(make_frame(7, port_mask_t'(1) << TARGET_PORT));
    link_wait(TARGET_PORT, 7, 400, waited);
    $display("case express flood: %0d reserved frames offered, none refused, express room low %0d cycles",
             reserved_offered, low_cycles);
    $display("case express flood: %0d express frames (%0d copies) held, reserved copy at its head %0d cycles after delivery",
             express_level, express_level * popcount(bcast), waited);
    if (waited > ROUND_LIMIT) fail("reserved copy waited longer than one round of the other ports");
    reg_access(1'b0, REG_FIFO_PEAK, '0, d, e);
    if (int'(d[23:16]) < ROOM_LEVEL || int'(d[23:16]) > FIFO_DEPTH) begin
      fail($sformatf("express FIFO peak %0d", d[23:16]));
    end
    drain();
    sch_qm_pmac_mask = '0;
    reg_access(1'b1, REG_FIFO_PEAK, '0, d, e);
    idle(8);
  endtask

  // Every FIFO is brought to its room threshold, in each trial one of them
  // past it, and PRIORITY_MASK and a PMAC_MASK are written while frames with
  // copies in every FIFO arrive each cycle. A copy may find its FIFO without
  // room only when that FIFO itself is past the threshold. Every queue moves
  // to a FIFO expanded later, so queue order holds and the model checks it.
  task automatic case_mask_write_at_threshold();
    localparam int PORT_A = 1;                                 // preempts, then preempts class 4 too
    localparam int PORT_B = 4;                                 // preempts
    port_mask_t  reserved_ports;
    port_mask_t  mixed_ports;
    port_mask_t  split_ports;
    port_mask_t  bcast;
    int          target [NUM_COPY_FIFOS];
    int          offered [NUM_COPY_FIFOS];
    longint      refused_before;
    logic [31:0] d;
    logic        e;

    reserved_ports = 'b1110;                                   // ports 1 to 3
    mixed_ports    = 'b0110;                                   // ports 1 and 2
    split_ports    = 'b11010;                                  // ports 1, 3 and 4
    bcast          = '1;
    bcast[0]       = 1'b0;
    bcast[CPU_PORT] = 1'b0;
    foreach (offered[f]) offered[f] = 0;
    for (int trial = 0; trial < 4; trial++) begin
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
      sch_qm_pmac_mask[PORT_A] = 8'h0F;
      sch_qm_pmac_mask[PORT_B] = 8'h0F;
      idle(8);
      for (int f = 0; f < NUM_COPY_FIFOS; f++) begin
        target[f] = ROOM_LEVEL + int'(trial == f);
      end

      // fill in reverse order of expansion, each to its target
      while (int'(dut.fifo_level[COPY_BULK]) + in_flight(COPY_BULK) < target[COPY_BULK]) begin
        offer(make_frame(0, bcast));
      end
      while (int'(dut.fifo_level[COPY_EXPRESS]) + in_flight(COPY_EXPRESS) < target[COPY_EXPRESS]) begin
        offer(make_frame(4, port_mask_t'(1) << PORT_A | port_mask_t'(1) << PORT_B));
      end
      while (int'(dut.fifo_level[COPY_RESERVED]) + in_flight(COPY_RESERVED) < target[COPY_RESERVED]) begin
        offer(make_frame(7, bcast));
      end

      // both masks written while frames keep arriving
      refused_before = (trial < NUM_COPY_FIFOS) ? copies_refused[trial] : 0;
      fork
        begin
          priority_mask_model = 8'h80;
          reg_access(1'b1, REG_PRIORITY, 32'h0000_0080, d, e);
          sch_qm_pmac_mask[PORT_A] = 8'h1F;
        end
        begin
          for (int i = 0; i < 12; i++) begin
            frame_record_t rec;
            case (i % 4)
              0:       rec = make_frame(7, reserved_ports);
              1:       rec = make_frame(6, mixed_ports);
              2:       rec = make_frame(4, split_ports);
              default: rec = make_frame(0, bcast);
            endcase
            for (int p = 0; p < NUM_DEST; p++) begin
              copy_fifo_t f;
              f = fifo_of(p, int'(rec.lookup.tclass));
              if (rec.admit_mask[p]) begin
                if (!qm_bm_fifo_room[f] && int'(dut.fifo_level[f]) <= ROOM_LEVEL) begin
                  fail($sformatf("copy to port %0d refused with room in its own FIFO %0d", p, f));
                end
                offered[f] += int'(qm_bm_fifo_room[f]);
              end
            end
            offer(rec);
          end
        end
      join
      if (trial < NUM_COPY_FIFOS && copies_refused[trial] == refused_before) begin
        fail($sformatf("FIFO %0d past its threshold refused no copy", trial));
      end
      drain();
      priority_mask_model = 8'hC0;
      reg_access(1'b1, REG_PRIORITY, 32'h0000_00C0, d, e);
      sch_qm_pmac_mask = '0;
      idle(8);
    end
    reg_access(1'b0, REG_ERRORS, '0, d, e);
    if (d[0]) fail("frame FIFO overflow after a mask write");
    $display("case mask write at threshold: 4 trials, copies offered with room reserved/express/bulk %0d/%0d/%0d",
             offered[COPY_RESERVED], offered[COPY_EXPRESS], offered[COPY_BULK]);
    foreach (offered[f]) begin
      if (offered[f] == 0) fail($sformatf("no copy offered to FIFO %0d with room", f));
    end
  endtask

  // With the bulk FIFO held at its room threshold, a port stops preempting
  // while express frames to it keep coming, so their queue moves from the
  // express FIFO to the bulk FIFO. Frames admitted to the express FIFO just
  // before the move must still find their entry there.
  task automatic case_mask_change();
    localparam int EXPRESS_PORT = 1;
    port_mask_t bcast;
    port_mask_t single;
    logic [31:0] d;
    logic        e;
    int          full_cycles;

    bcast    = '1;
    bcast[0] = 1'b0;
    single   = port_mask_t'(1) << EXPRESS_PORT;
    full_cycles = 0;
    for (int trial = 0; trial < 8; trial++) begin
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
      sch_qm_pmac_mask[EXPRESS_PORT] = 8'h0F;
      idle(8);
      while (qm_bm_fifo_room[COPY_BULK]) offer(make_frame(0, bcast));
      for (int i = 0; i < trial % 4; i++) offer(make_frame(4, single));
      sch_qm_pmac_mask[EXPRESS_PORT] = 8'h00;
      for (int i = 0; i < 12; i++) begin
        if (int'(dut.fifo_level[COPY_BULK]) >= FIFO_DEPTH - 2) full_cycles++;
        offer(make_frame(4, single));
      end
      drain();
    end
    reg_access(1'b0, REG_ERRORS, '0, d, e);
    $display("case mask change: 8 moves, %0d cycles with the bulk FIFO within two entries of full",
             full_cycles);
    if (d[0]) fail("frame FIFO overflow after a mask change");
    if (full_cycles == 0) fail("bulk FIFO never near full at a mask change");
    sch_qm_pmac_mask = '0;
    idle(8);
  endtask

  // A unicast follows broadcasts from every other port that completed just
  // before it, with the other ports dequeueing. It must be linked within one
  // round of the other ports however many copies to them wait in its FIFO or
  // an earlier one, and ahead of express copies of lower classes and of
  // preemptable reserved copies to its own port.
  task automatic case_burst_ahead();
    localparam int TRIALS      = 5;
    localparam int EGRESS_PORT = 1;
    localparam int SOURCE_PORT = 2;
    logic [31:0]   d;
    logic          e;
    frame_record_t rec;
    port_mask_t    bcast;
    int            pending;
    int            waited;
    int            worst;
    int            limit;
    string         reach;
    class_mask_t   priority_masks [TRIALS] = '{8'hC0, 8'hD0, 8'hC0, 8'hC1, 8'hC0};
    int            burst_classes  [TRIALS] = '{1, 6, 7, 0, 1};
    int            unicast_class  [TRIALS] = '{4, 4, 5, 4, 4};
    bit            to_egress      [TRIALS] = '{0, 0, 0, 1, 1};

    worst = 0;
    for (int trial = 0; trial < TRIALS; trial++) begin
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) sch_qm_pmac_mask[p] = 8'h01;
      priority_mask_model = priority_masks[trial];
      reg_access(1'b1, REG_PRIORITY, 32'(priority_masks[trial]), d, e);
      idle(8);
      req_idle_max = 0;
      allow_discard = 1'b0;
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = (p != EGRESS_PORT);

      for (int i = 0; i < NUM_PORTS; i++) begin
        if (i == EGRESS_PORT || i == SOURCE_PORT) continue;
        bcast    = '1;
        bcast[i] = 1'b0;
        bcast[CPU_PORT] = 1'b0;
        bcast[EGRESS_PORT] = to_egress[trial];
        rec = make_frame(burst_classes[trial], bcast);
        rec.ingress_port = port_t'(i);
        offer(rec);
      end
      if (fifo_of(EGRESS_PORT, unicast_class[trial])
          != ((trial == 1) ? COPY_RESERVED : COPY_EXPRESS)) begin
        fail("burst ahead case configuration");
      end
      rec = make_frame(unicast_class[trial], port_mask_t'(1) << EGRESS_PORT);
      rec.ingress_port = port_t'(SOURCE_PORT);
      pending = int'(copies_delivered - copies_linked);
      for (int i = 0; i < ADMIT_DELAY; i++) begin
        if (pend_valid[i]) pending += popcount(pend_rec[i].admit_mask);
      end
      if (pending <= ROUND_LIMIT) fail("too few copies waiting ahead of the unicast");
      offer(rec);
      link_wait(EGRESS_PORT, unicast_class[trial], 1000, waited);
      reach = to_egress[trial] ? " to every port" : "";
      limit = ROUND_LIMIT;
      $display("case burst ahead: PRIORITY_MASK %h, class %0d broadcasts%s, class %0d copy at its head %0d cycles after delivery, %0d copies waiting ahead, limit %0d",
               priority_masks[trial], burst_classes[trial], reach,
               unicast_class[trial], waited, pending, limit);
      if (waited > limit) fail("unicast waited for copies to other ports or of lower rank");
      if (waited > worst) worst = waited;
      drain();
    end
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    sch_qm_pmac_mask = '0;
    priority_mask_model = 8'hC0;
    reg_access(1'b1, REG_PRIORITY, 32'h0000_00C0, d, e);
    idle(8);
    $display("case burst ahead: worst %0d cycles of %0d", worst, ROUND_LIMIT);
  endtask

  // Class 6 is reserved and preemptable at every port, and an express
  // class-5 broadcast every fourth cycle keeps the express FIFO at its
  // threshold while every port dequeues. Reserved class-6 frames, unicasts
  // to one port or broadcasts to the ports of the flood, and class-7
  // unicasts to another port, each every 30 cycles, must never be refused.
  task automatic case_reserved_under_flood(bit broadcast);
    localparam int CYCLES       = 6000;
    localparam int FLOOD_PERIOD = 4;
    localparam int STREAM_GAP   = 30;
    port_mask_t bcast;
    longint     refused_before;
    longint     express_before;
    int         offered;
    int         peak;
    logic [31:0] d;
    logic        e;

    for (int p = 0; p < NUM_PORTS; p++) sch_qm_pmac_mask[p] = 8'h4F;
    if (fifo_of(4, 6) != COPY_RESERVED || fifo_of(4, 5) != COPY_EXPRESS) fail("flood case configuration");
    req_idle_max  = 0;
    allow_discard = 1'b0;
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b1;
    idle(8);
    bcast           = '1;
    bcast[0]        = 1'b0;
    bcast[CPU_PORT] = 1'b0;
    refused_before  = copies_refused[COPY_RESERVED];
    express_before  = copies_refused[COPY_EXPRESS];
    offered         = 0;
    peak            = 0;
    for (int i = 0; i < CYCLES; i++) begin
      if (i % FLOOD_PERIOD == 0) begin
        offer(make_frame(5, bcast));
      end else if (i % STREAM_GAP == 1) begin
        offer(make_frame(6, broadcast ? bcast : port_mask_t'(1) << 4));
        offered += broadcast ? popcount(bcast) : 1;
      end else if (i % STREAM_GAP == STREAM_GAP / 2 + 1) begin
        offer(make_frame(7, port_mask_t'(1) << 3));
        offered++;
      end else begin
        idle(1);
      end
      if (int'(dut.fifo_level[COPY_RESERVED]) > peak) peak = int'(dut.fifo_level[COPY_RESERVED]);
    end
    $display("case reserved under flood (class 6 %s): %0d reserved copies offered, %0d refused, reserved FIFO peak %0d of %0d, %0d express copies refused",
             broadcast ? "broadcast" : "unicast", offered, copies_refused[COPY_RESERVED] - refused_before,
             peak, FIFO_DEPTH,
             copies_refused[COPY_EXPRESS] - express_before);
    if (copies_refused[COPY_EXPRESS] == express_before) fail("the express flood never reached its threshold");
    if (copies_refused[COPY_RESERVED] != refused_before) fail("reserved copies refused under an express flood");
    drain();
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    sch_qm_pmac_mask = '0;
    idle(8);
  endtask

  // Copies of preemptable reserved class 6 to the egress port, in flight or
  // waiting in the frame FIFO
  function automatic int preempted_waiting(int port);
    int n = model_q[port][6].size() - int'(dut.count_q[port][6]);
    for (int i = 0; i < ADMIT_DELAY; i++) begin
      if (pend_valid[i] && pend_rec[i].reserved_mask[port]) n++;
    end
    return n;
  endfunction

  // Class 6 is reserved and preemptable at the egress port only. Three
  // class-6 broadcasts from each port but the egress and the source port
  // complete one a cycle, then one class-5 unicast to the egress port, or
  // two in a row, follows while the reserved FIFO holds the filling level or
  // more. The first unicast may wait for one of the class-6 copies to its
  // port, or two when the second follows, not for all of them.
  task automatic case_express_behind_preempted();
    localparam int TRIALS      = 6;
    localparam int EGRESS_PORT = 1;
    localparam int SOURCE_PORT = 2;
    logic [31:0]   d;
    logic          e;
    frame_record_t rec;
    port_mask_t    bcast;
    int            ahead;
    int            level;
    int            waited;
    int            worst;
    int            limit;
    bit            pair;

    worst = 0;
    for (int trial = 0; trial < TRIALS; trial++) begin
      pair  = (trial >= 4);
      limit = pair ? CROWDED_LIMIT : TURN_LIMIT;
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
      sch_qm_pmac_mask = '0;
      sch_qm_pmac_mask[EGRESS_PORT] = 8'h4F;
      idle(8);
      req_idle_max  = 0;
      allow_discard = 1'b0;
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = (p != EGRESS_PORT);
      if (fifo_of(EGRESS_PORT, 6) != COPY_RESERVED || !sch_qm_pmac_mask[EGRESS_PORT][6]
          || fifo_of(EGRESS_PORT, 5) != COPY_EXPRESS) begin
        fail("express behind preempted case configuration");
      end

      for (int i = 0; i < NUM_PORTS; i++) begin
        if (i == EGRESS_PORT || i == SOURCE_PORT) continue;
        bcast           = '1;
        bcast[i]        = 1'b0;
        bcast[CPU_PORT] = 1'b0;
        for (int n = 0; n < 3; n++) begin
          rec = make_frame(6, bcast);
          rec.ingress_port = port_t'(i);
          offer(rec);
        end
      end
      idle(trial % 4);
      rec = make_frame(5, port_mask_t'(1) << EGRESS_PORT);
      rec.ingress_port = port_t'(SOURCE_PORT);
      offer(rec);
      ahead  = preempted_waiting(EGRESS_PORT);
      level  = 0;
      waited = 0;
      if (pair) begin
        rec = make_frame(5, port_mask_t'(1) << EGRESS_PORT);
        rec.ingress_port = port_t'(SOURCE_PORT + 1 + trial % 2);
        offer(rec);
        waited++;
      end
      while (!qm_sch_head_valid[EGRESS_PORT][5] && waited <= 400) begin
        @(negedge clk);
        waited++;
        if (waited == ADMIT_DELAY + 1) level = int'(dut.fifo_level[COPY_RESERVED]);
      end
      waited -= ADMIT_DELAY;
      $display("case express behind preempted: %0d class-6 copies to its port ahead, reserved FIFO %0d frames, %0s class-5 copy at its head %0d cycles after delivery, limit %0d",
               ahead, level, pair ? "first of two" : "one", waited, limit);
      if (level < FILLING_LEVEL) fail("reserved FIFO below its filling level at the express delivery");
      if (ahead < 4) fail("too few class-6 copies to the egress port ahead of the express copy");
      if (waited > limit) fail("express copy waited for too many preemptable reserved copies");
      if (waited > worst) worst = waited;
      drain();
    end
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    sch_qm_pmac_mask = '0;
    idle(8);
    reg_access(1'b0, REG_ERRORS, '0, d, e);
    if (d[0]) fail("frame FIFO overflow behind preempted copies");
    $display("case express behind preempted: worst %0d cycles", worst);
  endtask

  // A class-6 unicast, reserved and preemptable at the egress port, heads
  // the reserved FIFO while express class-5 frames to that port and three
  // others arrive in every free cycle, more than expansion takes. Class-7
  // unicasts to other ports pile up behind it until the FIFO reaches its
  // filling level, after which the class-6 copy must reach its queue head
  // within one more turn of its port, and no reserved copy may be refused.
  task automatic case_preempted_head_under_express();
    localparam int TRIALS        = 3;
    localparam int EGRESS_PORT   = 1;
    localparam int RESERVED_GAP  = 6;
    port_mask_t  single;
    port_mask_t  express_ports;
    longint      refused_before;
    int          crossed;
    int          waited;
    int          worst;
    int          express_dry;
    int          i;
    logic [31:0] d;
    logic        e;

    worst = 0;
    for (int trial = 0; trial < TRIALS; trial++) begin
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
      single        = port_mask_t'(1) << EGRESS_PORT;
      express_ports = single | port_mask_t'('b111) << 3;
      sch_qm_pmac_mask = '0;
      for (int p = 0; p < NUM_DEST; p++) begin
        if (express_ports[p]) sch_qm_pmac_mask[p] = 8'h4F;
      end
      idle(8);
      req_idle_max  = 0;
      allow_discard = 1'b0;
      for (int p = 0; p < NUM_DEST; p++) req_enable[p] = (p != EGRESS_PORT);
      if (fifo_of(EGRESS_PORT, 6) != COPY_RESERVED || fifo_of(EGRESS_PORT, 5) != COPY_EXPRESS
          || fifo_of(2, 7) != COPY_RESERVED || sch_qm_pmac_mask[2] != '0) begin
        fail("preempted head case configuration");
      end
      refused_before = copies_refused[COPY_RESERVED];

      // express load first, then the class-6 frame at the reserved head
      repeat (2 * FIFO_DEPTH) offer(make_frame(5, express_ports));
      if (dut.fifo_level[COPY_RESERVED] != 0) fail("reserved FIFO not empty before the class-6 frame");
      offer(make_frame(6, single));

      crossed     = -1;
      waited      = 0;
      express_dry = 0;
      i           = 0;
      while (!qm_sch_head_valid[EGRESS_PORT][6] && i < 2000) begin
        if (i % RESERVED_GAP == RESERVED_GAP - 1) begin
          offer(make_frame(7, port_mask_t'(1) << (2 + (i / RESERVED_GAP) % (NUM_PORTS - 2))));
        end else begin
          offer(make_frame(5, express_ports));
        end
        if (model_q[EGRESS_PORT][5].size() <= int'(dut.count_q[EGRESS_PORT][5])) express_dry++;
        if (crossed < 0 && int'(dut.fifo_level[COPY_RESERVED]) >= FILLING_LEVEL) crossed = i;
        i++;
      end
      waited = (crossed < 0) ? i : i - crossed;
      $display("case preempted head under express: trial %0d, reserved FIFO at %0d frames after %0d cycles, class-6 copy at its head %0d cycles later, limit %0d",
               trial, FILLING_LEVEL, crossed, waited, TURN_LIMIT);
      if (crossed < 0) fail("reserved FIFO never reached its filling level");
      if (express_dry != 0) fail("express copies to the egress port ran out during the wait");
      if (waited > TURN_LIMIT) fail("preemptable reserved head waited behind express copies");
      if (copies_refused[COPY_RESERVED] != refused_before) fail("reserved copies refused behind a preemptable head");
      if (waited > worst) worst = waited;
      idle(trial);
      drain();
    end
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    sch_qm_pmac_mask = '0;
    idle(8);
    reg_access(1'b0, REG_ERRORS, '0, d, e);
    if (d[0]) fail("frame FIFO overflow behind a preemptable head");
    $display("case preempted head under express: worst %0d cycles of %0d", worst, TURN_LIMIT);
  endtask

  // Only the egress port has copies in the frame FIFOs, so it takes every
  // pick. It preempts classes 6 and 7. While dequeues of queues filled
  // before on other ports keep the links to every other cycle, express
  // class-5 unicasts keep a class-6 unicast waiting at the head of the
  // reserved FIFO until class-7 unicasts behind it bring the FIFO to its
  // filling level. The dequeues then stop, so the port is picked in
  // consecutive cycles, and class-5 unicasts arrive every second, third or
  // fourth cycle while the class-7 copies are linked. Each class-5 copy may
  // wait for one class-7 copy, so no more than three are ever on their way,
  // and the FIFO stays at its level until the class-7 copies are done.
  task automatic case_turns_at_one_port();
    localparam int EGRESS_PORT = 1;
    localparam int BACKLOG     = 14;
    localparam int EXPRESS     = 8;
    port_mask_t single;
    port_mask_t others;
    int         due_index [$];
    longint     due_cycle [$];
    int         waited;
    int         worst;
    int         lowest;
    int         guard;

    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    sch_qm_pmac_mask = '0;
    sch_qm_pmac_mask[EGRESS_PORT] = 8'hCF;
    idle(8);
    single = port_mask_t'(1) << EGRESS_PORT;
    others = port_mask_t'('b1111_1100);
    if (fifo_of(EGRESS_PORT, 7) != COPY_RESERVED || fifo_of(EGRESS_PORT, 5) != COPY_EXPRESS
        || fifo_of(2, 1) != COPY_BULK) begin
      fail("one port case configuration");
    end
    repeat (200) offer(make_frame(1, others));
    while (int'(dut.fifo_level[COPY_BULK]) != 0 || pend_busy()) idle(1);
    idle(8);
    req_idle_max  = 0;
    allow_discard = 1'b0;
    for (int p = 2; p < NUM_PORTS; p++) req_enable[p] = 1'b1;

    repeat (8) offer(make_frame(5, single));
    offer(make_frame(6, single));
    repeat (BACKLOG) offer(make_frame(7, single));
    for (int p = 2; p < NUM_PORTS; p++) req_enable[p] = 1'b0;

    // the k-th class-5 copy to the port is at its head once k are linked
    worst  = 0;
    lowest = FIFO_DEPTH;
    guard  = 0;
    for (int i = 0; i < 3 * EXPRESS || (due_index.size() != 0 && guard < 400); i++) begin
      if (i < 3 * EXPRESS && i % (2 + (i / 6) % 3) == 0) begin
        int ahead = model_q[EGRESS_PORT][5].size();
        for (int k = 0; k < ADMIT_DELAY; k++) begin
          if (pend_valid[k] && pend_rec[k].express_mask[EGRESS_PORT]) ahead++;
        end
        due_index.push_back(ahead + 1);
        due_cycle.push_back(cycle);
        offer(make_frame(5, single));
      end else begin
        idle(1);
      end
      if (i >= 3 * EXPRESS) guard++;
      if (i < 3 * EXPRESS && int'(dut.fifo_level[COPY_RESERVED]) < lowest) begin
        lowest = int'(dut.fifo_level[COPY_RESERVED]);
      end
      while (due_index.size() != 0 && int'(dut.count_q[EGRESS_PORT][5]) >= due_index[0]) begin
        waited = int'(cycle - due_cycle.pop_front()) - ADMIT_DELAY;
        void'(due_index.pop_front());
        if (waited > worst) worst = waited;
      end
    end
    $display("case turns at one port: %0d class-5 copies at their heads within %0d cycles of delivery, limit %0d, reserved FIFO at %0d frames or more",
             EXPRESS, worst, TURN_LIMIT, lowest);
    if (due_index.size() != 0) fail("class-5 copy at a port that takes every pick never linked");
    if (lowest < FILLING_LEVEL) fail("reserved FIFO fell below its filling level");
    if (worst > TURN_LIMIT) fail("express copy at a port that takes every pick waited for class-7 copies");
    drain();
    sch_qm_pmac_mask = '0;
    idle(8);
  endtask

  // Every descriptor is taken with no dequeue, links stop, and all return.
  task automatic case_pool_exhaustion();
    logic [31:0] d;
    logic        e;
    int          linked;
    int          window;
    int          stalled;
    port_mask_t  bcast;

    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    bcast = '1;
    bcast[CPU_PORT] = 1'b0;
    linked = 0;
    window = 0;
    stalled = 0;
    // one copy linked every cycle while copies wait
    while (queued_total() < NUM_DESC + 3 * NUM_DEST) begin
      offer(make_frame($urandom_range(5), bcast));
      if (dut.u_free_list.free_regs_count > 64 && queued_total() > 64
          && dut.fifo_level[COPY_BULK] > 1) begin
        window++;
        linked += int'(dut.enq_a_q);
      end
    end
    for (int i = 0; i < 4 * FIFO_DEPTH * NUM_DEST && dut.u_free_list.free_regs_count != 0; i++) idle(1);
    idle(64);
    reg_access(1'b0, REG_FREE_DESC, '0, d, e);
    if (d != 0) fail($sformatf("free count %0d with the pool exhausted", d));
    for (int p = 0; p < NUM_DEST; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        reg_access(1'b0, REG_WINDOW + 16'(4 * (p * NUM_CLASSES + c)), '0, d, e);
        if (e) fail("count window error");
        if (int'(d) > model_q[p][c].size()) fail("queue count above model");
      end
    end
    stalled = int'(dut.fifo_level[COPY_BULK]);
    $display("case pool: links per cycle %0d/%0d, %0d frames waiting with the pool empty", linked, window, stalled);
    if (linked != window) fail("link rate below one copy a cycle");
    if (stalled == 0) fail("frames did not wait for descriptors");
    drain();
    reg_read_expect(REG_FREE_DESC, NUM_DESC, 32'hFFFF_FFFF);
    for (int p = 0; p < NUM_DEST; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        reg_read_expect(REG_WINDOW + 16'(4 * (p * NUM_CLASSES + c)), 32'h0, 32'hFFFF_FFFF);
      end
    end
    $display("case pool: free count back to %0d", NUM_DESC);
  endtask

  // A CPU queue holds more copies than its timestamp FIFO.
  task automatic case_timestamp_overflow();
    port_mask_t m;
    logic [31:0] d;
    logic        e;
    for (int p = 0; p < NUM_DEST; p++) req_enable[p] = 1'b0;
    m = '0;
    m[CPU_PORT] = 1'b1;
    for (int i = 0; i < TS_DEPTH + 6; i++) offer(make_frame(2, m));
    idle(20);
    reg_read_expect(REG_ERRORS, 32'h2, 32'h2);
    drain();
    reg_access(1'b1, REG_ERRORS, 32'h3, d, e);
    reg_read_expect(REG_ERRORS, 32'h0, 32'h3);
    $display("case timestamp FIFO: overflow flagged, %0d sideband words checked", metas_checked);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n              = 1'b0;
    cycle              = 0;
    next_valid         = 1'b0;
    next_rec           = '0;
    mgmt_qm_req        = '0;
    sch_qm_pmac_mask   = '0;
    priority_mask_model = 8'hC0;
    rule_quiet         = 0;
    copies_delivered   = 0;
    copies_linked      = 0;
    map_checks         = 0;
    foreach (copies_refused[f]) copies_refused[f] = 0;
    req_idle_max       = 0;
    allow_discard      = 1'b0;
    pad_checks         = 0;
    foreach (head_checks[a]) head_checks[a] = 0;
    foreach (rtag_checks[a]) rtag_checks[a] = 0;
    for (int p = 0; p < NUM_DEST; p++) begin
      req_wait[p]   = 0;
      req_enable[p] = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!qm_init_done) @(negedge clk);
    $display("init sweep: %0d cycles", cycle - 5);

    case_registers();
    case_edit_length();
    case_random(3000, 3, 1'b1);
    case_random(3000, 40, 1'b1);
    case_same_queue();
    case_room_and_priority();
    case_express_copies();
    case_express_flood();
    case_mask_change();
    case_mask_write_at_threshold();
    case_burst_ahead();
    case_reserved_under_flood(1'b0);
    case_reserved_under_flood(1'b1);
    case_express_behind_preempted();
    case_preempted_head_under_express();
    case_turns_at_one_port();
    case_timestamp_overflow();
    case_pool_exhaustion();
    case_random(2000, 0, 1'b0);

    reg_read_expect(REG_FREE_DESC, NUM_DESC, 32'hFFFF_FFFF);
    reg_read_expect(REG_ERRORS, 32'h0, 32'h3);
    reg_read_expect(REG_FIFO_LEVEL, 32'h0, 32'hFF_FFFF);
    $display("jobs checked %0d, CPU sideband checked %0d", jobs_checked, metas_checked);
    $display("head lengths checked per VLAN action %0d/%0d/%0d/%0d, %0d padded after a strip",
             head_checks[0], head_checks[1], head_checks[2], head_checks[3], pad_checks);
    foreach (head_checks[a]) begin
      if (head_checks[a] == 0) fail($sformatf("no head length checked for VLAN action %0d", a));
    end
    if (pad_checks == 0) fail("no padded head length checked");
    $display("descriptors checked per R-tag action keep/insert/strip %0d/%0d/%0d",
             rtag_checks[0], rtag_checks[1], rtag_checks[2]);
    foreach (rtag_checks[a]) begin
      if (rtag_checks[a] == 0) fail($sformatf("no descriptor checked with R-tag action %0d", a));
    end
    $display("PASS");
    $finish;
  end

endmodule
