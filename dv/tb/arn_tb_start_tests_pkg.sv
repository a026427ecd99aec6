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
        if (margin < least_close_ns) least_close_ns = margin;
        if (start_ns < least_start_ns) least_start_ns = start_ns;
        if (start_ns > worst_start_ns) begin
          worst_start_ns = start_ns;
          worst_port     = p;
          worst_trial    = k;
        end
        if (start_ns > start_bound_ns + monitor.tolerance_ns) begin
          late_starts++;
          check(0, $sformatf("port %0d trial %0d: express frame starts %0.1f ns after the opening at %0d ns, bound %0.1f ns",
                             p, k, start_ns, openings[k], start_bound_ns));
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

      $display("FIGURE gate_start_burst express first byte %0.1f to %0.1f ns after the opening over %0d starts (%0d ports, %0d trials), worst port %0d trial %0d, bound %0.1f ns; preemptable frame on the line from %0.1f to %0.1f ns before the opening; least margin %0.1f ns before the close less a %0.1f ns guard band in a %0d ns window; %0d pin violations, %0d late starts (make top-default.gate_start_burst)",
               least_start_ns, worst_start_ns, starts_seen, NUM_PORTS, TRIALS, worst_port,
               worst_trial, start_bound_ns, least_lead_ns, most_lead_ns, least_close_ns,
               real'(GUARD_BYTES) * BYTE_NS, window_ns, violations, late_starts);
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
    case (name)
      "gate_start_burst": begin start_burst = new(env); return start_burst; end
      default:            return null;
    endcase
  endfunction

endpackage
