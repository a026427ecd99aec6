// =============================================================================
// arn_tb_reset_tests_pkg.sv : transmit threshold and core reset tests
// =============================================================================

package arn_tb_reset_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] RESET_MAC_CONTROL       = 24'h000;
  localparam logic [23:0] RESET_MAC_MAX_FRAME     = 24'h004;
  localparam logic [23:0] RESET_MAC_TX_THRESHOLD  = 24'h008;
  localparam logic [23:0] RESET_MAC_RX_PORT_DROPS = 24'h010;
  localparam logic [23:0] RESET_MAC_TX_UNDERRUNS  = 24'h03C;
  localparam logic [23:0] RESET_SCH_STATUS        = 24'h01C;

  localparam longint      RESET_CORE_PS           = 2222;
  localparam int          RESET_SWEEP_CYCLES      = 8209;   // BANK_CELLS + NUM_CHANNELS
  localparam int          RESET_MAX_FRAME_RESET   = 32'h2400;
  localparam int          RESET_THRESHOLD_RESET   = 4;

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  virtual class arn_tb_reset_test extends arn_tb_traffic_test;
    function new(arn_tb_env test_env, longint watchdog);
      super.new(test_env, watchdog);
    endfunction

    function logic [23:0] mac_register(int port, logic [23:0] offset);
      return arn_tb_env_pkg::MAC_BASE + 24'(port) * PORT_STRIDE + offset;
    endfunction

    // The port domain takes a new threshold only while TX_ENABLE is clear
    task set_threshold(int port, int words);
      env.write(mac_register(port, RESET_MAC_CONTROL), 32'h1);
      env.write(mac_register(port, RESET_MAC_TX_THRESHOLD), 32'(words));
      env.write(mac_register(port, RESET_MAC_CONTROL), 32'h3);
    endtask

    task set_max_frame(int port, int bytes);
      env.write(mac_register(port, RESET_MAC_CONTROL), 32'h2);
      env.write(mac_register(port, RESET_MAC_MAX_FRAME), 32'(bytes));
      env.write(mac_register(port, RESET_MAC_CONTROL), 32'h3);
    endtask

    task expect_register(logic [23:0] address, logic [31:0] expected, string label,
                         bit immediate = 0);
      logic [31:0] value;
      env.read(address, value, RESP_OKAY, immediate);
      check(value == expected, $sformatf("%s reads %08h, expected %08h", label, value,
                                         expected));
    endtask

    // Waits up to limit_cycles for a frame to arrive and leave on a port, or
    // with item null, for every expected copy to the port to leave. Reports
    // the scheduler's view when the frame is still waiting.
    task wait_port(int port, arn_frame item, int limit_cycles, string what, output bit sent);
      longint      begin_cycle;
      logic [31:0] status;
      begin_cycle = env.cycles();
      sent        = 1;
      while (item != null ? item.egress_start_ps == 0
                          : scoreboard.outstanding_port(port) > 0 || env.monitors[port].state != 0) begin
        if (env.cycles() - begin_cycle > limit_cycles) begin
          env.read(arn_tb_env_pkg::SCH_BASE + 24'(port) * PORT_STRIDE + RESET_SCH_STATUS,
                   status);
          env.error($sformatf("port %0d: %s not sent within %0d core cycles, scheduler STATUS %08h (express jobs %0d, preemptable jobs %0d)",
                              port, what, limit_cycles, status, status[1:0], status[3:2]));
          sent = 0;
          return;
        end
        env.wait_cycles(16);
      end
    endtask

    // Class 7 frames are tagged with VID 1, class 0 frames untagged
    function arn_frame unicast(int source_port, int dest_port, int bytes, bit class_7);
      arn_frame item;
      if (class_7) item = build_frame(station(dest_port, 0), station(source_port, 0), bytes, 1, 7);
      else item = build_frame(station(dest_port, 0), station(source_port, 0), bytes);
      item.ingress_port = source_port;
      item.ready_ps     = $time;
      return item;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // tx_threshold: every legal TX_THRESHOLD sends frames longer than the FIFO
  // ---------------------------------------------------------------------------
  class arn_test_tx_threshold extends arn_tb_reset_test;
    localparam int PORT_LIMIT_CYCLES = 4_000;

    // Threshold of each egress port, with 16, 17 and 31 on both channels
    int threshold[8] = '{31, 14, 15, 16, 17, 31, 16, 17};

    function new(arn_tb_env test_env);
      super.new(test_env, 600_000);
    endfunction

    // One frame to each listed port at once, each from its own ingress port
    task send_round(int ports[$], bit express, int bytes, bit class_7 = express);
      arn_frame items[$];
      foreach (ports[i]) begin
        items.push_back(unicast((ports[i] + 3) % NUM_PORTS, ports[i], bytes, class_7));
        env.send(items[i]);
      end
      foreach (ports[i]) begin
        bit    sent;
        string what;
        what = $sformatf("%s frame of %0d bytes in class %0d with TX_THRESHOLD %0d",
                         express ? "express" : "preemptable", bytes, class_7 ? 7 : 0,
                         threshold[ports[i] % 8]);
        wait_port(ports[i], items[i], PORT_LIMIT_CYCLES, what, sent);
        if (sent) begin
          $display("port %0d: %s sent, residence %.1f ns", ports[i], what,
                   real'(items[i].egress_start_ps - items[i].last_byte_ps) / 1000.0);
        end
      end
    endtask

    virtual task run();
      verify_status_e status;
      int             express_ports[$];
      int             preempt_ports[$];
      env.wait_cycles(100);
      learn_stations();
      for (int p = 0; p < NUM_PORTS; p++) set_threshold(p, threshold[p % 8]);

      // Single frames of 31 and 32 words, express with PMAC_MASK clear
      express_ports = '{1, 2, 3, 4, 5};
      send_round(express_ports, 1, 1000, 0);
      send_round(express_ports, 1, 1000, 1);

      // Preemptable channel, classes 0 to 6 with preemption off
      preempt_ports = '{6, 7, 0, 1, 2};
      foreach (preempt_ports[i]) env.settings.set_pmac_mask(preempt_ports[i], 8'h7F);
      send_round(preempt_ports, 0, 1000);

      // Preemption active, verification disabled, class 7 express
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.set_pmac_mask(p, 8'h7F);
        env.settings.set_preemption(p, 1, 1);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.wait_verify(p, VERIFY_DISABLED, 2000, status);
        check(status == VERIFY_DISABLED, $sformatf("port %0d verify status %s, expected DISABLED",
                                                   p, status.name()));
      end
      express_ports = '{6, 7, 0};
      preempt_ports = '{3, 4, 5};
      send_round(express_ports, 1, 2000);
      send_round(preempt_ports, 0, 2000);

      // Load: permutation rounds of mixed sizes, a third of the frames express
      for (int round = 0; round < 24; round++) begin
        int size;
        int shift;
        size  = random_size();
        shift = 1 + round % (NUM_PORTS - 1);
        for (int p = 0; p < NUM_PORTS; p++) begin
          env.send(unicast(p, (p + shift) % NUM_PORTS, size, $urandom_range(0, 2) == 0));
        end
      end
      env.drain(80_000);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit sent;
        wait_port(p, null, PORT_LIMIT_CYCLES,
                  $sformatf("load with TX_THRESHOLD %0d", threshold[p % 8]), sent);
        compare_mac(p, RESET_MAC_TX_UNDERRUNS, "TX_UNDERRUNS", 0);
      end
      check_merge_tx();
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // reset_core_config: MAX_FRAME and TX_THRESHOLD at reset value after a
  // core reset
  // ---------------------------------------------------------------------------
  class arn_test_reset_core_config extends arn_tb_reset_test;
    localparam int  MAX_PORT      = 2;
    localparam int  LATE_PORT     = 5;
    localparam int  LATE_SOURCE   = 1;
    localparam int  LATE_WORDS    = 14;
    localparam int  TRIALS        = 4;
    localparam int  TRIAL_BYTES   = 2000;

    function new(arn_tb_env test_env);
      super.new(test_env, 400_000);
    endfunction

    // Mean residence of a long frame from LATE_SOURCE to LATE_PORT, from its
    // last byte in to its first byte out, over trials spread across the
    // egress clock period
    task residence(string label, output real mean_ns);
      real total_ns;
      total_ns = 0.0;
      for (int trial = 0; trial < TRIALS; trial++) begin
        arn_frame item;
        real      trial_ns;
        env.set_clock_phase(LATE_SOURCE, LATE_PORT, trial * XGMII_PERIOD_PS / TRIALS + 400);
        item                   = unicast(LATE_SOURCE, LATE_PORT, TRIAL_BYTES, 1);
        scoreboard.watch_frame = item;
        scoreboard.watch_copy  = null;
        env.send(item);
        env.drain(40_000);
        if (scoreboard.watch_copy == null) begin
          env.error($sformatf("%s: trial frame not seen at port %0d", label, LATE_PORT));
          trial_ns = 0.0;
        end else begin
          trial_ns = real'(scoreboard.watch_copy.seen_ps - item.last_byte_ps) / 1000.0;
        end
        total_ns += trial_ns;
        $display("%s trial %0d: residence %.1f ns", label, trial, trial_ns);
        env.wait_cycles($urandom_range(10, 50));
      end
      scoreboard.watch_frame = null;
      mean_ns = total_ns / TRIALS;
      $display("%s: mean residence %.1f ns over %0d frames of %0d bytes", label, mean_ns, TRIALS,
               TRIAL_BYTES);
    endtask

    task broadcast(int port, int bytes, stim_error_e error = STIM_GOOD);
      arn_frame item;
      item              = build_frame(48'hFFFF_FFFF_FFFF, station(port, 0), bytes);
      item.ingress_port = port;
      item.ready_ps     = $time;
      item.error        = error;
      env.send(item);
    endtask

    virtual task run();
      real         reset_ns;
      real         raised_ns;
      real         after_ns;
      real         step_ns;
      longint      begin_cycle;
      logic [31:0] value;
      env.wait_cycles(100);
      learn_stations();
      residence("TX_THRESHOLD 4 at reset", reset_ns);

      // Settings that the core reset must clear
      set_max_frame(MAX_PORT, 1518);
      set_threshold(LATE_PORT, LATE_WORDS);
      env.wait_cycles(100);
      broadcast(MAX_PORT, 2000, STIM_OVERSIZE);
      env.drain(40_000);
      env.compare_counter(MAX_PORT, STAT_RX_OVERSIZE, "RX_OVERSIZE", 1);
      residence($sformatf("TX_THRESHOLD %0d", LATE_WORDS), raised_ns);

      // The threshold must move the start for the comparison after the
      // reset to mean anything
      step_ns = raised_ns - reset_ns;
      check(step_ns >= 6.4, $sformatf("TX_THRESHOLD %0d moved the start by %.1f ns only, less than one XGMII cycle",
                                      LATE_WORDS, step_ns));

      // Core reset alone, with a read in the first cycle after it
      env.drain();
      env.core_vif.rst_n = 0;
      env.wait_cycles(40);
      env.core_vif.rst_n = 1;
      model.reset();
      env.reset_buffer_settings();
      scoreboard.timestamp_locked = 0;
      begin_cycle = env.cycles();
      env.read(mac_register(MAX_PORT, RESET_MAC_MAX_FRAME), value, RESP_OKAY, 1);
      $display("first read after the core reset answered after %0d cycles",
               env.cycles() - begin_cycle);
      check(env.cycles() - begin_cycle >= RESET_SWEEP_CYCLES,
            $sformatf("first read after the core reset answered after %0d cycles, before the sweep of %0d",
                      env.cycles() - begin_cycle, RESET_SWEEP_CYCLES));
      check(value == RESET_MAX_FRAME_RESET,
            $sformatf("port %0d MAX_FRAME reads %08h after the core reset", MAX_PORT, value));
      expect_register(mac_register(MAX_PORT, RESET_MAC_CONTROL), 32'h3, "CONTROL of the long port");
      expect_register(mac_register(LATE_PORT, RESET_MAC_TX_THRESHOLD), RESET_THRESHOLD_RESET,
                      "TX_THRESHOLD of the late port");
      expect_register(mac_register(LATE_PORT, RESET_MAC_CONTROL), 32'h3,
                      "CONTROL of the late port");

      // MAX_FRAME of 9,216 bytes: all three received and flooded
      learn_stations();
      broadcast(MAX_PORT, 2000);
      broadcast(MAX_PORT, 4004);
      broadcast(MAX_PORT, 9216);
      env.drain(60_000);

      // TX_THRESHOLD of 4: the start moves back
      residence("TX_THRESHOLD after the core reset", after_ns);
      $display("residence %.1f ns at reset value, %.1f ns at %0d words, %.1f ns after the core reset",
               reset_ns, raised_ns, LATE_WORDS, after_ns);
      check(after_ns - reset_ns < step_ns / 2.0,
            $sformatf("after the core reset a long frame starts %.1f ns later than at the reset value of TX_THRESHOLD, and %.1f ns later at %0d words",
                      after_ns - reset_ns, step_ns, LATE_WORDS));
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard of the sweep test
  // ---------------------------------------------------------------------------
  // Frames overlapping the reset or the sweep are dropped and are not given
  // to the model. Those that start after the receive FIFOs enter their joint
  // reset, a few cycles after the reset is asserted, are counted in
  // RX_PORT_DROPS, and a start within COUNT_BAND_PS of the assertion may go
  // either way. After the sweep the FDB is relearned under traffic, so a
  // lookup that races a learn may flood or hit: the extra flood copies may
  // then be missing.
  class arn_sweep_scoreboard extends arn_scoreboard;
    localparam longint COUNT_BAND_PS = 100_000;

    longint drop_from_ps  = longint'(1) << 62;
    longint drop_until_ps = 0;
    bit     race_floods;
    int     dropped[NUM_PORTS];
    int     counted[NUM_PORTS];
    int     uncounted[NUM_PORTS];
    int     raced;

    function new(arn_ref_model ref_model);
      super.new(ref_model);
    endfunction

    virtual function void ingress_done(arn_frame item);
      int races_before;
      int port;
      port = item.ingress_port;
      if (port < NUM_PORTS && item.last_byte_ps > drop_from_ps && item.start_ps < drop_until_ps) begin
        dropped[port]++;
        if (item.start_ps > drop_from_ps + COUNT_BAND_PS) counted[port]++;
        else if (item.start_ps > drop_from_ps - COUNT_BAND_PS) uncounted[port]++;
        return;
      end
      races_before = model.races;
      super.ingress_done(item);
      if (!race_floods || model.races == races_before) return;
      model.races = races_before;
      raced++;
      for (int q = 0; q < NUM_PORTS; q++) begin
        arn_copy copy;
        bit      found;
        if (q == port) continue;
        found = 0;
        foreach (expected[q][0][i]) if (expected[q][0][i].source == item) found = 1;
        if (found) continue;
        copy             = new();
        copy.source      = item;
        copy.egress_port = q;
        copy.tclass      = 0;
        copy.complete_ps = item.last_byte_ps;
        copy.may_drop    = 1;
        model.edit_copy(copy, 0, 1, 0, 0);
        expected[q][0].push_back(copy);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // reset_core_sweep: back-to-back frames through a core reset and its sweep
  // ---------------------------------------------------------------------------
  class arn_test_reset_core_sweep extends arn_tb_reset_test;
    localparam int     RESET_CYCLES  = 30;
    localparam longint BEFORE_END_PS = 1_500_000;   // no frame starts this close before the end
    localparam longint AFTER_END_PS  = 1_000_000;   // nor this soon after it
    localparam longint AFTER_RUN_PS  = 12_000_000;

    arn_sweep_scoreboard sweep_board;

    function new(arn_tb_env test_env);
      super.new(test_env, 400_000);
      sweep_board    = new(env.model);
      env.scoreboard = sweep_board;
      scoreboard     = sweep_board;
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.drivers[p].listener  = sweep_board;
        env.monitors[p].listener = sweep_board;
      end
      env.cpu_master.listener = sweep_board;
      env.cpu_slave.listener  = sweep_board;
    endfunction

    // Untagged frames of 64 to 700 bytes from a port to its partner, back
    // to back from from_ps for about span_ps of line time
    function void queue_stream(int port, longint from_ps, longint span_ps);
      longint line_ps;
      line_ps = 0;
      forever begin
        arn_frame item;
        int       size;
        size = $urandom_range(64, 700);
        if (line_ps + longint'(size + 20) * 800 > span_ps) break;
        line_ps          += longint'(size + 20) * 800;
        item              = build_frame(station(port ^ 1, 0), station(port, 0), size);
        item.ingress_port = port;
        item.ready_ps     = from_ps;
        item.gap_bytes    = 12;
        env.send(item);
      end
    endfunction

    virtual task run();
      longint      reset_ps;
      longint      end_plan_ps;
      longint      begin_cycle;
      longint      sweep_cycles;
      logic [31:0] value;
      logic [31:0] port_drops_before[NUM_PORTS];
      env.wait_cycles(100);
      learn_stations();
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.read(mac_register(p, RESET_MAC_RX_PORT_DROPS), port_drops_before[p]);
      end

      // Traffic up to shortly before the planned end of the sweep, and on
      // from shortly after it
      reset_ps    = $time + longint'($urandom_range(4000, 6000)) * 1000;
      end_plan_ps = reset_ps + longint'(RESET_CYCLES + RESET_SWEEP_CYCLES) * RESET_CORE_PS;
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue_stream(p, $time, end_plan_ps - BEFORE_END_PS - $time);
        queue_stream(p, end_plan_ps + AFTER_END_PS, AFTER_RUN_PS);
      end
      sweep_board.drop_from_ps  = reset_ps;
      sweep_board.drop_until_ps = end_plan_ps;
      env.wait_cycles(int'((reset_ps - $time) / RESET_CORE_PS));

      // Queued frames are lost and frames on the wire are cut
      sweep_board.forgive();
      sweep_board.drop_from_ps = $time;
      for (int p = 0; p < NUM_PORTS; p++) sweep_board.cut_allowed[p] = 1;
      env.core_vif.rst_n = 0;
      env.cpu_slave.current = null;
      env.wait_cycles(RESET_CYCLES);
      env.core_vif.rst_n = 1;
      model.reset();
      env.reset_buffer_settings();
      sweep_board.timestamp_locked = 0;

      // Software sees the end of the sweep when the first access completes
      begin_cycle = env.cycles();
      env.read(MGMT_ID, value, RESP_OKAY, 1);
      sweep_cycles = env.cycles() - begin_cycle;
      $display("sweep seen ended %0d cycles after the release, %0d ns after the planned end",
               sweep_cycles, (longint'($time) - end_plan_ps) / 1000);
      check(sweep_cycles >= RESET_SWEEP_CYCLES,
            $sformatf("first access after the core reset answered after %0d cycles, before the sweep of %0d",
                      sweep_cycles, RESET_SWEEP_CYCLES));
      check($time < end_plan_ps + AFTER_END_PS,
            $sformatf("sweep ended %0d ns after the planned end, after the traffic resumed",
                      (longint'($time) - end_plan_ps) / 1000));
      for (int p = 0; p < NUM_PORTS; p++) sweep_board.cut_allowed[p] = 0;
      sweep_board.race_floods = 1;
      env.drain(150_000);

      // Drops after the start of the joint reset are counted, and the
      // statistics hold only the frames after the sweep
      for (int p = 0; p < NUM_PORTS; p++) begin
        int rise;
        env.read(mac_register(p, RESET_MAC_RX_PORT_DROPS), value);
        rise = int'(16'(value - port_drops_before[p]));
        $display("port %0d: %0d frames dropped in the reset and sweep, %0d of them counted and %0d maybe, RX_PORT_DROPS rose by %0d",
                 p, sweep_board.dropped[p], sweep_board.counted[p], sweep_board.uncounted[p],
                 rise);
        check(rise >= sweep_board.counted[p] &&
              rise <= sweep_board.counted[p] + sweep_board.uncounted[p],
              $sformatf("port %0d RX_PORT_DROPS rose by %0d, expected %0d to %0d", p, rise,
                        sweep_board.counted[p],
                        sweep_board.counted[p] + sweep_board.uncounted[p]));
        check(sweep_board.counted[p] > 0,
              $sformatf("port %0d: no frame arrived during the sweep", p));
      end
      $display("%0d lookups after the sweep raced a learn", sweep_board.raced);
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Factory
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_reset_test(string name, arn_tb_env env);
    arn_test_tx_threshold       tx_threshold;
    arn_test_reset_core_config  reset_core_config;
    arn_test_reset_core_sweep   reset_core_sweep;
    case (name)
      "tx_threshold":      begin tx_threshold = new(env);      return tx_threshold;      end
      "reset_core_config": begin reset_core_config = new(env); return reset_core_config; end
      "reset_core_sweep":  begin reset_core_sweep = new(env);  return reset_core_sweep;  end
      default:             return null;
    endcase
  endfunction

endpackage
