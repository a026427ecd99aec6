// =============================================================================
// arn_tb_start_tests_pkg.sv : frame starts on every port channel at once
// =============================================================================

package arn_tb_start_tests_pkg;
  import arn_pkg::*;
  import arn_ref_gate_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_gate_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers and specified values
  // ---------------------------------------------------------------------------
  localparam logic [23:0] SCH_WIRE_OVERHEAD_REG = 24'h018;

  // Reset values of the default build (Egress Scheduler, sections 3 and 6.2.3)
  localparam int          RESET_MIN_LATENCY_NS  = 56;
  localparam int          RESET_SPREAD_NS       = 209;
  localparam int          RESET_OPEN_LEAD_NS    = 23;
  localparam int          RESET_WIRE_OVERHEAD   = 24;
  localparam int          RESET_BYTE_TIME       = 32'h0000_CCCD;
  localparam real         BYTE_NS               = 0.8;

  // Open time of section 5.7: the core period that E(n - 1) lags
  localparam real         OPEN_LAG_NS           = 3.0;

  // First-cut length at addFragSize 0 (section 6.1)
  localparam int          FIRST_CUT_BYTES       = 124;

  // Wait of an express frame for the first cut of a preemptable frame
  // (sections 3 and 6.1)
  localparam real         CUT_WAIT_NS           = real'(FIRST_CUT_BYTES + RESET_WIRE_OVERHEAD) * BYTE_NS;

  // Gap and lane alignment between a fragment and the next start
  localparam real         FOLLOW_GAP_NS         = 16.0 * BYTE_NS;

  // The fit product is registered twice after the open time changes
  localparam real         FIT_STAGES_NS         = 2.0 * 2.222222;

  // ---------------------------------------------------------------------------
  // Express openings on every port behind a preemptable frame
  // ---------------------------------------------------------------------------
  // Every port preempts classes 0 to 3, which are open throughout a cycle of
  // 5,001 ns. Express class 5 opens for the last window_ns of every cycle on
  // all eight ports at once. In each trial a 1,518-byte class 5 frame waits on
  // every port, and a 1,518-byte preemptable frame reaches every port's pins
  // shortly before the opening, so all eight express channels start their
  // frames together while every preemptable channel drains. The window
  // admits exactly one express frame by the fit test. The cycle steps the
  // opening by 0.45 core cycles and 0.41 XGMII cycles from trial to trial.
  class arn_test_gate_start_burst extends arn_test_gate_timing;
    localparam int     TRIALS        = 10;
    localparam longint CYCLE_NS      = 5_001;
    localparam int     EXPRESS_CLASS = 5;
    localparam int     FRAME_BYTES   = 1_518;   // at the pins, FCS included
    localparam int     TAG_BYTES     = 4;       // VLAN 1 tag, removed at egress
    localparam int     GUARD_BYTES   = 16;
    localparam int     MODEL_CYCLES  = TRIALS + 24;

    // Preemptable start ahead of the opening, and the residence assumed to
    // place it; the leads reached are measured at the pins
    localparam real    LEAD_NS[TRIALS] = '{160.0, 400.0, 240.0, 480.0, 200.0,
                                           320.0, 520.0, 280.0, 440.0, 360.0};
    localparam real    RESIDENCE_NS  = 160.0;

    arn_gate_pin_monitor pins[NUM_PORTS];
    int                  preempt_class[NUM_PORTS];
    longint              list_start_ns;
    longint              window_ns;
    longint              openings[TRIALS];
    real                 start_bound_ns;

    // Results
    real                 least_start_ns;
    real                 worst_start_ns;
    int                  worst_port;
    int                  worst_trial;
    real                 least_lead_ns;
    real                 most_lead_ns;
    real                 least_close_ns;
    int                  late_starts;
    int                  starts_seen;

    function new(arn_tb_env test_env);
      super.new(test_env, 400_000);
      least_start_ns = 1.0e18;
      worst_start_ns = -1.0e18;
      least_lead_ns  = 1.0e18;
      most_lead_ns   = -1.0e18;
      least_close_ns = 1.0e18;
    endfunction

    function int express_source(int egress);
      return (egress + 1) % NUM_PORTS;
    endfunction

    function int preempt_source(int egress);
      return (egress + 2) % NUM_PORTS;
    endfunction

    task select_port(int egress);
      port  = egress;
      block = SCH_BASE + SCH_PORT_STRIDE * 24'(egress);
    endtask

    // Register reset values against the specification
    task check_reset_values();
      logic [31:0] value;
      read_sch(SCH_MIN_LATENCY, value);
      check(value == RESET_MIN_LATENCY_NS, $sformatf("MIN_LATENCY reads %0d", value));
      read_sch(SCH_LATENCY_SPREAD, value);
      check(value == RESET_SPREAD_NS, $sformatf("LATENCY_SPREAD reads %0d", value));
      read_sch(SCH_OPEN_LEAD, value);
      check(value == RESET_OPEN_LEAD_NS, $sformatf("OPEN_LEAD reads %0d", value));
      read_sch(SCH_BYTE_TIME, value);
      check(value == RESET_BYTE_TIME, $sformatf("BYTE_TIME reads %08h", value));
      read_sch(SCH_WIRE_OVERHEAD_REG, value);
      check(value == RESET_WIRE_OVERHEAD, $sformatf("WIRE_OVERHEAD reads %0d", value));
    endtask

    // Window that just fits one express frame (sections 5.5, 5.7 and 6.1).
    // The express view of the bytes owed holds the first cut of the
    // preemptable frame on the line. The opening is shown from t - OPEN_LEAD
    // and the selection may see it a few cycles later.
    function longint express_window();
      int  head_bytes = FRAME_BYTES - 4;
      int  owed_bytes = FIRST_CUT_BYTES + RESET_WIRE_OVERHEAD;
      int  fit_bytes  = owed_bytes + head_bytes + RESET_WIRE_OVERHEAD + GUARD_BYTES;
      real fit_ns     = $ceil(real'(fit_bytes) * BYTE_NS);
      return longint'($ceil(fit_ns + real'(RESET_MIN_LATENCY_NS) + OPEN_LAG_NS +
                            real'(RESET_SPREAD_NS) - real'(RESET_OPEN_LEAD_NS) +
                            OPENING_SELECT_NS + FIT_STAGES_NS));
    endfunction

    // Exact time line of the pins from the last time base capture
    function void anchor_pins(arn_gate_pin_monitor monitor);
      monitor.reference               = new();
      monitor.reference.edge_number   = exact_cycle;
      monitor.reference.edge_ns       = exact_ns;
      monitor.reference.edge_fraction = exact_fraction;
      monitor.reference.release_cycle = env.core_release_cycle;
      monitor.min_latency_ns          = real'(RESET_MIN_LATENCY_NS);
      monitor.spread_ns               = real'(RESET_SPREAD_NS);
      monitor.open_lead_ns            = real'(RESET_OPEN_LEAD_NS);
      monitor.guard_ns                = real'(GUARD_BYTES) * BYTE_NS;
      monitor.schedule                = schedule;
    endfunction

    function arn_frame send_at(int egress, int ingress, int pcp, real ptp_ns);
      arn_frame item;
      item              = build_frame(station(egress, 0), station(ingress, 0),
                                      FRAME_BYTES + TAG_BYTES, 1, pcp);
      item.ingress_port = ingress;
      item.ready_ps     = pins[0].reference.sim_of(ptp_ns);
      env.send(item);
      return item;
    endfunction

    // ------------------------------------------------------------------------
    // Set-up
    // ------------------------------------------------------------------------
    // Preemption of classes 0 to 3 on every port, answered by its partner
    task enable_preemption();
      verify_status_e status;
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.set_pmac_mask(p, 8'h0F);
        env.monitors[p].answer_verify = 1;
        env.settings.set_preemption(p, 1, 0);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.wait_verify(p, VERIFY_SUCCEEDED, 200_000, status);
        check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s", p, status.name()));
      end
    endtask

    task set_up();
      env.wait_cycles(100);
      learn_stations();
      enable_preemption();

      // pin monitors, classes by ingress port
      for (int p = 0; p < NUM_PORTS; p++) begin
        preempt_class[p] = p % 4;
        pins[p] = new(env, p, scoreboard);
        pins[p].class_of_ingress[express_source(p)] = EXPRESS_CLASS;
        pins[p].class_of_ingress[preempt_source(p)] = preempt_class[p];
        env.monitors[p].listener = pins[p];
        pins[p].start();
      end
    endtask

    // One list on every port with the same base time
    task start_lists();
      arn_gate_list list;
      window_ns = express_window();
      list      = new();
      list.add(8'h0F, CYCLE_NS - window_ns);
      list.add(8'h0F | (8'h01 << EXPRESS_CLASS), window_ns);
      list.cycle_time = CYCLE_NS;
      list.extension  = 0;

      select_port(0);
      calibrate();
      list.base_ns = anchor_ns + 40_000;
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_port(p);
        check_reset_values();
        write_sch(SCH_GUARD_BAND, GUARD_BYTES);
        load_list(list);
        write_sch(SCH_GATE_ENABLED, 1);
        commit(list.base_ns);
      end
      select_port(0);

      schedule.clear();
      schedule.hold(0, 8'hFF);
      void'(schedule.run(list, list.base_ns, list.base_ns + MODEL_CYCLES * CYCLE_NS));
      calibrate();
      foreach (pins[p]) anchor_pins(pins[p]);
      list_start_ns = list.base_ns;
      for (int k = 0; k < TRIALS; k++) begin
        openings[k] = list_start_ns + (k + 1) * CYCLE_NS + (CYCLE_NS - window_ns);
      end
    endtask

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    // Per ingress port the frames are queued in time order. The express frame
    // of a trial leaves its ingress after the previous window has closed, and
    // the preemptable frame is timed to start at the pins LEAD_NS ahead of
    // the opening, after its ingress line time and residence.
    function void queue_trials();
      real line_ns = real'(FRAME_BYTES + TAG_BYTES + 8) * BYTE_NS;
      for (int k = 0; k < TRIALS; k++) begin
        real open_ns = real'(openings[k]);
        for (int p = 0; p < NUM_PORTS; p++) begin
          void'(send_at(p, express_source(p), EXPRESS_CLASS,
                        open_ns - real'(CYCLE_NS - window_ns) + 100.0));
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          void'(send_at(p, preempt_source(p), preempt_class[p],
                        open_ns - LEAD_NS[k] - RESIDENCE_NS - line_ns));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Checks at the pins
    // ------------------------------------------------------------------------
    // The express frame of every trial starts in its window within the bound,
    // and a preemptable fragment of the port was on the line at the opening.
    // MIN_LATENCY + LATENCY_SPREAD holds for a free line, so a frame that
    // follows a preemptable fragment directly may also have waited for that
    // fragment's first cut.
    function void judge_trial(int p, int k);
      arn_gate_pin_monitor monitor = pins[p];
      real open_ns  = real'(openings[k]);
      real close_ns = real'(openings[k] + window_ns);
      int  found    = -1;
      int  count    = 0;
      bit  on_line  = 0;
      foreach (monitor.span_start_ns[s]) begin
        if (monitor.span_class[s] == EXPRESS_CLASS && monitor.span_start_ns[s] >= open_ns - 1.0 &&
            monitor.span_start_ns[s] < close_ns) begin
          count++;
          found = s;
        end
        if (monitor.span_class[s] == preempt_class[p] && monitor.span_start_ns[s] < open_ns &&
            monitor.span_end_ns[s] > open_ns) begin
          on_line = 1;
          if (open_ns - monitor.span_start_ns[s] < least_lead_ns) begin
            least_lead_ns = open_ns - monitor.span_start_ns[s];
          end
          if (open_ns - monitor.span_start_ns[s] > most_lead_ns) begin
            most_lead_ns = open_ns - monitor.span_start_ns[s];
          end
        end
      end
      check(on_line, $sformatf("port %0d trial %0d: no class %0d fragment on the line at the opening at %0d ns",
                               p, k, preempt_class[p], openings[k]));
      if (count != 1) begin
        check(0, $sformatf("port %0d trial %0d: %0d express frames in the window at %0d ns",
                           p, k, count, openings[k]));
        return;
      end
      starts_seen++;
      begin
        real start_ns = monitor.span_start_ns[found] - open_ns;
        real margin   = close_ns - monitor.guard_ns - monitor.span_end_ns[found];
        real bound_ns = start_bound_ns;
        foreach (monitor.span_start_ns[s]) begin
          if (monitor.span_class[s] == preempt_class[p] &&
              monitor.span_end_ns[s] <= monitor.span_start_ns[found] &&
              monitor.span_end_ns[s] > monitor.span_start_ns[found] - FOLLOW_GAP_NS - 1.0) begin
            bound_ns = start_bound_ns + CUT_WAIT_NS;
          end
        end
        if (margin < least_close_ns) least_close_ns = margin;
        if (start_ns < least_start_ns) least_start_ns = start_ns;
        if (start_ns > worst_start_ns) begin
          worst_start_ns = start_ns;
          worst_port     = p;
          worst_trial    = k;
        end
        if (start_ns > bound_ns + monitor.tolerance_ns) begin
          late_starts++;
          check(0, $sformatf("port %0d trial %0d: express frame starts %0.1f ns after the opening at %0d ns, bound %0.1f ns",
                             p, k, start_ns, openings[k], bound_ns));
        end
      end
    endfunction

    virtual task run();
      int violations = 0;
      check(NUM_PORTS == 8, "the reset values checked are those of the eight-port build");
      set_up();
      start_lists();

      // MIN_LATENCY + LATENCY_SPREAD from the latest cycle that shows the
      // opening (sections 5.5 and 6.2)
      start_bound_ns = real'(RESET_MIN_LATENCY_NS + RESET_SPREAD_NS - RESET_OPEN_LEAD_NS) +
                       OPENING_SELECT_NS;
      $display("gate_start_burst: lists from %0d ns, cycle %0d ns, class %0d window %0d ns, first opening %0d ns",
               list_start_ns, CYCLE_NS, EXPRESS_CLASS, window_ns, openings[0]);

      queue_trials();
      env.drain(400_000, 6_000);
      check(real'(ptp_at(env.cycles())) < real'(list_start_ns + MODEL_CYCLES * CYCLE_NS),
            "traffic outlasted the modelled schedule");
      check_anchor();

      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < TRIALS; k++) judge_trial(p, k);
        violations += pins[p].violations;
        check(pins[p].frames[EXPRESS_CLASS] == TRIALS && pins[p].frames[preempt_class[p]] == TRIALS,
              $sformatf("port %0d sent %0d class %0d and %0d class %0d frames of %0d", p,
                        pins[p].frames[EXPRESS_CLASS], EXPRESS_CLASS,
                        pins[p].frames[preempt_class[p]], preempt_class[p], TRIALS));
        check(pins[p].preempted == TRIALS,
              $sformatf("port %0d cut %0d of %0d preemptable frames", p, pins[p].preempted, TRIALS));
      end

      $display("FIGURE gate_start_burst express first byte %0.1f to %0.1f ns after the opening over %0d starts (%0d ports, %0d trials), worst port %0d trial %0d, bound %0.1f ns (%0.1f ns behind a preemptable fragment); preemptable frame on the line from %0.1f to %0.1f ns before the opening; least margin %0.1f ns before the close less a %0.1f ns guard band in a %0d ns window; %0d pin violations, %0d late starts (make top-default.gate_start_burst)",
               least_start_ns, worst_start_ns, starts_seen, NUM_PORTS, TRIALS, worst_port,
               worst_trial, start_bound_ns, start_bound_ns + CUT_WAIT_NS, least_lead_ns, most_lead_ns, least_close_ns,
               real'(GUARD_BYTES) * BYTE_NS, window_ns, violations, late_starts);
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_port(p);
        write_sch(SCH_GATE_ENABLED, 0);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Pin monitor that finds the class from the frame number
  // ---------------------------------------------------------------------------
  // Express and preemptable frames of the same ingress port share an egress
  // port, so the class of each frame is looked up by its number and handed
  // to the gate checks of the base monitor through its ingress map.
  class arn_start_pin_monitor extends arn_gate_pin_monitor;
    int class_of_frame[int unsigned];

    function new(arn_tb_env test_env, int gated_port, arn_listener next);
      super.new(test_env, gated_port, next);
    endfunction

    virtual function void egress_frame(arn_observed item);
      int          offset;
      int unsigned id;
      if (item.port == port && item.data.size() > 18 && item.data[8] < NUM_PORTS) begin
        offset = (item.data[12] == 8'h81 && item.data[13] == 8'h00) ? 18 : 14;
        id     = {item.data[offset], item.data[offset+1], item.data[offset+2], item.data[offset+3]};
        class_of_ingress[item.data[8]] = class_of_frame.exists(id) ? class_of_frame[id] : -1;
      end
      super.egress_frame(item);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Express openings of the twelve-port build at the frame start limit
  // ---------------------------------------------------------------------------
  // Every port p sends to port p + 1, so every line carries its own traffic.
  // Classes 0 to 3 are preemptable and always open, and class 5 opens in
  // entry 1 of a three-entry list that is the same on every port. A class 5
  // frame completes at its ingress 2 to 4 us into each cycle, while its gate
  // is closed, and five 1,518-byte preemptable frames start at every ingress
  // 3.5 us before the opening, so that preemptable frames are on the lines
  // across it. LATENCY_SPREAD is lowered as software may where no frame is
  // longer than 1,518 bytes, and the window W just fits one express frame
  // behind the first cut of a preemptable frame by the fit test.
  class arn_test_gate_start_limit extends arn_test_gate_start_burst;
    localparam int     OPENINGS          = 2;
    localparam int     PREEMPT_FRAMES    = 5;
    localparam longint CLOSED_BEFORE_NS  = 12_000;
    localparam longint CLOSED_AFTER_NS   = 8_000;
    localparam longint EXPRESS_DONE_MIN  = 2_000;
    localparam longint EXPRESS_DONE_MAX  = 4_000;
    localparam longint PREEMPT_LEAD_NS   = 3_500;

    // Twelve-port value for frames of up to 1,518 bytes (Egress Scheduler,
    // section 6.2.3)
    localparam int     LATENCY_SPREAD_NS = 4_044;

    // Reset values of the twelve-port build (Egress Scheduler, section 6.2.3)
    localparam int     RESET_SPREAD_LARGE_NS = 16_347;

    // The express view of a preemptable frame on the line, and one
    // 1,518-byte frame with its overhead, at 0.8 ns a byte (sections 3 and
    // 6.1)
    localparam real    FIT_FRAME_NS      = real'(FIRST_CUT_BYTES + RESET_WIRE_OVERHEAD +
                                                 FRAME_BYTES + RESET_WIRE_OVERHEAD) * BYTE_NS;

    arn_start_pin_monitor limit_pins[NUM_PORTS];
    longint               cycle_ns;
    longint               window_slack_ns;
    longint               limit_openings[OPENINGS];
    real                  free_bound_ns;
    real                  cut_bound_ns;

    // Results per opening
    real                  first_start_ns[OPENINGS];
    real                  last_start_ns[OPENINGS];
    int                   last_port[OPENINGS];
    int                   late_count[OPENINGS];
    int                   past_close[OPENINGS];
    real                  most_past_ns[OPENINGS];
    int                   lines_busy[OPENINGS];
    int                   express_seen;

    function new(arn_tb_env test_env);
      super.new(test_env);
      foreach (first_start_ns[k]) begin
        first_start_ns[k] = 1.0e18;
        last_start_ns[k]  = -1.0e18;
        most_past_ns[k]   = 0.0;
      end
    endfunction

    function int destination(int ingress);
      return (ingress + 1) % NUM_PORTS;
    endfunction

    task attach_pins();
      for (int p = 0; p < NUM_PORTS; p++) begin
        limit_pins[p] = new(env, p, scoreboard);
        pins[p]       = limit_pins[p];
        env.monitors[p].listener = pins[p];
        pins[p].start();
      end
    endtask

    task check_reset_large();
      logic [31:0] value;
      read_sch(SCH_MIN_LATENCY, value);
      check(value == RESET_MIN_LATENCY_NS, $sformatf("port %0d MIN_LATENCY reads %0d", port, value));
      read_sch(SCH_OPEN_LEAD, value);
      check(value == RESET_OPEN_LEAD_NS, $sformatf("port %0d OPEN_LEAD reads %0d", port, value));
      read_sch(SCH_LATENCY_SPREAD, value);
      check(value == RESET_SPREAD_LARGE_NS, $sformatf("port %0d LATENCY_SPREAD reads %0d", port, value));
      read_sch(SCH_GUARD_BAND, value);
      check(value == 0, $sformatf("port %0d GUARD_BAND reads %0d", port, value));
    endtask

    // ------------------------------------------------------------------------
    // Lists
    // ------------------------------------------------------------------------
    task start_limit_lists();
      arn_gate_list list;
      logic [31:0]  value;
      window_slack_ns = longint'($urandom_range(2, 9));
      window_ns = longint'(RESET_MIN_LATENCY_NS) + longint'(OPEN_LAG_NS) +
                  longint'(LATENCY_SPREAD_NS) + longint'(FIT_FRAME_NS) + window_slack_ns;
      cycle_ns  = CLOSED_BEFORE_NS + window_ns + CLOSED_AFTER_NS;
      list      = new();
      list.add(8'h0F, CLOSED_BEFORE_NS);
      list.add(8'h0F | (8'h01 << EXPRESS_CLASS), window_ns);
      list.add(8'h0F, CLOSED_AFTER_NS);
      list.cycle_time = cycle_ns;
      list.extension  = 0;

      select_port(0);
      calibrate();
      list.base_ns = anchor_ns + 40_000;
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_port(p);
        check_reset_large();
        write_sch(SCH_LATENCY_SPREAD, LATENCY_SPREAD_NS);
        read_sch(SCH_LATENCY_SPREAD, value);
        check(value == LATENCY_SPREAD_NS, $sformatf("port %0d LATENCY_SPREAD reads %0d after the write", p, value));
        load_list(list);
        write_sch(SCH_GATE_ENABLED, 1);
        commit(list.base_ns);
      end
      select_port(0);

      schedule.clear();
      schedule.hold(0, 8'hFF);
      void'(schedule.run(list, list.base_ns, list.base_ns + (OPENINGS + 2) * cycle_ns));
      calibrate();
      foreach (pins[p]) begin
        anchor_pins(pins[p]);
        pins[p].spread_ns = real'(LATENCY_SPREAD_NS);
        pins[p].guard_ns  = 0.0;
      end
      list_start_ns = list.base_ns;
      for (int k = 0; k < OPENINGS; k++) begin
        limit_openings[k] = list_start_ns + k * cycle_ns + CLOSED_BEFORE_NS;
      end
    endtask

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    function arn_frame send_classed(int ingress, int tclass, real ptp_ns);
      arn_frame item = send_at(destination(ingress), ingress, tclass, ptp_ns);
      limit_pins[destination(ingress)].class_of_frame[item.id] = tclass;
      return item;
    endfunction

    // Per ingress port the frames are queued in time order, and the five
    // preemptable frames of an opening leave back to back.
    function void queue_openings();
      real line_ns = real'(FRAME_BYTES + TAG_BYTES + 8) * BYTE_NS;
      for (int k = 0; k < OPENINGS; k++) begin
        real cycle_start_ns = real'(list_start_ns + k * cycle_ns);
        real open_ns        = real'(limit_openings[k]);
        for (int p = 0; p < NUM_PORTS; p++) begin
          real done_ns = cycle_start_ns + real'($urandom_range(EXPRESS_DONE_MIN, EXPRESS_DONE_MAX));
          void'(send_classed(p, EXPRESS_CLASS, done_ns - line_ns));
          for (int f = 0; f < PREEMPT_FRAMES; f++) begin
            void'(send_classed(p, (p + f) % 4, open_ns - real'(PREEMPT_LEAD_NS)));
          end
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Checks at the pins
    // ------------------------------------------------------------------------
    // The express frame of an opening starts within MIN_LATENCY +
    // LATENCY_SPREAD and the open-time lag of the opening. When it follows a
    // preemptable fragment directly it may also have waited for that
    // fragment's first cut. The base monitor checks every span against its
    // gate and the close. The lines busy at the opening are counted and not
    // checked, because at most ten ports read at once and a line may be
    // idle between two preemptable frames (Buffer Manager, section 5.1).
    function void judge_opening(int p, int k);
      arn_gate_pin_monitor monitor = pins[p];
      real open_ns  = real'(limit_openings[k]);
      real close_ns = real'(limit_openings[k] + window_ns);
      int  found    = -1;
      int  count    = 0;
      bit  on_line  = 0;
      bit  follows  = 0;
      real start_ns;
      real bound_ns;
      real past_ns;
      foreach (monitor.span_start_ns[s]) begin
        if (monitor.span_class[s] == EXPRESS_CLASS && monitor.span_start_ns[s] >= open_ns - 1.0 &&
            monitor.span_start_ns[s] < close_ns) begin
          count++;
          found = s;
        end
        if (monitor.span_class[s] < 4 && monitor.span_start_ns[s] < open_ns &&
            monitor.span_end_ns[s] > open_ns - FOLLOW_GAP_NS) on_line = 1;
      end
      if (count != 1) begin
        check(0, $sformatf("port %0d opening %0d: %0d express frames in the window at %0d ns",
                           p, k, count, limit_openings[k]));
        return;
      end
      express_seen++;
      if (on_line) lines_busy[k]++;

      start_ns = monitor.span_start_ns[found];
      foreach (monitor.span_start_ns[s]) begin
        if (monitor.span_class[s] < 4 && monitor.span_end_ns[s] <= start_ns &&
            monitor.span_end_ns[s] > start_ns - FOLLOW_GAP_NS - 1.0) follows = 1;
      end
      bound_ns = follows ? cut_bound_ns : free_bound_ns;
      start_ns = start_ns - open_ns;
      if (start_ns < first_start_ns[k]) first_start_ns[k] = start_ns;
      if (start_ns > last_start_ns[k]) begin
        last_start_ns[k] = start_ns;
        last_port[k]     = p;
      end
      if (start_ns > bound_ns + monitor.tolerance_ns) begin
        late_count[k]++;
        check(0, $sformatf("port %0d opening %0d: express frame starts %0.1f ns after the opening at %0d ns, bound %0.1f ns%s",
                           p, k, start_ns, limit_openings[k], bound_ns,
                           follows ? " behind a preemptable fragment" : ""));
      end
      past_ns = monitor.span_end_ns[found] - (close_ns - monitor.guard_ns);
      if (past_ns > monitor.tolerance_ns) begin
        past_close[k]++;
        if (past_ns > most_past_ns[k]) most_past_ns[k] = past_ns;
      end
    endfunction

    virtual task run();
      int    violations = 0;
      int    late       = 0;
      int    past       = 0;
      string openings_text = "";
      check(NUM_PORTS == 12, "the frame start limit and the reset values checked are those of the twelve-port build");
      env.wait_cycles(100);
      learn_stations();
      enable_preemption();
      attach_pins();
      start_limit_lists();

      // MIN_LATENCY + LATENCY_SPREAD from the cycle whose open time the
      // selection uses, which lags the opening by up to the open-time lag
      // (sections 5.7 and 6.2)
      free_bound_ns = real'(RESET_MIN_LATENCY_NS + LATENCY_SPREAD_NS) + OPEN_LAG_NS;
      cut_bound_ns  = free_bound_ns + CUT_WAIT_NS;
      $display("gate_start_limit: lists from %0d ns, cycle %0d ns, class %0d window %0d ns (%0d ns over the fit), openings at %0d and %0d ns",
               list_start_ns, cycle_ns, EXPRESS_CLASS, window_ns, window_slack_ns,
               limit_openings[0], limit_openings[1]);

      queue_openings();
      env.drain(400_000, 6_000);
      check(real'(ptp_at(env.cycles())) < real'(list_start_ns + (OPENINGS + 2) * cycle_ns),
            "traffic outlasted the modelled schedule");
      check_anchor();

      for (int p = 0; p < NUM_PORTS; p++) begin
        int preemptable = 0;
        for (int k = 0; k < OPENINGS; k++) judge_opening(p, k);
        for (int c = 0; c < 4; c++) preemptable += pins[p].frames[c];
        violations += pins[p].violations;
        check(pins[p].frames[EXPRESS_CLASS] == OPENINGS && preemptable == OPENINGS * PREEMPT_FRAMES,
              $sformatf("port %0d sent %0d class %0d and %0d preemptable frames, expected %0d and %0d",
                        p, pins[p].frames[EXPRESS_CLASS], EXPRESS_CLASS, preemptable, OPENINGS,
                        OPENINGS * PREEMPT_FRAMES));
      end
      for (int k = 0; k < OPENINGS; k++) begin
        late += late_count[k];
        past += past_close[k];
        openings_text = {openings_text, $sformatf("; opening %0d: express first byte %0.1f to %0.1f ns after it (port %0d latest), %0d late, %0d of %0d lines busy, %0d ends past the close by up to %0.1f ns",
                                                  k, first_start_ns[k], last_start_ns[k], last_port[k],
                                                  late_count[k], lines_busy[k], NUM_PORTS,
                                                  past_close[k], most_past_ns[k])};
      end
      $display("FIGURE gate_start_limit %0d express starts over %0d ports and %0d openings, bound %0.1f ns (%0.1f ns behind a preemptable fragment) with LATENCY_SPREAD %0d ns, window %0d ns; %0d late starts, %0d ends past the close, %0d pin violations%s (make top-large.gate_start_limit)",
               express_seen, NUM_PORTS, OPENINGS, free_bound_ns, cut_bound_ns, LATENCY_SPREAD_NS,
               window_ns, late, past, violations, openings_text);
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_port(p);
        write_sch(SCH_GATE_ENABLED, 0);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_start_test(string name, arn_tb_env env);
    arn_test_gate_start_burst start_burst;
    arn_test_gate_start_limit start_limit;
    case (name)
      "gate_start_burst": begin start_burst = new(env); return start_burst; end
      "gate_start_limit": begin start_limit = new(env); return start_limit; end
      default:            return null;
    endcase
  endfunction

endpackage
