// =============================================================================
// arn_tb_order_tests_pkg.sv : express residence against the frame start order
// =============================================================================

package arn_tb_order_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_overload_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] BM_FRAME_PORT_LIMIT = BM_BASE + 24'h01C;
  localparam int          RESET_PORT_LIMIT    = 10;

  // ---------------------------------------------------------------------------
  // Express frame and the state of E's line at its last ingress byte
  // ---------------------------------------------------------------------------
  typedef enum int {
    KIND_AFTER_LONG = 0,
    KIND_BETWEEN    = 1,
    KIND_OTHER      = 2
  } order_kind_e;

  class arn_order_express;
    arn_frame item;
    int       trial;
    bit       follows_long;
    bit       arrived;
    bit       line_preemptable;
    int       long_started;
  endclass

  // ---------------------------------------------------------------------------
  // Listener between the BFMs and the scoreboard
  // ---------------------------------------------------------------------------
  // Takes the state of E's line when an express frame's last byte enters,
  // keeps the span of every express frame on E's line, and counts the long
  // frames that each port delivered whole.
  class arn_order_watch extends arn_listener;
    arn_scoreboard    scoreboard;
    arn_xgmii_monitor line;
    int               egress;
    int               long_bytes;
    int               started_base;
    arn_order_express watched[int unsigned];
    longint           span_start_ps[$];
    longint           span_end_ps[$];
    longint           span_id[$];
    int               whole[NUM_PORTS];
    int               broken[NUM_PORTS];

    function new(arn_scoreboard board, arn_xgmii_monitor egress_line, int egress_port,
                 int long_frame_bytes);
      scoreboard = board;
      line       = egress_line;
      egress     = egress_port;
      long_bytes = long_frame_bytes;
    endfunction

    // A preamble in progress is taken as a preemptable start, because an
    // express start there puts another express frame on the line and the
    // frame is then not judged anyway.
    virtual function void ingress_done(arn_frame item);
      if (watched.exists(item.id)) begin
        arn_order_express record;
        record                  = watched[item.id];
        record.arrived          = 1;
        record.line_preemptable = line.reassembly != null || line.state == 1 ||
                                  (line.state == 2 && line.kind_seen == int'(MPACKET_PREEMPTABLE));
        record.long_started     = line.preemptable_frames - started_base;
      end
      scoreboard.ingress_done(item);
    endfunction

    virtual function void egress_frame(arn_observed item);
      scoreboard.egress_frame(item);
      if (item.port == egress && !item.preemptable) begin
        span_start_ps.push_back(item.start_ps);
        span_end_ps.push_back(item.end_ps);
        span_id.push_back(frame_id(item.data));
      end
      if (item.port < NUM_PORTS && item.preemptable && item.data.size() == long_bytes) begin
        if (item.fcs_ok && !item.coding_error) whole[item.port]++;
        else broken[item.port]++;
      end
    endfunction

    // Another express frame on E's line between the two times
    function bit line_taken(arn_frame item);
      foreach (span_start_ps[s]) begin
        if (span_id[s] != longint'(item.id) && span_start_ps[s] < item.egress_start_ps &&
            span_end_ps[s] > item.last_byte_ps) return 1;
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // residence_start_order: express residence while more ports have frames
  // than FRAME_PORT_LIMIT
  // ---------------------------------------------------------------------------
  // FRAME_PORT_LIMIT is 10 at twelve ports and written as 6 at eight, and
  // one port more than the limit, P0 to Pn, preempt classes 0 to 3 with
  // verification answered by the partner. E is P0. At time T each of them
  // starts to receive six back-to-back 9,212-byte frames of a random class 0
  // to 3, P0 from the next port up and Pk from Pk-1. From T + 12 us, every
  // 5 to 8 us, Pn sends E either a 1,000-byte class 5 frame and 2.5 to 4 us
  // later a 64-byte class 5 frame, or a single 64-byte class 5 frame. Every
  // port is a tagged member of VLAN 1. An express frame is judged only when
  // no other express frame is on E's line between its last ingress byte and
  // its first egress byte, and the frames judged are counted in three kinds
  // by the state of E's line at that last byte.
  class arn_test_residence_start_order extends arn_test_residence_burst;
    localparam int     LONG_FRAMES      = 6;
    localparam int     LONG_BYTES       = 9_212;
    localparam int     FIRST_BYTES      = 1_000;
    localparam int     SHORT_BYTES      = 64;
    localparam int     URGENT_CLASS     = 5;
    localparam longint FIRST_TRIAL_PS   = 12_000_000;
    localparam longint LEAST_SPACING_PS = 5_000_000;
    localparam longint MOST_SPACING_PS  = 8_000_000;
    localparam longint LEAST_FOLLOW_PS  = 2_500_000;
    localparam longint MOST_FOLLOW_PS   = 4_000_000;
    localparam int     TRIAL_LIMIT      = 40;
    localparam int     SEEN_LIMIT       = 400_000;

    int                limit;
    int                loaded;
    int                express_port;
    int                feeder[NUM_PORTS];
    arn_order_watch    watch;
    arn_order_express  urgent[$];
    int                judged[3];
    int                passed_over;
    real               worst_ns[3];
    int                worst_trial[3];

    function new(arn_tb_env test_env);
      super.new(test_env);
      egress = 0;
    endfunction

    function string kind_name(order_kind_e kind);
      case (kind)
        KIND_AFTER_LONG: return "after a 1,000-byte express frame";
        KIND_BETWEEN:    return "line between preemptable frames";
        default:         return "others";
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Set-up
    // -------------------------------------------------------------------------
    task set_limit();
      logic [31:0] value;
      env.read(BM_FRAME_PORT_LIMIT, value);
      check(value == RESET_PORT_LIMIT, $sformatf("FRAME_PORT_LIMIT reads %0d at reset, expected %0d",
                                                 value, RESET_PORT_LIMIT));
      limit = NUM_PORTS > RESET_PORT_LIMIT ? RESET_PORT_LIMIT : NUM_PORTS - 2;
      if (limit != RESET_PORT_LIMIT) begin
        env.write(BM_FRAME_PORT_LIMIT, 32'(limit));
        env.read(BM_FRAME_PORT_LIMIT, value);
        check(value == 32'(limit), $sformatf("FRAME_PORT_LIMIT written %0d reads %0d", limit,
                                             value));
      end
      loaded       = limit + 1;
      express_port = loaded - 1;
      for (int p = 0; p < NUM_PORTS; p++) feeder[p] = -1;
      feeder[0] = loaded;
      for (int p = 1; p < loaded; p++) feeder[p] = p - 1;
      $display("start order: FRAME_PORT_LIMIT %0d, ports 0 to %0d loaded, port 0 fed from %0d, express from %0d",
               limit, loaded - 1, loaded, express_port);
    endtask

    task enable_preemption();
      verify_status_e status;
      for (int p = 0; p < loaded; p++) begin
        env.settings.set_pmac_mask(p, 8'h0F);
        env.monitors[p].answer_verify = 1;
        env.settings.set_preemption(p, 1, 0, 0);
      end
      for (int p = 0; p < loaded; p++) begin
        env.settings.wait_verify(p, VERIFY_SUCCEEDED, 200_000, status);
        check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s, expected SUCCEEDED",
                                                    p, status.name()));
      end
    endtask

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    function void queue_long(longint start_ps);
      for (int p = 0; p < loaded; p++) begin
        for (int f = 0; f < LONG_FRAMES; f++) begin
          arn_frame item;
          item = build_frame(station(p, 0), station(feeder[p], 0), LONG_BYTES, 1,
                             $urandom_range(0, 3));
          queue_at(item, feeder[p], start_ps);
        end
      end
    endfunction

    function void queue_urgent(int trial, int bytes, bit follows, longint ready_ps);
      arn_order_express record;
      record              = new();
      record.item         = build_frame(station(egress, 0), station(express_port, 0), bytes, 1,
                                        URGENT_CLASS);
      record.trial        = trial;
      record.follows_long = follows;
      watch.watched[record.item.id] = record;
      urgent.push_back(record);
      queue_at(record.item, express_port, ready_ps);
    endfunction

    function int long_started();
      return env.monitors[egress].preemptable_frames - watch.started_base;
    endfunction

    function bit line_between();
      arn_xgmii_monitor line;
      line = env.monitors[egress];
      return line.state == 0 && line.reassembly == null && long_started() < LONG_FRAMES;
    endfunction

    function bit long_frames_done();
      return long_started() >= LONG_FRAMES && env.monitors[egress].reassembly == null &&
             env.monitors[egress].state == 0;
    endfunction

    // Trials start 5 to 8 us apart, and pairs and single frames take turns
    // from a random first. A pair starts at a random point of its spacing. A
    // single frame goes at the first moment of its spacing at which E's line
    // is between preemptable frames, or at its end, because such gaps are
    // short and rare and a pass must have judged one.
    task send_trials(longint start_ps);
      longint least_ps;
      longint most_ps;
      longint target_ps;
      bit     pair;
      least_ps  = start_ps + FIRST_TRIAL_PS;
      most_ps   = least_ps;
      target_ps = least_ps;
      pair      = $urandom_range(0, 1);
      for (int trial = 0; trial < TRIAL_LIMIT; trial++) begin
        if (pair) begin
          while ($time < target_ps) env.wait_cycles(4);
        end else begin
          while ($time < least_ps) env.wait_cycles(4);
          while ($time < most_ps && !line_between()) env.wait_cycles(4);
        end
        if (long_frames_done()) return;
        if (pair) begin
          queue_urgent(trial, FIRST_BYTES, 0, $time);
          queue_urgent(trial, SHORT_BYTES, 1, $time +
                       longint'($urandom_range(int'(LEAST_FOLLOW_PS), int'(MOST_FOLLOW_PS))));
        end else begin
          queue_urgent(trial, SHORT_BYTES, 0, $time);
        end
        pair      = !pair;
        least_ps  = $time + LEAST_SPACING_PS;
        most_ps   = $time + MOST_SPACING_PS;
        target_ps = least_ps + longint'($urandom_range(0, int'(MOST_SPACING_PS - LEAST_SPACING_PS)));
      end
    endtask

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------
    function order_kind_e kind_of(arn_order_express record);
      if (!record.line_preemptable && record.long_started < LONG_FRAMES) return KIND_BETWEEN;
      if (record.follows_long && record.line_preemptable) return KIND_AFTER_LONG;
      return KIND_OTHER;
    endfunction

    function void judge(arn_order_express record);
      arn_frame    item;
      order_kind_e kind;
      real         residence_ns;
      item = record.item;
      if (!record.arrived || item.egress_start_ps == 0) begin
        check(0, $sformatf("trial %0d: %0d-byte express frame %0d not seen at port %0d",
                           record.trial, item.data.size() + 4, item.id, egress));
        return;
      end
      residence_ns = real'(item.egress_start_ps - item.last_byte_ps) / 1000.0;
      if (watch.line_taken(item)) begin
        passed_over++;
        $display("trial %0d: %0d-byte express frame %.1f ns, not judged, another express frame on port %0d's line",
                 record.trial, item.data.size() + 4, residence_ns, egress);
        return;
      end
      kind = kind_of(record);
      judged[kind]++;
      $display("trial %0d: %0d-byte express frame, %s, %0d long frames started on port %0d: %.1f ns = %.1f core cycles = %.1f byte times (limit %.1f ns)",
               record.trial, item.data.size() + 4, kind_name(kind), record.long_started, egress,
               residence_ns, residence_ns / CORE_PERIOD_NS, residence_ns / BYTE_TIME_NS, LIMIT_NS);
      check(residence_ns > 0.0 && residence_ns <= LIMIT_NS, $sformatf(
            "trial %0d: %0d-byte express frame (%s) residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
            record.trial, item.data.size() + 4, kind_name(kind), residence_ns, LIMIT_NS));
      if (residence_ns > worst_ns[kind]) begin
        worst_ns[kind]    = residence_ns;
        worst_trial[kind] = record.trial;
      end
    endfunction

    task check_long();
      longint underruns;
      logic [31:0] value;
      underruns = 0;
      for (int p = 0; p < loaded; p++) begin
        check(watch.whole[p] == LONG_FRAMES && watch.broken[p] == 0, $sformatf(
              "port %0d delivered %0d of %0d long frames whole and %0d cut or errored", p,
              watch.whole[p], LONG_FRAMES, watch.broken[p]));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.read_mac(p, MAC_TX_UNDERRUNS, value);
        underruns += longint'(value[15:0]);
        check(value[15:0] == 0, $sformatf("port %0d TX_UNDERRUNS is %0d", p, value[15:0]));
      end
      $display("FIGURE %s: %0d long frames on %0d ports delivered whole, %0d underruns (%s)",
               env.name, watch.whole.sum(), loaded, underruns, make_target());
    endtask

    // -------------------------------------------------------------------------
    // Sequence
    // -------------------------------------------------------------------------
    virtual task run();
      bit [NUM_DEST-1:0] member;
      longint            start_ps;
      int                reassembled;

      env.wait_cycles(100);
      set_limit();
      member = '1;
      env.settings.set_vlan(1, member, '0, 1);
      learn_stations();
      enable_preemption();

      watch = new(scoreboard, env.monitors[egress], egress, LONG_BYTES);
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.drivers[p].listener  = watch;
        env.monitors[p].listener = watch;
      end
      env.cpu_master.listener = watch;
      env.cpu_slave.listener  = watch;
      watch.started_base = env.monitors[egress].preemptable_frames;
      reassembled        = env.monitors[egress].reassembled;

      @(posedge env.core_vif.clk);
      start_ps = $time;
      queue_long(start_ps);
      send_trials(start_ps);
      env.drain(SEEN_LIMIT);

      worst_ns = '{default: 0.0};
      foreach (urgent[i]) judge(urgent[i]);
      for (int k = 0; k < 3; k++) begin
        $display("FIGURE %s %s: %0d express frames judged, worst %.1f ns (trial %0d), limit %.1f ns (%s)",
                 env.name, kind_name(order_kind_e'(k)), judged[k], worst_ns[k], worst_trial[k],
                 LIMIT_NS, make_target());
        check(judged[k] > 0, $sformatf("no express frame judged in the case %s",
                                       kind_name(order_kind_e'(k))));
      end
      $display("FIGURE %s: %0d express frames sent, %0d not judged behind another express frame, %0d long frames preempted on port %0d (%s)",
               env.name, urgent.size(), passed_over, env.monitors[egress].reassembled - reassembled,
               egress, make_target());
      check_long();
      check_merge_tx();
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_order_test(string name, arn_tb_env env);
    arn_test_residence_start_order start_order;
    case (name)
      "residence_start_order": begin start_order = new(env); return start_order; end
      default:                 return null;
    endcase
  endfunction

endpackage
