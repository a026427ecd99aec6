// =============================================================================
// arn_tb_gate_tests_pkg.sv : gate control list tests of the scheduler
// =============================================================================

package arn_tb_gate_tests_pkg;
  import arn_pkg::*;
  import arn_ref_gate_pkg::*;
  import arn_ref_gate_shaper_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] SCH_BASE              = 24'h20_0000;
  localparam logic [23:0] SCH_PORT_STRIDE       = 24'h01_0000;
  localparam logic [23:0] SCH_GATE_ENABLED      = 24'h200;
  localparam logic [23:0] SCH_CONFIG_CHANGE     = 24'h204;
  localparam logic [23:0] SCH_GATE_STATUS       = 24'h208;
  localparam logic [23:0] SCH_CHANGE_ERROR      = 24'h20C;
  localparam logic [23:0] SCH_ADMIN_BASE_HIGH   = 24'h210;
  localparam logic [23:0] SCH_ADMIN_BASE_LOW    = 24'h214;
  localparam logic [23:0] SCH_ADMIN_BASE_NS     = 24'h218;
  localparam logic [23:0] SCH_ADMIN_CYCLE       = 24'h21C;
  localparam logic [23:0] SCH_ADMIN_EXTENSION   = 24'h220;
  localparam logic [23:0] SCH_ADMIN_LENGTH      = 24'h224;
  localparam logic [23:0] SCH_CHANGE_TIME_HIGH  = 24'h228;
  localparam logic [23:0] SCH_CHANGE_TIME_LOW   = 24'h22C;
  localparam logic [23:0] SCH_CHANGE_TIME_NS    = 24'h230;
  localparam logic [23:0] SCH_OPER_GATE_STATES  = 24'h234;
  localparam logic [23:0] SCH_OPER_LENGTH       = 24'h238;
  localparam logic [23:0] SCH_OPER_CYCLE        = 24'h23C;
  localparam logic [23:0] SCH_OPER_EXTENSION    = 24'h240;
  localparam logic [23:0] SCH_OPER_BASE_LOW     = 24'h248;
  localparam logic [23:0] SCH_OPER_BASE_NS      = 24'h24C;
  localparam logic [23:0] SCH_CURRENT_HIGH      = 24'h250;
  localparam logic [23:0] SCH_CURRENT_LOW       = 24'h254;
  localparam logic [23:0] SCH_CURRENT_NS        = 24'h258;
  localparam logic [23:0] SCH_ADMIN_ENTRY       = 24'h1000;

  localparam logic [23:0] SCH_CLASS_MODE        = 24'h000;
  localparam logic [23:0] SCH_WIRE_OVERHEAD     = 24'h018;
  localparam logic [23:0] SCH_QUANTUM           = 24'h020;
  localparam logic [23:0] SCH_IDLE_SLOPE        = 24'h040;
  localparam logic [23:0] SCH_MAX_SDU           = 24'h060;
  localparam logic [23:0] SCH_CREDIT            = 24'h080;
  localparam logic [23:0] SCH_SDU_DROPS         = 24'h0C0;
  localparam logic [23:0] SCH_HI_CREDIT         = 24'h0E0;
  localparam logic [23:0] SCH_LO_CREDIT         = 24'h100;

  localparam logic [23:0] TB_OFFSET_SEC         = 24'h01_0020;
  localparam logic [23:0] TB_OFFSET_NS          = 24'h01_0024;
  localparam logic [23:0] TB_TIME_HIGH          = 24'h01_0040;
  localparam logic [23:0] TB_TIME_LOW           = 24'h01_0044;
  localparam logic [23:0] TB_TIME_NS            = 24'h01_0048;
  localparam logic [23:0] TB_TIME_FRAC          = 24'h01_004C;
  localparam logic [23:0] TB_CYCLE_LOW          = 24'h01_0050;
  localparam logic [23:0] TB_CYCLE_HIGH         = 24'h01_0054;

  localparam longint      NS_PER_SECOND         = 1_000_000_000;
  localparam real         PTP_INCREMENT_NS      = 2.0 + 954437177.0 / 4294967296.0;
  localparam longint      PTP_INCREMENT_FIXED   = (longint'(2) << 32) + 954437177;
  localparam real         FRACTION_UNIT         = 4294967296.0;
  localparam real         SEARCH_LEAD_NS        = 1024.0;

  // One core cycle: the error of a transition is 0 or more and below it
  localparam real         TRANSITION_TARGET_NS  = PTP_INCREMENT_NS;

  localparam logic [23:0] SCH_GUARD_BAND        = 24'h010;
  localparam logic [23:0] SCH_OPER_BASE_HIGH    = 24'h244;
  localparam logic [23:0] SCH_MIN_LATENCY       = 24'h260;
  localparam logic [23:0] SCH_LATENCY_SPREAD    = 24'h264;
  localparam logic [23:0] SCH_BYTE_TIME         = 24'h26C;
  localparam logic [23:0] SCH_OPEN_LEAD         = 24'h270;
  localparam logic [23:0] SCH_OPER_ENTRY        = 24'h1800;

  // Testbench clocks: the core half period in femtoseconds and the high
  // half of the XGMII clock, from the rising edge that launches a word to
  // the falling edge at which the monitors sample it
  localparam longint      CORE_HALF_FS          = 1_111_111;
  localparam longint      XGMII_HIGH_PS         = 3_200;

  // Time base edge 0 is the third rising core edge with core_rst_n high
  localparam longint      RESET_EDGES           = 3;

  // Pin times are exact to the picosecond of the simulation
  localparam real         PIN_TOLERANCE_NS      = 0.005;

  localparam logic [31:0] ONE_SECOND            = 32'd1_000_000_000;

  // Guard band of the short entry lists, and the cycles a gate state read
  // keeps the register bus after its target cycle
  localparam int          SHORT_GUARD_BYTES     = 40;
  localparam longint      READ_GUARD_CYCLES     = 30;

  // A replacement is accepted until OperCycleTime, OperCycleTimeExtension,
  // MIN_LATENCY and this lead before the pending change
  localparam longint      PREPARE_LEAD_NS       = 256;

  // Distance of the replacements on either side of the moment a cycle is
  // prepared, above the few cycles a register write takes to be decoded
  localparam real         BOUNDARY_MARGIN_NS    = 60.0;

  // Showing an opening after its lead and the selection that follows it
  localparam real         OPENING_SELECT_NS     = 8.0;

  // A frame is taken as queued at an opening when its last byte was
  // received this long before it, well above the idle residence
  localparam longint      QUEUED_BEFORE_PS      = 1_000_000;

  // ---------------------------------------------------------------------------
  // PTP time of a simulation time
  // ---------------------------------------------------------------------------
  // The time base gives T(W) with its fraction and the edge number W in one
  // capture. Edge 0 is the third rising core edge that samples core_rst_n
  // high, so every later edge has a known number and an exact PTP time, and a
  // time between two edges is interpolated over the increment.
  class arn_gate_time_reference;
    longint edge_number;
    longint edge_ns;
    longint edge_fraction;
    longint release_cycle;

    // Simulation time of the rising core edge counted by the testbench as
    // its cycle count (the first rising edge is 1)
    static function longint rise_ps(longint count);
      return ((2 * count - 1) * CORE_HALF_FS) / 1000;
    endfunction

    function longint count_of_edge(longint number);
      return number + release_cycle + RESET_EDGES;
    endfunction

    // Testbench count of the last rising edge at or before a time
    static function longint count_at(longint time_ps);
      longint count = longint'((real'(time_ps) * 1000.0 / real'(CORE_HALF_FS) + 1.0) / 2.0);
      if (count < 1) count = 1;
      while (count > 1 && rise_ps(count) > time_ps) count--;
      while (rise_ps(count + 1) <= time_ps) count++;
      return count;
    endfunction

    // T(n) of time base edge n, whole nanoseconds and 32 fraction bits
    function void edge_time(longint number, output longint ns, output longint fraction);
      longint fixed;
      fixed    = edge_fraction + (number - edge_number) * PTP_INCREMENT_FIXED;
      ns       = edge_ns + (fixed >>> 32);
      fraction = fixed & 64'hFFFF_FFFF;
    endfunction

    function real ptp_of(longint time_ps);
      longint count = count_at(time_ps);
      longint ns;
      longint fraction;
      real    part;
      edge_time(count - release_cycle - RESET_EDGES, ns, fraction);
      part = real'(time_ps - rise_ps(count)) / real'(rise_ps(count + 1) - rise_ps(count));
      return real'(ns) + real'(fraction) / FRACTION_UNIT + part * PTP_INCREMENT_NS;
    endfunction

    function longint sim_of(real ptp_ns);
      longint ns;
      longint fraction;
      real    reference_ns;
      edge_time(edge_number, ns, fraction);
      reference_ns = real'(ns) + real'(fraction) / FRACTION_UNIT;
      return rise_ps(count_of_edge(edge_number)) +
             longint'((ptp_ns - reference_ns) / PTP_INCREMENT_NS * real'(2 * CORE_HALF_FS) / 1000.0);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Pin monitor of one gated port
  // ---------------------------------------------------------------------------
  // Every span of a class at the pins, a whole frame or one fragment, must
  // start inside an open period of its gate and end before the close, less
  // GUARD_BAND for a span that ends the frame. The start character is the
  // first byte, and lane i crosses the pins 0.8 ns x i after the rising
  // XGMII edge that launches the word. The class of a frame is found from
  // its ingress port, which is the third byte of the source.
  class arn_gate_pin_monitor extends arn_listener;
    arn_listener            downstream;
    arn_ref_gate            schedule;
    arn_gate_time_reference reference;
    arn_tb_env              env;
    int                     port;
    int                     class_of_ingress[NUM_PORTS];
    real                    tolerance_ns;

    // Gate timing registers in force
    real                    min_latency_ns;
    real                    spread_ns;
    real                    open_lead_ns;
    real                    guard_ns;

    int                     frames[8];
    longint                 bytes[8];
    int                     counted;
    int                     count_limit;
    int                     preempted;
    real                    least_open_ns;
    real                    least_close_ns;
    int                     violations;
    real                    least_slack_ns;
    int                     spans_judged;

    // Frames that start at the pins before a time step are placed on the
    // time line and the schedule that were valid before it
    arn_ref_gate            before_schedule;
    arn_gate_time_reference before_reference;
    longint                 before_until_ps;

    // Every classified frame of the port
    longint                 log_start_ps[$];
    int                     log_class[$];
    int                     log_bytes[$];

    // Start and terminate characters at the pins, from an own watch of the
    // port, so that every fragment is placed exactly
    bit                     watching;
    longint                 start_pin_ps[$];
    int                     terminate_lane[longint];

    // Spans judged against the current schedule, for the opening latency
    int                     span_class[$];
    real                    span_start_ns[$];
    real                    span_end_ns[$];
    longint                 span_ingress_ps[$];
    longint                 ingress_ps_of[int unsigned];
    arn_listener            ingress_next[NUM_PORTS];

    // First byte after an opening of a waiting class
    int                     openings_checked;
    int                     openings_busy;
    real                    least_latency_ns;
    real                    most_latency_ns;

    function new(arn_tb_env test_env, int gated_port, arn_listener next);
      env              = test_env;
      port             = gated_port;
      downstream       = next;
      min_latency_ns   = 80.0;
      spread_ns        = 64.0;
      open_lead_ns     = 16.0;
      tolerance_ns     = PIN_TOLERANCE_NS;
      least_slack_ns   = 1.0e18;
      least_open_ns    = 1.0e18;
      least_close_ns   = 1.0e18;
      least_latency_ns = 1.0e18;
      most_latency_ns  = -1.0e18;
      foreach (class_of_ingress[p]) class_of_ingress[p] = -1;
    endfunction

    task start();
      virtual arn_tb_xgmii_if vif = arn_tb_env::xgmii_vif[port];
      watching = 1;
      fork
        forever begin
          @(negedge vif.clk);
          if ($isunknown(vif.txc)) continue;
          for (int lane = 0; lane < 8; lane++) begin
            if (vif.txc[lane] && vif.txd[8*lane+:8] === XGMII_START) begin
              start_pin_ps.push_back(longint'($time) - XGMII_HIGH_PS + 800 * lane);
            end
            if (vif.txc[lane] && vif.txd[8*lane+:8] === XGMII_TERMINATE) begin
              terminate_lane[longint'($time)] = lane;
            end
          end
        end
      join_none
    endtask

    // Arrival times of the frames of an ingress port, passed on to the
    // listener the port had before
    function void listen_ingress(int ingress);
      ingress_next[ingress]         = env.drivers[ingress].listener;
      env.drivers[ingress].listener = this;
    endfunction

    virtual function void ingress_done(arn_frame item);
      ingress_ps_of[item.id] = $time;
      if (item.ingress_port >= 0 && item.ingress_port < NUM_PORTS &&
          ingress_next[item.ingress_port] != null) begin
        ingress_next[item.ingress_port].ingress_done(item);
      end else begin
        downstream.ingress_done(item);
      end
    endfunction

    function real ptp_of(longint time_ps);
      return reference.ptp_of(time_ps);
    endfunction

    // Frame number carried in the first payload bytes, after a tag if any
    function longint ingress_of(arn_observed item);
      int          offset = (item.data[12] == 8'h81 && item.data[13] == 8'h00) ? 18 : 14;
      int unsigned id;
      if (item.data.size() < offset + 4) return -1;
      id = {item.data[offset], item.data[offset+1], item.data[offset+2], item.data[offset+3]};
      return ingress_ps_of.exists(id) ? ingress_ps_of[id] : -1;
    endfunction

    // Pin time of the terminate character that a word at a time holds,
    // which is where the last byte before it ends
    function longint terminate_pin_ps(longint word_ps);
      virtual arn_tb_xgmii_if vif = arn_tb_env::xgmii_vif[port];
      if (!watching) return -1;

      // The monitor may report a frame before the watch has taken the word
      // of the same falling edge, so that word is read from the bus.
      if (!terminate_lane.exists(word_ps) && word_ps == longint'($time)) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (vif.txc[lane] && vif.txd[8*lane+:8] === XGMII_TERMINATE) terminate_lane[word_ps] = lane;
        end
      end
      if (!terminate_lane.exists(word_ps)) return -1;
      return word_ps - XGMII_HIGH_PS + 800 * terminate_lane[word_ps];
    endfunction

    // Latest start character before a time
    function longint start_before_ps(longint time_ps);
      for (int k = start_pin_ps.size() - 1; k >= 0; k--) begin
        if (start_pin_ps[k] < time_ps) return start_pin_ps[k];
      end
      return -1;
    endfunction

    // One span of a class against the schedule. The opening error is the
    // opening less the first byte and the closing error the last byte less
    // the close (less the guard band for the end of a frame), so both are 0
    // or less when the span keeps to its gate.
    function void judge(arn_ref_gate plan, int tclass, real first_ns, real last_ns, bit guarded,
                        string what);
      int     index = plan.index_at(first_ns);
      real    open_error;
      real    close_error;
      longint close_ns;
      spans_judged++;
      if (index < 0) begin
        open_error  = -1.0e18;
        close_error = -1.0e18;
      end else if (!plan.events[index].gates[tclass]) begin
        longint next_ns = plan.opening_after(index, tclass);
        open_error  = next_ns < 0 ? 1.0e18 : real'(next_ns) - first_ns;
        close_error = -1.0e18;
      end else begin
        open_error  = real'(plan.opening_before(index, tclass)) - first_ns;
        close_ns    = plan.close_after(index, tclass);
        close_error = close_ns < 0 ? -1.0e18 :
                      last_ns - (real'(close_ns) - (guarded ? guard_ns : 0.0));
      end
      if (-open_error < least_open_ns) least_open_ns = -open_error;
      if (-close_error < least_close_ns) least_close_ns = -close_error;
      if (-open_error < least_slack_ns) least_slack_ns = -open_error;
      if (-close_error < least_slack_ns) least_slack_ns = -close_error;
      if (open_error > tolerance_ns || close_error > tolerance_ns) begin
        violations++;
        env.error($sformatf("port %0d class %0d %s at %0.3f to %0.3f ns: %0.3f ns before its opening, %0.3f ns past its close%s",
                            port, tclass, what, first_ns, last_ns, open_error, close_error,
                            guarded ? " and guard band" : ""));
      end
    endfunction

    virtual function void egress_frame(arn_observed item);
      int tclass = -1;
      if (item.port == port && item.data.size() > 8 && item.data[8] < NUM_PORTS) begin
        tclass = class_of_ingress[item.data[8]];
      end
      if (tclass >= 0 && counted < count_limit) begin
        bytes[tclass] += item.data.size();
        counted++;
      end
      if (tclass >= 0) begin
        log_start_ps.push_back(item.start_ps);
        log_class.push_back(tclass);
        log_bytes.push_back(item.data.size());
      end
      if (tclass >= 0 && schedule != null) begin
        arn_ref_gate            plan       = schedule;
        arn_gate_time_reference time_line  = reference;
        longint                 ingress_ps = ingress_of(item);
        longint                 first_ps;
        if (before_schedule != null && item.start_ps < before_until_ps) begin
          plan      = before_schedule;
          time_line = before_reference;
        end
        first_ps = item.start_ps - XGMII_HIGH_PS + 800 * item.start_lane;
        if (item.cuts.size() == 0) begin
          real first_ns = time_line.ptp_of(first_ps);
          real last_ns  = time_line.ptp_of(first_ps + 800 * (8 + item.data.size()));
          judge(plan, tclass, first_ns, last_ns, 1, $sformatf("frame of %0d bytes", item.data.size()));
          if (plan == schedule) add_span(tclass, first_ns, last_ns, ingress_ps);
        end else if (item.fragment_end_ps.size() != item.cuts.size() + 1) begin
          env.error($sformatf("port %0d class %0d frame with %0d cuts and %0d fragment ends cannot be placed",
                              port, tclass, item.cuts.size(), item.fragment_end_ps.size()));
        end else begin
          foreach (item.fragment_end_ps[k]) begin
            longint end_ps   = terminate_pin_ps(item.fragment_end_ps[k]);
            longint begin_ps = k == 0 ? first_ps : start_before_ps(end_ps);
            if (end_ps < 0 || begin_ps < 0) begin
              env.error($sformatf("port %0d class %0d fragment %0d not found among the characters at the pins (watch %0d)",
                                  port, tclass, k, watching));
            end else begin
              real first_ns = time_line.ptp_of(begin_ps);
              real last_ns  = time_line.ptp_of(end_ps);
              judge(plan, tclass, first_ns, last_ns, k == item.cuts.size(),
                    $sformatf("fragment %0d of a %0d-byte frame", k, item.data.size()));
              if (plan == schedule) add_span(tclass, first_ns, last_ns, ingress_ps);
            end
          end
          preempted++;
        end
        frames[tclass]++;
      end
      downstream.egress_frame(item);
    endfunction

    function void add_span(int tclass, real first_ns, real last_ns, longint ingress_ps);
      span_class.push_back(tclass);
      span_start_ns.push_back(first_ns);
      span_end_ns.push_back(last_ns);
      span_ingress_ps.push_back(ingress_ps);
    endfunction

    // The first span of a class in each window that opens it alone, when
    // its frame was queued before the opening and no other span is on the
    // line, starts within MIN_LATENCY + LATENCY_SPREAD - OPEN_LEAD + 8 ns of
    // the opening (Egress Scheduler, sections 6.2 and 11.4).
    function void check_openings();
      real bound = min_latency_ns + spread_ns - open_lead_ns + OPENING_SELECT_NS;
      if (schedule == null) return;
      for (int k = 1; k < schedule.events.size(); k++) begin
        for (int tclass = 0; tclass < 8; tclass++) begin
          real    open_ns;
          longint close_ns;
          int     first;
          bit     busy;
          bit     alone;
          if (!schedule.events[k].gates[tclass] || schedule.events[k - 1].gates[tclass]) continue;
          if (schedule.is_loose(schedule.events[k].time_ns)) continue;
          alone = 1;
          foreach (class_of_ingress[p]) begin
            if (class_of_ingress[p] >= 0 && class_of_ingress[p] != tclass &&
                schedule.events[k].gates[class_of_ingress[p]]) alone = 0;
          end
          if (!alone) continue;
          open_ns  = real'(schedule.events[k].time_ns);
          close_ns = schedule.close_after(k, tclass);
          first    = -1;
          foreach (span_start_ns[s]) begin
            if (span_class[s] == tclass && span_start_ns[s] >= open_ns - 1.0 &&
                (close_ns < 0 || span_start_ns[s] < real'(close_ns)) &&
                (first < 0 || span_start_ns[s] < span_start_ns[first])) first = s;
          end
          if (first < 0 || span_ingress_ps[first] < 0) continue;
          if (span_ingress_ps[first] > reference.sim_of(open_ns) - QUEUED_BEFORE_PS) continue;
          busy = 0;
          foreach (span_start_ns[s]) begin
            if (s != first && span_end_ns[s] > open_ns - 1.0 &&
                span_start_ns[s] < span_start_ns[first]) busy = 1;
          end
          if (busy) begin
            openings_busy++;
            continue;
          end
          openings_checked++;
          if (span_start_ns[first] - open_ns < least_latency_ns) begin
            least_latency_ns = span_start_ns[first] - open_ns;
          end
          if (span_start_ns[first] - open_ns > most_latency_ns) begin
            most_latency_ns = span_start_ns[first] - open_ns;
          end
          if (span_start_ns[first] - open_ns > bound + tolerance_ns) begin
            env.error($sformatf("port %0d class %0d waiting at the opening at %0d ns starts %0.3f ns after it, bound %0.1f ns",
                                port, tclass, schedule.events[k].time_ns,
                                span_start_ns[first] - open_ns, bound));
          end
        end
      end
    endfunction

    function void report(string test);
      check_openings();
      $display("FIGURE %s pins: worst opening error %0.3f ns, worst closing error %0.3f ns with a guard band of %0.1f ns, limit %0.3f ns, %0d spans; first byte %0.1f to %0.1f ns after %0d openings of a waiting class (%0d with the line busy), bound %0.1f ns (make top-default.%s)",
               test, -least_open_ns, -least_close_ns, guard_ns, tolerance_ns, spans_judged,
               least_latency_ns, most_latency_ns, openings_checked, openings_busy,
               min_latency_ns + spread_ns - open_lead_ns + OPENING_SELECT_NS, test);
    endfunction

    // Wire bits of a class from the frames that start in [from_ps, until_ps),
    // with 8 preamble and 12 gap bytes a frame
    function longint class_bits(int tclass, longint from_ps, longint until_ps);
      longint total = 0;
      foreach (log_start_ps[k]) begin
        if (log_class[k] == tclass && log_start_ps[k] >= from_ps && log_start_ps[k] < until_ps) begin
          total += 8 * (log_bytes[k] + 20);
        end
      end
      return total;
    endfunction

    function int class_frames(int tclass, longint from_ps, longint until_ps);
      int total = 0;
      foreach (log_start_ps[k]) begin
        if (log_class[k] == tclass && log_start_ps[k] >= from_ps && log_start_ps[k] < until_ps) begin
          total++;
        end
      end
      return total;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Gate transition timing through OPER_GATE_STATES
  // ---------------------------------------------------------------------------
  class arn_test_gate_timing extends arn_tb_traffic_test;
    int          port;
    logic [23:0] block;
    arn_ref_gate schedule;

    // PTP time at a register sample: captured time and its read cycle
    longint      anchor_cycle;
    longint      anchor_ns;
    longint      anchor_ps;
    longint      read_cycles;
    longint      last_read_ps;

    // Exact PTP time: a capture of the time base with its fraction and
    // tb_cycle_count, and the cycle count of a scheduler sample less its
    // address handshake cycle, found from CURRENT_TIME
    longint      exact_cycle;
    longint      exact_ns;
    longint      exact_fraction;
    longint      sample_offset;
    bit          offset_known;

    // MIN_LATENCY in force, read with every calibration
    longint      min_latency_ns;

    int          transitions;
    int          decision_samples;
    int          missed;
    longint      change_seen_ns;
    real         worst_error;
    real         worst_early;

    function new(arn_tb_env test_env, longint watchdog = 1_500_000);
      super.new(test_env, watchdog);
      schedule = new();
    endfunction

    // Read whose address handshake cycle is returned. Every register of the
    // block is sampled at the same latency from that cycle, so the latency
    // cancels between the time capture and the gate state read.
    task timed_read(logic [23:0] address, output logic [31:0] data, output longint cycle);
      virtual arn_tb_axil_if vif = arn_tb_env::axil_vif;
      @(negedge vif.clk);
      vif.araddr  = address;
      vif.arprot  = 3'b000;
      vif.arvalid = 1'b1;
      vif.rready  = 1'b1;
      while (!vif.arready) @(negedge vif.clk);
      cycle        = env.cycles();
      last_read_ps = $time;
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      while (!vif.rvalid) @(negedge vif.clk);
      read_cycles = env.cycles() - cycle;
      data = vif.rdata;
      if (vif.rresp != RESP_OKAY) env.error($sformatf("read %06h answered %0d", address, vif.rresp));
      @(negedge vif.clk);
      vif.rready = 1'b0;
    endtask

    task write_sch(logic [23:0] offset, logic [31:0] data);
      env.write(block + offset, data);
    endtask

    task read_sch(logic [23:0] offset, output logic [31:0] data);
      env.read(block + offset, data);
    endtask

    // Anchor the PTP time to the testbench cycle count. The time base gives
    // the time with its fraction at a cycle count, and the floor of the
    // scheduler's CURRENT_TIME then names the cycle count of its sample.
    task calibrate();
      logic [31:0] high;
      logic [31:0] low;
      logic [31:0] nanoseconds;
      logic [31:0] fraction;
      logic [31:0] count_low;
      logic [31:0] count_high;
      longint      cycle;
      longint      guess;
      longint      found;
      longint      edge_count;
      env.wait_cycles(16);

      // time base capture
      timed_read(TB_TIME_HIGH, high, cycle);
      env.read(TB_TIME_LOW, low);
      env.read(TB_TIME_NS, nanoseconds);
      env.read(TB_TIME_FRAC, fraction);
      env.read(TB_CYCLE_LOW, count_low);
      env.read(TB_CYCLE_HIGH, count_high);
      exact_cycle    = longint'(count_high[15:0]) << 32 | longint'(count_low);
      exact_ns       = (longint'(high[15:0]) << 32 | longint'(low)) * NS_PER_SECOND +
                       longint'(nanoseconds[29:0]);
      exact_fraction = longint'(fraction);

      // The captured edge lies between the read handshake and its answer
      edge_count = exact_cycle + env.core_release_cycle + RESET_EDGES;
      check(edge_count > cycle && edge_count <= cycle + read_cycles,
            $sformatf("time base capture of edge %0d is testbench edge %0d, outside the read at %0d to %0d",
                      exact_cycle, edge_count, cycle + 1, cycle + read_cycles));

      read_sch(SCH_MIN_LATENCY, count_low);
      min_latency_ns = longint'(count_low[15:0]);

      // scheduler capture
      timed_read(block + SCH_CURRENT_HIGH, high, cycle);
      read_sch(SCH_CURRENT_LOW, low);
      read_sch(SCH_CURRENT_NS, nanoseconds);
      anchor_cycle = cycle;
      anchor_ps    = last_read_ps;
      anchor_ns    = (longint'(high[15:0]) << 32 | longint'(low)) * NS_PER_SECOND +
                     longint'(nanoseconds[29:0]);

      // The cycle count whose whole nanoseconds match the scheduler capture
      guess = exact_cycle + longint'(real'(anchor_ns - exact_ns) / PTP_INCREMENT_NS);
      found = -1;
      for (longint count = guess - 3; count <= guess + 3; count++) begin
        longint ns;
        longint part;
        exact_of_count(count, ns, part);
        if (ns == anchor_ns) found = count;
      end
      if (found < 0) begin
        env.error($sformatf("CURRENT_TIME %0d ns matches no cycle of the time base capture (%0d ns at cycle %0d)",
                            anchor_ns, exact_ns, exact_cycle));
        return;
      end
      if (offset_known && found - cycle != sample_offset) begin
        env.error($sformatf("scheduler sample latency changed from %0d to %0d cycles",
                            sample_offset, found - cycle));
      end
      sample_offset = found - cycle;
      offset_known  = 1;
    endtask

    // PTP time at a tb_cycle_count, whole nanoseconds and 32 fraction bits
    function void exact_of_count(longint count, output longint ns, output longint fraction);
      longint fixed;
      fixed    = exact_fraction + (count - exact_cycle) * PTP_INCREMENT_FIXED;
      ns       = exact_ns + (fixed >>> 32);
      fraction = fixed & 64'hFFFF_FFFF;
    endfunction

    // PTP time of the scheduler sample of a read handshake cycle
    function real ptp_at(longint cycle);
      longint ns;
      longint fraction;
      exact_of_count(cycle + sample_offset, ns, fraction);
      return real'(ns) + real'(fraction) / FRACTION_UNIT;
    endfunction

    function longint ptp_ns_at(longint cycle);
      longint ns;
      longint fraction;
      exact_of_count(cycle + sample_offset, ns, fraction);
      return ns;
    endfunction

    function longint cycle_of(real ptp_ns);
      return anchor_cycle + longint'((ptp_ns - ptp_at(anchor_cycle)) / PTP_INCREMENT_NS);
    endfunction

    // First read handshake cycle whose sample has E = T + MIN_LATENCY at or
    // after a time
    function longint decision_cycle(longint time_ns);
      longint cycle = cycle_of(real'(time_ns - min_latency_ns)) - 3;
      while (ptp_ns_at(cycle) + min_latency_ns < time_ns) cycle++;
      return cycle;
    endfunction

    task check_anchor();
      longint first_cycle = anchor_cycle;
      longint first_ns    = anchor_ns;
      real    drift;
      env.wait_cycles($urandom_range(50, 500));
      calibrate();
      drift = real'(anchor_ns - first_ns) - real'(anchor_cycle - first_cycle) * PTP_INCREMENT_NS;
      check(drift > -1.5 && drift < 1.5,
            $sformatf("time capture latency not constant, %0.3f ns off", drift));
    endtask

    function arn_gate_list random_list(int entries, longint extension, longint slack);
      arn_gate_list list = new();
      for (int k = 0; k < entries; k++) begin
        logic [7:0] states = 8'($urandom);
        if (k > 0 && states == list.gates[k - 1]) states = ~states;
        list.add(states, $urandom_range(40, 1000));
      end
      list.cycle_time = list.total() + slack;
      list.extension  = extension;
      return list;
    endfunction

    task load_list(arn_gate_list list);
      for (int k = 0; k < list.length(); k++) begin
        write_sch(SCH_ADMIN_ENTRY + 24'(8 * k), {22'd0, 2'(list.operation[k]), list.gates[k]});
        write_sch(SCH_ADMIN_ENTRY + 24'(8 * k + 4), 32'(list.interval[k]));
      end
      write_sch(SCH_ADMIN_LENGTH, list.length());
      write_sch(SCH_ADMIN_CYCLE, 32'(list.cycle_time));
      write_sch(SCH_ADMIN_EXTENSION, 32'(list.extension));
      write_sch(SCH_ADMIN_BASE_HIGH, 32'((list.base_ns / NS_PER_SECOND) >> 32));
      write_sch(SCH_ADMIN_BASE_LOW, 32'(list.base_ns / NS_PER_SECOND));
      write_sch(SCH_ADMIN_BASE_NS, 32'(list.base_ns % NS_PER_SECOND));
    endtask

    // Commit and compare ConfigChangeTime with the expected one
    task commit(longint expected_ns, longint other_ns = -1, bit compare_time = 1);
      logic [31:0] status;
      logic [31:0] high;
      logic [31:0] low;
      logic [31:0] nanoseconds;
      longint      seen_ns;
      int          polls = 0;
      write_sch(SCH_CONFIG_CHANGE, 1);
      do begin
        read_sch(SCH_GATE_STATUS, status);
        polls++;
      end while (status[1] && polls < 200);
      check(!status[1], "commit still busy after 200 polls");
      check(status[0], "ConfigPending not set after the commit");
      read_sch(SCH_CHANGE_TIME_HIGH, high);
      read_sch(SCH_CHANGE_TIME_LOW, low);
      read_sch(SCH_CHANGE_TIME_NS, nanoseconds);
      seen_ns = (longint'(high[15:0]) << 32 | longint'(low)) * NS_PER_SECOND +
                longint'(nanoseconds[29:0]);
      check(!compare_time || seen_ns == expected_ns || seen_ns == other_ns,
            $sformatf("ConfigChangeTime %0d ns, expected %0d ns", seen_ns, expected_ns));
      change_seen_ns = seen_ns;
    endtask

    // One read of the gate states aimed at every transition up to a time.
    // Most reads fall on the transition's decision cycle, the first with
    // E >= t, or on the cycle after it, where the two gate states must
    // differ. Reads inside the skip window are taken but not compared.
    task sample_transitions(real until_ns, real skip_from_ns = -1.0, real skip_until_ns = -1.0);
      logic [31:0] value;
      longint      cycle;
      real         at_ns;
      int          first;
      first = schedule.index_at(ptp_at(env.cycles() + 40) + real'(min_latency_ns)) + 1;
      for (int k = (first < 1 ? 1 : first); k < schedule.events.size(); k++) begin
        real    boundary = real'(schedule.events[k].time_ns);
        longint target;
        int     pick;
        if (boundary > until_ns) break;
        if (schedule.events[k].gates == schedule.events[k - 1].gates) continue;
        target = decision_cycle(schedule.events[k].time_ns);
        pick   = $urandom_range(0, 9);
        if (pick >= 4 && pick < 8) target++;
        else if (pick >= 8) target += $urandom_range(0, 8) - 4;
        if (target <= env.cycles() + 1) begin
          missed++;
          continue;
        end
        env.wait_cycles(int'(target - env.cycles() - 1));
        timed_read(block + SCH_OPER_GATE_STATES, value, cycle);
        at_ns = ptp_at(cycle) + real'(min_latency_ns);
        if (at_ns >= skip_from_ns && at_ns < skip_until_ns) continue;
        compare(cycle, value[7:0]);
      end
    endtask

    // The gate states in use in cycle r were loaded by the comparison in
    // cycle r - 1, so they are the schedule's at E(r - 1). A sample that
    // still shows the old states where E(r) has passed a transition bounds
    // that transition's error from below by E(r) - t, exactly.
    function void compare(longint cycle, logic [7:0] seen);
      longint decision_ns;
      real    at_ns;
      logic   [7:0] expected;
      decision_ns = ptp_ns_at(cycle - 1) + min_latency_ns;
      at_ns       = ptp_at(cycle) + real'(min_latency_ns);
      expected    = schedule.state_at(real'(decision_ns));
      transitions++;
      if (seen == expected) begin
        int index_now = schedule.index_at(at_ns);
        if (index_now >= 0 && schedule.state_at(at_ns) != expected) begin
          real error = at_ns - real'(schedule.events[index_now].time_ns);
          decision_samples++;
          if (error > worst_error) worst_error = error;
        end
      end else begin
        real error = schedule.explain(at_ns, seen, 200.0);
        if (error > 0.0 && error > worst_error) worst_error = error;
        if (error <= 0.0) begin
          // early: shown before the decision cycle of the transition
          error = schedule.explain(real'(decision_ns), seen, 200.0);
          if (-error > worst_early) worst_early = -error;
        end
        env.error($sformatf("gates %02h in the cycle of E = %0.3f ns, schedule %02h from E(r - 1) = %0d ns, error %0.3f ns",
                            seen, at_ns, expected, decision_ns, error));
      end
    endfunction

    // Forward or backward step of the time base while a list runs
    task time_step(longint step_ns, arn_gate_list list);
      longint write_cycle;
      real    low_point;
      real    high_point;
      longint start_low;
      longint start_high;
      env.write(TB_OFFSET_SEC, 32'(step_ns / NS_PER_SECOND));
      write_cycle = env.cycles();
      env.write(TB_OFFSET_NS, 32'(step_ns % NS_PER_SECOND));
      calibrate();

      // The step lands between the write and the calibration read
      low_point  = ptp_at(write_cycle) + min_latency_ns + SEARCH_LEAD_NS;
      high_point = ptp_at(anchor_cycle) + min_latency_ns + SEARCH_LEAD_NS;
      start_low  = arn_ref_gate::first_start(list.base_ns, list.cycle_time, longint'(low_point));
      start_high = arn_ref_gate::first_start(list.base_ns, list.cycle_time,
                                             longint'(high_point) + 1);
      schedule.clear();
      schedule.hold(longint'(ptp_at(write_cycle)), 8'h00);
      void'(schedule.run(list, start_high, start_high + 6 * list.cycle_time));
      $display("time step %0d ns: list restarts at %0d ns", step_ns, start_high);
      sample_transitions(real'(start_high + 6 * list.cycle_time), real'(start_low) - 5.0,
                         real'(start_high) + 5.0);
    endtask

    virtual task run();
      arn_gate_list first;
      arn_gate_list second;
      logic [31:0]  value;
      longint       start_ns;
      longint       change_ns;
      longint       end_ns;

      port  = $urandom_range(0, NUM_PORTS - 1);
      block = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      calibrate();
      check_anchor();

      // first list, started in the future from the admin states
      first         = random_list(10, 2_000, $urandom_range(0, 300));
      first.base_ns = anchor_ns + 30_000 + $urandom_range(0, 999);
      load_list(first);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(first.base_ns);
      schedule.hold(0, 8'hFF);

      // second list, its change in the extension of a cycle of the first
      second         = random_list(12, 0, 0);
      change_ns      = first.base_ns + 14 * first.cycle_time + $urandom_range(1, 1_500);
      second.base_ns = change_ns;
      end_ns         = schedule.run(first, first.base_ns, 0, change_ns);
      void'(schedule.run(second, end_ns, end_ns + 8 * second.cycle_time));
      $display("port %0d: list of 10 from %0d ns, cycle %0d ns; list of 12 from %0d ns, cycle %0d ns",
               port, first.base_ns, first.cycle_time, change_ns, second.cycle_time);

      sample_transitions(real'(first.base_ns + 4 * first.cycle_time));
      load_list(second);
      commit(change_ns);
      sample_transitions(real'(end_ns + 8 * second.cycle_time));

      read_sch(SCH_GATE_STATUS, value);
      check(!value[0] && value[2], $sformatf("GATE_STATUS %08h after the swap", value));
      read_sch(SCH_OPER_LENGTH, value);
      check(value == 12, $sformatf("OperControlListLength %0d, expected 12", value));
      read_sch(SCH_OPER_CYCLE, value);
      check(value == second.cycle_time, $sformatf("OperCycleTime %0d, expected %0d", value,
                                                  second.cycle_time));
      read_sch(SCH_OPER_BASE_NS, value);
      check(value == second.base_ns % NS_PER_SECOND, $sformatf("OperBaseTime ns %0d", value));

      // forward and backward steps
      time_step(123_000_000, second);
      time_step(-45_000_000, second);
      check_anchor();

      check(transitions > 200, $sformatf("only %0d transitions sampled", transitions));
      check(decision_samples > 50, $sformatf("only %0d samples fell on a decision cycle",
                                             decision_samples));
      $display("FIGURE gate_timing worst transition error %0.3f ns at the gate-state register, exact time base, %0d samples on a decision cycle of %0d transitions sampled, %0d not sampled, worst early %0.3f ns, target 0 to %0.3f ns (make top-default.gate_timing)",
               worst_error, decision_samples, transitions, missed, worst_early,
               TRANSITION_TARGET_NS);
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // List swap while an express frame sits in its guard band
  // ---------------------------------------------------------------------------
  // Class 7 has 3-us windows and class 2 the rest of a 6-us cycle. The new
  // list takes effect 1 us into a class 7 window and closes it 500 ns early,
  // so the close time of frames already in the guard band moves.
  class arn_test_gate_guard_swap extends arn_test_gate_timing;
    arn_gate_pin_monitor pins;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
    endfunction

    // Exact time line of the pins from the last time base capture, and the
    // gate timing registers in force
    task anchor_pins();
      logic [31:0] value;
      real         byte_ns;
      pins.reference               = new();
      pins.reference.edge_number   = exact_cycle;
      pins.reference.edge_ns       = exact_ns;
      pins.reference.edge_fraction = exact_fraction;
      pins.reference.release_cycle = env.core_release_cycle;
      read_sch(SCH_MIN_LATENCY, value);
      pins.min_latency_ns = real'(value[15:0]);
      read_sch(SCH_LATENCY_SPREAD, value);
      pins.spread_ns = real'(value[15:0]);
      read_sch(SCH_OPEN_LEAD, value);
      pins.open_lead_ns = real'(value[15:0]);
      read_sch(SCH_BYTE_TIME, value);
      byte_ns = real'(value[19:0]) / 65536.0;
      read_sch(SCH_GUARD_BAND, value);
      pins.guard_ns = real'(value[15:0]) * byte_ns;
    endtask

    // One frame from an ingress port to the gated port, ready after a delay
    function arn_frame send_one(int ingress, int size, longint delay_ps);
      arn_frame item;
      item              = build_frame(station(port, 0), station(ingress, 0), size);
      item.ingress_port = ingress;
      item.ready_ps     = $time + delay_ps;
      env.send(item);
      return item;
    endfunction

    task send_traffic(int ingress, int count, longint spacing_ps);
      for (int k = 0; k < count; k++) begin
        arn_frame item;
        item              = build_frame(station(port, 0), station(ingress, 0),
                                        $urandom_range(64, 1518));
        item.ingress_port = ingress;
        item.ready_ps     = $time + k * spacing_ps + $urandom_range(0, 999) * 1000;
        env.send(item);
      end
    endtask

    virtual task run();
      arn_gate_list first;
      arn_gate_list second;
      int           express;
      int           other;
      longint       change_ns;
      longint       end_ns;

      port    = $urandom_range(0, NUM_PORTS - 1);
      express = (port + 1) % NUM_PORTS;
      other   = (port + 2) % NUM_PORTS;
      block   = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(express, 1, 7, 1);
      env.settings.set_port(other, 1, 2, 1);

      pins = new(env, port, scoreboard);
      pins.class_of_ingress[express] = 7;
      pins.class_of_ingress[other]   = 2;
      env.monitors[port].listener    = pins;
      pins.listen_ingress(express);
      pins.listen_ingress(other);
      pins.start();

      calibrate();
      first = new();
      first.add(8'h80, 3_000);
      first.add(8'h04, 3_000);
      first.cycle_time = 6_000;
      first.extension  = 0;
      first.base_ns    = anchor_ns + 20_000;
      load_list(first);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(first.base_ns);

      second = new();
      second.add(8'h80, 1_500);
      second.add(8'h04, 4_500);
      second.cycle_time = 6_000;
      second.extension  = 0;
      change_ns         = first.base_ns + 12 * first.cycle_time + 1_000;
      second.base_ns    = change_ns;

      schedule.hold(0, 8'hFF);
      end_ns = schedule.run(first, first.base_ns, 0, change_ns);
      void'(schedule.run(second, end_ns, end_ns + 40 * second.cycle_time));
      calibrate();
      anchor_pins();
      pins.schedule = schedule;

      send_traffic(express, 60, 2_000_000);
      send_traffic(other, 60, 2_000_000);
      env.wait_cycles(int'(cycle_of(real'(first.base_ns + first.cycle_time)) - env.cycles()));
      load_list(second);
      commit(change_ns);
      env.drain(400_000, 6_000);
      check(real'(ptp_at(env.cycles())) < real'(end_ns + 40 * second.cycle_time),
            "traffic outlasted the modelled schedule");
      check_anchor();

      check(pins.frames[7] == 60 && pins.frames[2] == 60,
            $sformatf("classes 7 and 2 sent %0d and %0d of 60 frames", pins.frames[7],
                      pins.frames[2]));
      $display("FIGURE gate_guard_swap least slack %0.1f ns before the close and %0.1f ns after the opening, %0.1f ns spread, tolerance %0.1f ns, %0d frames (make top-default.gate_guard_swap)",
               pins.least_close_ns, pins.least_open_ns, pins.spread_ns, pins.tolerance_ns,
               pins.frames[7] + pins.frames[2]);
      pins.report("gate_guard_swap");
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Hold and release with preemptable traffic
  // ---------------------------------------------------------------------------
  // Express class 7 has 2-us windows opened by Set-And-Hold-MAC, and the
  // preemptable class 2 the rest of a 6-us cycle after Set-And-Release-MAC.
  // Preemption is enabled with verification on the gated port.
  class arn_test_gate_hold extends arn_test_gate_guard_swap;
    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    virtual task run();
      arn_gate_list   list;
      int             express;
      int             other;
      verify_status_e status;

      port    = $urandom_range(0, NUM_PORTS - 1);
      express = (port + 1) % NUM_PORTS;
      other   = (port + 2) % NUM_PORTS;
      block   = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(express, 1, 7, 1);
      env.settings.set_port(other, 1, 2, 1);
      env.settings.set_pmac_mask(port, 8'h04);
      env.monitors[port].answer_verify = 1;
      env.settings.set_preemption(port, 1, 0);
      env.settings.wait_verify(port, VERIFY_SUCCEEDED, 200_000, status);
      check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s", port, status.name()));

      pins = new(env, port, scoreboard);
      pins.class_of_ingress[express] = 7;
      pins.class_of_ingress[other]   = 2;
      env.monitors[port].listener    = pins;
      pins.listen_ingress(express);
      pins.listen_ingress(other);
      pins.start();

      calibrate();
      list = new();
      list.add(8'h80, 2_000, 1);
      list.add(8'h04, 4_000, 2);
      list.cycle_time = 6_000;
      list.extension  = 0;
      list.base_ns    = anchor_ns + 20_000;
      load_list(list);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(list.base_ns);
      schedule.hold(0, 8'hFF);
      void'(schedule.run(list, list.base_ns, list.base_ns + 60 * list.cycle_time));
      calibrate();
      anchor_pins();
      pins.schedule = schedule;

      // long preemptable frames keep class 2 busy into every hold
      for (int k = 0; k < 50; k++) begin
        arn_frame item;
        item              = build_frame(station(port, 0), station(other, 0),
                                        $urandom_range(600, 1518));
        item.ingress_port = other;
        item.ready_ps     = $time + 20_000_000 + k * 5_000_000;
        env.send(item);
        item              = build_frame(station(port, 0), station(express, 0),
                                        $urandom_range(64, 600));
        item.ingress_port = express;
        item.ready_ps     = $time + 20_000_000 + k * 5_000_000 + $urandom_range(0, 4999) * 1000;
        env.send(item);
      end
      env.drain(400_000, 6_000);
      check(real'(ptp_at(env.cycles())) < real'(list.base_ns + 60 * list.cycle_time),
            "traffic outlasted the modelled schedule");

      check(pins.preempted > 0, "no preemptable frame was cut at a hold");
      check(pins.frames[7] == 50 && pins.frames[2] == 50,
            $sformatf("classes 7 and 2 sent %0d and %0d of 50 frames", pins.frames[7],
                      pins.frames[2]));
      $display("FIGURE gate_hold least slack %0.1f ns before the close and %0.1f ns after the opening, %0.1f ns spread, tolerance %0.1f ns, %0d frames, %0d preempted (make top-default.gate_hold)",
               pins.least_close_ns, pins.least_open_ns, pins.spread_ns, pins.tolerance_ns,
               pins.frames[7] + pins.frames[2], pins.preempted);
      pins.report("gate_hold");
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Base times in the past and a list of one entry
  // ---------------------------------------------------------------------------
  // A base time of 0 with no list running, then one 3.7 ms in the past while a
  // list of short entries runs, then a list of one entry. The change time is
  // the first cycle start after the search point, which lies 1,024 ns plus
  // MIN_LATENCY after the commit, and ConfigChangeError counts only the
  // change that replaces a running list.
  class arn_test_gate_base_past extends arn_test_gate_timing;
    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
    endfunction

    // Commit a list whose base time is in the past. The search point lies
    // between the commit write and the first poll that shows the commit done,
    // so the change time must be a cycle start of the list inside that span.
    task commit_past(arn_gate_list list);
      longint low_start;
      longint high_start;
      logic [31:0] status;
      low_start = arn_ref_gate::first_start(list.base_ns, list.cycle_time,
                                            longint'(ptp_at(env.cycles()) + min_latency_ns +
                                                     SEARCH_LEAD_NS));
      commit(-1, -1, 0);
      high_start = arn_ref_gate::first_start(list.base_ns, list.cycle_time,
                                             longint'(ptp_at(env.cycles()) + min_latency_ns +
                                                      SEARCH_LEAD_NS) + 1);
      check(change_seen_ns >= low_start && change_seen_ns <= high_start &&
            change_seen_ns == arn_ref_gate::first_start(list.base_ns, list.cycle_time,
                                                        change_seen_ns),
            $sformatf("ConfigChangeTime %0d ns, expected a cycle start from %0d to %0d ns",
                      change_seen_ns, low_start, high_start));
    endtask

    virtual task run();
      arn_gate_list first;
      arn_gate_list second;
      arn_gate_list single;
      logic [31:0]  value;
      longint       end_ns;

      port  = $urandom_range(0, NUM_PORTS - 1);
      block = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);

      // a clock 5 s from its epoch, so that a base 3.7 ms back is valid
      env.write(TB_OFFSET_SEC, 5);
      env.write(TB_OFFSET_NS, 0);
      calibrate();

      // base time 0, no list running
      first = new();
      for (int k = 0; k < 4; k++) first.add(8'($urandom) | 8'h01 << k, $urandom_range(60, 100));
      first.cycle_time = first.total();
      first.extension  = 0;
      first.base_ns    = 0;
      load_list(first);
      write_sch(SCH_GATE_ENABLED, 1);
      commit_past(first);
      schedule.hold(0, 8'hFF);
      void'(schedule.run(first, change_seen_ns, change_seen_ns + 400 * first.cycle_time));
      sample_transitions(real'(change_seen_ns + 60 * first.cycle_time));
      read_sch(SCH_CHANGE_ERROR, value);
      check(value == 0, $sformatf("ConfigChangeError %0d with no list running", value));

      // base time 3.7 ms in the past while the first list runs
      second = random_list(6, 0, 0);
      calibrate();
      second.base_ns = anchor_ns - 3_700_000 + $urandom_range(0, 999);
      load_list(second);
      commit_past(second);
      schedule.clear();
      schedule.hold(0, 8'hFF);
      end_ns = schedule.run(first, change_seen_ns - 40 * first.cycle_time -
                            (change_seen_ns - first.base_ns) % first.cycle_time, 0,
                            change_seen_ns);
      void'(schedule.run(second, end_ns, end_ns + 20 * second.cycle_time));
      sample_transitions(real'(end_ns + 10 * second.cycle_time));
      read_sch(SCH_CHANGE_ERROR, value);
      check(value == 1, $sformatf("ConfigChangeError %0d after a change into a running list",
                                  value));
      read_sch(SCH_OPER_LENGTH, value);
      check(value == 6, $sformatf("OperControlListLength %0d, expected 6", value));

      // a list of one entry holds its states for good
      single = new();
      single.add(8'h5A, 100);
      single.cycle_time = 100;
      single.extension  = 0;
      calibrate();
      single.base_ns = anchor_ns + 20_000;
      load_list(single);
      commit(single.base_ns);
      schedule.clear();
      schedule.hold(0, 8'hFF);
      end_ns = schedule.run(second, change_seen_ns - 40 * second.cycle_time -
                            (change_seen_ns - second.base_ns) % second.cycle_time, 0,
                            change_seen_ns);
      void'(schedule.run(single, end_ns, end_ns + 40 * single.cycle_time));
      sample_transitions(real'(end_ns + 10 * single.cycle_time));
      for (int k = 0; k < 20; k++) begin
        longint cycle;
        timed_read(block + SCH_OPER_GATE_STATES, value, cycle);
        check(value[7:0] == 8'h5A, $sformatf("gates %02h under a list of one entry", value[7:0]));
        env.wait_cycles($urandom_range(1, 50));
      end
      check(transitions > 100, $sformatf("only %0d transitions sampled", transitions));
      $display("FIGURE gate_base_past worst transition error %0.3f ns at the gate-state register, exact time base, %0d samples on a decision cycle of %0d transitions sampled, %0d not sampled (make top-default.gate_base_past)",
               worst_error, decision_samples, transitions, missed);
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // DWRR shares with the gates open
  // ---------------------------------------------------------------------------
  // Three best-effort classes with quanta of 1,500, 3,000 and 6,000 bytes,
  // each fed at line rate from its own port. While all three are backlogged
  // the bytes at the pins follow the quanta, within two frames per class.
  class arn_test_gate_dwrr extends arn_test_gate_guard_swap;
    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    virtual task run();
      int     ingress[3];
      int     tclass[3]  = '{1, 2, 3};
      int     quantum[3] = '{1_500, 3_000, 6_000};
      int     size;
      longint total;
      real    share;
      real    expected;
      real    worst;

      port  = $urandom_range(0, NUM_PORTS - 1);
      block = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      size  = 1_000;
      env.wait_cycles(100);
      learn_stations();
      pins = new(env, port, scoreboard);
      pins.count_limit = 150;
      env.monitors[port].listener = pins;
      write_sch(24'h000, (32'd2 << 2) | (32'd2 << 4) | (32'd2 << 6));
      foreach (ingress[i]) begin
        ingress[i] = (port + 1 + i) % NUM_PORTS;
        env.settings.set_port(ingress[i], 1, tclass[i], 1);
        write_sch(24'h020 + 24'(4 * tclass[i]), quantum[i]);
        pins.class_of_ingress[ingress[i]] = tclass[i];
      end
      // 100 frames a class keep every class queued until 150 have been counted
      for (int k = 0; k < 100; k++) begin
        foreach (ingress[i]) begin
          arn_frame item;
          item              = build_frame(station(port, 0), station(ingress[i], 0), size);
          item.ingress_port = ingress[i];
          item.ready_ps     = $time;
          env.send(item);
        end
      end
      env.drain(400_000);
      check_refusals();

      total = 0;
      foreach (tclass[i]) total += pins.bytes[tclass[i]];
      check(pins.counted == 150, $sformatf("only %0d frames counted", pins.counted));
      worst = 0.0;
      foreach (tclass[i]) begin
        share    = real'(pins.bytes[tclass[i]]) / real'(total);
        expected = real'(quantum[i]) / 10_500.0;
        if (share - expected > worst) worst = share - expected;
        if (expected - share > worst) worst = expected - share;
        check(share - expected < 2.0 * size / real'(total) &&
              expected - share < 2.0 * size / real'(total),
              $sformatf("class %0d share %0.4f, expected %0.4f", tclass[i], share, expected));
      end
      $display("FIGURE gate_dwrr worst share error %0.4f over %0d bytes, limit %0.4f (make top-default.gate_dwrr)",
               worst, total, 2.0 * size / real'(total));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Window shorter than a frame
  // ---------------------------------------------------------------------------
  // Class 3 has a 300-ns window and a 3-us window in a 9-us cycle. Its frames
  // of 300 to 1,518 bytes need at least 326 ns with the latency spread, so
  // none fits the short window and each waits for the long one.
  class arn_test_gate_short_window extends arn_test_gate_guard_swap;
    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    virtual task run();
      arn_gate_list list;
      int           gated;
      int           other;
      int           short_starts;
      int           long_starts;
      longint       stop_ns;

      port  = $urandom_range(0, NUM_PORTS - 1);
      gated = (port + 1) % NUM_PORTS;
      other = (port + 2) % NUM_PORTS;
      block = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(gated, 1, 3, 1);
      env.settings.set_port(other, 1, 1, 1);
      pins = new(env, port, scoreboard);
      pins.class_of_ingress[gated] = 3;
      pins.class_of_ingress[other] = 1;
      env.monitors[port].listener  = pins;
      pins.listen_ingress(gated);
      pins.listen_ingress(other);
      pins.start();

      calibrate();
      list = new();
      list.add(8'h08, 300);
      list.add(8'h02, 3_000);
      list.add(8'h08, 3_000);
      list.add(8'h02, 2_700);
      list.cycle_time = 9_000;
      list.extension  = 0;
      list.base_ns    = anchor_ns + 20_000;
      load_list(list);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(list.base_ns);
      schedule.hold(0, 8'hFF);
      stop_ns = list.base_ns + 50 * list.cycle_time;
      void'(schedule.run(list, list.base_ns, stop_ns));
      calibrate();
      anchor_pins();
      pins.schedule = schedule;

      for (int k = 0; k < 60; k++) begin
        void'(send_one(gated, $urandom_range(300, 1518),
                       20_000_000 + k * 4_500_000 + $urandom_range(0, 999) * 1000));
        void'(send_one(other, $urandom_range(64, 1518),
                       20_000_000 + k * 4_500_000 + $urandom_range(0, 999) * 1000));
      end
      env.drain(400_000, 6_000);
      check(ptp_at(env.cycles()) < real'(stop_ns), "traffic outlasted the modelled schedule");

      // Window in which each class 3 frame started, by its length. A start
      // up to 100 ns early is still given to the window, because the pin
      // monitor reports early starts on its own.
      for (int index = 1; index + 1 < schedule.events.size(); index++) begin
        real    open_ns;
        longint length;
        if (!schedule.events[index].gates[3]) continue;
        open_ns = real'(schedule.events[index].time_ns);
        length  = schedule.events[index + 1].time_ns - schedule.events[index].time_ns;
        foreach (pins.log_start_ps[k]) begin
          real start_ns;
          if (pins.log_class[k] != 3) continue;
          start_ns = pins.ptp_of(pins.log_start_ps[k]);
          if (start_ns < open_ns - 100.0 || start_ns >= open_ns + real'(length)) continue;
          if (length == 300) short_starts++;
          if (length == 3_000) long_starts++;
        end
      end
      check(short_starts == 0, $sformatf("%0d class 3 frames started in the 300-ns window",
                                         short_starts));
      check(long_starts == 60, $sformatf("%0d of 60 class 3 frames started in the 3-us window",
                                         long_starts));
      check(pins.frames[3] == 60 && pins.frames[1] == 60,
            $sformatf("classes 3 and 1 sent %0d and %0d of 60 frames", pins.frames[3],
                      pins.frames[1]));
      $display("FIGURE gate_short_window %0d class 3 frames in the 300-ns window, %0d in the 3-us window, least slack %0.1f ns before the close and %0.1f ns after the opening (make top-default.gate_short_window)",
               short_starts, long_starts, pins.least_close_ns, pins.least_open_ns);
      pins.report("gate_short_window");
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Maximum SDU against the window
  // ---------------------------------------------------------------------------
  // Copies longer than MAX_SDU of their class are marked as dropped on the
  // scoreboard and counted per class
  class arn_sdu_listener extends arn_listener;
    arn_scoreboard scoreboard;
    int            egress;
    int            limit[NUM_CLASSES];
    int            expected_drops[NUM_CLASSES];

    function new(arn_scoreboard board, int port);
      scoreboard = board;
      egress     = port;
      foreach (limit[c]) limit[c] = 9_222;
    endfunction

    virtual function void ingress_done(arn_frame item);
      scoreboard.ingress_done(item);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        foreach (scoreboard.expected[egress][c][i]) begin
          arn_copy copy = scoreboard.expected[egress][c][i];
          if (copy.source == item && copy.data.size() > limit[c] && !copy.may_drop) begin
            copy.may_drop = 1;
            expected_drops[c]++;
          end
        end
      end
    endfunction

    virtual function void egress_frame(arn_observed item);
      scoreboard.egress_frame(item);
    endfunction
  endclass

  // Class 5 has a 2-us window in a 6-us cycle. With MAX_SDU at 1,000 bytes
  // every longer frame is discarded and counted, including those that would
  // fit the window. With MAX_SDU at its reset value a 3,000-byte head can
  // never fit, waits and holds the frames behind it until the gates open.
  class arn_test_gate_max_sdu extends arn_test_gate_guard_swap;
    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    virtual task run();
      arn_gate_list    list;
      arn_sdu_listener sdu;
      int              gated;
      int              other;
      int              sent_before;
      int              first_after;
      logic     [31:0] value;
      longint          stop_ns;
      longint          open_ps;
      longint          opened_ns;

      port  = $urandom_range(0, NUM_PORTS - 1);
      gated = (port + 1) % NUM_PORTS;
      other = (port + 2) % NUM_PORTS;
      block = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(gated, 1, 5, 1);
      env.settings.set_port(other, 1, 1, 1);
      pins = new(env, port, scoreboard);
      pins.class_of_ingress[gated] = 5;
      pins.class_of_ingress[other] = 1;
      env.monitors[port].listener  = pins;
      sdu = new(scoreboard, port);
      env.drivers[gated].listener = sdu;
      env.drivers[other].listener = sdu;
      pins.listen_ingress(gated);
      pins.listen_ingress(other);
      pins.start();

      calibrate();
      list = new();
      list.add(8'h20, 2_000);
      list.add(8'h02, 4_000);
      list.cycle_time = 6_000;
      list.extension  = 0;
      list.base_ns    = anchor_ns + 20_000;
      load_list(list);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(list.base_ns);
      schedule.hold(0, 8'hFF);
      stop_ns = list.base_ns + 60 * list.cycle_time;
      void'(schedule.run(list, list.base_ns, stop_ns));
      calibrate();
      anchor_pins();
      pins.schedule = schedule;

      // oversize frames, some of which would fit the window
      sdu.limit[5] = 1_000;
      write_sch(SCH_MAX_SDU + 24'(4 * 5), 1_000);
      for (int k = 0; k < 50; k++) begin
        void'(send_one(gated, $urandom_range(64, 1518), 20_000_000 + k * 3_000_000));
        if (k % 2 == 0) void'(send_one(other, $urandom_range(64, 1518), 20_000_000 + k * 3_000_000));
      end
      env.drain(300_000, 6_000);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        read_sch(SCH_SDU_DROPS + 24'(4 * c), value);
        check(value == sdu.expected_drops[c], $sformatf("SDU_DROPS of class %0d is %0d, expected %0d",
                                                        c, value, sdu.expected_drops[c]));
      end
      check(sdu.expected_drops[5] > 5 && sdu.expected_drops[5] < 45,
            $sformatf("%0d oversize frames drawn", sdu.expected_drops[5]));
      check(pins.frames[5] == 50 - sdu.expected_drops[5] && pins.frames[1] == 25,
            $sformatf("classes 5 and 1 sent %0d of %0d and %0d of 25 frames", pins.frames[5],
                      50 - sdu.expected_drops[5], pins.frames[1]));

      // a head no longer than MAX_SDU but longer than every window
      sdu.limit[5] = 9_222;
      write_sch(SCH_MAX_SDU + 24'(4 * 5), 9_222);
      sent_before = pins.frames[5];
      void'(send_one(gated, 3_000, 0));
      for (int k = 0; k < 5; k++) void'(send_one(gated, 200, 4_000_000));
      env.wait_cycles(40_000);
      check(pins.frames[5] == sent_before,
            $sformatf("%0d class 5 frames sent past a head longer than its window",
                      pins.frames[5] - sent_before));
      read_sch(SCH_SDU_DROPS + 24'(4 * 5), value);
      check(value == sdu.expected_drops[5], $sformatf("SDU_DROPS of class 5 moved to %0d", value));
      check(ptp_at(env.cycles()) < real'(stop_ns), "held phase outlasted the modelled schedule");

      // All gates open: the held frames leave in order. The opening is
      // placed at the start of the write, which is early by its latency.
      opened_ns = longint'(ptp_at(env.cycles()));
      write_sch(SCH_GATE_ENABLED, 0);
      open_ps = $time;
      schedule.stop(opened_ns, 8'hFF, 1);
      env.drain(100_000, 6_000);
      first_after = -1;
      foreach (pins.log_start_ps[k]) begin
        if (first_after < 0 && pins.log_class[k] == 5 && pins.log_start_ps[k] > open_ps) begin
          first_after = pins.log_bytes[k];
        end
      end
      check(pins.frames[5] == sent_before + 6,
            $sformatf("%0d of 6 held class 5 frames sent after the gates opened",
                      pins.frames[5] - sent_before));
      check(first_after == 3_000, $sformatf("first held frame sent has %0d bytes, expected 3000",
                                            first_after));
      $display("FIGURE gate_max_sdu %0d of 50 class 5 frames over MAX_SDU dropped and counted, a 3,000-byte head held for %0d cycles with 5 frames behind it, least slack %0.1f ns before the close (make top-default.gate_max_sdu)",
               sdu.expected_drops[5], 40_000, pins.least_close_ns);
      pins.report("gate_max_sdu");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Cycle time extension and a list of one entry at the pins
  // ---------------------------------------------------------------------------
  // Class 7 has 2-us windows and class 2 the rest of a 6-us cycle with a
  // 2.5-us extension. The change to a list of one entry that opens only
  // class 7 falls 1.2 us after a cycle end, so that cycle is extended and
  // class 7 stays closed for 1.2 us more. Then class 2 stays closed for good.
  class arn_test_gate_extension extends arn_test_gate_guard_swap;
    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    virtual task run();
      arn_gate_list first;
      arn_gate_list single;
      int           express;
      int           other;
      longint       cycle_end_ns;
      longint       change_ns;
      longint       end_ns;
      longint       close_ns;
      int           in_extension;
      int           after_change;
      int           held_sent;
      int           held_count;
      longint       opened_ns;
      logic  [31:0] value;

      port    = $urandom_range(0, NUM_PORTS - 1);
      express = (port + 1) % NUM_PORTS;
      other   = (port + 2) % NUM_PORTS;
      block   = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(express, 1, 7, 1);
      env.settings.set_port(other, 1, 2, 1);
      pins = new(env, port, scoreboard);
      pins.class_of_ingress[express] = 7;
      pins.class_of_ingress[other]   = 2;
      env.monitors[port].listener    = pins;
      pins.listen_ingress(express);
      pins.listen_ingress(other);
      pins.start();

      calibrate();
      first = new();
      first.add(8'h80, 2_000);
      first.add(8'h04, 4_000);
      first.cycle_time = 6_000;
      first.extension  = 2_500;
      first.base_ns    = anchor_ns + 20_000;
      load_list(first);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(first.base_ns);

      single = new();
      single.add(8'h80, 1_000);
      single.cycle_time = 1_000;
      single.extension  = 0;
      cycle_end_ns      = first.base_ns + 10 * first.cycle_time;
      change_ns         = cycle_end_ns + 1_200;
      single.base_ns    = change_ns;

      schedule.hold(0, 8'hFF);
      end_ns = schedule.run(first, first.base_ns, 0, change_ns);
      void'(schedule.run(single, end_ns, end_ns + 60 * single.cycle_time));
      close_ns = end_ns + 40_000;
      calibrate();
      anchor_pins();
      pins.schedule = schedule;

      // class 7 offered more than its windows carry, so it waits at every opening
      send_traffic(express, 60, 1_500_000);
      send_traffic(other, 45, 2_000_000);
      env.wait_cycles(int'(cycle_of(real'(first.base_ns + first.cycle_time)) - env.cycles()));
      load_list(single);
      commit(change_ns);
      env.wait_cycles(int'(cycle_of(real'(close_ns)) - env.cycles()));
      read_sch(SCH_OPER_LENGTH, value);
      check(value == 1, $sformatf("OperControlListLength %0d, expected 1", value));
      read_sch(SCH_OPER_CYCLE, value);
      check(value == 1_000, $sformatf("OperCycleTime %0d, expected 1000", value));
      read_sch(SCH_OPER_GATE_STATES, value);
      check(value[7:0] == 8'h80, $sformatf("gates %02h under the list of one entry", value[7:0]));

      // class 2 waits until the gates open
      held_count = 0;
      foreach (scoreboard.expected[port][2][i]) held_count++;
      opened_ns = longint'(ptp_at(env.cycles()));
      write_sch(SCH_GATE_ENABLED, 0);
      schedule.stop(opened_ns, 8'hFF, 1);
      env.drain(200_000, 6_000);

      // A start up to 100 ns before an opening is left to the pin monitor
      foreach (pins.log_start_ps[k]) begin
        real start_ns = pins.ptp_of(pins.log_start_ps[k]);
        if (pins.log_class[k] == 7 && start_ns >= real'(cycle_end_ns) - 100.0 &&
            start_ns < real'(change_ns) - 100.0) in_extension++;
        if (pins.log_class[k] == 7 && start_ns >= real'(change_ns) &&
            start_ns < real'(change_ns + 2_000)) after_change++;
        if (pins.log_class[k] == 2 && start_ns >= real'(change_ns) &&
            start_ns < real'(close_ns)) held_sent++;
      end
      check(in_extension == 0, $sformatf("%0d class 7 frames started in the extended cycle",
                                         in_extension));
      check(after_change > 0, "no class 7 frame waited for the end of the extended cycle");
      check(held_sent == 0, $sformatf("%0d class 2 frames sent under the list of one entry",
                                      held_sent));
      check(held_count > 0, "no class 2 frame was held by the list of one entry");
      check(pins.frames[7] == 60 && pins.frames[2] == 45,
            $sformatf("classes 7 and 2 sent %0d of 60 and %0d of 45 frames", pins.frames[7],
                      pins.frames[2]));
      $display("FIGURE gate_extension %0d class 7 frames in the 1.2-us extension, %0d within 2 us after it, %0d class 2 frames held by the list of one entry, least slack %0.1f ns before the close and %0.1f ns after the opening (make top-default.gate_extension)",
               in_extension, after_change, held_count, pins.least_close_ns, pins.least_open_ns);
      pins.report("gate_extension");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Backward time step at the pins
  // ---------------------------------------------------------------------------
  // Class 7 and class 2 alternate in 3-us windows. The clock steps back by
  // about 30 us while both have frames queued. Frames picked before the step end
  // on the old time line. After it no frame starts until the list restarts
  // at the first cycle start after the search point, and the later frames
  // follow the list on the new time line. Frames stay at or below 600 bytes,
  // so every frame picked before the step starts within 900 ns of it.
  class arn_test_gate_step_pins extends arn_test_gate_guard_swap;
    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    virtual task run();
      arn_gate_list list;
      arn_ref_gate  old_schedule;
      int           express;
      int           other;
      longint       step_ns;
      longint       write_cycle;
      longint       write_begin_ps;
      longint       write_end_ps;
      longint       start_low;
      longint       start_high;
      longint       stop_ns;
      int           quiet_starts;
      int           resumed;

      port    = $urandom_range(0, NUM_PORTS - 1);
      express = (port + 1) % NUM_PORTS;
      other   = (port + 2) % NUM_PORTS;
      block   = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(express, 1, 7, 1);
      env.settings.set_port(other, 1, 2, 1);
      pins = new(env, port, scoreboard);
      pins.class_of_ingress[express] = 7;
      pins.class_of_ingress[other]   = 2;
      env.monitors[port].listener    = pins;
      pins.listen_ingress(express);
      pins.listen_ingress(other);
      pins.start();

      calibrate();
      list = new();
      list.add(8'h80, 3_000);
      list.add(8'h04, 3_000);
      list.cycle_time = 6_000;
      list.extension  = 0;
      list.base_ns    = anchor_ns + 20_000;
      load_list(list);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(list.base_ns);
      schedule.hold(0, 8'hFF);
      void'(schedule.run(list, list.base_ns, list.base_ns + 40 * list.cycle_time));
      calibrate();
      anchor_pins();
      pins.schedule = schedule;

      for (int k = 0; k < 70; k++) begin
        void'(send_one(express, $urandom_range(64, 600), 20_000_000 + k * 1_000_000));
        void'(send_one(other, $urandom_range(64, 600), 20_000_000 + k * 1_000_000));
      end
      env.wait_cycles(int'(cycle_of(real'(list.base_ns + 7 * list.cycle_time + 1_700)) -
                           env.cycles()));

      // step back while both classes wait
      step_ns = -(30_000 + $urandom_range(1, 999));
      old_schedule          = schedule;
      pins.before_schedule  = old_schedule;
      pins.before_reference = pins.reference;
      env.write(TB_OFFSET_SEC, 32'(step_ns / NS_PER_SECOND));
      write_cycle    = env.cycles();
      write_begin_ps = $time;
      env.write(TB_OFFSET_NS, 32'(step_ns % NS_PER_SECOND));
      write_end_ps   = $time;
      pins.before_until_ps = write_end_ps + 900_000;
      check(write_end_ps - write_begin_ps < 100_000,
            $sformatf("offset write took %0d ps", write_end_ps - write_begin_ps));
      calibrate();
      start_low  = arn_ref_gate::first_start(list.base_ns, list.cycle_time,
                                             longint'(ptp_at(write_cycle) + real'(min_latency_ns) +
                                                      SEARCH_LEAD_NS));
      start_high = arn_ref_gate::first_start(list.base_ns, list.cycle_time,
                                             longint'(ptp_at(anchor_cycle) + real'(min_latency_ns) +
                                                      SEARCH_LEAD_NS) + 1);
      check(start_low == start_high, $sformatf("restart between %0d and %0d ns is ambiguous",
                                               start_low, start_high));
      schedule = new();
      schedule.hold(longint'(ptp_at(write_cycle)) - 100, 8'h00);
      stop_ns = start_high + 30 * list.cycle_time;
      void'(schedule.run(list, start_high, stop_ns));
      anchor_pins();
      pins.schedule = schedule;
      $display("time step %0d ns: list restarts at %0d ns", step_ns, start_high);

      env.drain(300_000, 6_000);
      check(ptp_at(env.cycles()) < real'(stop_ns), "traffic outlasted the modelled schedule");

      // No start at the pins between the old frames and the restart. A start
      // up to 100 ns before the restart is left to the pin monitor, which
      // judges the opening edge.
      foreach (pins.log_start_ps[k]) begin
        if (pins.log_start_ps[k] >= pins.before_until_ps) begin
          real start_ns = pins.ptp_of(pins.log_start_ps[k]);
          if (start_ns < real'(start_high) - 100.0) quiet_starts++;
          else if (start_ns < real'(start_high + list.cycle_time)) resumed++;
        end
      end
      check(quiet_starts == 0, $sformatf("%0d frames started before the restart at %0d ns",
                                         quiet_starts, start_high));
      check(resumed > 0, "no frame started in the first cycle after the restart");
      check(pins.frames[7] == 70 && pins.frames[2] == 70,
            $sformatf("classes 7 and 2 sent %0d and %0d of 70 frames", pins.frames[7],
                      pins.frames[2]));
      $display("FIGURE gate_step_pins step %0d ns, restart %0d ns after the search point bound, %0d frames before the restart, %0d in its first cycle, least slack %0.1f ns before the close and %0.1f ns after the opening (make top-default.gate_step_pins)",
               step_ns, start_high - longint'(ptp_at(anchor_cycle) + real'(min_latency_ns) + SEARCH_LEAD_NS),
               quiet_starts, resumed, pins.least_close_ns, pins.least_open_ns);
      pins.report("gate_step_pins");
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Strict priority, CBS and DWRR with the gates open
  // ---------------------------------------------------------------------------
  // Phase 1: strict class 7 offered 16% of the line, credit-based class 5
  // with an idle slope of 30%, best-effort classes 2 and 1 with quanta of
  // 3,000 and 1,000 bytes, WIRE_OVERHEAD of 124 bytes, which charges 100
  // bytes a frame more than the line carries. Every class but 7 is offered
  // more than its share, and the wire rate of each over a window is compared
  // with the shaper model.
  // Phase 2: class 5 alone at 10% with a loCredit of half its charge, which
  // doubles its rate. Phase 3: class 5 at 10% with a hiCredit of 20,000
  // bits, blocked by a burst of class 7, then sends the burst the model
  // gives, with class 1 behind it.
  class arn_test_gate_shaper extends arn_test_gate_guard_swap;
    int ingress_strict;
    int ingress_strict_second;
    int ingress_credit;
    int ingress_upper;
    int ingress_lower;

    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    // Share of the line of a class over a window, against the model
    function void compare_rate(string label, int tclass, longint from_ps, longint until_ps,
                               real expected_low, real expected_high, real tolerance_bits);
      real cycles    = real'(until_ps - from_ps) / 2222.222;
      real line      = cycles * arn_ref_shaper::line_bits();
      real measured  = real'(pins.class_bits(tclass, from_ps, until_ps)) / line;
      real tolerance = tolerance_bits / line;
      $display("FIGURE gate_shaper %s class %0d share %0.4f, model %0.4f to %0.4f, tolerance %0.4f over %0.1f us (make top-default.gate_shaper)",
               label, tclass, measured, expected_low, expected_high, tolerance,
               real'(until_ps - from_ps) * 1.0e-6);
      check(measured >= expected_low - tolerance && measured <= expected_high + tolerance,
            $sformatf("%s class %0d share %0.4f outside %0.4f to %0.4f", label, tclass, measured,
                      expected_low - tolerance, expected_high + tolerance));
    endfunction

    task shares();
      longint slope      = 64'h6AAAB;
      int     overhead   = 124;
      int     strict_len = 500;
      int     frame_len  = 1_000;
      longint spacing    = 2_600_000;
      longint from_ps;
      longint until_ps;
      real    strict_share;
      real    credit_share;
      real    best_effort;
      real    charged;
      real    frame_bits;

      write_sch(SCH_CLASS_MODE, (32'd1 << 10) | (32'd2 << 4) | (32'd2 << 2));
      write_sch(SCH_IDLE_SLOPE + 24'(4 * 5), 32'(slope));
      write_sch(SCH_QUANTUM + 24'(4 * 2), 3_000);
      write_sch(SCH_QUANTUM + 24'(4 * 1), 1_000);
      write_sch(SCH_WIRE_OVERHEAD, overhead);

      // offered 16%, 40%, 50% and 20% of the line for 250 us
      for (int k = 0; k < 96; k++) void'(send_one(ingress_strict, strict_len, longint'(k) * spacing));
      for (int k = 0; k < 122; k++) void'(send_one(ingress_credit, frame_len, longint'(k) * 2_040_000));
      for (int k = 0; k < 153; k++) void'(send_one(ingress_upper, frame_len, longint'(k) * 1_632_000));
      for (int k = 0; k < 61; k++) void'(send_one(ingress_lower, frame_len, longint'(k) * 4_080_000));
      from_ps  = $time + 40_000_000;
      until_ps = $time + 250_000_000;
      env.drain(400_000, 6_000);
      check_refusals();

      // model shares of the line on the wire
      strict_share = arn_ref_shaper::wire_bits(strict_len - 4) / (real'(spacing) / 2222.222) /
                     arn_ref_shaper::line_bits();
      credit_share = arn_ref_shaper::cbs_rate(slope, frame_len - 4, overhead) /
                     arn_ref_shaper::line_bits();
      charged      = 1.0 - strict_share / arn_ref_shaper::paced_share(strict_len - 4, overhead) -
                     arn_ref_shaper::slope_bits(slope) / arn_ref_shaper::line_bits();
      best_effort  = charged * arn_ref_shaper::paced_share(frame_len - 4, overhead);
      frame_bits   = arn_ref_shaper::wire_bits(frame_len - 4);

      // Frames are counted by their start, so a window edge moves a share by
      // one frame at each end. The credit moves by at most one charge and one
      // blocking frame of idle slope, and a DWRR class by its quantum.
      compare_rate("strict", 7, from_ps, until_ps, strict_share, strict_share,
                   2.0 * arn_ref_shaper::wire_bits(strict_len - 4));
      compare_rate("credit-based", 5, from_ps, until_ps, credit_share, credit_share,
                   2.0 * frame_bits + arn_ref_shaper::charged_bits(frame_len - 4, overhead) +
                   0.3 * frame_bits);
      compare_rate("DWRR 3000", 2, from_ps, until_ps, best_effort * 0.75, best_effort * 0.75,
                   2.0 * frame_bits + 8.0 * 3_000 + 3.0 * frame_bits);
      compare_rate("DWRR 1000", 1, from_ps, until_ps, best_effort * 0.25, best_effort * 0.25,
                   2.0 * frame_bits + 8.0 * 1_000 + 3.0 * frame_bits);
      write_sch(SCH_WIRE_OVERHEAD, 24);
    endtask

    task lo_credit();
      longint      slope     = 64'h238E4;
      longint      lo        = 4_080;
      int          frame_len = 1_000;
      longint      from_ps;
      longint      until_ps;
      real         fastest;
      real         slowest;
      int          least;
      logic [31:0] value;

      write_sch(SCH_IDLE_SLOPE + 24'(4 * 5), 32'(slope));
      write_sch(SCH_LO_CREDIT + 24'(4 * 5), 32'(lo));
      for (int k = 0; k < 40; k++) void'(send_one(ingress_credit, frame_len, longint'(k) * 3_060_000));
      from_ps  = $time + 20_000_000;
      until_ps = $time + 120_000_000;

      // the credit never reads below minus loCredit
      least = 0;
      env.wait_cycles(9_000);
      for (int k = 0; k < 40; k++) begin
        read_sch(SCH_CREDIT + 24'(4 * 5), value);
        if ($signed(value) < least) least = $signed(value);
        env.wait_cycles($urandom_range(100, 900));
      end
      env.drain(200_000, 6_000);
      check_refusals();
      check(least >= -lo && least < 0, $sformatf("least credit read %0d, loCredit %0d", least, lo));

      // the next pick waits up to 20 cycles after the credit reaches 0
      arn_ref_shaper::lo_rates(slope, lo, frame_len - 4, 20.0, fastest, slowest);
      compare_rate("loCredit", 5, from_ps, until_ps, slowest / arn_ref_shaper::line_bits(),
                   fastest / arn_ref_shaper::line_bits(), 2.0 * arn_ref_shaper::wire_bits(frame_len - 4));
      $display("FIGURE gate_shaper loCredit %0d bits, least credit read %0d bits (make top-default.gate_shaper)",
               lo, least);
      write_sch(SCH_LO_CREDIT + 24'(4 * 5), 32'h7F_FFFF);
    endtask

    task hi_credit();
      longint      slope     = 64'h238E4;
      longint      hi        = 20_000;
      int          frame_len = 1_000;
      int          expected;
      int          burst;
      int          first_strict;
      int          last_strict;
      int          between;
      int          capped;
      real         margin;
      logic [31:0] value;

      write_sch(SCH_HI_CREDIT + 24'(4 * 5), 32'(hi));
      for (int k = 0; k < 45; k++) void'(send_one(ingress_credit, frame_len, longint'(k) * 2_040_000));
      for (int k = 0; k < 420; k++) void'(send_one(ingress_lower, 200, 0));
      for (int k = 0; k < 20; k++) begin
        void'(send_one(ingress_strict, 1_500, 30_000_000));
        void'(send_one(ingress_strict_second, 1_500, 30_000_000));
      end

      // The burst holds the line from about 31 us for 48 us. The credit,
      // near 0 when it starts, reaches hiCredit within 28 us of it.
      env.wait_cycles(int'((30_000_000 + 36_000_000) / 2222));
      capped = 0;
      for (int k = 0; k < 5; k++) begin
        read_sch(SCH_CREDIT + 24'(4 * 5), value);
        if ($signed(value) == hi) capped++;
        else env.error($sformatf("credit %0d during the burst, hiCredit %0d", $signed(value), hi));
        env.wait_cycles(500);
      end
      env.drain(300_000, 6_000);
      check_refusals();

      first_strict = -1;
      last_strict  = -1;
      foreach (pins.log_class[k]) begin
        if (pins.log_class[k] == 7) begin
          if (first_strict < 0) first_strict = k;
          last_strict = k;
        end
      end
      for (int k = first_strict + 1; k < last_strict; k++) if (pins.log_class[k] != 7) between++;
      burst = 0;
      for (int k = last_strict + 1; k < pins.log_class.size() && pins.log_class[k] == 5; k++) burst++;
      expected = arn_ref_shaper::hi_burst(slope, hi, 64'h7F_FFFF, frame_len - 4, 24, margin);
      check(first_strict >= 0, "no class 7 frame seen");
      check(between == 0, $sformatf("%0d lower frames started inside the class 7 burst", between));
      check(margin > 500.0, $sformatf("model margin %0.1f bits too small for an exact count", margin));
      check(burst == expected, $sformatf("class 5 sent %0d frames after the burst, model %0d",
                                         burst, expected));
      $display("FIGURE gate_shaper hiCredit %0d bits: credit read at hiCredit %0d of 5 times, %0d class 5 frames after the burst, model %0d (margin %0.0f bits), %0d lower frames inside the burst (make top-default.gate_shaper)",
               hi, capped, burst, expected, margin, between);
    endtask

    virtual task run();
      port                  = $urandom_range(0, NUM_PORTS - 1);
      ingress_strict        = (port + 1) % NUM_PORTS;
      ingress_credit        = (port + 2) % NUM_PORTS;
      ingress_upper         = (port + 3) % NUM_PORTS;
      ingress_lower         = (port + 4) % NUM_PORTS;
      ingress_strict_second = (port + 5) % NUM_PORTS;
      block                 = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(ingress_strict, 1, 7, 1);
      env.settings.set_port(ingress_strict_second, 1, 7, 1);
      env.settings.set_port(ingress_credit, 1, 5, 1);
      env.settings.set_port(ingress_upper, 1, 2, 1);
      env.settings.set_port(ingress_lower, 1, 1, 1);
      pins = new(env, port, scoreboard);
      pins.class_of_ingress[ingress_strict]        = 7;
      pins.class_of_ingress[ingress_strict_second] = 7;
      pins.class_of_ingress[ingress_credit]        = 5;
      pins.class_of_ingress[ingress_upper]         = 2;
      pins.class_of_ingress[ingress_lower]         = 1;
      env.monitors[port].listener = pins;

      shares();
      lo_credit();
      pins.log_start_ps.delete();
      pins.log_class.delete();
      pins.log_bytes.delete();
      hi_credit();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Entries of one to five core cycles
  // ---------------------------------------------------------------------------
  // Two lists in which windows of class 7 and of class 2 alone are followed
  // by one to three entries of 1 to 5 core cycles with random gate states.
  // The second list ends with two short entries. Every transition of each
  // list is read through OPER_GATE_STATES in its decision cycle and in the
  // cycle after it, one planned read in every list cycle, and the frames of
  // both classes are judged at the pins with a guard band of 40 bytes.
  class arn_test_gate_short_entries extends arn_test_gate_guard_swap;
    bit covered_decision[longint];
    bit covered_after[longint];

    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    // Whole nanoseconds of 1 to 5 core cycles, rounded up
    function longint short_interval();
      longint cycles = $urandom_range(1, 5);
      return longint'($ceil(real'(cycles) * PTP_INCREMENT_NS));
    endfunction

    function arn_gate_list short_list(int windows, bit end_short);
      arn_gate_list list = new();
      for (int k = 0; k < windows; k++) begin
        int shorts = $urandom_range(1, 3);
        if (end_short && k == windows - 1) shorts = 2;
        list.add(k % 2 == 0 ? 8'h80 : 8'h04, $urandom_range(700, 1500));
        for (int j = 0; j < shorts; j++) begin
          logic [7:0] states = 8'($urandom);
          if (states == list.gates[list.length() - 1]) states = ~states;
          list.add(states, short_interval());
        end
      end
      list.cycle_time = list.total() + $urandom_range(0, 1) * $urandom_range(1, 200);
      list.extension  = 0;
      return list;
    endfunction

    // Offsets in the cycle of the transitions of a list, entry 0 included
    // when the last entry differs from it
    function void transition_offsets(arn_gate_list list, ref longint offsets[$]);
      longint offset = 0;
      longint last_start = 0;
      offsets.delete();
      for (int k = 0; k < list.length(); k++) begin
        if (offset >= list.cycle_time) break;
        if (k > 0 && list.gates[k] != list.gates[k - 1]) offsets.push_back(offset);
        last_start = offset;
        offset += list.interval[k];
      end
      if (list.gates[0] != list.gates[list.length() - 1]) offsets.push_front(0);
    endfunction

    // One read at the decision cycle of a transition or the cycle after it
    task read_transition(longint time_ns, bit after, longint key);
      logic [31:0] value;
      longint      target;
      longint      cycle;
      target = decision_cycle(time_ns) + after;
      if (target <= env.cycles() + 1) begin
        missed++;
        return;
      end
      env.wait_cycles(int'(target - env.cycles() - 1));
      timed_read(block + SCH_OPER_GATE_STATES, value, cycle);
      compare(cycle, value[7:0]);
      if (cycle == decision_cycle(time_ns)) covered_decision[key] = 1;
      if (cycle == decision_cycle(time_ns) + 1) covered_after[key] = 1;
    endtask

    // Planned reads over the cycles of a list, each transition from both
    // sides, and reads of the later transitions of a cycle where time allows
    task cover_list(arn_gate_list list, longint start_ns, int first_cycle, string label);
      longint offsets[$];
      int     planned;
      int     seen_decision = 0;
      int     seen_after    = 0;
      covered_decision.delete();
      covered_after.delete();
      transition_offsets(list, offsets);
      planned = 2 * offsets.size();
      for (int c = first_cycle; c < first_cycle + planned; c++) begin
        int     index = (c - first_cycle) % offsets.size();
        bit     after = (c - first_cycle) >= offsets.size();
        longint cycle_start = start_ns + longint'(c) * list.cycle_time;
        longint next_planned;
        next_planned = decision_cycle(start_ns + longint'(c + 1) * list.cycle_time +
                                      offsets[(c + 1 - first_cycle) % offsets.size()]);
        read_transition(cycle_start + offsets[index], after, offsets[index]);
        for (int k = index + 1; k < offsets.size(); k++) begin
          longint target = decision_cycle(cycle_start + offsets[k]);
          if ($urandom_range(0, 1) == 0) continue;
          if (target <= env.cycles() + 2 || target + READ_GUARD_CYCLES >= next_planned) continue;
          read_transition(cycle_start + offsets[k], $urandom_range(0, 1), offsets[k]);
        end
      end
      foreach (offsets[k]) begin
        if (covered_decision.exists(offsets[k])) seen_decision++;
        if (covered_after.exists(offsets[k])) seen_after++;
      end
      check(seen_decision == offsets.size() && seen_after == offsets.size(),
            $sformatf("%s: %0d and %0d of %0d transitions read in their decision cycle and the cycle after",
                      label, seen_decision, seen_after, offsets.size()));
      $display("%s: %0d entries, cycle %0d ns, %0d transitions each read in its decision cycle and the cycle after",
               label, list.length(), list.cycle_time, offsets.size());
    endtask

    task send_batch(int ingress, int count, longint spacing_ps);
      for (int k = 0; k < count; k++) begin
        void'(send_one(ingress, $urandom_range(64, 600), longint'(k) * spacing_ps));
      end
    endtask

    virtual task run();
      arn_gate_list first;
      arn_gate_list second;
      int           express;
      int           other;
      longint       change_ns;
      longint       stop_ns;
      int           change_cycle;

      port    = $urandom_range(0, NUM_PORTS - 1);
      express = (port + 1) % NUM_PORTS;
      other   = (port + 2) % NUM_PORTS;
      block   = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(express, 1, 7, 1);
      env.settings.set_port(other, 1, 2, 1);
      write_sch(SCH_GUARD_BAND, SHORT_GUARD_BYTES);
      pins = new(env, port, scoreboard);
      pins.class_of_ingress[express] = 7;
      pins.class_of_ingress[other]   = 2;
      env.monitors[port].listener    = pins;
      pins.listen_ingress(express);
      pins.listen_ingress(other);
      pins.start();

      calibrate();
      check_anchor();
      first         = short_list(4, 0);
      second        = short_list(5, 1);
      first.base_ns = anchor_ns + 20_000;
      load_list(first);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(first.base_ns);
      schedule.hold(0, 8'hFF);
      stop_ns = first.base_ns + 400 * first.cycle_time;
      void'(schedule.run(first, first.base_ns, stop_ns));
      calibrate();
      anchor_pins();
      pins.schedule = schedule;

      // first list, with both classes queued at most openings
      send_batch(express, 70, 700_000);
      send_batch(other, 70, 700_000);
      cover_list(first, first.base_ns, 1, "first list");

      // second list from a cycle start of the first, well ahead
      calibrate();
      change_cycle   = int'((ptp_at(env.cycles()) - real'(first.base_ns)) / real'(first.cycle_time)) + 6;
      change_ns      = first.base_ns + longint'(change_cycle) * first.cycle_time;
      second.base_ns = change_ns;
      load_list(second);
      commit(change_ns);
      schedule.clear();
      schedule.hold(0, 8'hFF);
      void'(schedule.run(first, first.base_ns, 0, change_ns));
      stop_ns = change_ns + 400 * second.cycle_time;
      void'(schedule.run(second, change_ns, stop_ns));
      sample_transitions(real'(change_ns + 2 * second.cycle_time));
      send_batch(express, 70, 700_000);
      send_batch(other, 70, 700_000);
      cover_list(second, change_ns, 3, "second list");

      env.drain(400_000, 6_000);
      check(ptp_at(env.cycles()) < real'(stop_ns), "traffic outlasted the modelled schedule");
      check_anchor();
      check(pins.frames[7] == 140 && pins.frames[2] == 140,
            $sformatf("classes 7 and 2 sent %0d and %0d of 140 frames", pins.frames[7],
                      pins.frames[2]));
      $display("FIGURE gate_short_entries worst transition error %0.3f ns at the gate-state register over %0d reads, %0d on a decision cycle, %0d not taken, worst early %0.3f ns, target 0 to %0.3f ns (make top-default.gate_short_entries)",
               worst_error, transitions, decision_samples, missed, worst_early, TRANSITION_TARGET_NS);
      pins.report("gate_short_entries");
      check(pins.openings_checked > 10, $sformatf("only %0d openings of a waiting class seen",
                                                  pins.openings_checked));
      write_sch(SCH_GATE_ENABLED, 0);
      write_sch(SCH_GUARD_BAND, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Configuration changes at the top
  // ---------------------------------------------------------------------------
  // Refused writes, a pending list replaced before any list runs, a change
  // replaced before its last accepted moment and one refused after it, and
  // two late changes that fall in a cycle already prepared: one with a base
  // time just ahead and one with a base time in the past. Classes 7 and 2
  // carry traffic throughout and are closed at every cycle end, and the
  // Oper objects are read back after every change.
  class arn_test_gate_config_change extends arn_test_gate_guard_swap;
    // Segments of the schedule: each list from its start, until the next
    // segment's start
    arn_gate_list segment_list[$];
    longint       segment_start[$];
    int           refusals;
    int           oper_reads;

    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    // Three windows, class 7, class 2 and class 0, and the class 0 window
    // last, so no traffic class is open across a cycle end
    function arn_gate_list three_windows(longint window_ns, int operation = 0);
      arn_gate_list list = new();
      list.add(8'h80, window_ns + $urandom_range(0, 300));
      list.add(8'h04, window_ns + $urandom_range(0, 300));
      list.add(8'h01, window_ns);
      list.cycle_time = list.total() + $urandom_range(0, 100);
      list.extension  = $urandom_range(0, 1) * $urandom_range(1, 900);
      if (operation > 0) list.operation[0] = operation;
      return list;
    endfunction

    function void replan();
      schedule.clear();
      schedule.hold(0, 8'hFF);
      foreach (segment_list[k]) begin
        if (k + 1 < segment_list.size()) begin
          void'(schedule.run(segment_list[k], segment_start[k], 0, segment_start[k + 1]));
        end else begin
          void'(schedule.run(segment_list[k], segment_start[k],
                             segment_start[k] + 200 * segment_list[k].cycle_time));
        end
      end
    endfunction

    // Last segment replaced by another from a time on
    function void plan_change(arn_gate_list list, longint start_ns, bit replace_last);
      if (replace_last) begin
        void'(segment_list.pop_back());
        void'(segment_start.pop_back());
      end
      segment_list.push_back(list);
      segment_start.push_back(start_ns);
      replan();
    endfunction

    // Start of the cycle of a list that holds a time
    function longint cycle_start_at(arn_gate_list list, longint start_ns, real time_ns);
      longint cycles = longint'((time_ns - real'(start_ns)) / real'(list.cycle_time));
      longint begin_ns = start_ns + cycles * list.cycle_time;
      while (real'(begin_ns) > time_ns) begin_ns -= list.cycle_time;
      while (real'(begin_ns + list.cycle_time) <= time_ns) begin_ns += list.cycle_time;
      return begin_ns;
    endfunction

    task wait_until(real time_ns);
      longint target = cycle_of(time_ns);
      if (target > env.cycles()) env.wait_cycles(int'(target - env.cycles()));
    endtask

    // A write that the Egress Scheduler document refuses, and the register
    // that must keep its value
    task refused(logic [23:0] offset, logic [31:0] data, string what,
                 logic [23:0] keep = 24'hFFFFFF, logic [31:0] kept = 0);
      logic [31:0] value;
      env.write(block + offset, data, RESP_SLVERR);
      refusals++;
      if (keep != 24'hFFFFFF) begin
        read_sch(keep, value);
        check(value == kept, $sformatf("%s: register %03h reads %0d after the refused write, expected %0d",
                                       what, keep, value, kept));
      end
    endtask

    task expect_status(logic [31:0] expected, string when);
      logic [31:0] value;
      read_sch(SCH_GATE_STATUS, value);
      check(value[3:0] == expected[3:0], $sformatf("GATE_STATUS %02h %s, expected %02h",
                                                   value[3:0], when, expected[3:0]));
    endtask

    task expect_change_time(longint expected_ns, string when);
      logic [31:0] high;
      logic [31:0] low;
      logic [31:0] nanoseconds;
      longint      seen_ns;
      read_sch(SCH_CHANGE_TIME_HIGH, high);
      read_sch(SCH_CHANGE_TIME_LOW, low);
      read_sch(SCH_CHANGE_TIME_NS, nanoseconds);
      seen_ns = (longint'(high[15:0]) << 32 | longint'(low)) * NS_PER_SECOND +
                longint'(nanoseconds[29:0]);
      check(seen_ns == expected_ns, $sformatf("ConfigChangeTime %0d ns %s, expected %0d ns",
                                              seen_ns, when, expected_ns));
    endtask

    task expect_errors(int expected, string when);
      logic [31:0] value;
      read_sch(SCH_CHANGE_ERROR, value);
      check(value == expected, $sformatf("ConfigChangeError %0d %s, expected %0d", value, when,
                                         expected));
    endtask

    // A replacement that Egress Scheduler section 5.3 accepts. When it is
    // refused, the pending change stays and the test goes on from it.
    task replace(arn_gate_list list, longint last_accepted_ns, string what, output bit accepted);
      logic [1:0]  response;
      logic [31:0] status;
      real         write_ns;
      int          polls = 0;
      write_ns = ptp_at(env.cycles());
      env.axil.write(block + SCH_CONFIG_CHANGE, 1, response);
      accepted = response == RESP_OKAY;
      check(accepted, $sformatf("%s: CONFIG_CHANGE at about %0.0f ns, %0.0f ns before the last accepted moment %0d ns, answered %0d",
                                what, write_ns, real'(last_accepted_ns) - write_ns, last_accepted_ns,
                                response));
      if (!accepted) return;
      do begin
        read_sch(SCH_GATE_STATUS, status);
        polls++;
      end while (status[1] && polls < 200);
      check(!status[1] && status[0], $sformatf("GATE_STATUS %02h after the replacement", status[3:0]));
      expect_change_time(list.base_ns, what);
    endtask

    // Every Oper object against the list that took over
    task expect_oper(arn_gate_list list, string when);
      logic [31:0] value;
      read_sch(SCH_OPER_LENGTH, value);
      check(value == list.length(), $sformatf("OperControlListLength %0d %s, expected %0d",
                                              value, when, list.length()));
      read_sch(SCH_OPER_CYCLE, value);
      check(value == list.cycle_time, $sformatf("OperCycleTime %0d %s, expected %0d", value,
                                                when, list.cycle_time));
      read_sch(SCH_OPER_EXTENSION, value);
      check(value == list.extension, $sformatf("OperCycleTimeExtension %0d %s, expected %0d",
                                               value, when, list.extension));
      read_sch(SCH_OPER_BASE_HIGH, value);
      check(value == 32'((list.base_ns / NS_PER_SECOND) >> 32),
            $sformatf("OperBaseTime seconds 47:32 %0d %s", value, when));
      read_sch(SCH_OPER_BASE_LOW, value);
      check(value == 32'(list.base_ns / NS_PER_SECOND),
            $sformatf("OperBaseTime seconds %0d %s, expected %0d", value, when,
                      list.base_ns / NS_PER_SECOND));
      read_sch(SCH_OPER_BASE_NS, value);
      check(value == 32'(list.base_ns % NS_PER_SECOND),
            $sformatf("OperBaseTime ns %0d %s, expected %0d", value, when,
                      list.base_ns % NS_PER_SECOND));
      for (int k = 0; k < list.length(); k++) begin
        read_sch(SCH_OPER_ENTRY + 24'(8 * k), value);
        check(value[9:0] == {2'(list.operation[k]), list.gates[k]},
              $sformatf("OperControlList entry %0d gates %03h %s, expected %03h", k, value[9:0],
                        when, {2'(list.operation[k]), list.gates[k]}));
        read_sch(SCH_OPER_ENTRY + 24'(8 * k + 4), value);
        check(value == list.interval[k], $sformatf("OperControlList entry %0d interval %0d %s, expected %0d",
                                                   k, value, when, list.interval[k]));
      end
      oper_reads++;
    endtask

    // Refused writes with no list running
    task range_refusals();
      refused(SCH_ADMIN_LENGTH, 257, "list length 257", SCH_ADMIN_LENGTH, 0);
      refused(SCH_ADMIN_CYCLE, 0, "cycle time 0", SCH_ADMIN_CYCLE, 1_000_000);
      refused(SCH_ADMIN_CYCLE, ONE_SECOND, "cycle time of 1 s", SCH_ADMIN_CYCLE, 1_000_000);
      refused(SCH_ADMIN_EXTENSION, ONE_SECOND, "extension of 1 s", SCH_ADMIN_EXTENSION, 0);
      refused(SCH_ADMIN_BASE_NS, ONE_SECOND, "base time ns of 1 s", SCH_ADMIN_BASE_NS, 0);
      write_sch(SCH_ADMIN_ENTRY + 4, 500);
      refused(SCH_ADMIN_ENTRY + 4, ONE_SECOND, "interval of 1 s", SCH_ADMIN_ENTRY + 4, 500);
      refused(SCH_CONFIG_CHANGE, 1, "commit with a list length of 0", SCH_GATE_STATUS, 0);
      expect_errors(0, "after the refused commit");
    endtask

    // Writes while a commit of 256 entries is busy
    task busy_refusals(arn_gate_list list);
      logic [31:0] status;
      load_list(list);
      write_sch(SCH_CONFIG_CHANGE, 1);
      refused(SCH_ADMIN_CYCLE, 5_000, "cycle time while busy");
      refused(SCH_ADMIN_LENGTH, 3, "list length while busy");
      refused(SCH_ADMIN_ENTRY + 8 * 5, 32'h0FF, "entry while busy");
      refused(SCH_ADMIN_BASE_NS, 1234, "base time while busy");
      refused(SCH_ADMIN_EXTENSION, 77, "extension while busy");
      refused(SCH_CONFIG_CHANGE, 1, "commit while busy");
      read_sch(SCH_GATE_STATUS, status);
      check(status[1], $sformatf("GATE_STATUS %02h: the commit of 256 entries ended before the writes meant for its busy time",
                                 status[3:0]));
      do read_sch(SCH_GATE_STATUS, status); while (status[1]);
      expect_status(32'h1, "after the commit of 256 entries");
      expect_change_time(list.base_ns, "after the commit of 256 entries");
      read_sch(SCH_ADMIN_CYCLE, status);
      check(status == list.cycle_time, $sformatf("AdminCycleTime %0d after writes refused while busy", status));
      read_sch(SCH_ADMIN_LENGTH, status);
      check(status == 256, $sformatf("AdminControlListLength %0d after writes refused while busy", status));
      read_sch(SCH_ADMIN_ENTRY + 8 * 5, status);
      check(status[9:0] == {2'(list.operation[5]), list.gates[5]},
            $sformatf("admin entry 5 gates %03h after a write refused while busy", status[9:0]));
      read_sch(SCH_ADMIN_BASE_NS, status);
      check(status == list.base_ns % NS_PER_SECOND, $sformatf("AdminBaseTime ns %0d after writes refused while busy", status));
      read_sch(SCH_ADMIN_EXTENSION, status);
      check(status == list.extension, $sformatf("AdminCycleTimeExtension %0d after writes refused while busy", status));
    endtask

    task traffic(int express, int other, int count);
      for (int k = 0; k < count; k++) begin
        void'(send_one(express, $urandom_range(64, 900), longint'(k) * 1_500_000 + $urandom_range(0, 999) * 1000));
        void'(send_one(other, $urandom_range(64, 900), longint'(k) * 1_500_000 + $urandom_range(0, 999) * 1000));
      end
    endtask

    virtual task run();
      arn_gate_list full_list;
      arn_gate_list list[$];
      arn_gate_list current;
      arn_gate_list current_list;
      int           express;
      int           other;
      longint       current_start;
      longint       change_ns;
      longint       swap_ns;
      longint       start_ns;
      longint       low_start;
      longint       high_start;
      real          last_accepted;
      bit           accepted;
      logic  [31:0] value;

      port    = $urandom_range(0, NUM_PORTS - 1);
      express = (port + 1) % NUM_PORTS;
      other   = (port + 2) % NUM_PORTS;
      block   = SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(express, 1, 7, 1);
      env.settings.set_port(other, 1, 2, 1);
      pins = new(env, port, scoreboard);
      pins.class_of_ingress[express] = 7;
      pins.class_of_ingress[other]   = 2;
      env.monitors[port].listener    = pins;
      pins.listen_ingress(express);
      pins.listen_ingress(other);
      pins.start();

      // a clock 5 s from its epoch, so that a base 3.7 ms back is valid
      env.write(TB_OFFSET_SEC, 5);
      env.write(TB_OFFSET_NS, 0);
      calibrate();
      write_sch(SCH_GATE_ENABLED, 1);
      range_refusals();

      // 256 entries, pending, with the writes refused while it is copied
      full_list = new();
      for (int k = 0; k < 256; k++) full_list.add(8'($urandom), 1_000);
      full_list.cycle_time = 256_000;
      full_list.extension  = 500;
      full_list.base_ns    = anchor_ns + 400_000;
      busy_refusals(full_list);

      // pending lists replaced before any list runs: the last one alone starts
      for (int k = 0; k < 2; k++) list.push_back(three_windows(1_800));
      calibrate();
      list[0].base_ns = anchor_ns + 40_000;
      load_list(list[0]);
      commit(list[0].base_ns);
      list[1].base_ns = anchor_ns + 60_000 + $urandom_range(0, 999);
      load_list(list[1]);
      commit(list[1].base_ns);
      expect_status(32'h1, "with a replaced change pending");
      plan_change(list[1], list[1].base_ns, 0);
      calibrate();
      anchor_pins();
      pins.schedule = schedule;
      traffic(express, other, 150);
      wait_until(real'(list[0].base_ns + 2_000));
      expect_status(32'h1, "past the replaced change");
      sample_transitions(real'(list[1].base_ns + 3 * list[1].cycle_time));
      expect_status(32'h4, "with the replacing list running");
      expect_oper(list[1], "after the first change");
      expect_errors(0, "after the first change");
      current       = list[1];
      current_start = list[1].base_ns;

      // a change 10 cycles ahead, replaced before its last accepted moment
      // by one that truncates a cycle
      list.push_back(three_windows(1_500));
      list.push_back(three_windows(2_000));
      calibrate();
      change_ns       = cycle_start_at(current, current_start, ptp_at(env.cycles())) +
                        10 * current.cycle_time;
      list[2].base_ns = change_ns;
      load_list(list[2]);
      commit(change_ns);
      plan_change(list[2], change_ns, 0);
      last_accepted = real'(change_ns - current.cycle_time - current.extension - min_latency_ns -
                            PREPARE_LEAD_NS);
      list[3].base_ns = change_ns + 1_234;
      load_list(list[3]);
      sample_transitions(last_accepted - 3_000.0);
      wait_until(last_accepted - BOUNDARY_MARGIN_NS);
      replace(list[3], longint'(last_accepted), "replacement 60 ns before the last accepted moment",
              accepted);
      if (accepted) begin
        plan_change(list[3], list[3].base_ns, 1);
        current = list[3];
      end else begin
        current = list[2];
      end
      current_start = current.base_ns;
      sample_transitions(real'(current_start + 3 * current.cycle_time));
      expect_status(32'h4, "after the replacing change");
      expect_oper(current, "after the replacing change");

      // The cycle that ends at the change starts at start_ns and is prepared
      // once T(n - 3) + MIN_LATENCY + 256 ns reaches it. A replacement 60 ns
      // before that is accepted, and one 60 ns after it and one in the cycle
      // are refused, and the change takes place as committed.
      list.push_back(three_windows(1_500));
      list.push_back(three_windows(1_700));
      list.push_back(three_windows(1_900));
      calibrate();
      start_ns        = cycle_start_at(current, current_start, ptp_at(env.cycles())) +
                        8 * current.cycle_time;
      change_ns       = start_ns + 2_500;
      list[4].base_ns = change_ns;
      load_list(list[4]);
      commit(change_ns);
      plan_change(list[4], change_ns, 0);
      last_accepted = real'(start_ns - min_latency_ns - PREPARE_LEAD_NS);
      list[5].base_ns = change_ns;
      load_list(list[5]);
      sample_transitions(last_accepted - 1_500.0);
      wait_until(last_accepted - BOUNDARY_MARGIN_NS);
      replace(list[5], longint'(last_accepted), "replacement 60 ns before the cycle is prepared",
              accepted);
      if (accepted) plan_change(list[5], change_ns, 1);
      current = accepted ? list[5] : list[4];
      list[6].base_ns = change_ns + 3_000;
      load_list(list[6]);
      wait_until(last_accepted + BOUNDARY_MARGIN_NS);
      refused(SCH_CONFIG_CHANGE, 1, "replacement 60 ns after the cycle is prepared");
      expect_status(32'h5, "after the refused replacement");
      expect_change_time(change_ns, "after the refused replacement");
      wait_until(real'(start_ns + 200));
      refused(SCH_CONFIG_CHANGE, 1, "replacement in the cycle that ends at the change");
      expect_status(32'h5, "after the second refused replacement");
      expect_change_time(change_ns, "after the second refused replacement");
      sample_transitions(real'(change_ns + 3 * current.cycle_time));
      expect_status(32'h4, "after the change kept");
      expect_oper(current, "after the change kept");
      expect_errors(0, "after the change kept");
      current_start = change_ns;

      // Late change with a base time just ahead, committed 300 ns into a
      // cycle that was prepared before, which the change cuts.
      list.push_back(three_windows(1_800));
      calibrate();
      start_ns = cycle_start_at(current, current_start, ptp_at(env.cycles())) +
                 2 * current.cycle_time;
      load_list(list[7]);
      wait_until(real'(start_ns + 300));
      list[7].base_ns = longint'(ptp_at(env.cycles())) + 2_200;
      write_sch(SCH_ADMIN_BASE_HIGH, 32'((list[7].base_ns / NS_PER_SECOND) >> 32));
      write_sch(SCH_ADMIN_BASE_LOW, 32'(list[7].base_ns / NS_PER_SECOND));
      write_sch(SCH_ADMIN_BASE_NS, 32'(list[7].base_ns % NS_PER_SECOND));
      commit(list[7].base_ns);
      check(list[7].base_ns < start_ns + current.cycle_time - current.interval[current.length() - 1],
            "test setup: the change does not fall in the prepared cycle");
      swap_ns = list[7].base_ns;
      plan_change(list[7], swap_ns, 0);
      $display("late change, base just ahead: change time %0d ns in the cycle from %0d ns",
               list[7].base_ns, start_ns);
      sample_transitions(real'(swap_ns + 3 * list[7].cycle_time));
      expect_status(32'h4, "after the late change with a base just ahead");
      expect_oper(list[7], "after the late change with a base just ahead");
      expect_errors(0, "after the late change with a base just ahead");
      current       = list[7];
      current_start = swap_ns;

      // Late change with a base time 3.7 ms in the past and a cycle of
      // 2 us, which moves to the first cycle start after the search point.
      current_list = new();
      list.push_back(current_list);
      list[8].add(8'h80, 900);
      list[8].add(8'h04, 900);
      list[8].add(8'h01, 200);
      list[8].cycle_time = 2_000;
      list[8].extension  = 0;
      calibrate();
      start_ns = cycle_start_at(current, current_start, ptp_at(env.cycles())) +
                 2 * current.cycle_time;
      list[8].base_ns = start_ns - 3_700_000 + $urandom_range(0, 999);
      load_list(list[8]);
      wait_until(real'(start_ns + 300));
      low_start = arn_ref_gate::first_start(list[8].base_ns, list[8].cycle_time,
                                            longint'(ptp_at(env.cycles()) + min_latency_ns +
                                                     SEARCH_LEAD_NS));
      commit(-1, -1, 0);
      high_start = arn_ref_gate::first_start(list[8].base_ns, list[8].cycle_time,
                                             longint'(ptp_at(env.cycles()) + min_latency_ns +
                                                      SEARCH_LEAD_NS) + 1);
      check(change_seen_ns >= low_start && change_seen_ns <= high_start &&
            change_seen_ns == arn_ref_gate::first_start(list[8].base_ns, list[8].cycle_time,
                                                        change_seen_ns),
            $sformatf("ConfigChangeTime %0d ns, expected a cycle start from %0d to %0d ns",
                      change_seen_ns, low_start, high_start));
      check(change_seen_ns < start_ns + current.cycle_time - current.interval[current.length() - 1],
            "test setup: the moved change does not fall in the prepared cycle");
      swap_ns = change_seen_ns;
      plan_change(list[8], swap_ns, 0);
      $display("late change, base in the past: change time %0d ns in the cycle from %0d ns",
               change_seen_ns, start_ns);
      expect_errors(1, "after a base time in the past with a list running");
      sample_transitions(real'(swap_ns + 20 * list[8].cycle_time));
      expect_status(32'h4, "after the late change with a base in the past");
      expect_oper(list[8], "after the late change with a base in the past");
      env.drain(400_000, 6_000);
      check(ptp_at(env.cycles()) < real'(swap_ns + 200 * list[8].cycle_time),
            "traffic outlasted the modelled schedule");
      check(pins.frames[7] == 150 && pins.frames[2] == 150,
            $sformatf("classes 7 and 2 sent %0d and %0d of 150 frames", pins.frames[7],
                      pins.frames[2]));
      pins.report("gate_config_change");
      check(pins.openings_checked > 10, $sformatf("only %0d openings of a waiting class seen",
                                                  pins.openings_checked));

      // a replacement refused while the list resynchronises after a step
      pins.schedule = null;
      calibrate();
      list.push_back(three_windows(1_000));
      list[9].base_ns = anchor_ns + 80_000;
      load_list(list[9]);
      commit(list[9].base_ns);
      env.write(TB_OFFSET_SEC, 0);
      env.write(TB_OFFSET_NS, 500);
      read_sch(SCH_GATE_STATUS, value);
      check(value[3], $sformatf("GATE_STATUS %02h just after a time step, resynchronisation expected",
                                value[3:0]));
      refused(SCH_CONFIG_CHANGE, 1, "commit while resynchronising");
      expect_change_time(list[9].base_ns, "after a commit refused during a resynchronisation");
      read_sch(SCH_GATE_STATUS, value);
      check(value[0], "ConfigPending lost by a commit refused during a resynchronisation");

      // clearing GATE_ENABLED drops the pending change
      write_sch(SCH_GATE_ENABLED, 0);
      expect_status(32'h0, "after GATE_ENABLED was cleared");
      read_sch(SCH_OPER_GATE_STATES, value);
      check(value[7:0] == 8'hFF, $sformatf("gates %02h after GATE_ENABLED was cleared, ADMIN_GATE FF",
                                           value[7:0]));

      check(transitions > 100, $sformatf("only %0d transitions sampled", transitions));
      $display("FIGURE gate_config_change %0d refused writes answered with error and nothing changed, Oper objects read back after %0d changes, worst transition error %0.3f ns over %0d reads, %0d on a decision cycle, %0d not taken (make top-default.gate_config_change)",
               refusals, oper_reads, worst_error, transitions, decision_samples, missed);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_gate_test(string name, arn_tb_env env);
    arn_test_gate_timing     gate_timing;
    arn_test_gate_guard_swap gate_guard_swap;
    arn_test_gate_hold       gate_hold;
    arn_test_gate_base_past  gate_base_past;
    arn_test_gate_dwrr       gate_dwrr;
    arn_test_gate_short_window gate_short_window;
    arn_test_gate_max_sdu    gate_max_sdu;
    arn_test_gate_extension  gate_extension;
    arn_test_gate_step_pins  gate_step_pins;
    arn_test_gate_shaper     gate_shaper;
    arn_test_gate_short_entries gate_short_entries;
    arn_test_gate_config_change gate_config_change;
    case (name)
      "gate_timing":     begin gate_timing = new(env);     return gate_timing;     end
      "gate_guard_swap": begin gate_guard_swap = new(env); return gate_guard_swap; end
      "gate_hold":       begin gate_hold = new(env);       return gate_hold;       end
      "gate_base_past":  begin gate_base_past = new(env);  return gate_base_past;  end
      "gate_dwrr":       begin gate_dwrr = new(env);       return gate_dwrr;       end
      "gate_short_window": begin gate_short_window = new(env); return gate_short_window; end
      "gate_max_sdu":    begin gate_max_sdu = new(env);    return gate_max_sdu;    end
      "gate_extension":  begin gate_extension = new(env);  return gate_extension;  end
      "gate_step_pins":  begin gate_step_pins = new(env);  return gate_step_pins;  end
      "gate_shaper":     begin gate_shaper = new(env);     return gate_shaper;     end
      "gate_short_entries": begin gate_short_entries = new(env); return gate_short_entries; end
      "gate_config_change": begin gate_config_change = new(env); return gate_config_change; end
      default:           return null;
    endcase
  endfunction

endpackage
