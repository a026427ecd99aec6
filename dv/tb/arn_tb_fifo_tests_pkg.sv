// =============================================================================
// arn_tb_fifo_tests_pkg.sv : frame FIFO room and copy order under floods
// =============================================================================

package arn_tb_fifo_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_overload_tests_pkg::arn_copy_ledger;
  import arn_tb_overload_tests_pkg::arn_test_residence_burst;
  import arn_tb_overload_tests_pkg::frame_id;

  // ---------------------------------------------------------------------------
  // Registers and sizes
  // ---------------------------------------------------------------------------
  localparam logic [23:0] QM_PRIORITY_MASK   = QM_BASE + 24'h0000;
  localparam logic [23:0] QM_FIFO_PEAK       = QM_BASE + 24'h0014;
  localparam logic [7:0]  PRIORITY_MASK_INIT = 8'hC0;
  localparam int          FRAME_FIFO_DEPTH   = 2 * NUM_PORTS + 1 + 4;
  localparam int          ROOM_ENTRIES       = 4;
  localparam logic [47:0] BROADCAST          = 48'hFFFF_FFFF_FFFF;
  localparam int          LONG_BYTES         = 9212;
  localparam int          BURST_VLAN         = 77;

  // ---------------------------------------------------------------------------
  // Copy ledger with queue order
  // ---------------------------------------------------------------------------
  // Every frame of a flood is noted with its class. Copies of one ingress
  // port to one egress queue must leave in the order in which the port sent
  // them, which is the order of their frame ids. The channel of every copy
  // delivered is kept as well.
  class arn_fifo_ledger extends arn_copy_ledger;
    int                source_port[longint];
    int                source_class[longint];
    bit [NUM_DEST-1:0] preemptable[longint];
    longint            last_id[NUM_PORTS][NUM_DEST][NUM_CLASSES];
    int                order_errors;

    function new(arn_scoreboard board);
      super.new(board);
    endfunction

    function void note(arn_frame item, int tclass);
      source_port[longint'(item.id)]  = item.ingress_port;
      source_class[longint'(item.id)] = tclass;
    endfunction

    virtual function void egress_frame(arn_observed item);
      longint id;
      bit     seen_before;
      int     port;
      int     tclass;
      id          = frame_id(item.data);
      seen_before = delivered.exists(id) && delivered[id][item.port];
      super.egress_frame(item);
      if (seen_before || !source_port.exists(id)) return;
      if (!delivered.exists(id) || !delivered[id][item.port]) return;
      if (!preemptable.exists(id)) preemptable[id] = '0;
      preemptable[id][item.port] = item.preemptable;
      port   = source_port[id];
      tclass = source_class[id];
      if (id <= last_id[port][item.port][tclass]) begin
        order_errors++;
        scoreboard.error($sformatf(
            "frame %0d from port %0d left port %0d in class %0d after frame %0d of the same queue",
            id, port, item.port, tclass, last_id[port][item.port][tclass]));
      end else begin
        last_id[port][item.port][tclass] = id;
      end
    endfunction

    // Copies expected, delivered and frames with a copy of the class
    function void totals(int tclass, output longint expected_copies,
                         output longint delivered_copies, output longint frames);
      expected_copies  = 0;
      delivered_copies = 0;
      frames           = 0;
      foreach (source_class[id]) begin
        bit [NUM_DEST-1:0] want;
        bit [NUM_DEST-1:0] got;
        if (source_class[id] != tclass) continue;
        want              = expected.exists(id) ? expected[id] : '0;
        got               = delivered.exists(id) ? delivered[id] : '0;
        expected_copies  += $countones(want);
        delivered_copies += $countones(got & want);
        frames++;
      end
    endfunction
  endclass

  // Ledger between every BFM and the scoreboard
  function automatic arn_fifo_ledger attach_fifo_ledger(arn_tb_env env);
    arn_fifo_ledger ledger;
    ledger = new(env.scoreboard);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.drivers[p].listener  = ledger;
      env.monitors[p].listener = ledger;
    end
    env.cpu_master.listener     = ledger;
    env.cpu_slave.listener      = ledger;
    env.cpu_slave.ready_percent = 100;
    return ledger;
  endfunction

  // ---------------------------------------------------------------------------
  // Flood base: one port floods broadcasts, the others send class 7 unicast
  // ---------------------------------------------------------------------------
  // The first flood_ports ports send 64-byte broadcasts back to back while
  // each other port sends 64-byte class 7 unicast back to back to another of
  // those, a rotation, so each of them gets one class 7 stream at its own
  // line rate. Broadcast copies may be refused, class 7 copies never.
  virtual class arn_fifo_flood_test extends arn_tb_traffic_test;
    int             flood_ports;
    int             frames_per_port;
    arn_fifo_ledger ledger;
    int             stream_dest[NUM_PORTS];
    longint         drops_before[NUM_DEST][NUM_CLASSES];
    longint         ingress_lost_before;

    function new(arn_tb_env test_env, int floods, int frames, longint watchdog);
      super.new(test_env, watchdog);
      flood_ports     = floods;
      frames_per_port = frames;
    endfunction

    task attach_ledger();
      ledger = attach_fifo_ledger(env);
    endtask

    task read_drops(output longint drops[NUM_DEST][NUM_CLASSES]);
      for (int d = 0; d < NUM_DEST; d++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          env.read_counter(d, STAT_QUEUE_DROP + c, drops[d][c]);
        end
      end
    endtask

    // Frames of the flooding ports lost whole at ingress
    task read_ingress_lost(output longint lost);
      lost = 0;
      for (int p = 0; p < flood_ports; p++) begin
        longint value;
        env.read_counter(p, STAT_RX_OVERFLOW, value);
        lost += value;
        env.read_counter(p, STAT_RX_OTHER_ERROR, value);
        lost += value;
        env.read_counter(p, STAT_RX_QUEUE_FULL, value);
        lost += value;
      end
    endtask

    function void pick_streams();
      int streams;
      int shift;
      streams = NUM_PORTS - flood_ports;
      shift   = $urandom_range(1, streams - 1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        stream_dest[p] = p < flood_ports ? -1 :
                         flood_ports + (p - flood_ports + shift) % streams;
      end
    endfunction

    function bit flood_idle();
      for (int p = 0; p < flood_ports; p++) if (!env.drivers[p].idle()) return 0;
      return 1;
    endfunction

    function void queue_frame(int port, logic [47:0] dest, int tclass);
      arn_frame item;
      item              = build_frame(dest, station(port, 0), 64, 1, tclass);
      item.ingress_port = port;
      item.ready_ps     = $time;
      ledger.note(item, tclass);
      env.send(item);
    endfunction

    // Broadcast classes are taken in turn from flood_classes
    function void queue_flood(const ref int flood_classes[$]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < frames_per_port; i++) begin
          if (p < flood_ports) begin
            queue_frame(p, BROADCAST, flood_classes[i % flood_classes.size()]);
          end else begin
            queue_frame(p, station(stream_dest[p], 0), 7);
          end
        end
      end
    endfunction

    task begin_flood();
      read_drops(drops_before);
      read_ingress_lost(ingress_lost_before);
      for (int p = 0; p < flood_ports; p++) scoreboard.lossy_port[p] = 1;
    endtask

    // Class 7 copies all delivered and none refused. Missing broadcast copies
    // are the refusals plus the copies of frames lost at ingress.
    task account(const ref int flood_classes[$]);
      longint drops[NUM_DEST][NUM_CLASSES];
      longint lost;
      longint expected_copies;
      longint delivered_copies;
      longint frames;
      longint refused;
      longint flood_expected;
      longint flood_delivered;
      longint flood_refused;
      longint flood_frames;

      for (int p = 0; p < flood_ports; p++) scoreboard.lossy_port[p] = 0;
      read_drops(drops);
      read_ingress_lost(lost);
      lost -= ingress_lost_before;

      ledger.totals(7, expected_copies, delivered_copies, frames);
      refused = 0;
      for (int d = 0; d < NUM_DEST; d++) begin
        refused += drops[d][7] - drops_before[d][7];
        check(drops[d][7] == drops_before[d][7], $sformatf(
              "port %0d: %0d class 7 copies refused at admission", d,
              drops[d][7] - drops_before[d][7]));
      end
      check(frames == (NUM_PORTS - flood_ports) * frames_per_port, $sformatf(
            "%0d class 7 frames noted, %0d sent", frames,
            (NUM_PORTS - flood_ports) * frames_per_port));
      check(expected_copies == frames, $sformatf(
            "the model gives %0d copies to %0d class 7 unicast frames", expected_copies, frames));
      check(delivered_copies == expected_copies, $sformatf(
            "%0d of %0d class 7 copies matched at the pins", delivered_copies, expected_copies));

      flood_expected  = 0;
      flood_delivered = 0;
      flood_refused   = 0;
      flood_frames    = 0;
      foreach (flood_classes[i]) begin
        longint e;
        longint g;
        longint f;
        bit     repeated;
        repeated = 0;
        for (int j = 0; j < i; j++) repeated |= flood_classes[j] == flood_classes[i];
        if (repeated) continue;
        ledger.totals(flood_classes[i], e, g, f);
        flood_expected  += e;
        flood_delivered += g;
        flood_frames    += f;
        for (int d = 0; d < NUM_DEST; d++) begin
          flood_refused += drops[d][flood_classes[i]] - drops_before[d][flood_classes[i]];
        end
      end
      check(flood_frames == flood_ports * frames_per_port && flood_expected > 0, $sformatf(
            "%0d broadcast frames noted with %0d copies, %0d sent", flood_frames,
            flood_expected, flood_ports * frames_per_port));
      if (flood_frames > 0) begin
        check(flood_expected - flood_delivered ==
              flood_refused + lost * (flood_expected / flood_frames), $sformatf(
              "%0d broadcast copies missing, %0d refused at admission and %0d frames lost at ingress of %0d copies each",
              flood_expected - flood_delivered, flood_refused, lost,
              flood_expected / flood_frames));
      end
      check(ledger.order_errors == 0, $sformatf("%0d copies left out of queue order",
                                                ledger.order_errors));

      $display("FIGURE %s: class 7 %0d copies expected, %0d matched at the pins, %0d refused, broadcasts %0d copies expected, %0d matched at the pins, %0d refused, %0d frames lost at ingress (make top-large.%s)",
               env.name, expected_copies, delivered_copies, refused, flood_expected,
               flood_delivered, flood_refused, lost, env.name);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // reserved_flood: express broadcast flood beside reserved unicast
  // ---------------------------------------------------------------------------
  // PMAC_MASK 0x02 on ports 1 to 11 makes the class 0 broadcasts express
  // copies there, while class 7 stays reserved through PRIORITY_MASK.
  class arn_test_reserved_flood extends arn_fifo_flood_test;
    localparam int FRAMES = 200;

    function new(arn_tb_env test_env);
      super.new(test_env, 1, FRAMES, 400_000);
    endfunction

    virtual task run();
      int flood_classes[$];
      flood_classes = '{0};

      attach_ledger();
      env.wait_cycles(100);
      for (int p = 1; p < NUM_PORTS; p++) env.settings.set_pmac_mask(p, 8'h02);
      learn_stations();
      pick_streams();
      $display("reserved_flood: class 7 streams to %p", stream_dest);

      begin_flood();
      queue_flood(flood_classes);
      env.drain(400_000);
      account(flood_classes);
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mask_write_load: mask writes with the bulk FIFO at its room threshold
  // ---------------------------------------------------------------------------
  // Ports 0 and 1 flood, so the bulk FIFO stays at its room threshold with
  // the class 7 streams of ports 2 to 11 expanded first. The broadcasts take
  // classes 0 and 2 in turn. Every PMAC_MASK written is
  // 0 or has bits 0 and 2 set, and every PRIORITY_MASK has bit 7 set and
  // bits 0 and 2 clear, so no class that carries traffic changes its FIFO
  // while every write moves some other class.
  class arn_test_mask_write_load extends arn_fifo_flood_test;
    localparam int FRAMES     = 200;
    localparam int GAP_MIN    = 90;
    localparam int GAP_MAX    = 225;
    localparam int MIN_WRITES = 30;

    logic [7:0] pmac_values[$]     = '{8'h00, 8'h05, 8'h07, 8'h0D, 8'h3F, 8'h25};
    logic [7:0] priority_values[$] = '{8'h80, 8'hC0, 8'hE0, 8'h90, 8'hC8, 8'hFA};
    logic [7:0] pmac_now[NUM_PORTS];
    logic [7:0] priority_now;

    function new(arn_tb_env test_env);
      super.new(test_env, 2, FRAMES, 400_000);
    endfunction

    function logic [7:0] pick_other(const ref logic [7:0] values[$], input logic [7:0] current);
      logic [7:0] value;
      do value = values[$urandom_range(0, values.size() - 1)]; while (value == current);
      return value;
    endfunction

    virtual task run();
      int     flood_classes[$];
      int     writes;
      int     samples;
      int     at_threshold;
      int     peak;

      flood_classes = '{0, 2};
      attach_ledger();
      env.wait_cycles(100);
      priority_now = PRIORITY_MASK_INIT;
      for (int p = 0; p < NUM_PORTS; p++) pmac_now[p] = 8'h00;
      learn_stations();
      pick_streams();
      $display("mask_write_load: class 7 streams to %p", stream_dest);

      begin_flood();
      queue_flood(flood_classes);

      // Writes while the flood runs
      writes       = 0;
      samples      = 0;
      at_threshold = 0;
      peak         = 0;
      env.wait_cycles(400);
      while (!flood_idle()) begin
        logic [31:0] level;
        int          bulk;
        env.read(QM_FIFO_LEVEL, level);
        bulk = int'(level[15:8]);
        samples++;
        if (bulk >= FRAME_FIFO_DEPTH - ROOM_ENTRIES) at_threshold++;
        if (bulk > peak) peak = bulk;
        if (writes % 3 == 2) begin
          priority_now = pick_other(priority_values, priority_now);
          env.write(QM_PRIORITY_MASK, 32'(priority_now));
        end else begin
          int port;
          port           = $urandom_range(1, NUM_PORTS - 1);
          pmac_now[port] = pick_other(pmac_values, pmac_now[port]);
          env.settings.set_pmac_mask(port, pmac_now[port]);
        end
        writes++;
        env.wait_cycles($urandom_range(GAP_MIN, GAP_MAX));
      end
      $display("FIGURE mask_write_load: %0d mask writes, bulk FIFO level at %0d or more in %0d of %0d reads before them, peak %0d of %0d entries (make top-large.mask_write_load)",
               writes, FRAME_FIFO_DEPTH - ROOM_ENTRIES, at_threshold, samples, peak,
               FRAME_FIFO_DEPTH);
      check(writes >= MIN_WRITES, $sformatf("only %0d mask writes during the flood", writes));
      check(2 * at_threshold >= samples, $sformatf(
            "bulk FIFO at its room threshold in only %0d of %0d reads", at_threshold, samples));

      env.drain(400_000);
      account(flood_classes);
      env.write(QM_PRIORITY_MASK, 32'(PRIORITY_MASK_INIT));
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Residence base: preemption verified on the egress port
  // ---------------------------------------------------------------------------
  virtual class arn_fifo_residence_test extends arn_test_residence_burst;
    function new(arn_tb_env test_env);
      super.new(test_env);
      long_bytes = LONG_BYTES;
    endfunction

    // Partner answers the verify
    task verify_egress();
      verify_status_e status;
      env.monitors[egress].answer_verify = 1;
      env.settings.set_preemption(egress, 1);
      env.settings.wait_verify(egress, VERIFY_SUCCEEDED, 200_000, status);
      check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s, expected SUCCEEDED",
                                                  egress, status.name()));
    endtask

    // Trial t in the t-th slice of the egress clock period
    function longint trial_phase(int trial);
      longint slice_ps;
      slice_ps = XGMII_PERIOD_PS / TRIALS;
      return trial * slice_ps + $urandom_range(0, int'(slice_ps) - 1);
    endfunction

    function int max_int(int a, int b);
      return a > b ? a : b;
    endfunction

    function string hex_byte(logic [7:0] value);
      string text;
      text = $sformatf("%02h", value);
      return text.toupper();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // residence_reserved_burst: unicast residence behind express broadcasts
  // ---------------------------------------------------------------------------
  // PMAC_MASK 0x01 on every port and preemption on the egress port. While a
  // 9,212-byte class 0 frame is on the egress line, every port but one
  // completes a 64-byte class 1 broadcast in the 40 ns before the last port
  // completes a 64-byte unicast to the egress port. The class 1 copies are
  // express copies everywhere. The unicast is class 7 (reserved) or class 4
  // (express).
  class arn_test_residence_reserved_burst extends arn_fifo_residence_test;
    int unicast_class;

    function new(arn_tb_env test_env, int tclass);
      super.new(test_env);
      burst_class_low  = 1;
      burst_class_high = 1;
      unicast_class    = tclass;
    endfunction

    virtual task run();
      real worst_ns;

      env.wait_cycles(100);
      learn_stations();

      egress = $urandom_range(0, NUM_PORTS - 1);
      for (int p = 0; p < NUM_PORTS; p++) env.settings.set_pmac_mask(p, 8'h01);
      verify_egress();

      worst_ns = 0.0;
      for (int trial = 0; trial < TRIALS; trial++) begin
        real residence_ns;
        burst_trial(trial, unicast_class, trial_phase(trial), residence_ns);
        if (residence_ns > worst_ns) worst_ns = residence_ns;
        env.wait_cycles($urandom_range(10, 50));
      end
      $display("FIGURE %s worst of %0d trials: %.1f ns (class %0d), limit %.1f ns (%s)",
               env.name, TRIALS, worst_ns, unicast_class, LIMIT_NS, make_target());
      check(worst_ns > 0.0, "no residence was measured");
      check(worst_ns <= LIMIT_NS,
            $sformatf("residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
                      worst_ns, LIMIT_NS));
      check_merge_tx();
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // residence_express_others, residence_reserved_others: express residence
  // behind broadcasts to the other ports
  // ---------------------------------------------------------------------------
  // VLAN 77 has every port but the egress port as a tagged member and no CPU
  // port, so the burst has no copy to the egress port, whose line carries
  // only the 9,212-byte class 0 frame. Every port but the egress port and
  // the unicast's port sends one broadcast in VLAN 77. The unicast is class 4
  // in even trials and class 5 in odd ones. With reserved_classes set, the
  // broadcasts are class 6 or 7 and PRIORITY_MASK holds the unicast's class
  // too (0xD0 or 0xE0), otherwise they are class 1 to 3 with PRIORITY_MASK
  // 0xC0.
  class arn_test_residence_others extends arn_fifo_residence_test;
    bit reserved_classes;

    function new(arn_tb_env test_env, bit reserved);
      super.new(test_env);
      reserved_classes = reserved;
      burst_vid        = BURST_VLAN;
      burst_class_low  = reserved ? 6 : 1;
      burst_class_high = reserved ? 7 : 3;
    endfunction

    // Trial t places its burst in the t-th slice of the first 5.5 us
    virtual function int burst_lead_cycles(int trial);
      longint slice_ps;
      slice_ps = BURST_LEAD_PS / TRIALS;
      return int'((trial * slice_ps + longint'($urandom_range(0, int'(slice_ps) - 1))) / 2222);
    endfunction

    function logic [7:0] priority_mask(int unicast_class);
      return reserved_classes ? PRIORITY_MASK_INIT | 8'(1 << unicast_class) : PRIORITY_MASK_INIT;
    endfunction

    virtual task run();
      bit [NUM_DEST-1:0] members;
      logic [31:0]       peak;
      real               worst_ns[2];
      int                worst_trial[2];
      int                measured;
      int                copies_ahead;
      int                used_peak;
      int                other_peak;
      string             used_fifo;
      string             other_fifo;

      env.wait_cycles(100);
      learn_stations();

      // VLAN 77 without the egress port, PMAC_MASK 0x01 everywhere
      egress      = $urandom_range(0, NUM_PORTS - 1);
      members     = '0;
      burst_ports = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        members[p]     = p != egress;
        burst_ports[p] = p != egress;
      end
      env.settings.set_vlan(BURST_VLAN, members, '0, 0);
      for (int p = 0; p < NUM_PORTS; p++) env.settings.set_pmac_mask(p, 8'h01);
      verify_egress();

      // Ten senders of ten copies each at twelve ports
      copies_ahead = (NUM_PORTS - 2) * (NUM_PORTS - 2);
      $display("%s: egress port %0d, %0d broadcasts of %s in VLAN %0d with %0d copies, none to port %0d",
               env.name, egress, NUM_PORTS - 2, burst_classes(), BURST_VLAN, copies_ahead, egress);

      worst_ns    = '{0.0, 0.0};
      worst_trial = '{-1, -1};
      measured    = 0;
      used_peak   = 0;
      other_peak  = 0;
      used_fifo   = reserved_classes ? string'("reserved") : string'("express");
      other_fifo  = reserved_classes ? string'("express") : string'("reserved");
      for (int trial = 0; trial < TRIALS; trial++) begin
        real residence_ns;
        int  unicast_class;
        unicast_class = 4 + trial % 2;
        env.write(QM_PRIORITY_MASK, 32'(priority_mask(unicast_class)));
        env.write(QM_FIFO_PEAK, 0);
        burst_trial(trial, unicast_class, trial_phase(trial), residence_ns);
        if (residence_ns > 0.0) measured++;

        // Burst and unicast in the reserved FIFO, or all in the express FIFO
        env.read(QM_FIFO_PEAK, peak);
        used_peak  = max_int(used_peak, int'(reserved_classes ? peak[7:0] : peak[23:16]));
        other_peak = max_int(other_peak, int'(reserved_classes ? peak[23:16] : peak[7:0]));
        if (residence_ns > worst_ns[trial % 2]) begin
          worst_ns[trial % 2]    = residence_ns;
          worst_trial[trial % 2] = trial;
        end
        env.wait_cycles($urandom_range(10, 50));
      end
      env.write(QM_PRIORITY_MASK, 32'(PRIORITY_MASK_INIT));

      $display("FIGURE %s worst of %0d trials: %.1f ns (class 4, PRIORITY_MASK 0x%s, trial %0d), %.1f ns (class 5, PRIORITY_MASK 0x%s, trial %0d), behind %0d copies of %s, %s FIFO peak %0d frames, limit %.1f ns (%s)",
               env.name, TRIALS, worst_ns[0], hex_byte(priority_mask(4)), worst_trial[0],
               worst_ns[1], hex_byte(priority_mask(5)), worst_trial[1], copies_ahead,
               burst_classes(), used_fifo, used_peak, LIMIT_NS, make_target());
      check(measured == TRIALS, $sformatf("residence measured in %0d of %0d trials", measured,
                                          TRIALS));
      check(used_peak > 0 && other_peak == 0, $sformatf(
            "%s FIFO peak %0d frames and %s FIFO peak %0d, expected the burst in the first only",
            used_fifo, used_peak, other_fifo, other_peak));
      for (int i = 0; i < 2; i++) begin
        check(worst_ns[i] <= LIMIT_NS, $sformatf(
              "class %0d residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
              4 + i, worst_ns[i], LIMIT_NS));
      end
      check_merge_tx();
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // residence_preempt_reserved: express residence behind reserved copies of
  // a class that the egress port preempts
  // ---------------------------------------------------------------------------
  // PMAC_MASK 0x4F on the egress port only and PRIORITY_MASK 0xC0, so class 6
  // is reserved everywhere and preemptable at the egress port. Every port is
  // a tagged member of VLAN 1. While a 9,212-byte class 0 frame is on the
  // egress line, every port but the egress port and the unicast's port sends
  // three class 6 broadcasts back to back from 1.5 to 3.5 us into that frame.
  // The last of each port completes in the 40 ns before the class 5 unicast
  // to the egress port, an express copy there. residence_preempt_reserved
  // judges the unicast's residence and reserved_burst_room the refusals of
  // class 6 copies.
  class arn_test_residence_preempt_reserved extends arn_fifo_residence_test;
    localparam logic [7:0] EGRESS_PMAC_MASK = 8'h4F;
    localparam int         BURST_FRAMES     = 3;
    localparam int         BURST_CLASS      = 6;
    localparam int         UNICAST_CLASS    = 5;
    localparam int         RESERVED_LEVEL   = (2 * NUM_PORTS + 1) / 2;
    localparam longint     FRAME_SLOT_PS    = 84 * 800;
    localparam longint     LEAD_MIN_PS      = 1_500_000;
    localparam longint     LEAD_MAX_PS      = 3_500_000;

    arn_fifo_ledger ledger;
    bit             judge_room;

    function new(arn_tb_env test_env, bit room);
      super.new(test_env);
      judge_room = room;
    endfunction

    task preempt_trial(int trial, longint phase_ps, output real residence_ns,
                       output int reserved_level, output int copies_delivered);
      int          bulk_port;
      int          express_port;
      int          reassembled;
      int          copies_expected;
      int          channel_errors;
      longint      refused_before;
      longint      refused_after;
      longint      refused;
      longint      long_start_ps;
      longint      slice_ps;
      longint      lead_ps;
      longint      target_ps;
      logic [31:0] level;
      arn_frame    bulk;
      arn_frame    express;
      arn_frame    bursts[NUM_PORTS][$];

      residence_ns     = -1.0;
      reserved_level   = -1;
      copies_delivered = 0;
      bulk_port        = (egress + 1 + $urandom_range(0, NUM_PORTS - 2)) % NUM_PORTS;
      do begin
        express_port = $urandom_range(0, NUM_PORTS - 1);
      end while (express_port == egress || express_port == bulk_port);
      env.set_clock_phase(express_port, egress, phase_ps);
      reassembled = env.monitors[egress].reassembled;
      env.read_counter(egress, STAT_QUEUE_DROP + BURST_CLASS, refused_before);

      // Long preemptable frame on the egress line
      bulk = build_frame(station(egress, 0), station(bulk_port, 0), long_bytes);
      queue_at(bulk, bulk_port, $time);
      while (env.monitors[egress].busy_bytes() <= 16) env.wait_cycles(1);
      long_start_ps = env.monitors[egress].current != null ?
                      env.monitors[egress].current.start_ps : $time;

      // Bursts start in the trial's slice of 1.5 to 3.5 us into the long frame
      slice_ps  = (LEAD_MAX_PS - LEAD_MIN_PS - WINDOW_PS) / TRIALS;
      lead_ps   = LEAD_MIN_PS + trial * slice_ps + longint'($urandom_range(0, int'(slice_ps) - 1));
      target_ps = long_start_ps + lead_ps + WINDOW_PS + (BURST_FRAMES - 1) * FRAME_SLOT_PS +
                  LAST_BYTE_PS;
      // A refused broadcast copy is counted below rather than failing every
      // later match of its queue
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint first_ready_ps;
        if (p == egress || p == express_port) continue;
        scoreboard.lossy_port[p] = 1;
        first_ready_ps = target_ps - LAST_BYTE_PS - (BURST_FRAMES - 1) * FRAME_SLOT_PS -
                         longint'($urandom_range(int'(XGMII_PERIOD_PS),
                                                 int'(WINDOW_PS - XGMII_PERIOD_PS)));
        for (int i = 0; i < BURST_FRAMES; i++) begin
          arn_frame item;
          item = build_frame(BROADCAST, station(p, 0), 64, 1, BURST_CLASS);
          queue_at(item, p, first_ready_ps);
          ledger.note(item, BURST_CLASS);
          bursts[p].push_back(item);
        end
      end
      express = build_frame(station(egress, 0), station(express_port, 0), 64, 1, UNICAST_CLASS);
      scoreboard.watch_frame = express;
      scoreboard.watch_copy  = null;
      queue_at(express, express_port, target_ps - LAST_BYTE_PS);

      // Reserved FIFO level as the unicast completes
      while (!express.sent) env.wait_cycles(1);
      env.read(QM_FIFO_LEVEL, level, RESP_OKAY, 1);
      reserved_level = int'(level[7:0]);
      check(reserved_level >= RESERVED_LEVEL, $sformatf(
            "trial %0d: reserved FIFO held %0d frames as the unicast completed, expected %0d or more",
            trial, reserved_level, RESERVED_LEVEL));

      // Stimulus timing
      check(env.monitors[egress].busy_bytes() > 0, $sformatf(
            "trial %0d: the long frame left port %0d before the unicast arrived", trial, egress));
      foreach (bursts[p]) begin
        longint first_lead_ps;
        longint last_lead_ps;
        if (bursts[p].size() == 0) continue;
        foreach (bursts[p][i]) begin
          check(bursts[p][i].sent, $sformatf("trial %0d: broadcast %0d of port %0d not sent",
                                             trial, i, p));
          if (i > 0) begin
            check(bursts[p][i].start_ps - bursts[p][i-1].start_ps <=
                  FRAME_SLOT_PS + XGMII_PERIOD_PS, $sformatf(
                  "trial %0d: broadcast %0d of port %0d started %0d ps after the one before",
                  trial, i, p, bursts[p][i].start_ps - bursts[p][i-1].start_ps));
          end
        end
        first_lead_ps = bursts[p][0].start_ps - long_start_ps;
        last_lead_ps  = express.last_byte_ps - bursts[p][BURST_FRAMES-1].last_byte_ps;
        check(first_lead_ps >= LEAD_MIN_PS && first_lead_ps <= LEAD_MAX_PS, $sformatf(
              "trial %0d: burst of port %0d started %0d ps into the long frame, outside %0d to %0d ps",
              trial, p, first_lead_ps, LEAD_MIN_PS, LEAD_MAX_PS));
        check(last_lead_ps >= 0 && last_lead_ps <= WINDOW_PS, $sformatf(
              "trial %0d: burst of port %0d ended %0d ps before the unicast, outside 0 to %0d ps",
              trial, p, last_lead_ps, WINDOW_PS));
      end
      env.drain();
      for (int p = 0; p < NUM_PORTS; p++) scoreboard.lossy_port[p] = 0;
      env.read_counter(egress, STAT_QUEUE_DROP + BURST_CLASS, refused_after);
      refused = refused_after - refused_before;

      // Every class 6 copy to the egress port delivered whole and preemptable,
      // or counted as refused
      copies_expected = 0;
      channel_errors  = 0;
      foreach (bursts[p]) begin
        foreach (bursts[p][i]) begin
          longint id;
          id = longint'(bursts[p][i].id);
          if (ledger.expected.exists(id) && ledger.expected[id][egress]) copies_expected++;
          if (ledger.delivered.exists(id) && ledger.delivered[id][egress]) begin
            copies_delivered++;
            if (!ledger.preemptable[id][egress]) channel_errors++;
          end
        end
      end
      check(copies_expected == (NUM_PORTS - 2) * BURST_FRAMES, $sformatf(
            "trial %0d: the model gives port %0d %0d class 6 copies, %0d broadcasts were sent",
            trial, egress, copies_expected, (NUM_PORTS - 2) * BURST_FRAMES));
      check(copies_delivered + refused == copies_expected, $sformatf(
            "trial %0d: %0d of %0d class 6 copies to port %0d matched at the pins and %0d refused",
            trial, copies_delivered, copies_expected, egress, refused));
      check(!judge_room || refused == 0, $sformatf(
            "trial %0d: %0d class 6 copies to port %0d refused at admission", trial, refused,
            egress));
      check(channel_errors == 0, $sformatf(
            "trial %0d: %0d class 6 copies left port %0d as express frames", trial,
            channel_errors, egress));

      check(env.monitors[egress].reassembled > reassembled, $sformatf(
            "trial %0d: the long frame was not preempted on port %0d", trial, egress));
      if (scoreboard.watch_copy == null) begin
        env.error($sformatf("trial %0d: unicast not seen at port %0d", trial, egress));
        return;
      end
      residence_ns = real'(scoreboard.watch_copy.seen_ps - express.last_byte_ps) / 1000.0;
      $display("FIGURE %s trial %0d, class 5 from port %0d to port %0d behind port %0d and %0d class 6 copies (%0d refused), reserved FIFO at %0d frames, burst %.2f us into the long frame, clock %0d ps after egress: %.1f ns = %.1f core cycles = %.1f byte times (limit %.1f ns, %s)",
               env.name, trial, express_port, egress, bulk_port, copies_delivered, refused,
               reserved_level,
               real'(lead_ps) / 1.0e6, phase_ps, residence_ns, residence_ns / CORE_PERIOD_NS,
               residence_ns / BYTE_TIME_NS, LIMIT_NS, make_target());
    endtask

    virtual task run();
      logic [31:0] value;
      logic [31:0] peak;
      longint      drops_before;
      longint      drops_after;
      real         worst_ns;
      int          worst_trial;
      int          lowest_level;
      int          reserved_peak;
      int          measured;
      longint      expected_copies;
      longint      delivered_copies;
      longint      frames;

      ledger = attach_fifo_ledger(env);
      env.wait_cycles(100);
      env.settings.set_vlan(1, '1, '0, 1);
      learn_stations();

      egress = $urandom_range(0, NUM_PORTS - 1);
      env.settings.set_pmac_mask(egress, EGRESS_PMAC_MASK);
      verify_egress();
      env.read(QM_PRIORITY_MASK, value);
      check(value == 32'(PRIORITY_MASK_INIT), $sformatf("PRIORITY_MASK reads %08h, expected %08h",
                                                        value, 32'(PRIORITY_MASK_INIT)));
      env.read_queue_drops(drops_before);
      $display("%s: egress port %0d, PMAC_MASK 0x%s, %0d ports send %0d class 6 broadcasts each",
               env.name, egress, hex_byte(EGRESS_PMAC_MASK), NUM_PORTS - 2, BURST_FRAMES);

      worst_ns      = 0.0;
      worst_trial   = -1;
      lowest_level  = 1 << 30;
      reserved_peak = 0;
      measured      = 0;
      for (int trial = 0; trial < TRIALS; trial++) begin
        real residence_ns;
        int  reserved_level;
        int  copies;
        env.write(QM_FIFO_PEAK, 0);
        preempt_trial(trial, trial_phase(trial), residence_ns, reserved_level, copies);
        env.read(QM_FIFO_PEAK, peak);
        reserved_peak = max_int(reserved_peak, int'(peak[7:0]));
        if (reserved_level < lowest_level) lowest_level = reserved_level;
        if (residence_ns > 0.0) measured++;
        if (residence_ns > worst_ns) begin
          worst_ns    = residence_ns;
          worst_trial = trial;
        end
        check(judge_room || residence_ns <= LIMIT_NS, $sformatf(
              "trial %0d: class 5 residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
              trial, residence_ns, LIMIT_NS));
        env.wait_cycles($urandom_range(10, 50));
      end
      env.read_queue_drops(drops_after);
      ledger.totals(BURST_CLASS, expected_copies, delivered_copies, frames);

      $display("FIGURE %s worst of %0d trials: %.1f ns (trial %0d), reserved FIFO at %0d frames or more as the unicast completed (threshold %0d), peak %0d, limit %.1f ns (%s)",
               env.name, TRIALS, worst_ns, worst_trial, lowest_level, RESERVED_LEVEL,
               reserved_peak, LIMIT_NS, make_target());
      check(measured == TRIALS, $sformatf("residence measured in %0d of %0d trials", measured,
                                          TRIALS));
      $display("FIGURE %s: %0d class 6 broadcasts, %0d copies expected, %0d matched at the pins, %0d copies refused at admission (%s)",
               env.name, frames, expected_copies, delivered_copies, drops_after - drops_before,
               make_target());
      check(frames == TRIALS * (NUM_PORTS - 2) * BURST_FRAMES && expected_copies > 0, $sformatf(
            "%0d class 6 broadcasts noted with %0d copies, %0d sent", frames, expected_copies,
            TRIALS * (NUM_PORTS - 2) * BURST_FRAMES));
      check(expected_copies - delivered_copies == drops_after - drops_before, $sformatf(
            "%0d of %0d class 6 copies matched at the pins, %0d copies refused at admission",
            delivered_copies, expected_copies, drops_after - drops_before));
      check(!judge_room || drops_after == drops_before, $sformatf(
            "%0d copies refused at admission", drops_after - drops_before));
      check_merge_tx();
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_fifo_test(string name, arn_tb_env env);
    arn_test_reserved_flood             reserved_flood;
    arn_test_mask_write_load            mask_write_load;
    arn_test_residence_reserved_burst   residence;
    arn_test_residence_others           others;
    arn_test_residence_preempt_reserved preempt;
    case (name)
      "reserved_flood":             begin reserved_flood = new(env);  return reserved_flood;  end
      "mask_write_load":            begin mask_write_load = new(env); return mask_write_load; end
      "residence_reserved_burst":   begin residence = new(env, 7);    return residence;       end
      "residence_express_burst":    begin residence = new(env, 4);    return residence;       end
      "residence_express_others":   begin others = new(env, 0);       return others;          end
      "residence_reserved_others":  begin others = new(env, 1);       return others;          end
      "residence_preempt_reserved": begin preempt = new(env, 0);      return preempt;         end
      "reserved_burst_room":        begin preempt = new(env, 1);      return preempt;         end
      default:                      return null;
    endcase
  endfunction

endpackage
