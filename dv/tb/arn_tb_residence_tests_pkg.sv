// =============================================================================
// arn_tb_residence_tests_pkg.sv : express residence with every other port loaded
// =============================================================================

package arn_tb_residence_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_overload_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] BM_FRAME_PORT_LIMIT = BM_BASE + 24'h01C;

  // ---------------------------------------------------------------------------
  // residence_loaded, residence_starts: express residence under full load
  // ---------------------------------------------------------------------------
  // One egress port E preempts classes 0 to 3 with verification answered by
  // the partner, and carries a 9,216-byte class 0 frame from port X in every
  // trial. Every other port transmits at line rate: the ports other than X
  // each receive one stream, and the streams form a chain from E through the
  // remaining ports to X, so every egress port but E receives exactly one.
  // In each trial X completes a 64-byte class 7 frame to E and later a
  // 64-byte class 5 frame, each with its last byte in its own slice of the
  // core clock period. Streams are untagged with the class set by the
  // ingress port's default priority, so a copy leaves with the length it
  // arrived with and the egress keeps pace with its ingress.
  class arn_test_residence_loaded extends arn_test_residence_burst;
    localparam longint CORE_PERIOD_FS     = 2_222_222;
    localparam longint PLACE_TOLERANCE_FS = 5_000;
    localparam longint FIRST_LEAD_PS      = 2_500_000;
    localparam longint SECOND_LEAD_PS     = 2_500_000;
    localparam longint SECOND_LEAST_PS    = 200_000;
    localparam int     START_LIMIT_CYCLES = 20_000;
    localparam int     SEEN_LIMIT_CYCLES  = 10_000;
    localparam real    LOAD_SHARE         = 0.95;
    localparam int     EXPRESS_CLASS[2]   = '{7, 5};

    bit                short_frames;
    int                smallest;
    int                largest;
    int                queued_frames;
    int                express_port;
    int                stream_dest[NUM_PORTS];
    int                stream_ports[$];
    int                loaded_ports[$];
    bit                feeding;
    longint            core_edge_ps;
    real               worst_ns[2];
    int                worst_trial[2];

    function new(arn_tb_env test_env, bit starts);
      super.new(test_env);
      arn_tb_env::watchdog_cycles = 400_000 + 3 * NUM_CELLS;
      short_frames  = starts;
      smallest      = starts ? 64 : 1500;
      largest       = starts ? 200 : 9000;
      queued_frames = starts ? 4 : 2;
    endfunction

    function string target();
      string build;
      build = NUM_PORTS == 12 ? "large" : NUM_PORTS == 4 ? "small" : "default";
      return $sformatf("make top-%s.%s", build, env.name);
    endfunction

    // -------------------------------------------------------------------------
    // Streams
    // -------------------------------------------------------------------------
    // Chain E, then the other ports in random order, then X. Each port of the
    // chain but X sends its stream to the next.
    function void plan_streams();
      int chain[$];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p != egress && p != express_port) chain.push_back(p);
      end
      chain.shuffle();
      chain.push_front(egress);
      chain.push_back(express_port);
      foreach (stream_dest[p]) stream_dest[p] = -1;
      for (int i = 0; i + 1 < chain.size(); i++) begin
        stream_dest[chain[i]] = chain[i+1];
        stream_ports.push_back(chain[i]);
        loaded_ports.push_back(chain[i+1]);
      end
      $display("streams: %s frames of %0d to %0d bytes, chain %p, egress %0d, express from %0d",
               short_frames ? string'("short") : string'("long"), smallest, largest, chain, egress,
               express_port);
    endfunction

    // The first frame of a stream is its longest, so the egress lags by one
    // longest frame and never waits for a frame still arriving.
    task feed();
      int sent[NUM_PORTS];
      while (feeding) begin
        foreach (stream_ports[i]) begin
          int port;
          port = stream_ports[i];
          while (env.drivers[port].pending.size() < queued_frames) begin
            arn_frame item;
            int       size;
            size              = sent[port] == 0 ? largest : $urandom_range(smallest, largest);
            item              = build_frame(station(stream_dest[port], 0), station(port, 0), size);
            item.ingress_port = port;
            item.ready_ps     = $time;
            env.send(item);
            sent[port]++;
          end
        end
        env.wait_cycles(8);
      end
    endtask

    // -------------------------------------------------------------------------
    // Arrival phase
    // -------------------------------------------------------------------------
    function longint core_phase_fs(longint time_ps);
      return ((time_ps - core_edge_ps) * 1000) % CORE_PERIOD_FS;
    endfunction

    function bit in_slice(longint phase_fs, int slice, longint tolerance_fs);
      longint low_fs;
      longint offset_fs;
      low_fs    = CORE_PERIOD_FS * slice / TRIALS;
      offset_fs = (phase_fs - low_fs + CORE_PERIOD_FS) % CORE_PERIOD_FS;
      return offset_fs < CORE_PERIOD_FS / TRIALS + tolerance_fs ||
             offset_fs > CORE_PERIOD_FS - tolerance_fs;
    endfunction

    // Queues a 64-byte frame on the idle line of X so that its last byte
    // falls in one slice of the core clock period. The driver starts it in
    // lane 0 at the first falling edge after ready_ps, and the XGMII edges
    // step through the core period 266.7 ps at a time, so one of the next
    // 25 edges fits every slice.
    task place_express(arn_frame item, int slice);
      longint reference_ps;
      longint start_ps;
      int     step;
      @(negedge arn_tb_env::xgmii_vif[express_port].clk);
      reference_ps = $time;
      step         = 1;
      start_ps     = reference_ps + XGMII_PERIOD_PS;
      while (!in_slice(core_phase_fs(start_ps + LAST_BYTE_PS), slice, 0) && step < 40) begin
        step++;
        start_ps = reference_ps + step * XGMII_PERIOD_PS;
      end
      queue_at(item, express_port, start_ps - XGMII_PERIOD_PS / 2);
    endtask

    // -------------------------------------------------------------------------
    // Trials
    // -------------------------------------------------------------------------
    // The line of E is idle between its long frames, so a preemptable
    // mPacket in progress belongs to the frame of this trial.
    task wait_bulk_start(int trial, output bit seen);
      arn_xgmii_monitor monitor;
      longint           begin_cycle;
      monitor     = env.monitors[egress];
      begin_cycle = env.cycles();
      seen        = 0;
      while (env.cycles() - begin_cycle < START_LIMIT_CYCLES) begin
        if (monitor.state == 2 && monitor.kind_seen == int'(MPACKET_PREEMPTABLE) &&
            monitor.busy_bytes() > 16) begin
          seen = 1;
          return;
        end
        env.wait_cycles(4);
      end
      env.error($sformatf("trial %0d: no preemptable frame started on port %0d within %0d cycles",
                          trial, egress, START_LIMIT_CYCLES));
    endtask

    task send_express(int trial, int index, arn_frame item);
      int slice;
      slice = (trial + index * TRIALS / 2) % TRIALS;
      place_express(item, slice);
      while (!item.sent) env.wait_cycles(1);
      check(env.monitors[egress].busy_bytes() > 0, $sformatf(
            "trial %0d: the long frame left port %0d before the class %0d frame arrived", trial,
            egress, EXPRESS_CLASS[index]));
      check(in_slice(core_phase_fs(item.last_byte_ps), slice, PLACE_TOLERANCE_FS), $sformatf(
            "trial %0d: class %0d frame ended %0d fs into the core period, outside slice %0d",
            trial, EXPRESS_CLASS[index], core_phase_fs(item.last_byte_ps), slice));
    endtask

    function void record(int trial, int index, arn_frame item, longint seen_ps);
      real residence_ns;
      residence_ns = real'(seen_ps - item.last_byte_ps) / 1000.0;
      $display("FIGURE %s trial %0d, class %0d from port %0d to port %0d, last byte %.3f ns into the core period: %.1f ns = %.1f core cycles = %.1f byte times (limit %.1f ns, %s)",
               env.name, trial, EXPRESS_CLASS[index], express_port, egress,
               real'(core_phase_fs(item.last_byte_ps)) / 1.0e6, residence_ns,
               residence_ns / CORE_PERIOD_NS, residence_ns / BYTE_TIME_NS, LIMIT_NS, target());
      check(residence_ns > 0.0 && residence_ns <= LIMIT_NS, $sformatf(
            "trial %0d: class %0d residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
            trial, EXPRESS_CLASS[index], residence_ns, LIMIT_NS));
      if (residence_ns > worst_ns[index]) begin
        worst_ns[index]    = residence_ns;
        worst_trial[index] = trial;
      end
    endfunction

    task loaded_trial(int trial);
      bit       seen;
      arn_frame express[2];
      arn_frame bulk;
      longint   begin_cycle;

      wait_bulk_start(trial, seen);
      if (!seen) return;
      if (trial == 0) begin
        foreach (loaded_ports[i]) env.monitors[loaded_ports[i]].open_window();
      end

      // Class 7 early in the long frame, class 5 later
      express[0] = build_frame(station(egress, 0), station(express_port, 0), 64, 1,
                               EXPRESS_CLASS[0]);
      express[1] = build_frame(station(egress, 0), station(express_port, 0), 64, 1,
                               EXPRESS_CLASS[1]);
      scoreboard.watch_frame      = express[0];
      scoreboard.watch_copy       = null;
      scoreboard.watch_other      = express[1];
      scoreboard.watch_other_item = null;
      env.wait_cycles($urandom_range(0, int'(FIRST_LEAD_PS)) / 2222);
      send_express(trial, 0, express[0]);
      env.wait_cycles($urandom_range(int'(SECOND_LEAST_PS), int'(SECOND_LEAD_PS)) / 2222);
      send_express(trial, 1, express[1]);

      // The next long frame follows on the line of X
      if (trial + 1 < TRIALS) begin
        bulk = build_frame(station(egress, 0), station(express_port, 0), MAX_FRAME, 1, 0);
        queue_at(bulk, express_port, $time);
      end

      begin_cycle = env.cycles();
      while ((scoreboard.watch_copy == null || scoreboard.watch_other_item == null) &&
             env.cycles() - begin_cycle < SEEN_LIMIT_CYCLES) begin
        env.wait_cycles(4);
      end
      if (scoreboard.watch_copy == null || scoreboard.watch_other_item == null) begin
        env.error($sformatf("trial %0d: express frame not seen at port %0d", trial, egress));
        return;
      end
      record(trial, 0, express[0], scoreboard.watch_copy.seen_ps);
      record(trial, 1, express[1], scoreboard.watch_other_item.start_ps);

      begin_cycle = env.cycles();
      while (env.monitors[egress].busy_bytes() > 0 &&
             env.cycles() - begin_cycle < SEEN_LIMIT_CYCLES) begin
        env.wait_cycles(4);
      end
      check(env.monitors[egress].busy_bytes() == 0, $sformatf(
            "trial %0d: the long frame still on port %0d after %0d cycles", trial, egress,
            SEEN_LIMIT_CYCLES));
    endtask

    // -------------------------------------------------------------------------
    // Load
    // -------------------------------------------------------------------------
    // At most FRAME_PORT_LIMIT ports read frames at once (Buffer Manager,
    // section 5.1), and E is one of them during its long frame, so the
    // loaded lines are held to carry that many less one between them.
    task check_load();
      logic [31:0] value;
      int          limit;
      int          lines;
      real         total;
      env.read(BM_FRAME_PORT_LIMIT, value);
      limit = value[3:0] == 0 ? 1 : int'(value[3:0]);
      lines = loaded_ports.size() < limit - 1 ? loaded_ports.size() : limit - 1;
      total = 0.0;
      foreach (loaded_ports[i]) begin
        arn_xgmii_monitor monitor;
        monitor = env.monitors[loaded_ports[i]];
        total  += monitor.window_share();
        $display("FIGURE %s port %0d: %0d frames, line %.1f%% during the trials (%s)", env.name,
                 loaded_ports[i], monitor.window_frames, monitor.window_share() * 100.0, target());
      end
      $display("FIGURE %s: the %0d loaded ports carried %.2f lines during the trials, floor %.2f (FRAME_PORT_LIMIT %0d, %s)",
               env.name, loaded_ports.size(), total, LOAD_SHARE * real'(lines), limit, target());
      check(total >= LOAD_SHARE * real'(lines), $sformatf(
            "the loaded ports carried %.2f lines, less than %.2f, so the residence was not measured under load",
            total, LOAD_SHARE * real'(lines)));
    endtask

    // Stream frames lost at ingress (RX_OVERFLOW, RX_OTHER_ERROR and
    // RX_QUEUE_FULL) and copies refused at admission
    task read_losses(output longint ingress[3], output longint admission);
      stat_id_e kinds[3];
      kinds     = '{STAT_RX_OVERFLOW, STAT_RX_OTHER_ERROR, STAT_RX_QUEUE_FULL};
      ingress   = '{default: 0};
      admission = 0;
      foreach (stream_ports[i]) begin
        longint port_total;
        port_total = 0;
        foreach (kinds[k]) begin
          longint value;
          env.read_counter(stream_ports[i], kinds[k], value);
          ingress[k] += value;
          port_total += value;
        end
        if (port_total > 0) begin
          $display("port %0d: %0d stream frames lost at ingress, the stream to port %0d",
                   stream_ports[i], port_total, stream_dest[stream_ports[i]]);
        end
      end
      for (int d = 0; d < NUM_DEST; d++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint value;
          env.read_counter(d, STAT_QUEUE_DROP + c, value);
          admission += value;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Sequence
    // -------------------------------------------------------------------------
    virtual task run();
      verify_status_e status;
      arn_frame       bulk;
      longint         lost_ingress[3];
      longint         lost_total;
      longint         lost_admission;
      int             reassembled;

      env.wait_cycles(100);
      egress = $urandom_range(0, NUM_PORTS - 1);
      do begin
        express_port = $urandom_range(0, NUM_PORTS - 1);
      end while (express_port == egress);
      plan_streams();

      // Classes 0 to 3 of the streams from each sender's default priority
      foreach (stream_ports[i]) env.settings.set_port(stream_ports[i], 1, i % 4, 1);
      learn_stations();

      env.settings.set_pmac_mask(egress, 8'h0F);
      env.monitors[egress].answer_verify = 1;
      env.settings.set_preemption(egress, 1);
      env.settings.wait_verify(egress, VERIFY_SUCCEEDED, 200_000, status);
      check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s, expected SUCCEEDED",
                                                  egress, status.name()));

      // Stream frames may be lost at ingress or admission, where the
      // statistics count them. The frames of X must all arrive.
      foreach (stream_ports[i]) scoreboard.lossy_port[stream_ports[i]] = 1;

      @(posedge env.core_vif.clk);
      core_edge_ps = $time;
      reassembled  = env.monitors[egress].reassembled;
      feeding      = 1;
      fork
        feed();
      join_none
      bulk = build_frame(station(egress, 0), station(express_port, 0), MAX_FRAME, 1, 0);
      queue_at(bulk, express_port, $time + 1_000_000);

      worst_ns = '{default: 0.0};
      for (int trial = 0; trial < TRIALS; trial++) loaded_trial(trial);
      check_load();
      feeding = 0;
      env.drain(400_000);

      $display("FIGURE %s worst of %0d trials: class 7 %.1f ns (trial %0d), class 5 %.1f ns (trial %0d), limit %.1f ns (%s)",
               env.name, TRIALS, worst_ns[0], worst_trial[0], worst_ns[1], worst_trial[1],
               LIMIT_NS, target());
      check(env.monitors[egress].reassembled - reassembled >= TRIALS, $sformatf(
            "only %0d of %0d long frames were preempted on port %0d",
            env.monitors[egress].reassembled - reassembled, TRIALS, egress));
      check_merge_tx();
      scoreboard.retire_droppable();
      read_losses(lost_ingress, lost_admission);
      lost_total = lost_ingress.sum() + lost_admission;
      $display("FIGURE %s: stream frames lost at ingress %0d (RX_OVERFLOW %0d, RX_OTHER_ERROR %0d, RX_QUEUE_FULL %0d), copies refused at admission %0d (%s)",
               env.name, lost_ingress.sum(), lost_ingress[0], lost_ingress[1], lost_ingress[2],
               lost_admission, target());
      check(lost_total == scoreboard.refused, $sformatf(
            "%0d stream copies missing, the statistics count %0d", scoreboard.refused, lost_total));
      env.check_counters(lost_ingress.sum() == 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // residence_start_wait: express residence while a frame start waits
  // ---------------------------------------------------------------------------
  // Every port preempts class 0 with verification answered by the partner.
  // A chain of line-rate streams of 1,518-byte class 0 frames runs from W
  // through E and the other ports but X, so every port but W and X
  // transmits, ten of them at twelve ports. The ingress of the last port of
  // the chain is free. In each trial that port sends one 1,518-byte class 0
  // frame to the idle port W, and X completes two to four 64-byte class 4
  // frames to E from about the time that frame arrives. At twelve ports the
  // ten busy lines hold every frame start, so the start of W's frame waits
  // for the frame start limit while the express frames reach E.
  class arn_test_residence_start_wait extends arn_test_residence_loaded;
    localparam int     FRAME_BYTES      = 1_518;
    localparam int     URGENT_CLASS     = 4;
    localparam longint BYTE_PS          = 800;
    localparam longint FRAME_LINE_PS    = (FRAME_BYTES + 20) * BYTE_PS;
    localparam longint FIRST_EARLY_PS   = 100_000;
    localparam longint FIRST_LATE_PS    = 200_000;
    localparam longint PAIR_SPACING_PS  = 1_000_000;
    localparam longint PAIR_SPREAD_PS   = 50_000;
    localparam longint LEAST_SPACING_PS = 200_000;
    localparam longint MOST_SPACING_PS  = 1_000_000;
    localparam longint PLACE_LEAD_PS    = 100_000;
    localparam int     WAIT_TRIALS      = 16;
    localparam int     URGENT_COUNT[WAIT_TRIALS] = '{2, 2, 2, 2, 3, 4, 3, 4, 3, 4, 3, 4, 3, 4, 3, 4};

    // Frame start limit of Egress Scheduler, section 6.2.2, for frames of
    // 1,518 bytes on the other ports. Only builds of eleven ports or more
    // have it.
    localparam real    START_WAIT_NS    = NUM_PORTS >= 11 ?
                                          real'((FRAME_BYTES - 4 + 31) / 32 - 8) * 25.6 : 0.0;
    localparam real    WAIT_LIMIT_NS    = LIMIT_NS + START_WAIT_NS;

    int                idle_port;
    int                wait_source;
    int                placed;
    int                measured;
    real               worst_urgent_ns;
    int                worst_urgent_trial;
    int                worst_urgent_index;
    real               least_idle_ns;
    real               worst_idle_ns;
    int                worst_idle_trial;
    real               least_offset_ns;
    real               most_offset_ns;

    function new(arn_tb_env test_env);
      super.new(test_env, 0);
      smallest        = FRAME_BYTES;
      largest         = FRAME_BYTES;
      queued_frames   = 2;
      least_idle_ns   = 1.0e18;
      worst_idle_ns   = -1.0;
      least_offset_ns = 1.0e18;
      most_offset_ns  = -1.0e18;
    endfunction

    // -------------------------------------------------------------------------
    // Streams
    // -------------------------------------------------------------------------
    // Chain W, E, then the other ports but X in random order
    function void plan_chain();
      int chain[$];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p != idle_port && p != egress && p != express_port) chain.push_back(p);
      end
      chain.shuffle();
      chain.push_front(egress);
      chain.push_front(idle_port);
      foreach (stream_dest[p]) stream_dest[p] = -1;
      for (int i = 0; i + 1 < chain.size(); i++) begin
        stream_dest[chain[i]] = chain[i+1];
        stream_ports.push_back(chain[i]);
        loaded_ports.push_back(chain[i+1]);
      end
      wait_source = chain[chain.size()-1];
      $display("streams: %0d-byte frames, chain %p, %0d loaded lines, egress %0d, idle port %0d fed from %0d, express from %0d",
               FRAME_BYTES, chain, loaded_ports.size(), egress, idle_port, wait_source,
               express_port);
    endfunction

    // -------------------------------------------------------------------------
    // Express placement
    // -------------------------------------------------------------------------
    // Queues a 64-byte frame on X with its last byte at or after target_ps
    // and in one slice of the core clock period
    task place_at(arn_frame item, int slice, longint target_ps, output longint planned_ps);
      longint start_ps;
      int     step;
      while ($time < target_ps - LAST_BYTE_PS - PLACE_LEAD_PS) env.wait_cycles(1);
      @(negedge arn_tb_env::xgmii_vif[express_port].clk);
      start_ps = $time + XGMII_PERIOD_PS;
      while (start_ps + LAST_BYTE_PS < target_ps) start_ps += XGMII_PERIOD_PS;
      step = 0;
      while (!in_slice(core_phase_fs(start_ps + LAST_BYTE_PS), slice, 0) && step < 40) begin
        step++;
        start_ps += XGMII_PERIOD_PS;
      end
      queue_at(item, express_port, start_ps - XGMII_PERIOD_PS / 2);
      planned_ps = start_ps + LAST_BYTE_PS;
    endtask

    function longint spacing(int trial);
      if (URGENT_COUNT[trial] == 2) begin
        return PAIR_SPACING_PS - PAIR_SPREAD_PS + longint'($urandom_range(0, int'(2 * PAIR_SPREAD_PS)));
      end
      return LEAST_SPACING_PS + longint'($urandom_range(0, int'(MOST_SPACING_PS - LEAST_SPACING_PS)));
    endfunction

    // -------------------------------------------------------------------------
    // Trials
    // -------------------------------------------------------------------------
    task start_wait_trial(int trial);
      bit       seen;
      bit       complete;
      arn_frame waiting;
      arn_frame urgent[$];
      int       slices[$];
      longint   arrival_ps;
      longint   target_ps;
      longint   planned_ps;
      longint   begin_cycle;
      real      idle_ns;

      wait_bulk_start(trial, seen);
      if (!seen) return;
      if (trial == 0) begin
        foreach (loaded_ports[i]) env.monitors[loaded_ports[i]].open_window();
      end

      // W's frame at a random point of the frame on E
      env.wait_cycles($urandom_range(0, int'(FRAME_LINE_PS)) / 2222);
      waiting = build_frame(station(idle_port, 0), station(wait_source, 0), FRAME_BYTES);
      queue_at(waiting, wait_source, $time);
      while (waiting.start_ps == 0) env.wait_cycles(1);
      arrival_ps = waiting.start_ps + longint'((FRAME_BYTES + 7) / 8) * XGMII_PERIOD_PS;

      // Express frames from about its arrival
      target_ps = arrival_ps - FIRST_EARLY_PS +
                  longint'($urandom_range(0, int'(FIRST_EARLY_PS + FIRST_LATE_PS)));
      for (int k = 0; k < URGENT_COUNT[trial]; k++) begin
        arn_frame item;
        item = build_frame(station(egress, 0), station(express_port, 0), 64, 1, URGENT_CLASS);
        slices.push_back(placed % TRIALS);
        placed++;
        place_at(item, slices[k], target_ps, planned_ps);
        urgent.push_back(item);
        target_ps = planned_ps + spacing(trial);
      end

      // Every copy seen at its port
      begin_cycle = env.cycles();
      complete    = 0;
      while (!complete && env.cycles() - begin_cycle < SEEN_LIMIT_CYCLES) begin
        env.wait_cycles(4);
        complete = waiting.egress_start_ps > 0;
        foreach (urgent[k]) complete &= urgent[k].egress_start_ps > 0;
      end
      if (!complete) begin
        env.error($sformatf("trial %0d: W's frame or an express frame not seen within %0d cycles",
                            trial, SEEN_LIMIT_CYCLES));
        return;
      end

      idle_ns = real'(waiting.egress_start_ps - waiting.last_byte_ps) / 1000.0;
      $display("trial %0d: class 0 frame from port %0d to idle port %0d: %.1f ns (bound %.1f ns)",
               trial, wait_source, idle_port, idle_ns, WAIT_LIMIT_NS);
      check(idle_ns > 0.0 && idle_ns <= WAIT_LIMIT_NS, $sformatf(
            "trial %0d: the frame to idle port %0d started %.1f ns after its last byte, bound %.1f ns (residence limit and frame start limit)",
            trial, idle_port, idle_ns, WAIT_LIMIT_NS));
      if (idle_ns < least_idle_ns) least_idle_ns = idle_ns;
      if (idle_ns > worst_idle_ns) begin
        worst_idle_ns    = idle_ns;
        worst_idle_trial = trial;
      end

      foreach (urgent[k]) begin
        real residence_ns;
        real offset_ns;
        check(in_slice(core_phase_fs(urgent[k].last_byte_ps), slices[k], PLACE_TOLERANCE_FS),
              $sformatf("trial %0d: express frame %0d ended %0d fs into the core period, outside slice %0d",
                        trial, k, core_phase_fs(urgent[k].last_byte_ps), slices[k]));
        residence_ns = real'(urgent[k].egress_start_ps - urgent[k].last_byte_ps) / 1000.0;
        offset_ns    = real'(urgent[k].last_byte_ps - waiting.last_byte_ps) / 1000.0;
        $display("trial %0d: class %0d frame %0d from port %0d to port %0d, last byte %.1f ns after W's frame and %.3f ns into the core period: %.1f ns = %.1f core cycles = %.1f byte times (limit %.1f ns)",
                 trial, URGENT_CLASS, k, express_port, egress, offset_ns,
                 real'(core_phase_fs(urgent[k].last_byte_ps)) / 1.0e6, residence_ns,
                 residence_ns / CORE_PERIOD_NS, residence_ns / BYTE_TIME_NS, LIMIT_NS);
        check(residence_ns > 0.0 && residence_ns <= LIMIT_NS, $sformatf(
              "trial %0d: class %0d frame %0d residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
              trial, URGENT_CLASS, k, residence_ns, LIMIT_NS));
        measured++;
        if (offset_ns < least_offset_ns) least_offset_ns = offset_ns;
        if (offset_ns > most_offset_ns) most_offset_ns = offset_ns;
        if (residence_ns > worst_urgent_ns) begin
          worst_urgent_ns    = residence_ns;
          worst_urgent_trial = trial;
          worst_urgent_index = k;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Load
    // -------------------------------------------------------------------------
    // W's frame holds one of the FRAME_PORT_LIMIT ports that read frames at
    // once, so the loaded lines are held to carry that many less one
    task check_wait_load(output real total, output real floor, output int limit);
      logic [31:0] value;
      int          lines;
      env.read(BM_FRAME_PORT_LIMIT, value);
      limit = value[3:0] == 0 ? 1 : int'(value[3:0]);
      lines = loaded_ports.size() < limit - 1 ? loaded_ports.size() : limit - 1;
      floor = LOAD_SHARE * real'(lines);
      total = 0.0;
      foreach (loaded_ports[i]) begin
        arn_xgmii_monitor monitor;
        monitor = env.monitors[loaded_ports[i]];
        total  += monitor.window_share();
        $display("port %0d: %0d frames, line %.1f%% during the trials", loaded_ports[i],
                 monitor.window_frames, monitor.window_share() * 100.0);
      end
      check(total >= floor, $sformatf(
            "the loaded ports carried %.2f lines, less than %.2f, so the trials did not run under load",
            total, floor));
    endtask

    // -------------------------------------------------------------------------
    // Sequence
    // -------------------------------------------------------------------------
    virtual task run();
      verify_status_e status;
      int             reassembled;
      int             limit;
      real            total;
      real            floor;
      int             planned_total;

      env.wait_cycles(100);
      planned_total = 0;
      foreach (URGENT_COUNT[t]) planned_total += URGENT_COUNT[t];
      egress = $urandom_range(0, NUM_PORTS - 1);
      do begin
        express_port = $urandom_range(0, NUM_PORTS - 1);
      end while (express_port == egress);
      do begin
        idle_port = $urandom_range(0, NUM_PORTS - 1);
      end while (idle_port == egress || idle_port == express_port);
      plan_chain();
      learn_stations();

      // Class 0 preemptable on every port, verified with the partner
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.set_pmac_mask(p, 8'h01);
        env.monitors[p].answer_verify = 1;
        env.settings.set_preemption(p, 1);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.wait_verify(p, VERIFY_SUCCEEDED, 200_000, status);
        check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s, expected SUCCEEDED",
                                                    p, status.name()));
      end

      @(posedge env.core_vif.clk);
      core_edge_ps    = $time;
      reassembled     = env.monitors[egress].reassembled;
      worst_urgent_ns = 0.0;
      feeding         = 1;
      fork
        feed();
      join_none

      for (int trial = 0; trial < WAIT_TRIALS; trial++) start_wait_trial(trial);
      check_wait_load(total, floor, limit);
      feeding = 0;
      env.drain(400_000);

      $display("FIGURE %s: %0d class %0d frames to port %0d in %0d trials, last bytes %.1f to %.1f ns after the frame to idle port %0d, worst residence %.1f ns (trial %0d frame %0d), limit %.1f ns; frame to the idle port %.1f to %.1f ns (trial %0d), bound %.1f ns with a frame start limit of %.1f ns; %0d loaded lines carried %.2f lines, floor %.2f (FRAME_PORT_LIMIT %0d); %0d frames preempted on port %0d (%s)",
               env.name, measured, URGENT_CLASS, egress, WAIT_TRIALS, least_offset_ns, most_offset_ns,
               idle_port, worst_urgent_ns, worst_urgent_trial, worst_urgent_index, LIMIT_NS,
               least_idle_ns, worst_idle_ns, worst_idle_trial, WAIT_LIMIT_NS, START_WAIT_NS,
               loaded_ports.size(), total, floor, limit,
               env.monitors[egress].reassembled - reassembled, egress, target());
      check(measured == planned_total, $sformatf("%0d of %0d express frames measured", measured,
                                                 planned_total));
      check(env.monitors[egress].reassembled > reassembled, $sformatf(
            "no preemptable frame was preempted on port %0d", egress));
      check_merge_tx();
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_residence_test(string name, arn_tb_env env);
    arn_test_residence_loaded     residence_loaded;
    arn_test_residence_start_wait start_wait;
    case (name)
      "residence_loaded":     begin residence_loaded = new(env, 0); return residence_loaded; end
      "residence_starts":     begin residence_loaded = new(env, 1); return residence_loaded; end
      "residence_start_wait": begin start_wait = new(env);          return start_wait;       end
      default:                return null;
    endcase
  endfunction

endpackage
