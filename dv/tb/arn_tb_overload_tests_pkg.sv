// =============================================================================
// arn_tb_overload_tests_pkg.sv : express residence and floods on many ports
// =============================================================================

package arn_tb_overload_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] MAC_TX_UNDERRUNS = 24'h03C;

  // Frame id that build_frame puts in the first payload bytes
  function automatic longint frame_id(const ref byte unsigned data[$]);
    int offset;
    if (data.size() < 22) return -1;
    offset = ({data[12], data[13]} == 16'(TPID_VLAN)) ? 18 : 14;
    return longint'({data[offset], data[offset+1], data[offset+2], data[offset+3]});
  endfunction

  // ---------------------------------------------------------------------------
  // residence_burst: express residence behind a burst of broadcasts
  // ---------------------------------------------------------------------------
  // One egress port preempts classes 0 to 3 with verification answered by
  // the partner. While a 9,216-byte class 0 frame is on its line, every port
  // but one completes a 64-byte broadcast of class 0 to 3 in the 40 ns before
  // the remaining port completes a 64-byte express frame to the egress port.
  // Tests that extend it change the long frame, the broadcast classes and
  // VLAN, and the ports that send the broadcasts.
  class arn_test_residence_burst extends arn_test_residence;
    localparam int     TRIALS        = 8;
    localparam longint WINDOW_PS     = 40_000;
    localparam longint BURST_LEAD_PS = 5_500_000;

    // A 64-byte frame started in lane 0 has its last byte eight words later
    localparam longint LAST_BYTE_PS = 8 * XGMII_PERIOD_PS;

    int                 egress;
    int                 long_bytes;
    int                 burst_class_low;
    int                 burst_class_high;
    int                 burst_vid;
    bit [NUM_PORTS-1:0] burst_ports;

    function new(arn_tb_env test_env);
      super.new(test_env, 1);
      arn_tb_env::watchdog_cycles = 600_000 + 3 * NUM_CELLS;
      long_bytes       = MAX_FRAME;
      burst_class_low  = 0;
      burst_class_high = 3;
      burst_vid        = 1;
      burst_ports      = '1;
    endfunction

    function string make_target();
      string build;
      build = NUM_PORTS == 12 ? "large" : NUM_PORTS == 4 ? "small" : "default";
      return $sformatf("make top-%s.%s", build, env.name);
    endfunction

    function string burst_classes();
      if (burst_class_low == burst_class_high) return $sformatf("class %0d", burst_class_low);
      return $sformatf("class %0d to %0d", burst_class_low, burst_class_high);
    endfunction

    function void queue_at(arn_frame item, int port, longint ready_ps);
      item.ingress_port = port;
      item.start_lane   = 0;
      item.ready_ps     = ready_ps;
      env.send(item);
    endfunction

    // Cycles from the start of the long frame on the egress line to the burst
    virtual function int burst_lead_cycles(int trial);
      return $urandom_range(0, int'(BURST_LEAD_PS)) / 2222;
    endfunction

    task burst_trial(int trial, int express_class, longint phase_ps, output real residence_ns);
      int       bulk_port;
      int       express_port;
      int       reassembled;
      longint   target_ps;
      arn_frame bulk;
      arn_frame express;
      arn_frame broadcasts[$];

      residence_ns = -1.0;
      bulk_port    = (egress + 1 + $urandom_range(0, NUM_PORTS - 2)) % NUM_PORTS;
      do begin
        express_port = $urandom_range(0, NUM_PORTS - 1);
      end while (express_port == egress || express_port == bulk_port);
      env.set_clock_phase(express_port, egress, phase_ps);
      reassembled = env.monitors[egress].reassembled;

      // Long preemptable frame on the egress line
      bulk = build_frame(station(egress, 0), station(bulk_port, 0), long_bytes);
      queue_at(bulk, bulk_port, $time);
      while (env.monitors[egress].busy_bytes() <= 16) env.wait_cycles(1);
      env.wait_cycles(burst_lead_cycles(trial));

      // Broadcasts end one to five words before the express frame
      target_ps = $time + 100_000;
      for (int p = 0; p < NUM_PORTS; p++) begin
        arn_frame item;
        int       tclass;
        if (p == express_port || !burst_ports[p]) continue;
        tclass = burst_class_low == burst_class_high ? burst_class_low :
                 $urandom_range(burst_class_low, burst_class_high);
        item = build_frame(48'hFFFF_FFFF_FFFF, station(p, 0), 64, burst_vid, tclass);
        queue_at(item, p, target_ps - LAST_BYTE_PS -
                 longint'($urandom_range(int'(XGMII_PERIOD_PS), int'(WINDOW_PS - XGMII_PERIOD_PS))));
        broadcasts.push_back(item);
      end
      express = build_frame(station(egress, 0), station(express_port, 0), 64, 1, express_class);
      scoreboard.watch_frame = express;
      scoreboard.watch_copy  = null;
      queue_at(express, express_port, target_ps - LAST_BYTE_PS);

      while (!express.sent) env.wait_cycles(1);
      check(env.monitors[egress].busy_bytes() > 0, $sformatf(
            "trial %0d: the long frame left port %0d before the express frame arrived", trial,
            egress));
      foreach (broadcasts[i]) begin
        longint lead_ps;
        lead_ps = express.last_byte_ps - broadcasts[i].last_byte_ps;
        check(broadcasts[i].sent && lead_ps >= 0 && lead_ps <= WINDOW_PS, $sformatf(
              "trial %0d: broadcast from port %0d ended %0d ps before the express frame, outside 0 to %0d ps",
              trial, broadcasts[i].ingress_port, lead_ps, WINDOW_PS));
      end
      env.drain();

      check(env.monitors[egress].reassembled > reassembled, $sformatf(
            "trial %0d: the long frame was not preempted on port %0d", trial, egress));
      if (scoreboard.watch_copy == null) begin
        env.error($sformatf("trial %0d: express frame not seen at port %0d", trial, egress));
        return;
      end
      residence_ns = real'(scoreboard.watch_copy.seen_ps - express.last_byte_ps) / 1000.0;
      $display("FIGURE %s trial %0d, class %0d from port %0d to port %0d behind port %0d and %0d %s broadcasts, clock %0d ps after egress: %.1f ns = %.1f core cycles = %.1f byte times (limit %.1f ns, %s)",
               env.name, trial, express_class, express_port, egress, bulk_port, broadcasts.size(),
               burst_classes(), phase_ps, residence_ns, residence_ns / CORE_PERIOD_NS,
               residence_ns / BYTE_TIME_NS, LIMIT_NS, make_target());
    endtask

    virtual task run();
      verify_status_e status;
      real            worst_ns;
      int             worst_class;

      env.wait_cycles(100);
      learn_stations();

      egress = $urandom_range(0, NUM_PORTS - 1);
      env.settings.set_pmac_mask(egress, 8'h0F);
      env.monitors[egress].answer_verify = 1;
      env.settings.set_preemption(egress, 1);
      env.settings.wait_verify(egress, VERIFY_SUCCEEDED, 200_000, status);
      check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s, expected SUCCEEDED",
                                                  egress, status.name()));

      // Classes 4 to 7 in turn, each trial in its own slice of the egress
      // clock period
      worst_ns    = 0.0;
      worst_class = -1;
      for (int trial = 0; trial < TRIALS; trial++) begin
        real    residence_ns;
        longint slice_ps;
        int     express_class;
        slice_ps      = XGMII_PERIOD_PS / TRIALS;
        express_class = 4 + trial % 4;
        burst_trial(trial, express_class,
                    trial * slice_ps + $urandom_range(0, int'(slice_ps) - 1), residence_ns);
        if (residence_ns > worst_ns) begin
          worst_ns    = residence_ns;
          worst_class = express_class;
        end
        env.wait_cycles($urandom_range(10, 50));
      end
      $display("FIGURE residence_burst worst of %0d trials: %.1f ns (class %0d), limit %.1f ns (make top-large.residence_burst)",
               TRIALS, worst_ns, worst_class, LIMIT_NS);
      check(worst_ns > 0.0, "no residence was measured");
      check(worst_ns <= LIMIT_NS,
            $sformatf("residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
                      worst_ns, LIMIT_NS));
      check_merge_tx();
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Copies of every frame, expected and delivered
  // ---------------------------------------------------------------------------
  // Stands between the BFMs and the scoreboard. The copies the model gives a
  // frame are the queues that grew in the scoreboard, and a copy is
  // delivered when the scoreboard matched it.
  class arn_copy_ledger extends arn_listener;
    arn_scoreboard     scoreboard;
    bit [NUM_DEST-1:0] expected[longint];
    bit [NUM_DEST-1:0] delivered[longint];

    function new(arn_scoreboard board);
      scoreboard = board;
    endfunction

    virtual function void ingress_done(arn_frame item);
      int                earlier[NUM_DEST];
      bit [NUM_DEST-1:0] mask;
      for (int d = 0; d < NUM_DEST; d++) earlier[d] = scoreboard.outstanding_port(d);
      scoreboard.ingress_done(item);
      mask = '0;
      for (int d = 0; d < NUM_DEST; d++) mask[d] = scoreboard.outstanding_port(d) > earlier[d];
      expected[longint'(item.id)] = mask;
    endfunction

    virtual function void egress_frame(arn_observed item);
      longint matched;
      longint id;
      matched = scoreboard.egress_frames[item.port];
      scoreboard.egress_frame(item);
      if (scoreboard.egress_frames[item.port] == matched) return;
      id = frame_id(item.data);
      if (!delivered.exists(id)) delivered[id] = '0;
      delivered[id][item.port] = 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // flood_preempt: every port floods with preemption on every port
  // ---------------------------------------------------------------------------
  // Every port gets a random PMAC_MASK, and with preemption set each port
  // writes ADD_FRAG_SIZE 1 before PREEMPT_ENABLE, with the partner answering
  // the verify. After one learning frame per port, every port receives 18
  // frames of 64 to 1,504 bytes back to back, VLAN 1 with a random PCP, 40 %
  // broadcast and the rest unicast to another port. Copies may be refused
  // at ingress or admission, where the statistics count them, but none may
  // leave cut or errored. +overload_pmac_zero keeps every PMAC_MASK at 0.
  // Tests that extend it may change flood_frames before the flood.
  class arn_test_flood_preempt extends arn_tb_traffic_test;
    localparam int BROADCAST_PERCENT = 40;
    // A frame completes when its last word leaves its 16-word receive FIFO.
    // While the write path of twelve ports runs behind, a full FIFO takes
    // about 460 ns to drain at a thirteenth of the core path, so completion
    // order can differ from the order of the last bytes by that much.
    localparam longint FLOOD_REORDER_PS  = 600_000;

    bit             preempt;
    bit             pmac_zero;
    int             flood_frames;
    int             smallest;
    int             largest;
    arn_copy_ledger ledger;
    arn_frame       flood[$];

    function new(arn_tb_env test_env, bit with_preemption);
      super.new(test_env, 1_000_000);
      preempt      = with_preemption;
      pmac_zero    = $test$plusargs("overload_pmac_zero");
      flood_frames = 18;
      smallest     = 64;
      largest      = 1504;
    endfunction

    // Ingress counts of every port: frames kept and frames lost whole
    task read_ingress(output longint kept[NUM_PORTS], output longint lost[NUM_PORTS]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint value;
        env.read_counter(p, STAT_RX_FRAMES, kept[p]);
        lost[p] = 0;
        env.read_counter(p, STAT_RX_OVERFLOW, value);
        lost[p] += value;
        env.read_counter(p, STAT_RX_OTHER_ERROR, value);
        lost[p] += value;
        env.read_counter(p, STAT_RX_QUEUE_FULL, value);
        lost[p] += value;
      end
    endtask

    // Copies refused at admission, per egress port
    task read_refusals(output longint drops[NUM_DEST]);
      for (int d = 0; d < NUM_DEST; d++) begin
        drops[d] = 0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint value;
          env.read_counter(d, STAT_QUEUE_DROP + c, value);
          drops[d] += value;
        end
      end
    endtask

    virtual task configure();
      logic [7:0] masks[NUM_PORTS];
      for (int p = 0; p < NUM_PORTS; p++) begin
        masks[p] = pmac_zero ? 8'h00 : 8'($urandom);
        env.settings.set_pmac_mask(p, masks[p]);
      end
      $display("flood: PMAC_MASK %p, preemption %s", masks, preempt ? "on" : "off");
      if (!preempt) return;
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.monitors[p].answer_verify = 1;
        env.settings.set_preemption(p, 1, 0, 1, 10, 3);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        verify_status_e status;
        env.settings.wait_verify(p, VERIFY_SUCCEEDED, 200_000, status);
        check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s, expected SUCCEEDED",
                                                    p, status.name()));
      end
    endtask

    function void queue_flood();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < flood_frames; i++) begin
          arn_frame    item;
          logic [47:0] dest;
          int          other;
          if ($urandom_range(0, 99) < BROADCAST_PERCENT) begin
            dest = 48'hFFFF_FFFF_FFFF;
          end else begin
            other = (p + 1 + $urandom_range(0, NUM_PORTS - 2)) % NUM_PORTS;
            dest  = station(other, 0);
          end
          item              = build_frame(dest, station(p, 0),
                                          $urandom_range(smallest - 4, largest - 4) + 4, 1,
                                          $urandom_range(0, 7));
          item.ingress_port = p;
          item.ready_ps     = $time;
          env.send(item);
          flood.push_back(item);
        end
      end
    endfunction

    // Sums up to top of exactly count of the values, as a bit per sum
    function void choose_sums(const ref int values[$], input int count, input int top,
                              output bit sums[]);
      bit reach[];
      reach    = new[(count + 1) * (top + 1)];
      reach[0] = 1'b1;
      foreach (values[i]) begin
        for (int k = (i < count ? i : count - 1); k >= 0; k--) begin
          for (int s = top - values[i]; s >= 0; s--) begin
            if (reach[k * (top + 1) + s]) reach[(k + 1) * (top + 1) + s + values[i]] = 1'b1;
          end
        end
      end
      sums = new[top + 1];
      for (int s = 0; s <= top; s++) sums[s] = reach[count * (top + 1) + s];
    endfunction

    // Summary of the flood for its FIGURE line
    virtual function string flood_figure(string counts);
      return counts;
    endfunction

    // Names a port in the underrun check
    virtual function string port_label(int port);
      return $sformatf("port %0d", port);
    endfunction

    // Underruns of every port, which must all be 0
    task read_underruns(output longint total);
      total = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [31:0] value;
        env.settings.read_mac(p, MAC_TX_UNDERRUNS, value);
        total += longint'(value[15:0]);
        check(value[15:0] == 0, $sformatf("%s TX_UNDERRUNS is %0d", port_label(p), value[15:0]));
      end
    endtask

    // Every missing copy was refused at admission or belongs to a frame lost
    // whole at ingress. A frame with no copy delivered may be either, so the
    // ingress losses of each port are matched against its choices of such
    // frames.
    task account(longint kept_before[NUM_PORTS], longint lost_before[NUM_PORTS],
                 longint drops_before[NUM_DEST]);
      longint kept[NUM_PORTS];
      longint lost[NUM_PORTS];
      longint drops[NUM_DEST];
      longint partial[NUM_DEST];
      longint missing_at[NUM_DEST];
      int     unseen[NUM_PORTS][$];
      longint expected_total;
      longint delivered_total;
      longint refused_total;
      longint lost_total;
      longint rest;
      int     top;
      bit     reach[];
      string  counts;
      string  build;

      read_ingress(kept, lost);
      read_refusals(drops);
      foreach (flood[i]) begin
        bit [NUM_DEST-1:0] expected;
        bit [NUM_DEST-1:0] delivered;
        longint            id;
        id        = longint'(flood[i].id);
        expected  = ledger.expected.exists(id) ? ledger.expected[id] : '0;
        delivered = ledger.delivered.exists(id) ? ledger.delivered[id] : '0;
        check(ledger.expected.exists(id), $sformatf("%s never completed at ingress",
                                                    flood[i].describe()));
        check((delivered & ~expected) == '0, $sformatf("%s delivered to ports %0h, model %0h",
                                                       flood[i].describe(), delivered, expected));
        expected_total  += $countones(expected);
        delivered_total += $countones(delivered & expected);
        for (int d = 0; d < NUM_DEST; d++) begin
          if (expected[d] && !delivered[d]) begin
            missing_at[d]++;
            if (delivered != '0) partial[d]++;
          end
        end
        if (delivered == '0) unseen[flood[i].ingress_port].push_back($countones(expected));
      end

      // Frames lost whole at ingress, port by port
      top      = flood_frames * NUM_DEST;
      reach    = new[NUM_PORTS * top + 1];
      reach[0] = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit     sums[];
        bit     next[];
        longint port_lost;
        port_lost   = lost[p] - lost_before[p];
        lost_total += port_lost;
        check(kept[p] - kept_before[p] == flood_frames - port_lost, $sformatf(
              "port %0d: RX_FRAMES rose by %0d and %0d frames were lost at ingress, of %0d sent",
              p, kept[p] - kept_before[p], port_lost, flood_frames));
        check(port_lost >= 0 && port_lost <= unseen[p].size(), $sformatf(
              "port %0d: %0d frames lost at ingress, only %0d had no copy delivered", p, port_lost,
              unseen[p].size()));
        if (port_lost < 0 || port_lost > unseen[p].size()) continue;
        choose_sums(unseen[p], int'(port_lost), top, sums);
        next = new[NUM_PORTS * top + 1];
        for (int a = 0; a <= p * top; a++) begin
          if (!reach[a]) continue;
          for (int b = 0; b <= top; b++) if (sums[b]) next[a+b] = 1'b1;
        end
        reach = next;
      end

      // Copies refused at admission, port by port and in all
      for (int d = 0; d < NUM_DEST; d++) begin
        longint refused;
        refused        = drops[d] - drops_before[d];
        refused_total += refused;
        check(refused >= partial[d] && refused <= missing_at[d], $sformatf(
              "port %0d: QUEUE_DROP rose by %0d, %0d copies missing, %0d of them from frames delivered elsewhere",
              d, refused, missing_at[d], partial[d]));
      end
      build = "default";
      if (NUM_PORTS > 8) build = "large";
      if (NUM_PORTS < 8) build = "small";
      counts = $sformatf("%0d frames, %0d copies expected, %0d delivered, %0d refused at admission, %0d frames lost at ingress",
                         flood.size(), expected_total, delivered_total, refused_total, lost_total);
      $display("FIGURE %s: %s (make top-%s.%s)", env.name, flood_figure(counts), build, env.name);
      rest = expected_total - delivered_total - refused_total;
      check(rest >= 0 && rest < reach.size() && reach[rest], $sformatf(
            "%0d copies missing, %0d refused at admission, and no choice of the %0d frames lost at ingress accounts for the other %0d",
            expected_total - delivered_total, refused_total, lost_total, rest));
    endtask

    // Accounting and underruns once the flood has drained
    virtual task check_flood(longint kept_before[NUM_PORTS], longint lost_before[NUM_PORTS],
                             longint drops_before[NUM_DEST]);
      longint underruns;
      account(kept_before, lost_before, drops_before);
      read_underruns(underruns);
    endtask

    virtual task run();
      longint kept_before[NUM_PORTS];
      longint lost_before[NUM_PORTS];
      longint drops_before[NUM_DEST];

      ledger = new(scoreboard);
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.drivers[p].listener  = ledger;
        env.monitors[p].listener = ledger;
      end
      env.cpu_master.listener = ledger;
      env.cpu_slave.listener  = ledger;
      env.cpu_slave.ready_percent = 100;

      env.wait_cycles(100);
      configure();
      learn_stations();

      read_ingress(kept_before, lost_before);
      read_refusals(drops_before);
      scoreboard.lossy      = 1;
      scoreboard.reorder_ps = FLOOD_REORDER_PS;
      queue_flood();
      env.drain(1_000_000);
      scoreboard.lossy      = 0;
      scoreboard.reorder_ps = arn_scoreboard::REORDER_DEFAULT_PS;

      check_flood(kept_before, lost_before, drops_before);
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_overload_test(string name, arn_tb_env env);
    arn_test_residence_burst residence_burst;
    arn_test_flood_preempt   flood_preempt;
    case (name)
      "residence_burst":   begin residence_burst = new(env);  return residence_burst; end
      "flood_preempt":     begin flood_preempt = new(env, 1); return flood_preempt;   end
      "flood_preempt_off": begin flood_preempt = new(env, 0); return flood_preempt;   end
      default:             return null;
    endcase
  endfunction

endpackage
