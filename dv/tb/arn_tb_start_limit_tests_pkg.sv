// =============================================================================
// arn_tb_start_limit_tests_pkg.sv : frame starts behind held and disabled ports
// =============================================================================

package arn_tb_start_limit_tests_pkg;
  import arn_pkg::*;
  import arn_ref_gate_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_gate_tests_pkg::*;
  import arn_tb_start_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers and specified values
  // ---------------------------------------------------------------------------
  localparam logic [23:0] LIMIT_FRAME_PORT_REG   = 24'h03_001C;
  localparam logic [23:0] LIMIT_MAC_BASE         = 24'h10_0000;
  localparam logic [23:0] LIMIT_SCH_BASE         = 24'h20_0000;
  localparam logic [23:0] LIMIT_PORT_STRIDE      = 24'h01_0000;
  localparam logic [23:0] LIMIT_MAC_CONTROL      = 24'h000;
  localparam logic [23:0] LIMIT_MAC_UNDERRUNS    = 24'h03C;
  localparam logic [23:0] LIMIT_SCH_SPREAD       = 24'h264;
  localparam logic [23:0] LIMIT_SCH_MIN_LATENCY  = 24'h260;
  localparam logic [23:0] LIMIT_SCH_HOLD_ADVANCE = 24'h268;

  // Egress Scheduler, sections 6.2.3 and 7.1, and Buffer Manager, section 8
  localparam int          LIMIT_MIN_LATENCY_NS   = 56;
  localparam int          LIMIT_HOLD_ADVANCE_NS  = 142;
  localparam int          LIMIT_RESET_PORTS      = 10;
  localparam int          LIMIT_SPREAD_LARGE_NS  = 16_347;

  // Eight ports at a limit of 6: the reset spread and one frame start term
  // for 9,216-byte frames (Egress Scheduler, sections 6.2.2 and 6.2.3)
  localparam int          LIMIT_LOW_PORTS        = 6;
  localparam int          LIMIT_SPREAD_LOW_NS    = 16_294;

  localparam real         LIMIT_BYTE_NS          = 0.8;
  localparam real         LIMIT_OPEN_LAG_NS      = 3.0;

  // ---------------------------------------------------------------------------
  // Request edges of the scheduler
  // ---------------------------------------------------------------------------
  // Filled by arn_tb_request_tap with the simulation time of every core
  // edge at which a dequeue request of a port rises and is then granted.
  longint request_ps[NUM_PORTS][$];

  // ---------------------------------------------------------------------------
  // Case 1: a gate opening behind ports held by Set-And-Hold-MAC
  // ---------------------------------------------------------------------------
  // Every port but X preempts classes 0 to 3 with verification answered by
  // the partner. All lists share base time B and a cycle of 36,000 ns. On
  // port X class 5 is closed for 12,000 ns and open for 24,000 ns. On the
  // held ports every class is open, entry 0 releases the MAC and entry 1
  // holds it for 24,000 ns. From B - 6 us each held port receives six
  // back-to-back 9,216-byte frames of classes 0 to 3, so that the list hold
  // suspends a preemptable frame in mid-flight on each. Port X receives one
  // 1,518-byte class 5 frame that completes 3 to 6 us after B. The eight-port
  // build writes FRAME_PORT_LIMIT 6 and holds six ports, which leaves one
  // port without traffic.
  class arn_test_start_limit_hold extends arn_test_gate_start_limit;
    localparam longint CLOSED_NS       = 12_000;
    localparam longint OPEN_NS         = 24_000;
    localparam longint HOLD_CYCLE_NS   = CLOSED_NS + OPEN_NS;
    localparam int     SCHEDULE_CYCLES = 6;
    localparam int     HELD_FRAMES     = 6;
    localparam int     HELD_BYTES      = 9_216;   // tagged at ingress
    localparam int     EXPRESS_BYTES   = 1_518;   // tagged at ingress
    localparam longint HELD_LEAD_NS    = 6_000;
    localparam longint EXPRESS_DONE_LO = 3_000;
    localparam longint EXPRESS_DONE_HI = 6_000;

    // A fragment ending this close to the entry start counts as cut by the
    // list hold, and a resume before the release window as no hold at all.
    localparam longint HOLD_END_NS     = 1_000;
    localparam longint RELEASE_NS      = 1_000;

    int                express_port;
    int                held[$];
    bit                is_held[NUM_PORTS];
    int                frame_port_limit;
    int                spread_ns;
    longint            base_ns;
    arn_ref_gate       gate_plan[NUM_PORTS];
    real               start_bound_ns;

    // Results
    real               express_start_ns;
    real               express_past_ns;
    int                suspended;

    function new(arn_tb_env test_env);
      super.new(test_env);
      arn_tb_env::watchdog_cycles = 400_000 + 3 * NUM_CELLS;
      express_start_ns = -1.0;
    endfunction

    function int held_source(int egress);
      return (egress + NUM_PORTS - 1) % NUM_PORTS;
    endfunction

    // ------------------------------------------------------------------------
    // Set-up
    // ------------------------------------------------------------------------
    task enable_held_preemption();
      verify_status_e status;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p == express_port) continue;
        env.settings.set_pmac_mask(p, 8'h0F);
        env.monitors[p].answer_verify = 1;
        env.settings.set_preemption(p, 1, 0);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p == express_port) continue;
        env.settings.wait_verify(p, VERIFY_SUCCEEDED, 200_000, status);
        check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s", p, status.name()));
      end
    endtask

    task set_frame_port_limit();
      logic [31:0] value;
      env.read(LIMIT_FRAME_PORT_REG, value);
      check(value == LIMIT_RESET_PORTS, $sformatf("FRAME_PORT_LIMIT reads %0d at reset", value));
      if (frame_port_limit != LIMIT_RESET_PORTS) begin
        env.write(LIMIT_FRAME_PORT_REG, 32'(frame_port_limit));
        env.read(LIMIT_FRAME_PORT_REG, value);
        check(value == 32'(frame_port_limit),
              $sformatf("FRAME_PORT_LIMIT written %0d reads %0d", frame_port_limit, value));
      end
    endtask

    task check_port_registers(int p);
      logic [31:0] value;
      select_port(p);
      read_sch(LIMIT_SCH_MIN_LATENCY, value);
      check(value == LIMIT_MIN_LATENCY_NS, $sformatf("port %0d MIN_LATENCY reads %0d", p, value));
      read_sch(LIMIT_SCH_HOLD_ADVANCE, value);
      check(value == LIMIT_HOLD_ADVANCE_NS, $sformatf("port %0d HOLD_ADVANCE reads %0d", p, value));
      read_sch(SCH_GUARD_BAND, value);
      check(value == 0, $sformatf("port %0d GUARD_BAND reads %0d", p, value));
      if (NUM_PORTS == 12) begin
        read_sch(LIMIT_SCH_SPREAD, value);
        check(value == LIMIT_SPREAD_LARGE_NS, $sformatf("port %0d LATENCY_SPREAD reads %0d", p, value));
      end else begin
        write_sch(LIMIT_SCH_SPREAD, spread_ns);
        read_sch(LIMIT_SCH_SPREAD, value);
        check(value == spread_ns, $sformatf("port %0d LATENCY_SPREAD reads %0d after the write", p, value));
      end
    endtask

    // ------------------------------------------------------------------------
    // Lists
    // ------------------------------------------------------------------------
    task start_hold_lists();
      arn_gate_list express_list = new();
      arn_gate_list held_list    = new();

      express_list.add(8'hFF & ~(8'h01 << EXPRESS_CLASS), CLOSED_NS);
      express_list.add(8'hFF, OPEN_NS);
      held_list.add(8'hFF, CLOSED_NS, 2);
      held_list.add(8'hFF, OPEN_NS, 1);
      foreach (gate_plan[p]) gate_plan[p] = new();

      select_port(0);
      calibrate();
      base_ns = anchor_ns + 40_000;
      for (int p = 0; p < NUM_PORTS; p++) begin
        arn_gate_list list = (p == express_port) ? express_list : held_list;
        list.cycle_time = HOLD_CYCLE_NS;
        list.extension  = 0;
        list.base_ns    = base_ns;
        check_port_registers(p);
        load_list(list);
        write_sch(SCH_GATE_ENABLED, 1);
        commit(base_ns);
        gate_plan[p].hold(0, 8'hFF);
        void'(gate_plan[p].run(list, base_ns, base_ns + SCHEDULE_CYCLES * HOLD_CYCLE_NS));
      end
      select_port(0);

      calibrate();
      foreach (pins[p]) begin
        anchor_pins(pins[p]);
        pins[p].schedule  = gate_plan[p];
        pins[p].spread_ns = real'(spread_ns);
        pins[p].guard_ns  = 0.0;
      end
    endtask

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    function void send_sized(int egress, int ingress, int tclass, int bytes, real ptp_ns);
      arn_frame item;
      item              = build_frame(station(egress, 0), station(ingress, 0), bytes, 1, tclass);
      item.ingress_port = ingress;
      item.ready_ps     = pins[0].reference.sim_of(ptp_ns);
      env.send(item);
      limit_pins[egress].class_of_frame[item.id] = tclass;
    endfunction

    function void queue_traffic();
      real express_line_ns = real'(EXPRESS_BYTES + 8) * LIMIT_BYTE_NS;
      real done_ns         = real'(base_ns + $urandom_range(EXPRESS_DONE_LO, EXPRESS_DONE_HI));
      foreach (held[h]) begin
        for (int f = 0; f < HELD_FRAMES; f++) begin
          send_sized(held[h], held_source(held[h]), (held[h] + f) % 4, HELD_BYTES,
                     real'(base_ns - HELD_LEAD_NS));
        end
      end
      send_sized(express_port, held_source(express_port), EXPRESS_CLASS, EXPRESS_BYTES,
                 done_ns - express_line_ns);
      $display("start_limit_hold: class %0d frame completes at port %0d %0.0f ns after B",
               EXPRESS_CLASS, held_source(express_port), done_ns - real'(base_ns));
    endfunction

    // ------------------------------------------------------------------------
    // Checks at the pins
    // ------------------------------------------------------------------------
    // The class 5 frame is alone on its line. It starts within MIN_LATENCY +
    // LATENCY_SPREAD and the open-time lag of the opening, and ends before
    // the close less GUARD_BAND (Egress Scheduler, sections 5.7 and 6.2).
    function void judge_express();
      arn_gate_pin_monitor monitor = pins[express_port];
      real open_ns  = real'(base_ns + CLOSED_NS);
      real close_ns = real'(base_ns + HOLD_CYCLE_NS);
      int  count    = 0;
      int  found    = -1;
      foreach (monitor.span_class[s]) begin
        if (monitor.span_class[s] == EXPRESS_CLASS) begin
          count++;
          found = s;
        end
      end
      if (count != 1) begin
        check(0, $sformatf("port %0d sent %0d class %0d spans, expected one frame", express_port,
                           count, EXPRESS_CLASS));
        return;
      end
      express_start_ns = monitor.span_start_ns[found] - open_ns;
      express_past_ns  = monitor.span_end_ns[found] - (close_ns - monitor.guard_ns);
      check(express_start_ns <= start_bound_ns + monitor.tolerance_ns,
            $sformatf("port %0d class %0d frame starts %0.1f ns after its opening at %0.0f ns, bound %0.1f ns",
                      express_port, EXPRESS_CLASS, express_start_ns, open_ns, start_bound_ns));
      check(express_start_ns >= -monitor.tolerance_ns,
            $sformatf("port %0d class %0d frame starts %0.1f ns before its opening",
                      express_port, EXPRESS_CLASS, -express_start_ns));
      check(express_past_ns <= monitor.tolerance_ns,
            $sformatf("port %0d class %0d frame ends %0.1f ns past its close at %0.0f ns",
                      express_port, EXPRESS_CLASS, express_past_ns, close_ns));
    endfunction

    // A held port counts as suspended when a preemptable fragment ends just
    // before the hold entry and the frame stays off the line until the
    // release.
    function bit held_suspended(int p);
      arn_gate_pin_monitor monitor = pins[p];
      real hold_ns    = real'(base_ns + CLOSED_NS);
      real release_ns = real'(base_ns + HOLD_CYCLE_NS - RELEASE_NS);
      real cut_ns     = -1.0;
      foreach (monitor.span_class[s]) begin
        if (monitor.span_class[s] < 4 && monitor.span_end_ns[s] <= hold_ns + monitor.tolerance_ns &&
            monitor.span_end_ns[s] > hold_ns - real'(HOLD_END_NS)) cut_ns = monitor.span_end_ns[s];
      end
      if (cut_ns < 0.0) return 0;
      foreach (monitor.span_class[s]) begin
        if (monitor.span_class[s] < 4 && monitor.span_start_ns[s] > cut_ns &&
            monitor.span_start_ns[s] < release_ns) return 0;
      end
      return 1;
    endfunction

    task check_underruns();
      logic [31:0] value;
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.read(LIMIT_MAC_BASE + LIMIT_PORT_STRIDE * 24'(p) + LIMIT_MAC_UNDERRUNS, value);
        check(value[15:0] == 0, $sformatf("port %0d TX_UNDERRUNS is %0d", p, value[15:0]));
      end
    endtask

    virtual task run();
      int    violations = 0;
      int    delivered  = 0;
      int    held_count;
      string build_name;
      check(NUM_PORTS == 12 || NUM_PORTS == 8, "the values checked are those of the eight- and twelve-port builds");
      frame_port_limit = (NUM_PORTS == 12) ? LIMIT_RESET_PORTS : LIMIT_LOW_PORTS;
      spread_ns        = (NUM_PORTS == 12) ? LIMIT_SPREAD_LARGE_NS : LIMIT_SPREAD_LOW_NS;
      build_name       = (NUM_PORTS == 12) ? "large" : "default";
      held_count       = (NUM_PORTS == 12) ? NUM_PORTS - 1 : frame_port_limit;
      express_port     = $urandom_range(0, NUM_PORTS - 1);
      for (int k = 1; k <= held_count; k++) begin
        held.push_back((express_port + k) % NUM_PORTS);
        is_held[(express_port + k) % NUM_PORTS] = 1;
      end

      env.wait_cycles(100);
      learn_stations();
      enable_held_preemption();
      attach_pins();
      set_frame_port_limit();
      start_hold_lists();

      start_bound_ns = real'(LIMIT_MIN_LATENCY_NS + spread_ns) + LIMIT_OPEN_LAG_NS;
      $display("start_limit_hold: port %0d waits for class %0d from %0d ns for %0d ns, %0d held ports, FRAME_PORT_LIMIT %0d, LATENCY_SPREAD %0d ns",
               express_port, EXPRESS_CLASS, base_ns + CLOSED_NS, OPEN_NS, held.size(),
               frame_port_limit, spread_ns);

      queue_traffic();
      env.drain(400_000, 6_000);
      check(real'(ptp_at(env.cycles())) < real'(base_ns + SCHEDULE_CYCLES * HOLD_CYCLE_NS),
            "traffic outlasted the modelled schedule");
      check_anchor();

      judge_express();
      foreach (held[h]) begin
        int p           = held[h];
        int preemptable = 0;
        for (int c = 0; c < 4; c++) preemptable += pins[p].frames[c];
        delivered += preemptable;
        check(preemptable == HELD_FRAMES,
              $sformatf("held port %0d sent %0d of its %0d frames", p, preemptable, HELD_FRAMES));
        if (held_suspended(p)) suspended++;
      end
      check(suspended >= frame_port_limit,
            $sformatf("the list hold suspended a frame on %0d held ports, fewer than FRAME_PORT_LIMIT %0d",
                      suspended, frame_port_limit));
      foreach (pins[p]) violations += pins[p].violations;
      check_underruns();

      $display("FIGURE start_limit_hold class %0d first byte %0.1f ns after its opening, bound %0.1f ns, last byte %0.1f ns %s its close; %0d of %0d held ports suspended at the hold, %0d of %0d held frames delivered, %0d pin violations (make top-%s.start_limit_hold)",
               EXPRESS_CLASS, express_start_ns, start_bound_ns,
               express_past_ns < 0.0 ? -express_past_ns : express_past_ns,
               express_past_ns < 0.0 ? "before" : "past", suspended, held.size(), delivered,
               held.size() * HELD_FRAMES, violations, build_name);
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_port(p);
        write_sch(SCH_GATE_ENABLED, 0);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Frames at the pins with their first byte
  // ---------------------------------------------------------------------------
  class arn_first_byte_log extends arn_listener;
    arn_listener downstream;
    longint      first_ps[NUM_PORTS][$];
    int          bytes[NUM_PORTS][$];

    function new(arn_listener next);
      downstream = next;
    endfunction

    virtual function void ingress_done(arn_frame item);
      downstream.ingress_done(item);
    endfunction

    // The start character lies 0.8 ns a lane after the XGMII edge that
    // launches its word, half a period before the monitor's sample.
    virtual function void egress_frame(arn_observed item);
      if (item.port >= 0 && item.port < NUM_PORTS) begin
        first_ps[item.port].push_back(item.start_ps - XGMII_HIGH_PS + 800 * item.start_lane);
        bytes[item.port].push_back(item.data.size());
      end
      downstream.egress_frame(item);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Case 2: two ports forwarding while ten have TX_ENABLE clear
  // ---------------------------------------------------------------------------
  // CONTROL is written 0x1 on every port but A and B, and each of them then
  // receives one 9,212-byte frame from another of them, which stays queued
  // (Port MAC, section 4). 12 us later A and B each send the other ten
  // 1,000-byte frames, one every 4 us. Every one of them must be at its pins
  // within MIN_LATENCY + LATENCY_SPREAD of its selection (Egress Scheduler,
  // section 6.2). Then TX_ENABLE is set again and the queued frames must
  // leave whole.
  class arn_test_start_limit_tx_off extends arn_tb_traffic_test;
    localparam int     PAIR_FRAMES    = 10;
    localparam int     PAIR_BYTES     = 1_000;
    localparam int     QUEUED_BYTES   = 9_212;
    localparam longint PAIR_DELAY_PS  = 12_000_000;
    localparam longint PAIR_PERIOD_PS = 4_000_000;
    localparam longint MARGIN_PS      = 4_000_000;
    localparam real    TOLERANCE_NS   = 0.1;

    // The request edge follows the start of the selection's cycle by two
    // core cycles (Egress Scheduler, section 6.2.1)
    localparam real    SELECT_LEAD_NS = 2.0 * 2.222222;

    int                pair[2];
    int                disabled[$];
    arn_first_byte_log log;
    real               bound_ns;
    real               least_ns;
    real               most_ns;
    int                on_time;
    int                late;
    int                missing;
    int                sent_while_off;

    function new(arn_tb_env test_env);
      super.new(test_env, 300_000);
      least_ns = 1.0e18;
      most_ns  = -1.0e18;
    endfunction

    function logic [23:0] mac_register(int p, logic [23:0] offset);
      return LIMIT_MAC_BASE + LIMIT_PORT_STRIDE * 24'(p) + offset;
    endfunction

    function logic [23:0] sch_register(int p, logic [23:0] offset);
      return LIMIT_SCH_BASE + LIMIT_PORT_STRIDE * 24'(p) + offset;
    endfunction

    task check_reset_values();
      logic [31:0] value;
      env.read(LIMIT_FRAME_PORT_REG, value);
      check(value == LIMIT_RESET_PORTS, $sformatf("FRAME_PORT_LIMIT reads %0d at reset", value));
      foreach (pair[k]) begin
        env.read(sch_register(pair[k], LIMIT_SCH_MIN_LATENCY), value);
        check(value == LIMIT_MIN_LATENCY_NS, $sformatf("port %0d MIN_LATENCY reads %0d", pair[k], value));
        env.read(sch_register(pair[k], LIMIT_SCH_SPREAD), value);
        check(value == LIMIT_SPREAD_LARGE_NS, $sformatf("port %0d LATENCY_SPREAD reads %0d", pair[k], value));
      end
    endtask

    task write_control(logic [31:0] control);
      logic [31:0] value;
      foreach (disabled[d]) begin
        env.write(mac_register(disabled[d], LIMIT_MAC_CONTROL), control);
        env.read(mac_register(disabled[d], LIMIT_MAC_CONTROL), value);
        check(value == control, $sformatf("port %0d CONTROL reads %08h after writing %08h",
                                          disabled[d], value, control));
      end
    endtask

    function void send_one(int egress, int ingress, int bytes, longint ready_ps);
      arn_frame item;
      item              = build_frame(station(egress, 0), station(ingress, 0), bytes);
      item.ingress_port = ingress;
      item.ready_ps     = ready_ps;
      env.send(item);
    endfunction

    function int pair_frames_seen();
      return log.first_ps[pair[0]].size() + log.first_ps[pair[1]].size();
    endfunction

    // The k-th frame at a port's pins pairs with its k-th granted request,
    // because nothing else is sent to the port.
    function void judge_pair_port(int p);
      foreach (log.first_ps[p][k]) begin
        real latency_ns;
        if (k >= request_ps[p].size()) begin
          check(0, $sformatf("port %0d frame %0d at its pins with no request edge", p, k));
          continue;
        end
        latency_ns = real'(log.first_ps[p][k] - request_ps[p][k]) / 1000.0 + SELECT_LEAD_NS;
        if (latency_ns < least_ns) least_ns = latency_ns;
        if (latency_ns > most_ns) most_ns = latency_ns;
        if (latency_ns > bound_ns + TOLERANCE_NS) begin
          late++;
          check(0, $sformatf("port %0d frame %0d first byte %0.1f ns after its selection, bound %0.1f ns",
                             p, k, latency_ns, bound_ns));
        end else begin
          on_time++;
        end
      end
      if (log.first_ps[p].size() < PAIR_FRAMES) begin
        missing += PAIR_FRAMES - log.first_ps[p].size();
        check(0, $sformatf("port %0d sent %0d of its %0d frames while TX_ENABLE was clear elsewhere, %0d requests granted",
                           p, log.first_ps[p].size(), PAIR_FRAMES, request_ps[p].size()));
      end
    endfunction

    task check_underruns();
      logic [31:0] value;
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.read(mac_register(p, LIMIT_MAC_UNDERRUNS), value);
        check(value[15:0] == 0, $sformatf("port %0d TX_UNDERRUNS is %0d", p, value[15:0]));
      end
    endtask

    virtual task run();
      longint start_ps;
      longint deadline_ps;
      longint waited_ps;
      check(NUM_PORTS == 12, "the reset values checked are those of the twelve-port build");
      pair[0] = $urandom_range(0, NUM_PORTS - 1);
      pair[1] = (pair[0] + $urandom_range(1, NUM_PORTS - 1)) % NUM_PORTS;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p != pair[0] && p != pair[1]) disabled.push_back(p);
      end
      bound_ns = real'(LIMIT_MIN_LATENCY_NS + LIMIT_SPREAD_LARGE_NS);

      env.wait_cycles(100);
      learn_stations();
      check_reset_values();
      log = new(scoreboard);
      foreach (env.monitors[p]) env.monitors[p].listener = log;

      // TX_ENABLE clear, then one long frame queued on every disabled port
      write_control(32'h1);
      env.wait_cycles(200);
      foreach (request_ps[p]) request_ps[p].delete();
      start_ps = $time;
      foreach (disabled[d]) begin
        send_one(disabled[d], disabled[(d + 1) % disabled.size()], QUEUED_BYTES, start_ps);
      end
      for (int k = 0; k < PAIR_FRAMES; k++) begin
        send_one(pair[1], pair[0], PAIR_BYTES, start_ps + PAIR_DELAY_PS + k * PAIR_PERIOD_PS);
        send_one(pair[0], pair[1], PAIR_BYTES, start_ps + PAIR_DELAY_PS + k * PAIR_PERIOD_PS);
      end
      $display("start_limit_tx_off: ports %0d and %0d forward, TX_ENABLE clear on %0d ports, bound %0.1f ns",
               pair[0], pair[1], disabled.size(), bound_ns);

      // every pair frame, or the last one's bound and a margin
      deadline_ps = start_ps + PAIR_DELAY_PS + (PAIR_FRAMES - 1) * PAIR_PERIOD_PS +
                    longint'(real'(PAIR_BYTES + 8) * LIMIT_BYTE_NS * 1000.0) +
                    longint'(bound_ns * 1000.0) + MARGIN_PS;
      while (pair_frames_seen() < 2 * PAIR_FRAMES && $time < deadline_ps) env.wait_cycles(64);
      waited_ps = $time - start_ps;

      foreach (disabled[d]) sent_while_off += log.first_ps[disabled[d]].size();
      check(sent_while_off == 0,
            $sformatf("%0d frames left ports with TX_ENABLE clear", sent_while_off));
      foreach (pair[k]) judge_pair_port(pair[k]);

      // TX_ENABLE set again, the queued frames leave whole
      write_control(32'h3);
      env.drain(200_000, 4_000);
      foreach (disabled[d]) begin
        int p = disabled[d];
        check(log.first_ps[p].size() == 1 && log.bytes[p].size() == 1 && log.bytes[p][0] == QUEUED_BYTES,
              $sformatf("port %0d sent %0d frames after TX_ENABLE was set, expected one of %0d bytes",
                        p, log.first_ps[p].size(), QUEUED_BYTES));
      end
      check_underruns();

      $display("FIGURE start_limit_tx_off %0d of %0d frames between ports %0d and %0d at their pins within %0.1f ns of their selection, %0d late, %0d missing after %0.1f us, %s; %0d frames sent with TX_ENABLE clear (make top-large.start_limit_tx_off)",
               on_time, 2 * PAIR_FRAMES, pair[0], pair[1], bound_ns, late, missing,
               real'(waited_ps) / 1.0e6,
               on_time + late == 0 ? "no first byte timed" :
                 $sformatf("first byte %0.1f to %0.1f ns after the selection", least_ns, most_ns),
               sent_while_off);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_start_limit_test(string name, arn_tb_env env);
    arn_test_start_limit_hold   limit_hold;
    arn_test_start_limit_tx_off limit_tx_off;
    case (name)
      "start_limit_hold":   begin limit_hold = new(env); return limit_hold; end
      "start_limit_tx_off": begin limit_tx_off = new(env); return limit_tx_off; end
      default:              return null;
    endcase
  endfunction

endpackage
