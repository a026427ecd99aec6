// =============================================================================
// arn_tb_isolation_pkg.sv : reserved streams beside a flood and a policed stream
// =============================================================================

package arn_tb_isolation_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_ref_stream_pkg::*;
  import arn_ref_latency_pkg::*;
  import arn_ref_meter_window_pkg::*;
  import arn_ref_gate_shaper_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_stream_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers of the egress scheduler
  // ---------------------------------------------------------------------------
  localparam logic [23:0] SCH_SELECT_LEAD     = 24'h00C;
  localparam logic [23:0] SCH_GUARD_BAND      = 24'h010;
  localparam logic [23:0] SCH_ADMIN_GATE      = 24'h014;
  localparam logic [23:0] SCH_WIRE_OVERHEAD   = 24'h018;
  localparam logic [23:0] SCH_QUANTUM         = 24'h020;
  localparam logic [23:0] SCH_MAX_SDU         = 24'h060;
  localparam logic [23:0] SCH_CREDIT          = 24'h080;
  localparam logic [23:0] SCH_HI_CREDIT       = 24'h0E0;
  localparam logic [23:0] SCH_LO_CREDIT       = 24'h100;
  localparam logic [23:0] SCH_GATE_ENABLED    = 24'h200;
  localparam logic [23:0] SCH_CONFIG_CHANGE   = 24'h204;
  localparam logic [23:0] SCH_GATE_STATUS     = 24'h208;
  localparam logic [23:0] SCH_ADMIN_BASE_HIGH = 24'h210;
  localparam logic [23:0] SCH_ADMIN_BASE_LOW  = 24'h214;
  localparam logic [23:0] SCH_ADMIN_BASE_NS   = 24'h218;
  localparam logic [23:0] SCH_ADMIN_CYCLE     = 24'h21C;
  localparam logic [23:0] SCH_ADMIN_EXTENSION = 24'h220;
  localparam logic [23:0] SCH_ADMIN_LENGTH    = 24'h224;
  localparam logic [23:0] SCH_MIN_LATENCY     = 24'h260;
  localparam logic [23:0] SCH_LATENCY_SPREAD  = 24'h264;
  localparam logic [23:0] SCH_BYTE_TIME       = 24'h26C;
  localparam logic [23:0] SCH_OPEN_LEAD       = 24'h270;
  localparam logic [23:0] SCH_CURRENT_HIGH    = 24'h250;
  localparam logic [23:0] SCH_CURRENT_LOW     = 24'h254;
  localparam logic [23:0] SCH_CURRENT_NS      = 24'h258;
  localparam logic [23:0] SCH_ADMIN_ENTRY     = 24'h1000;

  // PTP time added per core cycle at the reset increment of the time base
  localparam real         PTP_STEP_NS         = 2.0 + 954437177.0 / 4294967296.0;

  // ---------------------------------------------------------------------------
  // Scoreboard that counts the copies of every queue
  // ---------------------------------------------------------------------------
  class arn_isolation_scoreboard extends arn_stream_scoreboard;
    longint created[NUM_DEST][NUM_CLASSES];

    function new(arn_ref_model ref_model, arn_ref_stream stream_model);
      super.new(ref_model, stream_model);
    endfunction

    virtual function void ingress_done(arn_frame item);
      int prior[NUM_DEST][NUM_CLASSES];
      foreach (expected[p, c]) prior[p][c] = expected[p][c].size();
      super.ingress_done(item);
      foreach (expected[p, c]) created[p][c] += longint'(expected[p][c].size() - prior[p][c]);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Byte spans of every classified frame at the egress pins
  // ---------------------------------------------------------------------------
  // A preempted frame gives one span per fragment, each ending at its
  // terminate. The class is found from the ingress port, which is the third
  // byte of the source address.
  class arn_isolation_pins extends arn_listener;
    arn_listener downstream;
    int          port;
    int          class_of_ingress[NUM_PORTS];
    longint      span_first_ps[$];
    longint      span_last_ps[$];
    int          span_class[$];

    function new(int egress, arn_listener next);
      port       = egress;
      downstream = next;
      foreach (class_of_ingress[p]) class_of_ingress[p] = -1;
    endfunction

    virtual function void ingress_done(arn_frame item);
      downstream.ingress_done(item);
    endfunction

    function void add_span(int tclass, longint first_ps, longint last_ps);
      span_first_ps.push_back(first_ps);
      span_last_ps.push_back(last_ps);
      span_class.push_back(tclass);
    endfunction

    virtual function void egress_frame(arn_observed item);
      if (item.port == port && item.data.size() > 8) begin
        int ingress;
        int tclass;
        ingress = item.data[8];
        tclass  = ingress < NUM_PORTS ? class_of_ingress[ingress] : -1;
        if (tclass >= 0) begin
          if (item.cuts.size() == 0 || item.fragment_end_ps.size() != item.cuts.size() + 1) begin
            add_span(tclass, item.start_ps, item.end_ps);
          end else begin
            foreach (item.fragment_end_ps[k]) begin
              int from_byte;
              int to_byte;
              from_byte = k == 0 ? 0 : item.cuts[k - 1];
              to_byte   = k < item.cuts.size() ? item.cuts[k] : item.data.size();
              add_span(tclass,
                       k == 0 ? item.start_ps :
                                item.fragment_end_ps[k] - longint'(to_byte - from_byte) * 800,
                       item.fragment_end_ps[k]);
            end
          end
        end
      end
      downstream.egress_frame(item);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // isolation: reserved streams beside a flood and a stream at ten times its
  // meter, against the bounds of the Egress Scheduler document, section 11
  // ---------------------------------------------------------------------------
  class arn_test_isolation extends arn_tb_stream_test;
    localparam int     EGRESS           = 2;
    localparam int     FLOOD_PORT       = 0;
    localparam int     METERED_PORT     = 1;
    localparam int     METERED_HANDLE   = 1;
    localparam int     METERED_INDEX    = 4;
    localparam int     METERED_CLASS    = 5;
    localparam int     METER            = 1;
    localparam int     METER_MBPS       = 200;
    localparam int     METER_CBS        = 3000;
    localparam longint METER_CIR        = longint'(real'(METER_MBPS) * 1.0e6 / 8.0 / 450.0e6 *
                                                   16777216.0);
    localparam int     METERED_SMALLEST = 256;
    localparam int     PHASES           = 3;
    localparam longint PHASE_PS         = 60_000_000;

    // Meter time of a frame less its last byte at the pins, within this many
    // cycles of a common offset
    localparam real    METER_JITTER     = 16.0;

    // Gate list of the egress port: class 4 alone in its window
    localparam longint CYCLE_NS         = 20_000;
    localparam longint WINDOW_NS        = 4_000;
    localparam int     SCHEDULED_CLASS  = 4;
    localparam int     GUARD_BAND       = 32;
    localparam int     STRICT_CLASS     = 7;

    // A jumbo flood frame waits up to 7.4 us ahead of the window and 4 us in
    // it, so the drain takes longer quiet spells for an end
    localparam int     DRAIN_QUIET      = 12_000;

    // The dynamic threshold holds each queue to 1/64 of the free pool, so
    // that the flood is refused within one phase
    localparam logic [3:0] THRESHOLD    = 4'hA;
    localparam logic [7:0] PREEMPTABLE  = 8'h0F;

    // Residence limit of an express frame (test plan, section 4)
    localparam real    RESIDENCE_NS     = 120.0 * CORE_PERIOD_PS / 1000.0 + 143.0 * 0.8;

    typedef struct {
      string name;
      int    handle;
      int    port;
      int    index;
      int    tclass;
      int    size;
      int    period_ns;
      int    phase_mask;
    } reserved_t;

    // The strict class is open throughout only with the gate list stopped
    typedef struct {
      string name;
      bit    mixed;
      bit    preemption;
      bit    gated;
    } phase_t;

    reserved_t        reserved[$];
    phase_t           phases[PHASES];
    bit               preemption;
    int               class_sdu[NUM_CLASSES];
    int               class_mbps[NUM_CLASSES];
    real              burst[NUM_CLASSES];
    arn_latency_terms terms;
    arn_meter_window  plan;
    arn_isolation_pins pins;
    string            target;

    // PTP time of a simulation time at the egress port
    longint           anchor_ps;
    real              anchor_ns;
    real              anchor_tolerance_ns;
    longint           base_ns;
    longint           gates_stopped_ps;

    // Every bound less this many ns, and every closed time at the pins this
    // many ns longer at each end, to show that the checks can fail
    real              bound_less_ns;
    real              closed_more_ns;

    // Frames sent, by stream row and phase
    arn_frame         reserved_frames[int][PHASES][$];
    arn_frame         metered_frames[$];
    window_color_e    judged[$];
    int               planned_color[int unsigned];
    int               metered_size[int unsigned];

    function new(arn_tb_env test_env, bit preemptable_flood);
      arn_isolation_scoreboard board;
      super.new(test_env, 2_500_000);
      preemption     = preemptable_flood;
      target         = preemptable_flood ? "make top-default.isolation_preempt" :
                                           "make top-default.isolation";
      board          = new(env.model, streams);
      stream_board   = board;
      env.scoreboard = board;
      scoreboard     = board;
      pins = new(EGRESS, board);
      foreach (env.drivers[p]) begin
        env.drivers[p].listener  = board;
        env.monitors[p].listener = p == EGRESS ? pins : board;
      end
      env.cpu_master.listener = board;
      env.cpu_slave.listener  = board;
      terms = new();
    endfunction

    task sch_write(logic [23:0] offset, logic [31:0] value);
      env.write(SCH_BASE + 24'(EGRESS) * PORT_STRIDE + offset, value);
    endtask

    task sch_read(logic [23:0] offset, output logic [31:0] value);
      env.read(SCH_BASE + 24'(EGRESS) * PORT_STRIDE + offset, value);
    endtask

    // -------------------------------------------------------------------------
    // Configuration of the egress port
    // -------------------------------------------------------------------------
    // Every term of the bounds is written, so that the model holds the
    // configured values and not the design's.
    task configure_port();
      class_sdu  = '{9212, 9212, 9212, 9212, 124, 1514, 508, 9222};
      class_mbps = '{0, 0, 0, 0, 0, 1500, 1000, 0};
      sch_write(SCH_SELECT_LEAD, 192);
      sch_write(SCH_WIRE_OVERHEAD, 24);
      sch_write(SCH_BYTE_TIME, 32'h0000_CCCD);
      sch_write(SCH_MIN_LATENCY, 80);
      sch_write(SCH_LATENCY_SPREAD, 64);
      sch_write(SCH_OPEN_LEAD, 16);
      sch_write(SCH_GUARD_BAND, GUARD_BAND);
      foreach (class_sdu[c]) sch_write(SCH_MAX_SDU + 24'(4 * c), class_sdu[c]);
      foreach (class_mbps[c]) begin
        if (class_mbps[c] > 0) set_credit_class(EGRESS, c, class_mbps[c]);
      end

      terms.residence_ns   = RESIDENCE_NS;
      terms.byte_ns        = 52429.0 / 65536.0;
      terms.wire_overhead  = 24.0;
      terms.select_lead    = 192.0;
      terms.line_rate      = 10.0;
      terms.core_period_ns = CORE_PERIOD_PS / 1000.0;
      terms.min_latency_ns = 80.0;
      terms.spread_ns      = 64.0;
      terms.open_lead_ns   = 16.0;
      terms.guard_band     = real'(GUARD_BAND);
    endtask

    // Idle slope in bits/ns as the register holds it
    function real slope(int tclass);
      return terms.slope_of(longint'(real'(class_mbps[tclass]) * 1.0e6 / 450.0e6 * 65536.0));
    endfunction

    // Class 4 alone for WINDOW_NS, then every other class
    task start_gate_list();
      longint      seconds;
      longint      nanoseconds;
      logic [31:0] status;
      int          polls;
      sch_write(SCH_ADMIN_ENTRY + 24'h0, 32'h10);
      sch_write(SCH_ADMIN_ENTRY + 24'h4, 32'(WINDOW_NS));
      sch_write(SCH_ADMIN_ENTRY + 24'h8, 32'hEF);
      sch_write(SCH_ADMIN_ENTRY + 24'hC, 32'(CYCLE_NS - WINDOW_NS));
      sch_write(SCH_ADMIN_LENGTH, 2);
      sch_write(SCH_ADMIN_CYCLE, 32'(CYCLE_NS));
      sch_write(SCH_ADMIN_EXTENSION, 0);
      read_time(seconds, nanoseconds);
      base_ns = seconds * 1_000_000_000 + nanoseconds + 30_000;
      sch_write(SCH_ADMIN_BASE_HIGH, 32'((base_ns / 1_000_000_000) >> 32));
      sch_write(SCH_ADMIN_BASE_LOW, 32'(base_ns / 1_000_000_000));
      sch_write(SCH_ADMIN_BASE_NS, 32'(base_ns % 1_000_000_000));
      sch_write(SCH_GATE_ENABLED, 1);
      sch_write(SCH_CONFIG_CHANGE, 1);
      polls = 0;
      do begin
        sch_read(SCH_GATE_STATUS, status);
        polls++;
      end while (status[1] && polls < 200);
      check(!status[1] && status[0], $sformatf("gate list commit not pending (GATE_STATUS %02h)",
                                                status[4:0]));

      // the list runs from its base time
      env.wait_cycles(int'(40_000_000 / CORE_PERIOD_PS));
      sch_read(SCH_GATE_STATUS, status);
      check(status[2] && !status[0], $sformatf("gate list not running 10 us after its base time (GATE_STATUS %02h)",
                                               status[4:0]));
    endtask

    // The scheduler captures CURRENT_TIME within the read, so the middle of
    // the read is taken and half its length is tolerance.
    task anchor_time();
      logic [31:0] high;
      logic [31:0] low;
      logic [31:0] nanoseconds;
      longint      before_ps;
      longint      after_ps;
      before_ps = $time;
      sch_read(SCH_CURRENT_HIGH, high);
      after_ps  = $time;
      sch_read(SCH_CURRENT_LOW, low);
      sch_read(SCH_CURRENT_NS, nanoseconds);
      anchor_ps           = (before_ps + after_ps) / 2;
      anchor_ns           = real'((longint'(high[15:0]) << 32 | longint'(low)) * 1_000_000_000 +
                                  longint'(nanoseconds[29:0]));
      anchor_tolerance_ns = real'(after_ps - before_ps) / 2000.0 + PTP_STEP_NS;
    endtask

    function real ptp_of(longint time_ps);
      return anchor_ns + real'(time_ps - anchor_ps) / 1000.0 * (PTP_STEP_NS * 1000.0 / CORE_PERIOD_PS);
    endfunction

    // -------------------------------------------------------------------------
    // Gates at the pins while the list runs
    // -------------------------------------------------------------------------
    // A byte of class c at time t is allowed when the gate of c is open at
    // some time in [t - LATENCY_SPREAD, t]. Class 4 is closed outside its
    // window and every other class inside it.
    task check_windows();
      int  spans[NUM_CLASSES];
      int  crossing;
      real least_close_ns;
      real least_open_ns;
      least_close_ns = 1.0e18;
      least_open_ns  = 1.0e18;
      crossing       = 0;
      foreach (spans[c]) spans[c] = 0;
      foreach (pins.span_class[k]) begin
        real    first_ns;
        real    last_ns;
        int     tclass;
        longint cycle;
        if (pins.span_last_ps[k] >= gates_stopped_ps) continue;
        first_ns = ptp_of(pins.span_first_ps[k]);
        last_ns  = ptp_of(pins.span_last_ps[k]);
        if (first_ns < real'(base_ns)) continue;
        tclass = pins.span_class[k];
        spans[tclass]++;
        cycle = longint'((first_ns - real'(base_ns)) / real'(CYCLE_NS));
        for (longint n = cycle - 1; n <= cycle + 1 + longint'((last_ns - first_ns) / CYCLE_NS); n++) begin
          real closed_from;
          real closed_until;
          real overlap;
          if (n < 0) continue;
          if (tclass == SCHEDULED_CLASS) begin
            closed_from  = real'(base_ns + n * CYCLE_NS + WINDOW_NS) + terms.spread_ns;
            closed_until = real'(base_ns + (n + 1) * CYCLE_NS);
          end else begin
            closed_from  = real'(base_ns + n * CYCLE_NS) + terms.spread_ns;
            closed_until = real'(base_ns + n * CYCLE_NS + WINDOW_NS);
          end
          closed_from  -= closed_more_ns;
          closed_until += closed_more_ns;
          if (last_ns <= closed_from) begin
            if (closed_from - last_ns < least_close_ns) least_close_ns = closed_from - last_ns;
          end else if (first_ns >= closed_until) begin
            if (first_ns - closed_until < least_open_ns) least_open_ns = first_ns - closed_until;
          end
          overlap = (last_ns < closed_until ? last_ns : closed_until) -
                    (first_ns > closed_from ? first_ns : closed_from);
          if (overlap > anchor_tolerance_ns) begin
            crossing++;
            if (crossing <= 10) begin
              env.error($sformatf("class %0d bytes at %0.1f to %0.1f ns cross its closed gate (%0.1f to %0.1f ns) by %0.1f ns",
                                  tclass, first_ns, last_ns,
                                  closed_from - terms.spread_ns + closed_more_ns,
                                  closed_until - closed_more_ns, overlap));
            end
          end
        end
      end
      $display("FIGURE %s pins during the gate list: %0d class 0, %0d class 4, %0d class 5 and %0d class 6 spans, %0d crossing a closed gate, least slack %0.1f ns before a close and %0.1f ns after an opening, tolerance %0.1f ns (%s)",
               preemption ? "isolation_preempt" : "isolation", spans[0], spans[SCHEDULED_CLASS],
               spans[5], spans[6], crossing, least_close_ns, least_open_ns, anchor_tolerance_ns,
               target);
      check(spans[0] > 0 && spans[SCHEDULED_CLASS] > 0 && spans[5] > 0 && spans[6] > 0,
            "a class was not seen at the pins while the gate list ran");
      check(crossing == 0, $sformatf("%0d spans at the pins cross a closed gate", crossing));
    endtask

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    function int flood_size(bit mixed);
      int pick;
      if (!mixed) return 64;
      pick = $urandom_range(0, 7);
      if (pick < 2) return 64;
      if (pick == 2) return 1518;
      if (pick == 3) return MAX_FRAME;
      return $urandom_range(65, MAX_FRAME - 1);
    endfunction

    // Broadcast from the flood port at line rate
    function void queue_flood(longint until_ps, bit mixed);
      longint wire_ps;
      wire_ps = $time;
      while (wire_ps < until_ps) begin
        arn_frame item;
        int       size;
        size              = flood_size(mixed);
        item              = build_frame(48'hFFFF_FFFF_FFFF, station(FLOOD_PORT, 0), size);
        item.ingress_port = FLOOD_PORT;
        item.ready_ps     = $time;
        env.send(item);
        wire_ps += longint'(size + 20) * 800;
      end
    endfunction

    function real cycle_of(longint time_ps);
      return real'(time_ps) / CORE_PERIOD_PS;
    endfunction

    // Metered stream at ten times its meter. Each size is chosen so that the
    // colour is decided over every time at which its last byte may arrive.
    function void queue_metered(longint from_ps, longint until_ps);
      longint ready_ps;
      ready_ps = from_ps;
      while (ready_ps < until_ps) begin
        int              size;
        window_color_e   color;
        real             low;
        real             high;
        arn_frame        item;
        arn_meter_window twin;
        color = WINDOW_UNDECIDED;
        for (int attempt = 0; attempt < 64 && color == WINDOW_UNDECIDED; attempt++) begin
          size  = $urandom_range(0, 3) == 0 ? 1518 : $urandom_range(METERED_SMALLEST, 1518);
          low   = cycle_of(ready_ps + longint'(size + 8) * 800 - 6400) - METER_JITTER;
          high  = cycle_of(ready_ps + longint'(size + 8 + 40) * 800 + 6400) + METER_JITTER;
          twin  = plan.clone();
          color = twin.charge(size, low, high);
        end
        if (color == WINDOW_UNDECIDED) begin
          env.error("metered stream: no frame size found whose colour is decided");
          return;
        end
        plan = twin;
        item = stream_frame(METERED_PORT, station(EGRESS, METERED_INDEX), size, METERED_CLASS,
                            ready_ps);
        planned_color[item.id] = color;
        metered_size[item.id]  = size;
        metered_frames.push_back(item);
        env.send(item);
        ready_ps += longint'(size) * 8_000_000 / (10 * METER_MBPS);
      end
    endfunction

    function void queue_reserved(int phase, longint from_ps, longint until_ps);
      foreach (reserved[i]) begin
        if (!reserved[i].phase_mask[phase]) continue;
        for (longint t = from_ps + longint'($urandom_range(0, reserved[i].period_ns)) * 1000;
             t < until_ps; t += longint'(reserved[i].period_ns) * 1000) begin
          arn_frame item;
          item = stream_frame(reserved[i].port, station(EGRESS, reserved[i].index),
                              reserved[i].size, reserved[i].tclass, t);
          reserved_frames[i][phase].push_back(item);
          env.send(item);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Bounds of section 11
    // -------------------------------------------------------------------------
    function int largest_sdu_below(int tclass, bit express_only, logic [7:0] preemptable);
      int largest;
      largest = 0;
      for (int c = 0; c < tclass; c++) begin
        if (express_only && preemptable[c]) continue;
        if (class_sdu[c] > largest) largest = class_sdu[c];
      end
      return largest;
    endfunction

    // Frames of a class that can be queued ahead, from its reservation
    task set_bursts();
      foreach (reserved[i]) begin
        real head;
        head = real'(reserved[i].size - 8);
        case (reserved[i].tclass)
          SCHEDULED_CLASS: begin
            burst[reserved[i].tclass] = real'((CYCLE_NS + reserved[i].period_ns - 1) /
                                              reserved[i].period_ns) * terms.wire_bytes(head);
          end
          METERED_CLASS: begin
            burst[reserved[i].tclass] = terms.wire_bytes(head) + real'(METER_CBS) *
                                        real'(METERED_SMALLEST + 16) / real'(METERED_SMALLEST);
          end
          default: burst[reserved[i].tclass] = terms.wire_bytes(head);
        endcase
      end
    endtask

    // A credit-based class in a phase with the gate list meets the closed
    // times of its gate, which are the window of the scheduled class
    function real bound_of(int row, bit preemption, bit gated, output real interfering);
      reserved_t  stream;
      logic [7:0] preemptable;
      real        head;
      real        hi_credit;
      real        closed_ns;
      stream      = reserved[row];
      head        = real'(stream.size - 8);
      preemptable = preemption ? PREEMPTABLE : 8'h00;
      interfering = terms.interference(
          real'(largest_sdu_below(stream.tclass, 0, preemptable)), preemption,
          real'(largest_sdu_below(stream.tclass, 1, preemptable)));
      if (stream.tclass == SCHEDULED_CLASS) begin
        return terms.scheduled_bound(real'(CYCLE_NS), real'(WINDOW_NS), head,
                                     burst[stream.tclass]);
      end
      if (stream.tclass == STRICT_CLASS) return terms.strict_bound(interfering, burst[STRICT_CLASS]);
      hi_credit = hi_credit_of(row, interfering);
      closed_ns = gated ? real'(WINDOW_NS) : 0.0;
      return terms.credit_bound(hi_credit, burst[stream.tclass], slope(stream.tclass), closed_ns,
                                real'(CYCLE_NS - WINDOW_NS), real'(class_sdu[stream.tclass]));
    endfunction

    function real hi_credit_of(int row, real interfering);
      if (reserved[row].tclass == 6) return terms.top_hi_credit(slope(6), interfering);
      return terms.lower_hi_credit(slope(reserved[row].tclass), interfering, slope(6),
                                   real'(class_sdu[6]));
    endfunction

    function void insert_in_order(ref arn_frame frames[$], input arn_frame item);
      int at;
      at = frames.size();
      while (at > 0 && frames[at - 1].last_byte_ps > item.last_byte_ps) at--;
      frames.insert(at, item);
    endfunction

    // The arrivals of every credit-based class stay within its burst at its
    // idle slope, and the scheduled class brings at most its burst a cycle
    task check_reservations();
      foreach (reserved[i]) begin
        int       tclass;
        arn_frame arrivals[$];
        tclass = reserved[i].tclass;
        for (int phase = 0; phase < PHASES; phase++) begin
          arn_frame frames[$];
          frames = reserved_frames[i][phase];
          foreach (frames[k]) arrivals.push_back(frames[k]);
        end
        if (tclass == METERED_CLASS) begin
          foreach (metered_frames[k]) begin
            if (judged[k] == WINDOW_GREEN) insert_in_order(arrivals, metered_frames[k]);
          end
        end

        // Frames of the strict class within its bound, and of the scheduled
        // class within a cycle
        if (tclass == SCHEDULED_CLASS || tclass == STRICT_CLASS) begin
          int  most;
          int  first;
          real interfering;
          real span_ns;
          most    = 0;
          first   = 0;
          span_ns = tclass == STRICT_CLASS ? bound_of(i, preemption, 0, interfering) :
                                             real'(CYCLE_NS);
          foreach (arrivals[k]) begin
            while (real'(arrivals[k].last_byte_ps - arrivals[first].last_byte_ps) >= span_ns * 1000.0) begin
              first++;
            end
            if (k - first + 1 > most) most = k - first + 1;
          end
          check(real'(most) * terms.wire_bytes(real'(reserved[i].size - 8)) <= burst[tclass],
                $sformatf("class %0d brought %0d frames within %.0f ns, above its burst of %.0f bytes",
                          tclass, most, span_ns, burst[tclass]));
        end else begin
          arn_arrival_curve curve;
          curve = new(slope(tclass));
          foreach (arrivals[k]) begin
            curve.add(real'(arrivals[k].last_byte_ps) / 1000.0,
                      terms.wire_bytes(real'(arrivals[k].data.size() - 4)));
          end
          $display("isolation: class %0d arrivals need a burst of %.0f bytes at %.3f bits/ns, reserved %.0f bytes",
                   tclass, curve.worst_burst, slope(tclass), burst[tclass]);
          check(curve.worst_burst <= burst[tclass],
                $sformatf("class %0d arrivals need a burst of %.0f bytes, above the %.0f reserved",
                          tclass, curve.worst_burst, burst[tclass]));
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Run
    // -------------------------------------------------------------------------
    virtual task run();
      verify_status_e  status;
      arn_meter_window judge;
      int              wrong;
      longint         drops[NUM_DEST][NUM_CLASSES];
      longint         flood_lost;
      int             seen_green;
      int             seen_red;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(EGRESS, 1, 5);

      phases[0] = '{preemption ? "preemptable 64-byte flood" : "64-byte flood", 0, preemption, 1};
      phases[1] = '{preemption ? "preemptable mixed flood" : "mixed flood", 1, preemption, 1};
      phases[2] = '{preemption ? "preemptable mixed flood, gates open" : "mixed flood, gates open",
                    1, preemption, 0};
      if ($value$plusargs("isolation_bound_less_ns=%f", bound_less_ns)) begin
        $display("isolation: every bound reduced by %.1f ns", bound_less_ns);
      end
      if ($value$plusargs("isolation_closed_more_ns=%f", closed_more_ns)) begin
        $display("isolation: every closed time at the pins %.1f ns longer at each end",
                 closed_more_ns);
      end

      // Reserved streams, highest class first. The strict class sends only
      // while the gates are open, because Annex L puts no strict class above
      // the credit-based ones.
      reserved.push_back('{"class 7 strict, highest priority", 5, 5, 5, STRICT_CLASS, 256, 10_000,
                           3'b100});
      reserved.push_back('{"class 6 credit-based, 1,000 Mb/s", 3, 4, 2, 6, 512, 5_300, 3'b011});
      reserved.push_back('{"class 5 credit-based, 1,500 Mb/s, shared with the metered stream",
                           2, 3, 1, 5, 256, 3_100, 3'b011});
      reserved.push_back('{"class 4 scheduled, 4-us window in 20 us", 4, 6, 3, SCHEDULED_CLASS,
                           128, 2_437, 3'b011});
      pins.class_of_ingress[FLOOD_PORT]   = 0;
      pins.class_of_ingress[METERED_PORT] = METERED_CLASS;
      foreach (reserved[i]) begin
        pins.class_of_ingress[reserved[i].port] = reserved[i].tclass;
        insert_stream(1, station(EGRESS, reserved[i].index), reserved[i].handle);
        set_filter(reserved[i].handle, -1, -1, 0, 0);
      end
      insert_stream(1, station(EGRESS, METERED_INDEX), METERED_HANDLE);
      set_filter(METERED_HANDLE, -1, METER, 0, 0);
      commit_streams();

      configure_port();
      set_bursts();
      foreach (reserved[i]) begin
        if (reserved[i].tclass == SCHEDULED_CLASS) begin
          check(terms.window_holds(real'(WINDOW_NS), real'(reserved[i].size - 8),
                                   burst[SCHEDULED_CLASS]),
                "the burst of the scheduled class does not fit its window");
        end
      end

      // Reservations hold the reserved frames and the metered burst
      env.settings.set_queue_reserve(8 * EGRESS + STRICT_CLASS, 64, 16);
      env.settings.set_queue_reserve(8 * EGRESS + 6, 128, 16);
      env.settings.set_queue_reserve(8 * EGRESS + 5, 2 * (1518 / 32 + 1) + METER_CBS / 32 + 96, 64);
      env.settings.set_queue_reserve(8 * EGRESS + 4, 64, 16);

      // Flood classes preemptable behind express reserved classes
      if (preemption) begin
        env.monitors[EGRESS].answer_verify = 1;
        env.settings.set_preemption(EGRESS, 1, 0);
        env.settings.wait_verify(EGRESS, VERIFY_SUCCEEDED, 200_000, status);
        check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s", EGRESS,
                                                    status.name()));
        env.settings.set_pmac_mask(EGRESS, PREEMPTABLE);
      end
      start_gate_list();
      anchor_time();
      gates_stopped_ps = 64'h7FFF_FFFF_FFFF_FFFF;

      // The stream model leaves the metered frames to the window model
      set_meter(METER, METER_CIR, METER_CBS, 0, 0, 0, 0, 0, 0, 0);
      plan = new(METER_CIR, METER_CBS);

      env.write(BM_THRESHOLD_SHIFT, 32'(THRESHOLD));

      // Only the flood may lose copies
      scoreboard.lossy_port[FLOOD_PORT] = 1;
      for (int phase = 0; phase < PHASES; phase++) begin
        longint start_ps;
        if (!phases[phase].gated && gates_stopped_ps > $time) begin
          gates_stopped_ps = $time;
          sch_write(SCH_GATE_ENABLED, 0);
        end
        start_ps = $time;
        $display("isolation: %s from %0t", phases[phase].name, start_ps);
        queue_flood(start_ps + PHASE_PS, phases[phase].mixed);
        if (phases[phase].gated) queue_metered(start_ps, start_ps + PHASE_PS);
        queue_reserved(phase, start_ps, start_ps + PHASE_PS);
        while ($time < start_ps + PHASE_PS) env.wait_cycles(1000);
        env.drain(800_000, DRAIN_QUIET);
      end

      // Colour of every metered frame from its last byte at the pins
      judge = new(METER_CIR, METER_CBS);
      foreach (metered_frames[k]) begin
        real estimate;
        estimate = cycle_of(metered_frames[k].last_byte_ps);
        judged.push_back(judge.charge(metered_size[metered_frames[k].id],
                                      estimate - METER_JITTER, estimate + METER_JITTER));
      end

      // Latency of every reserved frame against its bound
      foreach (reserved[i]) begin
        for (int phase = 0; phase < PHASES; phase++) begin
          real      bound_ns;
          real      interfering;
          real      worst_ns;
          int       lost;
          arn_frame frames[$];
          if (!reserved[i].phase_mask[phase]) continue;
          bound_ns = bound_of(i, phases[phase].preemption, phases[phase].gated, interfering) -
                     bound_less_ns;
          if (reserved[i].tclass != STRICT_CLASS && reserved[i].tclass != SCHEDULED_CLASS &&
              phases[phase].gated) begin
            real hi_credit;
            real largest;
            hi_credit = hi_credit_of(i, interfering);
            largest   = real'(class_sdu[reserved[i].tclass]);
            check(terms.usable_open_ns(WINDOW_NS, CYCLE_NS - WINDOW_NS, largest) > 0.0,
                  $sformatf("class %0d has no open time left between its closed times",
                            reserved[i].tclass));
            $display("isolation: class %0d in the %s: G %0d ns, O %0d ns, G' %.1f ns, X %.1f ns, N %0d",
                     reserved[i].tclass, phases[phase].name, WINDOW_NS, CYCLE_NS - WINDOW_NS,
                     terms.stretched_closed_ns(WINDOW_NS, largest),
                     terms.credit_service_ns(hi_credit, burst[reserved[i].tclass],
                                             slope(reserved[i].tclass)),
                     terms.closed_times_met(hi_credit, burst[reserved[i].tclass],
                                            slope(reserved[i].tclass), WINDOW_NS,
                                            CYCLE_NS - WINDOW_NS, largest));
          end
          worst_ns = 0.0;
          lost     = 0;
          frames   = reserved_frames[i][phase];
          foreach (frames[k]) begin
            arn_frame item;
            real      latency_ns;
            item = frames[k];
            if (item.egress_start_ps == 0) begin
              lost++;
              continue;
            end
            latency_ns = real'(item.egress_start_ps - item.last_byte_ps) / 1000.0;
            if (latency_ns > worst_ns) worst_ns = latency_ns;
          end
          $display("FIGURE %s %s, stream %0d (%s): worst latency %.1f ns over %0d frames, %0d lost, bound %.1f ns with I = %.0f bytes, slack %.1f ns (%s)",
                   preemption ? "isolation_preempt" : "isolation", phases[phase].name,
                   reserved[i].handle, reserved[i].name, worst_ns, frames.size(), lost, bound_ns,
                   interfering, bound_ns - worst_ns, target);
          check(frames.size() > 0,
                $sformatf("stream %0d sent no frame in the %s", reserved[i].handle,
                          phases[phase].name));
          check(lost == 0, $sformatf("stream %0d lost %0d frames in the %s", reserved[i].handle,
                                     lost, phases[phase].name));
          check(worst_ns <= bound_ns,
                $sformatf("stream %0d worst latency %.1f ns in the %s exceeds its bound of %.1f ns",
                          reserved[i].handle, worst_ns, phases[phase].name, bound_ns));
        end
      end
      check_reservations();
      check_windows();

      // Metered stream: green frames out and red ones dropped
      seen_green = 0;
      seen_red   = 0;
      wrong      = 0;
      foreach (metered_frames[k]) begin
        bit out;
        out = metered_frames[k].egress_start_ps != 0;
        if (out) seen_green++;
        else seen_red++;
        if (judged[k] != WINDOW_UNDECIDED && out != (judged[k] == WINDOW_GREEN)) begin
          wrong++;
          if (wrong <= 10) begin
            env.error($sformatf("metered frame %0d of %0d bytes %s, model %s", k,
                                metered_size[metered_frames[k].id], out ? "sent" : "dropped",
                                judged[k].name()));
          end
        end
      end
      $display("FIGURE %s metered stream: %0d frames at ten times the meter, model %0d green %0d red (%0d planned green), seen %0d sent %0d dropped, %0d undecided (%s)",
               preemption ? "isolation_preempt" : "isolation", metered_frames.size(), judge.green, judge.red, count_planned(WINDOW_GREEN),
               seen_green, seen_red, judge.undecided, target);
      check(judge.undecided == 0, $sformatf("%0d metered frames whose colour the frame times leave open",
                                            judge.undecided));
      check(wrong == 0, $sformatf("%0d metered frames against the model's colour", wrong));
      check(judge.red > 0 && judge.green > 0, "the metered stream did not give both colours");
      streams.set_counter(METERED_HANDLE, STREAM_RED, judge.red);
      streams.rx_filter[METERED_PORT] += judge.red;
      foreach (metered_frames[k]) begin
        if (judged[k] == WINDOW_RED) begin
          model.counts[METERED_PORT].rx_frames--;
          model.counts[METERED_PORT].rx_bytes -= metered_size[metered_frames[k].id];
        end
      end
      scoreboard.final_check();
      check_stream_counters();
      env.check_counters();

      // Every copy missing at the pins is counted in QUEUE_DROP of its queue
      flood_lost = 0;
      for (int p = 0; p < NUM_DEST; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          arn_isolation_scoreboard board;
          longint                  missing;
          void'($cast(board, stream_board));
          env.read_counter(p, STAT_QUEUE_DROP + c, drops[p][c]);
          missing = board.created[p][c] - longint'(model.tclass_tx[p][c]);
          if (p == EGRESS && c == METERED_CLASS) missing -= longint'(judge.red);
          flood_lost += missing;
          check(drops[p][c] == missing,
                $sformatf("port %0d class %0d QUEUE_DROP is %0d, %0d copies never left", p, c,
                          drops[p][c], missing));
        end
      end
      $display("FIGURE %s flood: %0d copies refused at admission, %0d of them at port %0d class 0, all counted (%s)",
               preemption ? "isolation_preempt" : "isolation", flood_lost, drops[EGRESS][0],
               EGRESS, target);
      check(drops[EGRESS][0] > 0, "the flood never filled the queue of the egress port");
      for (int c = 1; c < NUM_CLASSES; c++) begin
        check(drops[EGRESS][c] == 0, $sformatf("port %0d class %0d refused %0d copies", EGRESS, c,
                                               drops[EGRESS][c]));
      end
      sch_write(SCH_GATE_ENABLED, 0);
    endtask

    function int count_planned(window_color_e color);
      int total;
      total = 0;
      foreach (planned_color[id]) if (planned_color[id] == color) total++;
      return total;
    endfunction
  endclass


  // ---------------------------------------------------------------------------
  // shaper_shares: strict, credit-based and DWRR classes released together,
  // against the order of picks of the shaper model
  // ---------------------------------------------------------------------------
  // Every frame waits behind a closed ADMIN_GATE until all are queued, so the
  // order of transmissions follows from the rules of selection alone. Class 7
  // is strict, class 5 credit-based and classes 2 and 1 share by DWRR. The
  // queues are released twice, with two settings of idle slope and loCredit.
  // Each idle slope keeps every tested credit at least 30 cycles of slope
  // from 0, so pipeline offsets of a few cycles cannot change a decision.
  class arn_test_shaper_shares extends arn_tb_gate_tests_pkg::arn_test_gate_guard_swap;
    localparam int     FRAME_SIZE     = 1000;
    localparam int     HEAD_LENGTH    = FRAME_SIZE - 4;
    localparam int     WIRE_OVERHEAD  = 40;
    localparam longint HI_CREDIT      = 20_000;
    localparam int     QUANTUM_UPPER  = 3_000;
    localparam int     QUANTUM_LOWER  = 1_000;
    localparam real    LEAST_MARGIN   = 30.0;
    localparam real    SPREAD_NS      = 64.0;
    localparam int     CREDIT_READS   = 120;

    // Earliest and latest time from a pick to its first byte at the pins,
    // from the Egress Scheduler document, section 6.2
    localparam real    PICK_EARLIEST_NS = 16.0;
    localparam real    PICK_LATEST_NS   = 144.0;

    int          classes[4]  = '{7, 5, 2, 1};
    int          counts[4];
    int          ingress[4];
    string       label;
    longint      idle_slope;
    longint      lo_credit;
    longint      read_before_ps[$];
    longint      read_after_ps[$];
    int          read_value[$];
    bit          reading;

    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    function arn_ref_shaper_sequence model_of(int first_best_effort);
      arn_ref_shaper_sequence model;
      model                   = new();
      model.line_rate         = 64'h2C71C;
      model.select_lead       = 192;
      model.wire_overhead     = WIRE_OVERHEAD;
      model.mode[5]           = arn_ref_shaper_sequence::CREDIT;
      model.mode[2]           = arn_ref_shaper_sequence::BEST_EFFORT;
      model.mode[1]           = arn_ref_shaper_sequence::BEST_EFFORT;
      model.idle_slope[5]     = idle_slope;
      model.hi_credit[5]      = HI_CREDIT;
      model.lo_credit[5]      = lo_credit;
      model.quantum[2]        = QUANTUM_UPPER;
      model.quantum[1]        = QUANTUM_LOWER;
      model.traced_class      = 5;
      model.first_best_effort = first_best_effort;
      foreach (classes[i]) begin
        repeat (counts[i]) model.heads[classes[i]].push_back(HEAD_LENGTH);
      end
      model.run(400_000);
      return model;
    endfunction

    task read_credits();
      while (reading && read_value.size() < CREDIT_READS) begin
        logic [31:0] value;
        longint      before_ps;
        before_ps = $time;
        read_sch(SCH_CREDIT + 24'(4 * 5), value);
        read_before_ps.push_back(before_ps);
        read_after_ps.push_back($time);
        read_value.push_back(int'($signed(value)));
        env.wait_cycles($urandom_range(300, 1500));
      end
    endtask

    // One release of every queue
    task release_queues();
      arn_ref_shaper_sequence model;
      arn_ref_shaper_sequence alternative;
      logic [31:0]            value;
      longint                 drops;
      longint                 offset_least_ps;
      longint                 offset_most_ps;
      longint                 earliest_ps;
      int                     first_best_effort;
      int                     mismatch;
      int                     backlog_end;
      int                     total;
      int                     at_hi;
      int                     credit_errors;
      real                    duration_ns;
      real                    model_ns;

      write_sch(SCH_IDLE_SLOPE + 24'(4 * 5), 32'(idle_slope));
      write_sch(SCH_LO_CREDIT + 24'(4 * 5), 32'(lo_credit));
      write_sch(SCH_ADMIN_GATE, 0);
      read_before_ps.delete();
      read_after_ps.delete();
      read_value.delete();

      // All frames queued
      total = 0;
      foreach (classes[i]) begin
        for (int k = 0; k < counts[i]; k++) void'(send_one(ingress[i], FRAME_SIZE, 0));
        total += counts[i];
      end
      // The last frame reaches its queue within a microsecond of its last
      // byte, so 2,000 cycles after the drivers finish leave ample margin.
      while (!env.ingress_idle()) env.wait_cycles(16);
      env.wait_cycles(2_000);
      env.read_queue_drops(drops);
      check(drops == 0, $sformatf("%0d frames refused while the gates were closed", drops));
      read_sch(SCH_CREDIT + 24'(4 * 5), value);
      check(value == 0, $sformatf("class 5 credit %0d before the gates open, expected 0",
                                  $signed(value)));
      pins.log_start_ps.delete();
      pins.log_class.delete();
      pins.log_bytes.delete();

      // Release and read the credit while the queues drain
      write_sch(SCH_ADMIN_GATE, 8'hFF);
      reading = 1;
      fork
        read_credits();
      join_none
      env.drain(400_000, 6_000);
      reading = 0;
      env.wait_cycles(2_000);
      check_refusals();

      // The model whose first DWRR class matches the pins
      model       = model_of(2);
      alternative = model_of(1);
      first_best_effort = -1;
      foreach (pins.log_class[k]) begin
        if (pins.log_class[k] == 2 || pins.log_class[k] == 1) begin
          first_best_effort = pins.log_class[k];
          break;
        end
      end
      if (first_best_effort == 1) model = alternative;
      check(model.pick_class.size() == total,
            $sformatf("the model picked %0d of %0d frames", model.pick_class.size(), total));
      check(model.least_margin >= LEAST_MARGIN,
            $sformatf("a tested credit lies %0.1f cycles of slope from 0, below the %0.1f the comparison needs",
                      model.least_margin, LEAST_MARGIN));

      // Order of transmissions
      mismatch = -1;
      check(pins.log_class.size() == total,
            $sformatf("%0d of %0d frames seen at the pins", pins.log_class.size(), total));
      foreach (pins.log_class[k]) begin
        if (k < model.pick_class.size() && pins.log_class[k] != model.pick_class[k]) begin
          mismatch = k;
          break;
        end
      end
      if (mismatch >= 0) begin
        string seen;
        string expected;
        seen     = "";
        expected = "";
        for (int k = (mismatch > 8 ? mismatch - 8 : 0); k < mismatch + 8; k++) begin
          if (k < pins.log_class.size()) seen = {seen, $sformatf("%0d", pins.log_class[k])};
          if (k < model.pick_class.size()) expected = {expected, $sformatf("%0d", model.pick_class[k])};
        end
        env.error($sformatf("frame %0d at the pins is of class %0d, the model picks class %0d (seen %s, model %s from frame %0d)",
                            mismatch, pins.log_class[mismatch], model.pick_class[mismatch], seen,
                            expected, mismatch > 8 ? mismatch - 8 : 0));
      end

      // The pins follow the model within the latency spread. A frame starts
      // after its pick and after the frame before it has left the line,
      // because the lead lets picks run ahead of the line.
      backlog_end = model.pick_class.size() - 1;
      foreach (classes[i]) begin
        int last;
        last = -1;
        foreach (model.pick_class[k]) if (model.pick_class[k] == classes[i]) last = k;
        if (classes[i] != 7 && last < backlog_end) backlog_end = last;
      end
      offset_least_ps = 64'h7FFF_FFFF_FFFF_FFFF;
      offset_most_ps  = -64'h7FFF_FFFF_FFFF_FFFF;
      earliest_ps     = 0;
      for (int k = 0; k <= backlog_end && k < pins.log_start_ps.size(); k++) begin
        longint pick_ps;
        longint offset_ps;
        pick_ps = longint'(real'(model.pick_cycle[k]) * CORE_PERIOD_PS);
        if (pick_ps > earliest_ps) earliest_ps = pick_ps;
        offset_ps = pins.log_start_ps[k] - earliest_ps;
        if (offset_ps < offset_least_ps) offset_least_ps = offset_ps;
        if (offset_ps > offset_most_ps) offset_most_ps = offset_ps;
        earliest_ps += longint'(pins.log_bytes[k] + 20) * 800;
      end
      check(real'(offset_most_ps - offset_least_ps) / 1000.0 <= SPREAD_NS,
            $sformatf("frame starts stray %0.1f ns from the model's start times, above the %0.1f ns spread",
                      real'(offset_most_ps - offset_least_ps) / 1000.0, SPREAD_NS));

      // Shares over the backlog, from frame 12 to its end
      duration_ns = real'(pins.log_start_ps[backlog_end] - pins.log_start_ps[counts[0]]) / 1000.0;
      model_ns    = real'(model.pick_cycle[backlog_end] - model.pick_cycle[counts[0]]) *
                    CORE_PERIOD_PS / 1000.0;
      foreach (classes[i]) begin
        real bits;
        real measured;
        real expected;
        real tolerance;
        if (classes[i] == 7) continue;
        bits = 0.0;
        for (int k = counts[0]; k < backlog_end; k++) begin
          if (model.pick_class[k] == classes[i]) bits += 8.0 * real'(FRAME_SIZE + 20);
        end
        measured  = bits / (duration_ns * 10.0);
        expected  = bits / (model_ns * 10.0);
        tolerance = expected * SPREAD_NS / model_ns;
        $display("FIGURE shaper_shares %s, class %0d share %0.5f of the line over %0.1f us, model %0.5f, tolerance %0.5f from the %0.0f-ns spread (make top-default.shaper_shares)",
                 label, classes[i], measured, duration_ns / 1000.0, expected, tolerance, SPREAD_NS);
        check(measured >= expected - tolerance && measured <= expected + tolerance,
              $sformatf("%s, class %0d share %0.5f outside %0.5f to %0.5f", label, classes[i],
                        measured, expected - tolerance, expected + tolerance));
      end

      // Credit read back against the model, hiCredit and loCredit. A read
      // is placed on the model's cycles from the earliest frame start less
      // the pick-to-pins latency.
      at_hi         = 0;
      credit_errors = 0;
      foreach (read_value[k]) begin
        longint first_cycle;
        longint last_cycle;
        longint least;
        longint most;
        first_cycle = longint'((real'(read_before_ps[k] - offset_least_ps) + PICK_EARLIEST_NS * 1000.0) /
                               CORE_PERIOD_PS) - 4;
        last_cycle  = longint'((real'(read_after_ps[k] - offset_least_ps) + PICK_LATEST_NS * 1000.0) /
                               CORE_PERIOD_PS) + 4;
        if (last_cycle >= model.credit_trace.size()) continue;
        model.credit_range(first_cycle, last_cycle, least, most);
        if (read_value[k] == int'(HI_CREDIT)) at_hi++;
        if (read_value[k] > int'(HI_CREDIT) || read_value[k] < -int'(lo_credit) ||
            read_value[k] < least - 1 || read_value[k] > most + 1) begin
          credit_errors++;
          if (credit_errors <= 10) begin
            env.error($sformatf("%s, class 5 credit read %0d at %0t, model %0d to %0d, hiCredit %0d, loCredit %0d",
                                label, read_value[k], read_before_ps[k], least, most, HI_CREDIT,
                                lo_credit));
          end
        end
      end
      check(at_hi > 0, "the class 5 credit was never read at hiCredit");

      $display("FIGURE shaper_shares %s, %0d frames in the model's order (first DWRR class %0d, least credit margin %0.1f cycles), first mismatch %0d, starts within %0.1f ns of the model over %0d frames, %0d credit reads (%0d at hiCredit, %0d outside the model) (make top-default.shaper_shares)",
               label, pins.log_class.size(), first_best_effort, model.least_margin, mismatch,
               real'(offset_most_ps - offset_least_ps) / 1000.0, backlog_end + 1, read_value.size(),
               at_hi, credit_errors);
      check(credit_errors == 0, $sformatf("%0d class 5 credit reads outside the model", credit_errors));

    endtask

    virtual task run();
      port = $urandom_range(0, NUM_PORTS - 1);
      foreach (ingress[i]) ingress[i] = (port + 1 + i) % NUM_PORTS;
      block = SCH_BASE + PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      pins = new(env, port, scoreboard);
      foreach (ingress[i]) begin
        env.settings.set_port(ingress[i], 1, classes[i], 1);
        pins.class_of_ingress[ingress[i]] = classes[i];
      end
      env.monitors[port].listener = pins;

      // Shapers of the port
      write_sch(SCH_CLASS_MODE, (32'd1 << 10) | (32'd2 << 4) | (32'd2 << 2));
      write_sch(SCH_HI_CREDIT + 24'(4 * 5), 32'(HI_CREDIT));
      write_sch(SCH_QUANTUM + 24'(4 * 2), QUANTUM_UPPER);
      write_sch(SCH_QUANTUM + 24'(4 * 1), QUANTUM_LOWER);
      write_sch(SCH_WIRE_OVERHEAD, WIRE_OVERHEAD);

      // loCredit is never reached in the first release. In the second it is
      // below every charge, so it sets the credit after every class 5 pick.
      label      = "loCredit 8,000 bits";
      idle_slope = 546_000;
      lo_credit  = 8_000;
      counts     = '{12, 100, 128, 44};
      release_queues();
      label      = "loCredit 7,000 bits";
      idle_slope = 550_000;
      lo_credit  = 7_000;
      counts     = '{12, 104, 116, 40};
      release_queues();

      write_sch(SCH_WIRE_OVERHEAD, 24);
      write_sch(SCH_HI_CREDIT + 24'(4 * 5), 32'h7F_FFFF);
      write_sch(SCH_LO_CREDIT + 24'(4 * 5), 32'h7F_FFFF);
      write_sch(SCH_CLASS_MODE, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_isolation_test(string name, arn_tb_env env);
    arn_test_isolation     isolation;
    arn_test_shaper_shares shaper_shares;
    case (name)
      "isolation":         begin isolation = new(env, 0); return isolation; end
      "isolation_preempt": begin isolation = new(env, 1); return isolation; end
      "shaper_shares":     begin shaper_shares = new(env); return shaper_shares; end
      default:             return null;
    endcase
  endfunction

endpackage
