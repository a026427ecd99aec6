// =============================================================================
// arn_tb_tests_pkg.sv : top-level tests of arn_switch
// =============================================================================

package arn_tb_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;

  // ---------------------------------------------------------------------------
  // Base test
  // ---------------------------------------------------------------------------
  virtual class arn_tb_test;
    arn_tb_env     env;
    arn_ref_model  model;
    arn_scoreboard scoreboard;

    function new(arn_tb_env test_env, longint watchdog = 400_000);
      env                        = test_env;
      model                      = env.model;
      scoreboard                 = env.scoreboard;
      arn_tb_env::watchdog_cycles = watchdog + 3 * NUM_CELLS;
    endfunction

    pure virtual task run();

    function void check(bit condition, string text);
      if (!condition) env.error(text);
    endfunction

    // Stimulus file from gen_frames.py, times relative to now
    function void load_case(string name, ref arn_frame frames[$]);
      string folder;
      string path;
      int    fd;
      longint base_ps;
      // without +CASES the folder is searched from the run folder upwards
      if ($value$plusargs("CASES=%s", folder)) begin
        path = {folder, "/", name, ".txt"};
        fd   = $fopen(path, "r");
      end else begin
        folder = "dv/tests/cases";
        fd     = 0;
        for (int level = 0; level < 6 && fd == 0; level++) begin
          path   = {folder, "/", name, ".txt"};
          fd     = $fopen(path, "r");
          folder = {"../", folder};
        end
      end
      if (fd == 0) $fatal(1, "cannot open stimulus %s", path);
      base_ps = $time;
      forever begin
        int       port;
        longint   time_ns;
        int       gap;
        int       lane;
        int       error;
        int       error_offset;
        int       directed;
        int       dport;
        int       dclass;
        int       ts_request;
        int       ts_tag;
        int       length;
        int       fields;
        arn_frame item;
        fields = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d", port, time_ns, gap, lane,
                         error, error_offset, directed, dport, dclass, ts_request, ts_tag,
                         length);
        if (fields <= 0) break;
        if (fields != 12) $fatal(1, "%s: bad frame header", path);
        item                = new();
        item.ingress_port   = port < 0 ? CPU_PORT : port;
        item.ready_ps       = base_ps + time_ns * 1000;
        item.gap_bytes      = gap;
        item.start_lane     = lane;
        item.error          = stim_error_e'(error);
        item.error_offset   = error_offset;
        item.directed       = directed != 0;
        item.directed_port  = dport;
        item.directed_class = dclass;
        item.ts_request     = ts_request != 0;
        item.ts_tag         = ts_tag;
        for (int i = 0; i < length; i++) begin
          int value;
          if ($fscanf(fd, "%h", value) != 1) $fatal(1, "%s: short frame", path);
          item.data.push_back(8'(value));
        end
        frames.push_back(item);
      end
      $fclose(fd);
      $display("loaded %0d frames from %s", frames.size(), path);
    endfunction

    function void send_all(ref arn_frame frames[$]);
      foreach (frames[i]) env.send(frames[i]);
    endfunction

    task run_case(string name);
      arn_frame frames[$];
      load_case(name, frames);
      send_all(frames);
      env.drain();
    endtask

    // Random locally administered station address for a port
    function logic [47:0] station(int port, int index);
      return {8'h02, 8'h10, 8'(port), 8'(index >> 8), 8'(index), 8'h01};
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // smoke: one port pair, 64 to 9,216 bytes, first frame flooded
  // ---------------------------------------------------------------------------
  class arn_test_smoke extends arn_tb_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 200_000);
    endfunction

    virtual task run();
      env.wait_cycles(100);
      run_case("smoke");
      env.check_counters();
      check(scoreboard.egress_frames[0] == 5, "port 0 did not send five frames");
      check(scoreboard.egress_frames[1] == 5, "port 1 did not send five frames");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // traps at reset: reserved multicast and PTP redirected to the CPU
  // ---------------------------------------------------------------------------
  class arn_test_traps extends arn_tb_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 200_000);
    endfunction

    virtual task run();
      scoreboard.check_timestamps = 1;
      env.wait_cycles(100);
      run_case("traps");

      // copy instead of redirect, some reserved addresses disabled
      env.settings.set_traps(16'h4005, TRAP_COPY, TRAP_COPY);
      run_case("traps");

      // both rules off, the frames are forwarded as usual
      env.settings.set_traps(16'h0000, TRAP_OFF, TRAP_OFF);
      run_case("traps");
      env.check_counters();
      check(scoreboard.egress_frames[CPU_PORT] >= 14, "too few trapped frames at the CPU");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // rx_errors: bad FCS, runt, oversize and error characters dropped
  // ---------------------------------------------------------------------------
  class arn_test_rx_errors extends arn_tb_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 200_000);
    endfunction

    virtual task run();
      env.wait_cycles(100);
      run_case("rx_errors");
      env.check_counters();
      check(scoreboard.verdicts[VERDICT_RX_ERROR] == 9, "stimulus did not hold nine bad frames");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Traffic helpers
  // ---------------------------------------------------------------------------
  // Frame sizes on the wire, weighted towards the ends of the range
  function automatic int random_size(int largest = MAX_FRAME);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) return 64;
    if (pick < 70) return $urandom_range(65, 1518);
    if (pick < 90) return $urandom_range(1519, largest);
    return largest;
  endfunction

  virtual class arn_tb_traffic_test extends arn_tb_test;
    function new(arn_tb_env test_env, longint watchdog);
      super.new(test_env, watchdog);
    endfunction

    // One broadcast from each station so that every address is learned
    task learn_stations(int stations = 1);
      for (int index = 0; index < stations; index++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          item              = build_frame(48'hFFFF_FFFF_FFFF, station(p, index), 64);
          item.ingress_port = p;
          item.ready_ps     = $time;
          env.send(item);
        end
      end
      env.drain();
      // lookups must not race the learning
      env.wait_cycles(int'(model.race_ps / 2222) + 100);
    endtask

    // Rounds of a rotating permutation: in each round every port sends one
    // frame of the same size, so no egress port is oversubscribed.
    function void queue_permutation(int rounds, int largest = MAX_FRAME, int smallest = 0);
      for (int round = 0; round < rounds; round++) begin
        int size;
        int shift;
        size  = smallest > 0 ? smallest : random_size(largest);
        shift = 1 + round % (NUM_PORTS - 1);
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          int       dest;
          dest              = (p + shift) % NUM_PORTS;
          item              = build_frame(station(dest, 0), station(p, 0), size);
          item.ingress_port = p;
          item.ready_ps     = $time;
          env.send(item);
        end
      end
    endfunction

    // Copies missing at the pins were all refused at admission
    task check_refusals();
      longint drops;
      env.read_queue_drops(drops);
      check(drops == scoreboard.refused,
            $sformatf("QUEUE_DROP counters add up to %0d, %0d copies never left", drops,
                      scoreboard.refused));
    endtask

    task compare_mac(int port, logic [23:0] offset, string label, longint expected);
      logic [31:0] value;
      env.settings.read_mac(port, offset, value);
      check(value == expected, $sformatf("port %0d %s is %0d, expected %0d", port, label, value,
                                         expected));
    endtask

    // MM_FRAG_TX against the SMD-C mPackets seen at the pins since the port
    // reset. No test here drives a gate list, so the hold never rises.
    task check_merge_tx(int hold_expected = 0);
      int total;
      total = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        compare_mac(p, MAC_MM_FRAG_TX, "MM_FRAG_TX", env.monitors[p].continuations_sent);
        compare_mac(p, MAC_MM_HOLD, "MM_HOLD", hold_expected);
        total += env.monitors[p].continuations_sent;
      end
      $display("merge counters: MM_FRAG_TX compared on %0d ports, %0d continuations in all",
               NUM_PORTS, total);
    endtask

    function void open_windows();
      foreach (env.monitors[p]) begin
        env.monitors[p].open_window();
        env.rx_monitors[p].open_window();
      end
    endfunction

    // Throughput of every port from the monitors, printed as a figure line
    function void report_rate(string label, real min_share, bit pace_check = 0,
                              real backlog_ps = 0.0);
      real total_bits;
      real total_frames;
      real longest_ps;
      real rx_last_ps;
      rx_last_ps = 0.0;
      foreach (env.rx_monitors[q]) begin
        if (real'(env.rx_monitors[q].window_last_ps) > rx_last_ps) begin
          rx_last_ps = real'(env.rx_monitors[q].window_last_ps);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        arn_xgmii_monitor monitor;
        real              seconds;
        real              share;
        real              offered;
        monitor = env.monitors[p];
        seconds = real'(monitor.window_last_ps - monitor.window_first_ps) * 1.0e-12;
        share   = monitor.window_share();
        offered = env.rx_monitors[p].window_share();
        if (seconds > 0.0) begin
          $display("FIGURE %s port %0d: %0d frames, %.3f Mframe/s, %.3f Gb/s of frames, line %.1f%% out (%.1f%% less store and forward), %.1f%% in",
                   label, p, monitor.window_frames, real'(monitor.window_frames) / seconds * 1.0e-6,
                   real'(monitor.window_bytes - monitor.window_frames * 20) * 8.0 / seconds * 1.0e-9,
                   share * 100.0, monitor.forwarded_share() * 100.0, offered * 100.0);
        end
        total_bits   += real'(monitor.window_bytes - monitor.window_frames * 20) * 8.0;
        total_frames += real'(monitor.window_frames);
        if (real'(monitor.window_last_ps - monitor.window_first_ps) > longest_ps) begin
          longest_ps = real'(monitor.window_last_ps - monitor.window_first_ps);
        end
        if (pace_check) begin
          // At full offer each egress frame waits for its own arrival, so the
          // window share depends on the order of sizes. The egress must keep
          // pace instead: it may end no later than the longest stored frame
          // plus 1 us after the ingress, however long the run.
          real lag_ps;
          real bound_ps;
          lag_ps   = real'(monitor.window_last_ps) - rx_last_ps;
          bound_ps = 800.0 * real'(monitor.window_max_bytes) + 1.0e6 + backlog_ps;
          $display("FIGURE %s port %0d: egress ends %.1f ns after ingress (bound %.1f ns)",
                   label, p, lag_ps * 1.0e-3, bound_ps * 1.0e-3);
          check(lag_ps <= bound_ps,
                $sformatf("port %0d egress ended %.1f ns after ingress, more than %.1f ns",
                          p, lag_ps * 1.0e-3, bound_ps * 1.0e-3));
        end else begin
          check(monitor.forwarded_share() >= min_share * offered,
                $sformatf("port %0d carried %.1f%% of the line (%.1f%% less store and forward) with %.1f%% offered",
                          p, share * 100.0, monitor.forwarded_share() * 100.0, offered * 100.0));
        end
      end
      check(longest_ps > 0.0, "no frames in the measurement window");
      if (longest_ps > 0.0) begin
        $display("FIGURE %s aggregate: %.3f Mframe/s, %.2f Gb/s of frames over %.2f us (make test)",
                 label, total_frames / longest_ps * 1.0e6, total_bits / longest_ps * 1.0e3,
                 longest_ps * 1.0e-6);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // line_rate: any-to-any unicast on every port at line rate
  // ---------------------------------------------------------------------------
  class arn_test_line_rate extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 3_000_000);
    endfunction

    virtual task run();
      int rounds;
      if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
      env.wait_cycles(100);
      learn_stations();
      open_windows();
      queue_permutation(rounds);
      env.drain();
      report_rate("line_rate", 0.99, 1);

      // minimum frames, the worst case for cell writes and completion
      open_windows();
      queue_permutation(rounds * 5, MAX_FRAME, 64);
      env.drain();
      report_rate("line_rate_64", 0.99, 1);
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // line_rate_shuffle: independent sizes per port, changing permutations
  // ---------------------------------------------------------------------------
  // Every port sends back to back in segments of equal wire length, each
  // segment to the next destination of a random derangement. Each port's
  // sizes are drawn on their own, and the first segment of each port is
  // longer by a random offset, so the ports reach their segment ends at
  // different times and two ports briefly send to one egress port. Over the
  // run every egress port receives the common segments plus at most the
  // largest offset, so its offered load stays at or below line rate.
  class arn_test_line_rate_shuffle extends arn_tb_traffic_test;
    localparam int FRAME_OVERHEAD = 20;     // preamble, SFD and average gap
    localparam int SEGMENT_MIN    = 10_000;
    localparam int SEGMENT_MAX    = 20_000;
    localparam int OFFSET_MAX     = 8_000;

    int                    offset_bytes [NUM_PORTS];
    longint                egress_bytes [NUM_PORTS];
    longint                ingress_bytes[NUM_PORTS];
    int                    segment_port [$];
    int                    segment_dest [$];
    longint                segment_begin[$];
    longint                segment_end  [$];

    function new(arn_tb_env test_env);
      super.new(test_env, 3_000_000);
    endfunction

    // Largest number of bytes waiting for each egress port, sampled
    task watch_backlog(ref longint peak[NUM_PORTS]);
      forever begin
        env.wait_cycles(32);
        for (int p = 0; p < NUM_PORTS; p++) begin
          longint waiting;
          waiting = 0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            foreach (scoreboard.expected[p][c][i]) waiting += scoreboard.expected[p][c][i].data.size();
          end
          if (waiting > peak[p]) peak[p] = waiting;
        end
      end
    endtask

    // Random permutation of the ports with no fixed point
    function void derangement(ref int dest[NUM_PORTS]);
      bit fixed;
      do begin
        for (int p = 0; p < NUM_PORTS; p++) dest[p] = p;
        for (int p = NUM_PORTS - 1; p > 0; p--) begin
          int pick;
          int swap;
          pick       = $urandom_range(0, p);
          swap       = dest[p];
          dest[p]    = dest[pick];
          dest[pick] = swap;
        end
        fixed = 0;
        for (int p = 0; p < NUM_PORTS; p++) fixed |= dest[p] == p;
      end while (fixed);
    endfunction

    // Frames of one segment, filled to exactly its wire length. Every frame
    // leaves room for a minimum frame after it, and the last one takes the
    // rest.
    function void queue_segment(int port, int dest, int wire_bytes);
      int remaining;
      remaining = wire_bytes;
      while (remaining > 0) begin
        int       size;
        arn_frame item;
        if (remaining <= MAX_FRAME + FRAME_OVERHEAD) begin
          size = remaining - FRAME_OVERHEAD;
        end else begin
          size = random_size();
          if (remaining - size - FRAME_OVERHEAD < 64 + FRAME_OVERHEAD) begin
            size = remaining - FRAME_OVERHEAD - (64 + FRAME_OVERHEAD);
          end
        end
        item              = build_frame(station(dest, 0), station(port, 0), size);
        item.ingress_port = port;
        item.ready_ps     = $time;
        env.send(item);
        remaining            -= size + FRAME_OVERHEAD;
        egress_bytes[dest]   += size + FRAME_OVERHEAD;
      end
      segment_port.push_back(port);
      segment_dest.push_back(dest);
      segment_begin.push_back(ingress_bytes[port]);
      ingress_bytes[port] += wire_bytes;
      segment_end.push_back(ingress_bytes[port]);
    endfunction

    // Line time, in bytes from the common start, during which two ports send
    // segments to one egress port
    function longint overlap_bytes(int dest);
      longint total;
      total = 0;
      foreach (segment_dest[i]) begin
        if (segment_dest[i] != dest) continue;
        for (int j = i + 1; j < segment_dest.size(); j++) begin
          longint first;
          longint last;
          if (segment_dest[j] != dest || segment_port[j] == segment_port[i]) continue;
          first = segment_begin[i] > segment_begin[j] ? segment_begin[i] : segment_begin[j];
          last  = segment_end[i] < segment_end[j] ? segment_end[i] : segment_end[j];
          if (last > first) total += last - first;
        end
      end
      return total;
    endfunction

    virtual task run();
      int     segments;
      int     largest_offset;
      longint longest_ingress;
      longint peak_backlog[NUM_PORTS];
      int     overloaded;
      if (!$value$plusargs("SEGMENTS=%d", segments)) segments = 12;
      env.wait_cycles(100);
      learn_stations();
      open_windows();

      largest_offset = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        offset_bytes[p] = $urandom_range(0, OFFSET_MAX);
        if (offset_bytes[p] > largest_offset) largest_offset = offset_bytes[p];
      end
      for (int k = 0; k < segments; k++) begin
        int dest[NUM_PORTS];
        int length;
        derangement(dest);
        length = $urandom_range(SEGMENT_MIN, SEGMENT_MAX);
        for (int p = 0; p < NUM_PORTS; p++) begin
          queue_segment(p, dest[p], length + (k == 0 ? offset_bytes[p] : 0));
        end
      end

      // offered load of every egress port over the run
      longest_ingress = 0;
      foreach (ingress_bytes[p]) begin
        if (ingress_bytes[p] > longest_ingress) longest_ingress = ingress_bytes[p];
      end
      foreach (egress_bytes[p]) begin
        $display("line_rate_shuffle: egress port %0d offered %0d wire bytes, %.2f%% of the longest ingress",
                 p, egress_bytes[p], 100.0 * real'(egress_bytes[p]) / real'(longest_ingress));
        check(egress_bytes[p] <= longest_ingress,
              $sformatf("stimulus offers port %0d more than line rate", p));
      end

      fork
        watch_backlog(peak_backlog);
      join_none
      env.drain(1_000_000);
      disable fork;
      report_rate("line_rate_shuffle", 0.99, 1, 800.0 * real'(largest_offset));

      foreach (peak_backlog[p]) begin
        $display("FIGURE line_rate_shuffle port %0d: at most %0d bytes waiting, %0d bytes of line time with two senders (make top-default.line_rate_shuffle)",
                 p, peak_backlog[p], overlap_bytes(p));
        overloaded += overlap_bytes(p) > 0;
      end
      check(overloaded > 0, "no egress port had two senders at once");
      env.check_counters();
      check_refusals();
      check(scoreboard.refused == 0, $sformatf("%0d conforming copies were lost", scoreboard.refused));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // residence: express frame from last ingress byte to first egress byte
  // ---------------------------------------------------------------------------
  class arn_test_residence extends arn_tb_traffic_test;
    localparam real    CORE_PERIOD_NS = 2.2222;
    localparam real    BYTE_TIME_NS   = 0.8;
    localparam real    LIMIT_NS       = 120.0 * CORE_PERIOD_NS + 143.0 * BYTE_TIME_NS;
    bit                busy_egress;

    function new(arn_tb_env test_env, bit busy);
      super.new(test_env, 400_000);
      busy_egress = busy;
    endfunction

    // Egress port 0 is busy with a 9,216-byte frame from port 1 when the
    // express frame from port 2 arrives, if busy_egress is set.
    task measure(int trial, longint phase_ps, output real residence_ns);
      arn_frame bulk;
      arn_frame express;
      residence_ns = -1.0;
      env.set_clock_phase(2, 0, phase_ps);
      if (busy_egress) begin
        int phase_ps;
        bulk              = build_frame(station(0, 0), station(1, 0), MAX_FRAME);
        bulk.ingress_port = 1;
        bulk.ready_ps     = $time;
        env.send(bulk);
        while (env.monitors[0].busy_bytes() <= 16) begin
          env.wait_cycles(1);
        end
        // random arrival phase inside the first 6 us of the 7.4 us frame
        phase_ps = $urandom_range(0, 6_000_000);
        env.wait_cycles(phase_ps / 2222);
        check(env.monitors[0].busy_bytes() > 0, $sformatf(
              "trial %0d: the long frame ended before the express frame was sent", trial));
      end
      express              = build_frame(station(0, 0), station(2, 0), 64, 1, 7);
      express.ingress_port = 2;
      express.ready_ps     = $time;
      scoreboard.watch_frame = express;
      scoreboard.watch_copy  = null;
      env.send(express);
      env.drain();
      if (scoreboard.watch_copy == null) begin
        env.error("express frame not seen at port 0");
        return;
      end
      residence_ns = real'(scoreboard.watch_copy.seen_ps - express.last_byte_ps) / 1000.0;
      $display("FIGURE residence%s trial %0d, port 2 clock %0d ps after port 0: %.1f ns = %.1f core cycles = %.1f byte times (limit %.1f ns, make top-default.residence%s)",
               busy_egress ? "_busy" : "_idle", trial, phase_ps, residence_ns,
               residence_ns / CORE_PERIOD_NS, residence_ns / BYTE_TIME_NS, LIMIT_NS,
               busy_egress ? "_busy" : "_idle");
    endtask

    virtual task run();
      real worst_ns;
      int  trials;
      env.wait_cycles(100);
      learn_stations();

      // Port 0 preempts every class but 7. Verification is disabled, so
      // preemption is active as soon as it is enabled.
      if (busy_egress) begin
        verify_status_e status;
        env.settings.set_pmac_mask(0, 8'h7F);
        env.settings.set_preemption(0, 1, 1);
        env.settings.wait_verify(0, VERIFY_DISABLED, 2000, status);
        check(status == VERIFY_DISABLED, $sformatf("port 0 verify status %s, expected DISABLED",
                                                   status.name()));
      end
      trials   = busy_egress ? 8 : 4;
      worst_ns = 0.0;
      // Each trial moves the ingress clock to its own slice of the egress
      // clock period, so the arrival phase is swept as well as the point
      // within the long frame.
      for (int trial = 0; trial < trials; trial++) begin
        real    residence_ns;
        longint slice_ps;
        slice_ps = XGMII_PERIOD_PS / trials;
        measure(trial, trial * slice_ps + $urandom_range(0, int'(slice_ps) - 1), residence_ns);
        if (residence_ns > worst_ns) worst_ns = residence_ns;
        env.wait_cycles($urandom_range(10, 50));
      end
      $display("FIGURE residence%s worst of %0d trials: %.1f ns, limit %.1f ns (make top-default.residence%s)",
               busy_egress ? "_busy" : "_idle", trials, worst_ns, LIMIT_NS,
               busy_egress ? "_busy" : "_idle");
      check(worst_ns <= LIMIT_NS,
            $sformatf("residence %.1f ns exceeds the limit of 120 core cycles plus 143 byte times (%.1f ns)",
                      worst_ns, LIMIT_NS));
      if (busy_egress) begin
        check(env.monitors[0].reassembled >= trials,
              $sformatf("only %0d long frames were preempted in %0d trials",
                        env.monitors[0].reassembled, trials));
        check_merge_tx();
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // reset_port: one port reset in mid-traffic
  // ---------------------------------------------------------------------------
  class arn_test_reset_port extends arn_tb_traffic_test;
    // The receive FIFO holds 16 words of 32 bytes (410 ns of line time) and
    // the decode pipeline a few more, so a frame that ended up to 1 us before
    // the reset may still be inside the MAC.
    localparam longint RECEIVE_HELD_PS = 1_000_000;

    // The joint FIFO reset ends at most 200 ns after the release, and the
    // buffer manager may still read a copy into the FIFO at that edge.
    localparam longint JOINT_RESET_PS  = 1_200_000;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
    endfunction

    function void queue_ptp(int port, int count);
      for (int i = 0; i < count; i++) begin
        arn_frame item;
        item              = build_frame(48'h011B_1900_0000, station(port, 1), 90, -1, 0,
                                        ETYPE_PTP);
        item.ingress_port = port;
        item.ready_ps     = $time;
        env.send(item);
      end
    endfunction

    virtual task run();
      int                victim;
      longint            reset_start_ps;
      bit [NUM_DEST-1:0] skip_tx;
      scoreboard.check_timestamps = 1;
      env.cpu_slave.ready_percent = 70;
      env.wait_cycles(100);
      learn_stations();
      queue_ptp(2, 3);
      env.drain();

      for (int round = 0; round < 2; round++) begin
        victim = 2 + round;
        queue_permutation(30, 1518);
        env.wait_cycles($urandom_range(3000, 6000));

        // Receive frames still in the MAC or its FIFO at the reset are lost,
        // and so are frames starting before the joint reset ends.
        reset_start_ps = $time;
        scoreboard.forgive_from_ps[victim]  = reset_start_ps - RECEIVE_HELD_PS;
        scoreboard.forgive_until_ps[victim] = reset_start_ps + 2_000_000;
        scoreboard.forgive_ingress(victim, reset_start_ps - RECEIVE_HELD_PS);

        // Transmit frames in the FIFO at the reset, and frames read into it
        // before its joint reset ends, are lost.
        scoreboard.forgive_egress(victim, longint'(1) << 62, longint'(1) << 62);
        scoreboard.cut_allowed[victim] = 1;
        env.reset_port(victim, $urandom_range(4, 40));
        scoreboard.forgive_egress(victim, $time + JOINT_RESET_PS, $time);
        access_after_reset();
        env.drain();
        scoreboard.cut_allowed[victim] = 0;

        // timestamps still pair with their frames
        queue_ptp(victim, 3);
        queue_permutation(4, 1518);
        env.drain();
        skip_tx[victim] = 1;
      end
      env.check_counters(0, skip_tx);
    endtask

    // AXI4-Lite read and a CPU frame in the first core cycle after the reset
    task access_after_reset();
      arn_frame    item;
      logic [31:0] data;
      item              = build_frame(station(0, 0), station(NUM_PORTS, 7), 80);
      item.ingress_port = CPU_PORT;
      item.ready_ps     = $time;
      env.send(item);
      @(negedge env.core_vif.clk);
      env.read(BM_STATUS, data, RESP_OKAY, 1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // reset_core: core reset in mid-traffic
  // ---------------------------------------------------------------------------
  class arn_test_reset_core extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
    endfunction

    virtual task run();
      arn_frame    item;
      logic [31:0] data;
      longint      start_cycle;
      int          reset_cycles;
      env.cpu_slave.ready_percent = 70;
      env.wait_cycles(100);
      learn_stations();
      queue_permutation(30, 1518);
      env.wait_cycles($urandom_range(3000, 6000));

      // Queued frames are lost and the frames on the wire are cut. Frames
      // that arrive during the reset and the sweep are dropped unseen.
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.drivers[p].pending.delete();
        scoreboard.cut_allowed[p]    = 1;
        scoreboard.ignore_ingress[p] = 1;
      end
      scoreboard.forgive();
      reset_cycles = $urandom_range(4, 40);
      env.core_vif.rst_n = 0;
      env.cpu_slave.current = null;

      // a CPU frame and a register read in the first cycle after the reset,
      // both waiting for the sweep
      item                      = build_frame(48'hFFFF_FFFF_FFFF, station(NUM_PORTS, 7), 80);
      item.ingress_port         = CPU_PORT;
      item.ready_ps             = $time + longint'(reset_cycles) * 2222;
      env.cpu_master.gap_percent = 0;
      env.send(item);
      env.wait_cycles(reset_cycles);
      env.core_vif.rst_n = 1;
      model.reset();
      env.reset_buffer_settings();
      scoreboard.timestamp_locked = 0;
      start_cycle = env.cycles();
      env.read(BM_STATUS, data, RESP_OKAY, 1);
      $display("first register read after the core reset took %0d cycles",
               env.cycles() - start_cycle);
      check(data[0], "buffer STATUS read after the sweep without init done");
      env.cpu_master.gap_percent = 20;
      env.wait_cycles(2000);
      for (int p = 0; p < NUM_PORTS; p++) begin
        scoreboard.ignore_ingress[p] = 0;
        scoreboard.cut_allowed[p]    = 0;
      end

      learn_stations();
      queue_permutation(20, 1518);
      env.drain();
      env.check_counters(1, '1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // cpu_stream: traps, directed and forwarded CPU frames under backpressure
  // ---------------------------------------------------------------------------
  class arn_test_cpu_stream extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
    endfunction

    virtual task run();
      arn_frame stamped[$];
      scoreboard.check_timestamps = 1;
      env.cpu_slave.ready_percent = 35;
      env.cpu_master.gap_percent  = 50;
      env.wait_cycles(100);
      learn_stations();

      // directed sends to every port and class, unedited, every other one
      // asking for its egress timestamp
      env.write(MGMT_IRQ_MASK, 32'h1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c += 3) begin
          arn_frame item;
          item                = build_frame(station(p, 0), station(NUM_PORTS, 1),
                                            $urandom_range(64, 1518), (p % 2 == 0) ? 5 : -1);
          item.ingress_port   = CPU_PORT;
          item.directed       = 1;
          item.directed_port  = p;
          item.directed_class = c;
          item.ready_ps       = $time;
          if (stamped.size() < 15 && $urandom_range(0, 1) == 1) begin
            item.ts_request = 1;
            item.ts_tag     = (stamped.size() * 17 + 3) & 'hFF;
            stamped.push_back(item);
          end
          env.send(item);
        end
      end

      // forwarded sends, flooded and to learned stations
      for (int i = 0; i < 12; i++) begin
        arn_frame item;
        item = build_frame(i % 3 == 0 ? 48'h0200_00AA_0001 : station(i % NUM_PORTS, 0),
                           station(NUM_PORTS, 2), $urandom_range(64, 600));
        item.ingress_port = CPU_PORT;
        item.ready_ps     = $time;
        env.send(item);
      end

      // trapped frames from every port while the CPU stream is slow
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < 3; i++) begin
          arn_frame item;
          item = build_frame(i == 0 ? 48'h0180_C200_000E : 48'h011B_1900_0000, station(p, 3),
                             $urandom_range(64, 1518), -1, 0, i == 0 ? 16'h88CC : ETYPE_PTP);
          item.ingress_port = p;
          item.ready_ps     = $time;
          env.send(item);
        end
      end
      env.drain();
      check_timestamps(stamped);
      env.check_counters();
    endtask

    // Every requested tag comes back once, from its port, at one offset to
    // the start of the frame at the pins
    task check_timestamps(arn_frame stamped[$]);
      bit     seen[int];
      bit     offset_known;
      longint offset_ps;
      check(env.core_vif.irq === (stamped.size() > 0),
            "irq does not follow the timestamp FIFO level");
      forever begin
        bit     valid;
        int     port;
        int     tag;
        longint stamp_ns;
        bit     found;
        env.pop_timestamp(valid, port, tag, stamp_ns);
        if (!valid) break;
        found = 0;
        foreach (stamped[i]) begin
          if (stamped[i].ts_tag != tag) continue;
          found = 1;
          check(!seen.exists(tag), $sformatf("timestamp tag %0d reported twice", tag));
          seen[tag] = 1;
          check(port == stamped[i].directed_port,
                $sformatf("timestamp tag %0d from port %0d, sent to port %0d", tag, port,
                          stamped[i].directed_port));
          if (!offset_known) begin
            offset_known = 1;
            offset_ps    = stamp_ns * 1000 - stamped[i].egress_start_ps;
          end else begin
            longint delta_ps;
            delta_ps = stamp_ns * 1000 - stamped[i].egress_start_ps - offset_ps;
            check(delta_ps < 20_000 && delta_ps > -20_000,
                  $sformatf("egress timestamp of tag %0d is %0d ps off the others", tag,
                            delta_ps));
          end
        end
        check(found, $sformatf("timestamp with unknown tag %0d", tag));
      end
      check(seen.size() == stamped.size(),
            $sformatf("%0d of %0d egress timestamps reported", seen.size(), stamped.size()));
      env.wait_cycles(4);
      check(env.core_vif.irq === 1'b0, "irq still high with the timestamp FIFO empty");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // buffer_exhaust: broadcast from every port until admission refuses
  // ---------------------------------------------------------------------------
  class arn_test_buffer_exhaust extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 3_000_000);
    endfunction

    virtual task run();
      int frames;
      if (!$value$plusargs("FRAMES=%d", frames)) frames = 24;
      env.cpu_slave.ready_percent = 50;
      env.wait_cycles(100);
      for (int q = 0; q < NUM_QUEUES; q++) env.settings.set_queue_reserve(q, 2, 1);
      scoreboard.lossy = 1;
      for (int i = 0; i < frames; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          item              = build_frame(48'hFFFF_FFFF_FFFF, station(p, 0),
                                          i % 4 == 3 ? 64 : MAX_FRAME);
          item.ingress_port = p;
          item.ready_ps     = $time;
          env.send(item);
        end
      end
      env.drain(2_000_000, 20_000);
      scoreboard.final_check();
      $display("buffer_exhaust: %0d copies refused", scoreboard.refused);
      check(scoreboard.refused > 0, "flooding never filled the buffer");
      check_refusals();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // port_scaling: learning rate, throughput within the core limit, CPU share
  // ---------------------------------------------------------------------------
  class arn_test_port_scaling extends arn_tb_traffic_test;
    localparam real    CORE_PERIOD_NS = 2.2222;
    localparam real    LEARN_RATE_MIN = 0.103;
    localparam int     LEARN_FIFO     = 32;
    localparam int     BUCKET_SLOTS   = 4;
    localparam int     LEARN_FRAMES   = 320;
    localparam int     CPU_SHARE      = 32;
    localparam longint COMPLETION_PS  = 400_000;
    localparam longint CPU_MAC        = 48'h02_10_CC_00_00_01;

    int                way0_count[int];
    logic [47:0]       new_stations[NUM_PORTS][$];

    function new(arn_tb_env test_env);
      super.new(test_env, 3_000_000);
    endfunction

    // Bucket of way 0 for {VID, MAC}: CRC-32 polynomial over the 60-bit key,
    // most significant bit first, remainder bits 10:0
    function int way0_bucket(int vid, logic [47:0] mac);
      logic [59:0] key;
      logic [31:0] remainder;
      key       = {12'(vid), mac};
      remainder = '0;
      for (int i = 59; i >= 0; i--) begin
        bit shifted;
        shifted   = remainder[31];
        remainder = remainder << 1;
        if (shifted != key[i]) remainder ^= 32'h04C1_1DB7;
      end
      return int'(remainder[10:0]);
    endfunction

    function void note_station(logic [47:0] mac);
      int bucket;
      bucket = way0_bucket(1, mac);
      if (!way0_count.exists(bucket)) way0_count[bucket] = 0;
      way0_count[bucket]++;
    endfunction

    // New stations whose way-0 bucket holds at most four keys in all, so no
    // insert can find both of its buckets full
    function void pick_stations();
      for (int p = 0; p < NUM_PORTS; p++) note_station(station(p, 0));
      note_station(CPU_MAC);
      for (int p = 0; p < NUM_PORTS; p++) begin
        int index;
        index = 1;
        while (new_stations[p].size() < LEARN_FRAMES) begin
          logic [47:0] mac;
          int          bucket;
          mac    = station(p, index);
          bucket = way0_bucket(1, mac);
          index++;
          if (way0_count.exists(bucket) && way0_count[bucket] >= BUCKET_SLOTS) continue;
          note_station(mac);
          new_stations[p].push_back(mac);
        end
      end
    endfunction

    task read_forward(logic [23:0] address, output longint value, output longint first_cycle,
                      output longint last_cycle);
      logic [31:0] data;
      first_cycle = env.cycles();
      env.read(address, data);
      last_cycle  = env.cycles();
      value       = data;
    endtask

    // One frame from every new station to the next port's first station,
    // gap_bytes apart on each port
    function void queue_new_stations(int gap_bytes, ref arn_frame sent[$]);
      for (int i = 0; i < LEARN_FRAMES; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          item              = build_frame(station((p + 1) % NUM_PORTS, 0), new_stations[p][i], 64);
          item.ingress_port = p;
          item.gap_bytes    = gap_bytes;
          item.ready_ps     = $time;
          env.send(item);
          sent.push_back(item);
        end
      end
    endfunction

    // Frames lost in the MAC receive FIFO of every port, and copies refused
    // at admission
    task read_receive_losses(output longint losses[NUM_PORTS], output longint queue_drops);
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint value;
        env.read_counter(p, STAT_RX_OVERFLOW, losses[p]);
        env.read_counter(p, STAT_RX_OTHER_ERROR, value);
        losses[p] += value;
      end
      env.read_queue_drops(queue_drops);
    endtask

    // Every burst frame has exactly one copy. Each one missing at the pins
    // must be a counted receive loss of its port, and the model then takes
    // it out of that port's receive counts.
    task check_burst_losses(ref arn_frame sent[$], input longint losses_before[NUM_PORTS],
                            input longint drops_before);
      longint losses[NUM_PORTS];
      longint drops;
      longint missing[NUM_PORTS];
      longint total;
      read_receive_losses(losses, drops);
      foreach (sent[i]) if (sent[i].egress_start_ps == 0) missing[sent[i].ingress_port]++;
      scoreboard.retire_droppable();
      total = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(missing[p] == losses[p] - losses_before[p], $sformatf(
              "learning burst: %0d frames from port %0d missing at the pins, %0d counted in RX_OVERFLOW and RX_OTHER_ERROR",
              missing[p], p, losses[p] - losses_before[p]));
        model.counts[p].rx_frames -= missing[p];
        model.counts[p].rx_bytes  -= 64 * missing[p];
        total += missing[p];
      end
      check(drops == drops_before, $sformatf("learning burst: %0d copies refused at admission",
                                             drops - drops_before));
      $display("FIGURE port_scaling learning burst: %0d of %0d frames lost at receive (make top-large.port_scaling)",
               total, sent.size());
      // Forwarding section 6.4 keeps the 64-byte line rate while the learn
      // FIFO is full, so no frame of the burst may be lost.
      check(total == 0, $sformatf(
            "learning burst: %0d of %0d 64-byte frames lost at receive", total, sent.size()));
    endtask

    // A new station in every 64-byte frame from every port at line rate.
    // Learns done between two reads of LEARN_OVERFLOW are at least the
    // requests completed between them, less those lost and the learn FIFO
    // contents. A request is made at completion, within COMPLETION_PS of
    // the frame's last byte at the pins.
    task learning_phase();
      arn_frame sent[$];
      longint   overflow_start;
      longint   overflow_end;
      longint   overflow_total;
      longint   overflow_again;
      logic [31:0] word;
      longint   first_a;
      longint   first_b;
      longint   last_a;
      longint   last_b;
      longint   first_b_ps;
      longint   last_a_ps;
      longint   requests;
      real      rate;
      longint   losses_before[NUM_PORTS];
      longint   drops_before;
      pick_stations();
      read_receive_losses(losses_before, drops_before);

      // Frames lost in the burst are accounted for after the drain, so a
      // loss does not hold up the later copies of its queue.
      scoreboard.lossy = 1;
      queue_new_stations(AVERAGE_GAP, sent);

      // skip the first 4 us while the learn FIFO and hints fill
      env.wait_cycles(1800);
      read_forward(FWD_LEARN_OVERFLOW, overflow_start, first_a, first_b);
      first_b_ps = $time;
      while (!env.ingress_idle()) env.wait_cycles(16);
      scoreboard.lossy = 0;
      last_a_ps = $time;
      read_forward(FWD_LEARN_OVERFLOW, overflow_end, last_a, last_b);
      requests = 0;
      foreach (sent[i]) begin
        if (sent[i].last_byte_ps >= first_b_ps &&
            sent[i].last_byte_ps + COMPLETION_PS <= last_a_ps) begin
          requests++;
        end
      end
      rate = real'(requests - (overflow_end - overflow_start) - (LEARN_FIFO + 1)) /
             real'(last_b - first_a);
      $display("FIGURE port_scaling learning: at least %.3f learns a cycle over %0d cycles, %0d requests, %0d lost (make top-large.port_scaling)",
               rate, last_b - first_a, requests, overflow_end - overflow_start);
      check(requests > 0, "no learn request fell inside the measurement window");
      check(rate >= LEARN_RATE_MIN, $sformatf(
            "learning sustained at least %.3f learns a cycle, below %.3f", rate, LEARN_RATE_MIN));
      env.drain();
      check_burst_losses(sent, losses_before, drops_before);
      env.read(FWD_LEARN_OVERFLOW, word);
      overflow_total = word;

      // Requests arrive at about 0.397 a cycle, and the engine completes at
      // most 1 - 2F, about 0.206, so the learn FIFO must have overflowed.
      check(overflow_total > 0, "no learn request was lost with twelve ports of new stations");

      // Every station sends again at a pace that learning keeps up with, so
      // each one that was lost is learned now and none is lost again
      sent.delete();
      queue_new_stations(60, sent);
      env.drain();
      env.read(FWD_LEARN_OVERFLOW, word);
      overflow_again = word;
      check(overflow_again == overflow_total, $sformatf(
            "%0d learn requests lost at one new station in %0d byte times a port",
            overflow_again - overflow_total, 64 + 8 + 60));
      env.read(FWD_LEARN_FULL, word);
      check(word == 0, $sformatf("%0d learns refused by full buckets", word));
      $display("port_scaling: %0d learn requests lost at line rate, %0d new stations",
               overflow_total, NUM_PORTS * LEARN_FRAMES);

      // Frames to every new station must go to its port alone
      env.wait_cycles(int'(model.race_ps / 2222) + 100);
      for (int i = 0; i < LEARN_FRAMES; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          int       source;
          source            = (p + 1) % NUM_PORTS;
          item              = build_frame(new_stations[p][i], station(source, 0), 64);
          item.ingress_port = source;
          item.ready_ps     = $time;
          env.send(item);
        end
      end
      env.drain();
    endtask

    // Share of the line that each port may offer at a frame size, from the
    // 450 million cells a second shared by the ports (Buffer Manager,
    // section 5.1)
    function real limit_share(int wire_bytes);
      real cells;
      real offered;
      cells   = real'((wire_bytes - 4 + CELL_BYTES - 1) / CELL_BYTES);
      offered = real'(NUM_PORTS) * 10.0e9 / (8.0 * real'(wire_bytes + 20));
      return offered * cells > 450.0e6 ? 450.0e6 / (offered * cells) : 1.0;
    endfunction

    // Rounds of the rotating permutation with every port paced to share of
    // the line. Six ports also send one frame each to the CPU at the start.
    task throughput_phase(int size, real share, int rounds);
      arn_frame cpu_frames[$];
      real      interval;
      real      owed;
      longint   cpu_words;
      longint   first_ps;
      longint   last_ps;
      real      bound_ns;
      real      taken_ns;
      interval = real'(size + 8 + AVERAGE_GAP) / share;
      $display("port_scaling: %0d ports of %0d-byte frames at %.1f%% of the line",
               NUM_PORTS, size, share * 100.0);
      open_windows();
      cpu_words = 0;
      for (int p = 0; p < 6; p++) begin
        arn_frame item;
        item              = build_frame(CPU_MAC, station(p, 0), size);
        item.ingress_port = p;
        item.ready_ps     = $time;
        env.send(item);
        cpu_frames.push_back(item);
        cpu_words += (size - 4 + WORD_BYTES - 1) / WORD_BYTES;
      end
      owed = 0.0;
      for (int round = 0; round < rounds; round++) begin
        int shift;
        int gap;
        owed += interval - real'(size + 8);
        gap   = int'(owed);
        owed -= real'(gap);
        shift = 1 + round % (NUM_PORTS - 1);
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          item              = build_frame(station((p + shift) % NUM_PORTS, 0), station(p, 0), size);
          item.ingress_port = p;
          item.gap_bytes    = gap;
          item.ready_ps     = $time;
          env.send(item);
        end
      end

      // directed CPU frames under full load
      for (int i = 0; i < 8; i++) begin
        arn_frame item;
        item                = build_frame(station(i % NUM_PORTS, 0), CPU_MAC, 200);
        item.ingress_port   = CPU_PORT;
        item.directed       = 1;
        item.directed_port  = i % NUM_PORTS;
        item.directed_class = 7;
        item.ready_ps       = $time + longint'(i) * 2_000_000;
        env.send(item);
      end
      env.drain();
      report_rate($sformatf("port_scaling_%0d", size), 0.99);

      // The CPU channel gets a word in every 32 cycles under full port load
      first_ps = cpu_frames[0].last_byte_ps;
      foreach (cpu_frames[i]) if (cpu_frames[i].last_byte_ps < first_ps) first_ps = cpu_frames[i].last_byte_ps;
      last_ps = scoreboard.last_seen[CPU_PORT] != null ? scoreboard.last_seen[CPU_PORT].end_ps : 0;
      taken_ns = real'(last_ps - first_ps) / 1000.0;
      bound_ns = real'(COMPLETION_PS) / 1000.0 + real'(cpu_words * CPU_SHARE) * CORE_PERIOD_NS;
      $display("FIGURE port_scaling_%0d CPU: %0d words to the CPU in %.1f ns under full load, bound %.1f ns (make top-large.port_scaling)",
               size, cpu_words, taken_ns, bound_ns);
      check(last_ps > first_ps, "no frame reached the CPU");
      check(taken_ns <= bound_ns, $sformatf(
            "%0d words reached the CPU in %.1f ns, more than one word in %0d cycles allows (%.1f ns)",
            cpu_words, taken_ns, CPU_SHARE, bound_ns));
    endtask

    virtual task run();
      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      env.settings.add_static(1, CPU_MAC, CPU_PORT);
      learn_stations();
      learning_phase();
      // The CPU channel takes up to one read in 32 while it holds jobs, and
      // every phase sends frames to the CPU.
      throughput_phase(69, limit_share(69) * (CPU_SHARE - 1) / CPU_SHARE, 400);
      throughput_phase(1518, limit_share(1518) * (CPU_SHARE - 1) / CPU_SHARE, 40);
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // port_overload: every port at line rate above the core limit
  // ---------------------------------------------------------------------------
  // Frames may be lost at receive or at admission, where the statistics
  // count them, but none may leave corrupted.
  class arn_test_port_overload extends arn_test_port_scaling;
    function new(arn_tb_env test_env);
      super.new(test_env);
    endfunction

    // Copies refused at admission and frames lost at receive, every port
    task read_losses(output longint queue_drops, output longint receive_losses);
      env.read_queue_drops(queue_drops);
      receive_losses = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint value;
        env.read_counter(p, STAT_RX_OVERFLOW, value);
        receive_losses += value;
        env.read_counter(p, STAT_RX_OTHER_ERROR, value);
        receive_losses += value;
      end
    endtask

    task overload_phase(int size, int rounds);
      longint drops_before;
      longint losses_before;
      longint queue_drops;
      longint receive_losses;
      real    share;
      share = limit_share(size);
      $display("port_overload: %0d ports of %0d-byte frames at line rate, core limit %.1f%% of the line",
               NUM_PORTS, size, share * 100.0);
      read_losses(drops_before, losses_before);
      scoreboard.refused = 0;
      open_windows();
      queue_permutation(rounds, MAX_FRAME, size);
      env.drain();
      scoreboard.retire_droppable();
      report_rate($sformatf("port_overload_%0d", size), 0.98 * share);
      read_losses(queue_drops, receive_losses);
      queue_drops    -= drops_before;
      receive_losses -= losses_before;
      $display("port_overload: %0d-byte frames, %0d copies missing, %0d refused at admission, %0d lost at receive",
               size, scoreboard.refused, queue_drops, receive_losses);
      check(scoreboard.refused == queue_drops + receive_losses, $sformatf(
            "%0d copies missing, statistics count %0d", scoreboard.refused,
            queue_drops + receive_losses));
    endtask

    virtual task run();
      env.wait_cycles(100);
      learn_stations();
      scoreboard.lossy = 1;
      overload_phase(69, 300);
      overload_phase(1518, 30);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // learning: learning, station moves, flooding, learn enables and aging
  // ---------------------------------------------------------------------------
  class arn_test_learning extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 2_000_000);
    endfunction

    task send_one(int port, logic [47:0] dest, logic [47:0] source, int size = 64);
      arn_frame item;
      item              = build_frame(dest, source, size);
      item.ingress_port = port;
      item.ready_ps     = $time;
      env.send(item);
      env.drain();
      env.wait_cycles(int'(model.race_ps / 2222) + 50);
    endtask

    virtual task run();
      logic [47:0] a;
      logic [47:0] b;
      logic [47:0] c;
      logic [47:0] d;
      logic [47:0] e;
      logic [47:0] f;
      longint      period_ps;
      a = 48'h0200_0000_000A;
      b = 48'h0200_0000_000B;
      c = 48'h0200_0000_000C;
      d = 48'h0200_0000_000D;
      e = 48'h0200_0000_000E;
      f = 48'h0200_0000_000F;
      env.wait_cycles(100);

      // unknown, learned, group and moved stations
      send_one(0, b, a);
      send_one(1, a, b);
      send_one(2, a, c, 1518);
      send_one(0, 48'h0100_5E00_0001, a);
      send_one(0, b, a, 9216);
      send_one(3, c, a);
      send_one(1, a, b);
      send_one(2, a, c);

      // a group source address is never learned
      send_one(4, b, 48'h0300_0000_0044);

      // a static entry is neither moved by learning nor aged
      env.settings.add_static(1, 48'h0200_0000_0099, 5);
      send_one(2, 48'h0200_0000_0099, c);
      send_one(6, a, 48'h0200_0000_0099);
      send_one(2, 48'h0200_0000_0099, c, 1518);

      // learning off on port 5
      env.settings.set_port(5, 1, 0, 0);
      send_one(5, b, d);
      send_one(1, d, b);

      // aging: e goes quiet, f keeps talking
      env.settings.set_aging(1);
      period_ps = model.aging_ps;
      send_one(6, b, e);
      send_one(7, b, f);
      send_one(1, e, b);
      // e stays quiet for four half periods and the sends between them,
      // past its latest removal at two periods and 320 cycles
      for (int i = 0; i < 4; i++) begin
        env.wait_cycles(int'(period_ps / 2 / 2222));
        send_one(7, b, f);
        send_one(1, f, b);
      end
      send_one(1, e, b);
      check(model.fdb.size() > 0, "model learned nothing");
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // vlan_edit: membership, PVID, tag add, strip, rewrite and PCP remap
  // ---------------------------------------------------------------------------
  class arn_test_vlan_edit extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
    endfunction

    virtual task run();
      bit [NUM_DEST-1:0] member;
      bit [NUM_DEST-1:0] untagged;
      env.wait_cycles(100);

      // VLAN 10: ports 0 to 2, port 0 untagged. VLAN 20: ports 2, 3 and the CPU.
      member      = '0;
      untagged    = '0;
      member[0]   = 1;
      member[1]   = 1;
      member[2]   = 1;
      untagged[0] = 1;
      env.settings.set_vlan(10, member, untagged, 1);
      member           = '0;
      untagged         = '0;
      member[2]        = 1;
      member[3]        = 1;
      member[CPU_PORT] = 1;
      untagged[3]      = 1;
      env.settings.set_vlan(20, member, untagged, 1);
      env.settings.set_port(0, 10, 3, 1);
      env.settings.set_port(3, 20, 6, 1);
      for (int prio = 0; prio < 8; prio++) begin
        env.settings.set_pcp_remap(1, prio, 7 - prio);
        env.settings.set_priority_class(2, prio, prio / 2);
      end
      run_case("vlan_edit");
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // drop_storm: bad frames at line rate on every port beside a clean stream
  // ---------------------------------------------------------------------------
  class arn_test_drop_storm extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 2_000_000);
    endfunction

    virtual task run();
      int frames;
      if (!$value$plusargs("FRAMES=%d", frames)) frames = 300;
      env.wait_cycles(100);
      learn_stations();
      for (int i = 0; i < frames; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          // every fifth frame of port 0 is a good one to port 1
          if (p == 0 && i % 5 == 0) begin
            item = build_frame(station(1, 0), station(0, 0), 64 + i % 64, 1, 7);
          end else begin
            item       = build_frame(station((p + 1) % NUM_PORTS, 0), station(p, 0),
                                     i % 16 == 15 ? 1518 : 64);
            item.error = i % 7 == 3 ? STIM_ERROR_CHAR : STIM_BAD_FCS;
            item.error_offset = 20;
          end
          item.ingress_port = p;
          item.ready_ps     = $time;
          env.send(item);
        end
      end
      env.drain();
      check(scoreboard.verdicts[VERDICT_RX_ERROR] > 0, "no bad frames were sent");
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // flood_load: one port floods minimum frames while the others run unicast
  // ---------------------------------------------------------------------------
  class arn_test_flood_load extends arn_tb_traffic_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 2_000_000);
    endfunction

    virtual task run();
      int frames;
      if (!$value$plusargs("FRAMES=%d", frames)) frames = 400;
      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations();

      // flood copies may be refused by congested egress queues, unicast may not
      scoreboard.lossy_port[0] = 1;
      for (int i = 0; i < frames; i++) begin
        arn_frame item;
        item              = build_frame(48'hFFFF_FFFF_FFFF, station(0, 0), 64);
        item.ingress_port = 0;
        item.ready_ps     = $time;
        env.send(item);
      end
      for (int round = 0; round < frames / 8; round++) begin
        int size;
        int shift;
        size  = $urandom_range(0, 3) == 0 ? 64 : $urandom_range(64, 1518);
        shift = 1 + round % (NUM_PORTS - 2);
        for (int p = 1; p < NUM_PORTS; p++) begin
          arn_frame item;
          int       dest;
          dest              = 1 + (p - 1 + shift) % (NUM_PORTS - 1);
          item              = build_frame(station(dest, 0), station(p, 0), size, 1, 7);
          item.ingress_port = p;
          item.ready_ps     = $time;
          env.send(item);
        end
      end
      env.drain();
      scoreboard.final_check();
      $display("flood_load: %0d flood copies refused", scoreboard.refused);
      check_refusals();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // MAC merge helpers
  // ---------------------------------------------------------------------------
  virtual class arn_tb_mm_test extends arn_tb_traffic_test;
    function new(arn_tb_env test_env, longint watchdog);
      super.new(test_env, watchdog);
    endfunction

    // Cut points of a frame of length bytes that follow the cut rule with a
    // minimum fragment of min_fragment, up to cuts of them, chosen at random
    function void random_cuts(arn_frame item, int cuts, int min_fragment = 60);
      int start;
      item.cuts.delete();
      start = 0;
      for (int i = 0; i < cuts; i++) begin
        int first;
        int last;
        first = ((start + min_fragment + 7) / 8) * 8;
        last  = ((item.data.size() - min_fragment) / 8) * 8;
        if (first > last) break;
        start = first + 8 * $urandom_range(0, (last - first) / 8 > 40 ? 40 : (last - first) / 8);
        item.cuts.push_back(start);
      end
    endfunction

    // Preemptable frame from a port, class 0, cut into fragments
    function arn_frame preemptable(int port, int dest, int size, int cuts);
      arn_frame item;
      item              = build_frame(station(dest, 0), station(port, 0), size);
      item.ingress_port = port;
      item.kind         = MPACKET_PREEMPTABLE;
      item.ready_ps     = $time;
      random_cuts(item, cuts);
      return item;
    endfunction

    // Class 0 frame received whole, preemptable at egress
    function arn_frame bulk(int port, int dest, int size);
      arn_frame item;
      item              = build_frame(station(dest, 0), station(port, 0), size);
      item.ingress_port = port;
      item.ready_ps     = $time;
      return item;
    endfunction

    function arn_frame express(int port, int dest, int size);
      arn_frame item;
      item              = build_frame(station(dest, 0), station(port, 0), size, 1, 7);
      item.ingress_port = port;
      item.ready_ps     = $time;
      return item;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // mm_verify: verification succeeds, fails, is disabled, answers the partner
  // ---------------------------------------------------------------------------
  class arn_test_mm_verify extends arn_tb_mm_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
    endfunction

    // One preemptable frame of 1,518 bytes and one express frame to a port
    task send_pair(int dest);
      arn_frame item;
      int       source;
      source = (dest + 4) % NUM_PORTS;
      item   = build_frame(station(dest, 0), station(source, 0), 1518);
      item.ingress_port = source;
      item.ready_ps     = $time;
      env.send(item);
      env.send(express(source, dest, 64));
      env.drain();
    endtask

    virtual task run();
      verify_status_e status;
      arn_frame       verify;
      env.wait_cycles(100);
      learn_stations();
      for (int p = 0; p < 4; p++) env.settings.set_pmac_mask(p, 8'h7F);

      // Port 0: the partner answers, so verification succeeds within the
      // first verify time and frames go out as SMD-S
      env.monitors[0].answer_verify = 1;
      env.settings.set_preemption(0, 1, 0, 0, 1, 3);

      // Port 1: verification disabled, preemption active at once
      env.settings.set_preemption(1, 1, 1);

      // Port 2: the partner never answers, one verify mPacket and a verify
      // time of 1 ms end in FAILED
      env.settings.set_preemption(2, 1, 0, 0, 1, 1);

      env.settings.wait_verify(0, VERIFY_SUCCEEDED, 100_000, status);
      check(status == VERIFY_SUCCEEDED, $sformatf("port 0 verify status %s, expected SUCCEEDED",
                                                  status.name()));
      check(env.monitors[0].verifies_seen == 1, $sformatf("port 0 sent %0d verify mPackets",
                                                          env.monitors[0].verifies_seen));
      env.settings.wait_verify(1, VERIFY_DISABLED, 2000, status);
      check(status == VERIFY_DISABLED, $sformatf("port 1 verify status %s, expected DISABLED",
                                                 status.name()));
      check(env.monitors[1].verifies_seen == 0, "port 1 sent a verify mPacket while disabled");
      send_pair(0);
      send_pair(1);
      check(env.monitors[0].reassembly == null && env.monitors[0].preemptable_frames > 0,
            "port 0 sent no frame with SMD-S after verification succeeded");
      check(env.monitors[1].preemptable_frames > 0,
            "port 1 sent no frame with SMD-S with verification disabled");

      // Port 3: a verify from the partner is answered by one respond, a
      // verify with a bad mCRC is not
      verify                   = new();
      verify.kind              = MPACKET_VERIFY;
      verify.bad_mcrc_fragment = 0;
      verify.ready_ps          = $time;
      env.drivers[3].send(verify);
      env.wait_cycles(2000);
      check(env.monitors[3].responds_seen == 0, "port 3 answered a verify with a bad mCRC");
      env.drivers[3].send_urgent(MPACKET_VERIFY);
      env.wait_cycles(2000);
      check(env.monitors[3].responds_seen == 1, $sformatf(
            "port 3 sent %0d respond mPackets for one verify", env.monitors[3].responds_seen));

      // Port 2 fails after 1 ms and keeps sending preemptable frames whole
      env.settings.wait_verify(2, VERIFY_FAILED, 600_000, status);
      check(status == VERIFY_FAILED, $sformatf("port 2 verify status %s, expected FAILED",
                                               status.name()));
      check(env.monitors[2].verifies_seen == 1, $sformatf("port 2 sent %0d verify mPackets, limit 1",
                                                          env.monitors[2].verifies_seen));
      send_pair(2);
      check(env.monitors[2].preemptable_frames == 0, "port 2 sent SMD-S without verification");
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mm_rx_errors: lost, corrupt and out-of-order fragments on receive
  // ---------------------------------------------------------------------------
  class arn_test_mm_rx_errors extends arn_tb_mm_test;
    int ass_error;
    int smd_error;
    int ass_ok;
    int frag_rx;

    function new(arn_tb_env test_env);
      super.new(test_env, 2_000_000);
    endfunction

    // Preemptable frame from port 1 to port 0 with evenly spaced cuts
    function arn_frame fragmented(int size, int cuts);
      arn_frame item;
      int       spacing;
      item    = preemptable(1, 0, size, 0);
      spacing = (size / (cuts + 1)) / 8 * 8;
      for (int i = 1; i <= cuts; i++) item.cuts.push_back(i * spacing);
      return item;
    endfunction

    // Sends a frame, then a good preemptable frame that must arrive
    task send_then_good(arn_frame item, string label);
      $display("mm_rx_errors: %s", label);
      env.send(item);
      env.send(fragmented(600, 2));
      env.drain();
      ass_ok  += 1;
      frag_rx += 2;
    endtask

    task compare_counts(int ass_error_expected, int smd_error_expected, int ass_ok_expected,
                        int frag_rx_expected);
      compare_mac(1, MAC_MM_ASS_ERROR, "MM_ASS_ERROR", ass_error_expected);
      compare_mac(1, MAC_MM_SMD_ERROR, "MM_SMD_ERROR", smd_error_expected);
      compare_mac(1, MAC_MM_ASS_OK, "MM_ASS_OK", ass_ok_expected);
      compare_mac(1, MAC_MM_FRAG_RX, "MM_FRAG_RX", frag_rx_expected);
    endtask

    virtual task run();
      arn_frame item;
      env.wait_cycles(100);
      learn_stations();

      // good frames in one to seven fragments
      for (int cuts = 0; cuts < 7; cuts++) begin
        env.send(fragmented(1518, cuts));
        env.drain();
        if (cuts > 0) ass_ok++;
        frag_rx += cuts;
      end

      // MM-A: the continuations with counts 0 to 3 are lost, so the fifth
      // fragment carries the expected count 0 and only the CRC fails
      item                = fragmented(1518, 6);
      item.drop_fragments = '{1, 2, 3, 4};
      item.error          = STIM_FRAGMENT;
      send_then_good(item, "MM-A four continuation fragments lost");
      ass_error++;
      smd_error++;
      frag_rx += 2;

      // bad mCRC in the first continuation ends the frame, and the two
      // continuations after it find no frame open
      item                   = fragmented(1000, 3);
      item.bad_mcrc_fragment = 1;
      item.error             = STIM_FRAGMENT;
      send_then_good(item, "bad mCRC");
      ass_error++;
      smd_error += 2;
      frag_rx   += 3;

      // SMD-C with no frame open
      item       = fragmented(300, 0);
      item.kind  = MPACKET_CONTINUATION;
      item.error = STIM_FRAGMENT;
      send_then_good(item, "SMD-C without a start");
      smd_error++;
      frag_rx++;

      // fragment count 2 where 1 is expected, then count 3 with no frame open
      item                     = fragmented(1000, 3);
      item.skip_count_fragment = 2;
      item.error               = STIM_FRAGMENT;
      send_then_good(item, "skipped fragment count");
      ass_error++;
      smd_error++;
      frag_rx += 3;

      // MM-C: 20 us of idle line while suspended, delivered whole
      item                    = fragmented(1518, 2);
      item.fragment_gap_bytes = 25_000;
      send_then_good(item, "MM-C idle line while suspended");
      ass_ok++;
      frag_rx += 2;

      // MM-D: final fragment lost while express frames continue, the open
      // frame ends at the next SMD-S
      item                = fragmented(1518, 3);
      item.drop_fragments = '{3};
      item.error          = STIM_FRAGMENT;
      for (int i = 0; i < 4; i++) item.interleave.push_back(express(1, 0, 64 + 32 * i));
      send_then_good(item, "MM-D final fragment lost");
      ass_error++;
      frag_rx += 2;
      compare_counts(ass_error, smd_error, ass_ok, frag_rx);

      // MM-B: port reset while a frame is suspended. Its three remaining
      // continuations, and the three of the next frame whose SMD-S fragment
      // is lost, find no frame open. The reset clears the counters.
      item                    = fragmented(1518, 3);
      item.fragment_gap_bytes = 2000;
      item.error              = STIM_FRAGMENT;
      env.send(item);
      while (env.rx_monitors[1].reassembly == null) env.wait_cycles(1);
      env.wait_cycles(200);
      env.reset_port(1, 8);
      item                = fragmented(1518, 3);
      item.drop_fragments = '{0};
      item.error          = STIM_FRAGMENT;
      ass_ok  = 0;
      frag_rx = 6;
      send_then_good(item, "MM-B port reset while suspended");
      compare_counts(0, 6, ass_ok, frag_rx);
      check(scoreboard.verdicts[VERDICT_RX_ERROR] == 6, $sformatf(
            "%0d frames discarded, stimulus holds 6", scoreboard.verdicts[VERDICT_RX_ERROR]));
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mm_mixed: express and preemptable traffic at line rate on every port
  // ---------------------------------------------------------------------------
  class arn_test_mm_mixed extends arn_tb_mm_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 3_000_000);
    endfunction

    virtual task run();
      int rounds;
      int whole;
      if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
      whole = $test$plusargs("MM_WHOLE");
      env.wait_cycles(100);
      learn_stations();
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.set_pmac_mask(p, 8'h7F);
        env.settings.set_preemption(p, 1, 1);
      end
      env.wait_cycles(500);

      // Each round, every port sends one long preemptable frame, cut at
      // random on the line, and a few express frames to the next port of a
      // rotating permutation.
      open_windows();
      for (int round = 0; round < rounds; round++) begin
        int shift;
        shift = 1 + round % (NUM_PORTS - 1);
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_frame item;
          int       dest;
          dest = (p + shift) % NUM_PORTS;
          item = preemptable(p, dest, $urandom_range(200, MAX_FRAME), whole ? 0 : $urandom_range(0, 4));
          if (whole) item.kind = MPACKET_EXPRESS;
          env.send(item);
          repeat ($urandom_range(1, 4)) env.send(express(p, dest, $urandom_range(64, 300)));
        end
      end
      env.drain(1_000_000);
      begin
        int cut_frames;
        cut_frames = 0;
        foreach (env.monitors[p]) cut_frames += env.monitors[p].reassembled;
        $display("mm_mixed: %0d frames preempted at the transmit pins", cut_frames);
        check(cut_frames > rounds, $sformatf("only %0d frames were preempted", cut_frames));
      end
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mm_frag_size: every ADD_FRAG_SIZE under mixed traffic
  // ---------------------------------------------------------------------------
  // Port p sends with ADD_FRAG_SIZE p % 4, and its monitor checks every
  // fragment and remainder against 64 x (1 + ADD_FRAG_SIZE) - 4 bytes.
  class arn_test_mm_frag_size extends arn_tb_mm_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 3_000_000);
    endfunction

    virtual task run();
      int preempted[4];
      env.wait_cycles(100);
      learn_stations();
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.set_pmac_mask(p, 8'h7F);
        env.settings.set_preemption(p, 1, 1, p % 4);
      end
      env.wait_cycles(500);
      for (int round = 0; round < 6; round++) begin
        int shift;
        shift = 1 + round % (NUM_PORTS - 1);
        for (int p = 0; p < NUM_PORTS; p++) begin
          int dest;
          dest = (p + shift) % NUM_PORTS;
          env.send(preemptable(p, dest, $urandom_range(600, MAX_FRAME), $urandom_range(0, 4)));
          repeat ($urandom_range(1, 4)) env.send(express(p, dest, $urandom_range(64, 300)));
        end
      end
      env.drain(1_000_000);
      foreach (env.monitors[p]) preempted[p % 4] += env.monitors[p].reassembled;
      for (int size = 0; size < 4; size++) begin
        $display("mm_frag_size: ADD_FRAG_SIZE %0d, %0d frames preempted", size, preempted[size]);
        check(preempted[size] > 0, $sformatf("no frame was preempted with ADD_FRAG_SIZE %0d",
                                             size));
      end
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mm_reset: port and core reset in the middle of a preempted transmit frame
  // ---------------------------------------------------------------------------
  class arn_test_mm_reset extends arn_tb_mm_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 2_000_000);
    endfunction

    // Long preemptable frames to port 0 with express frames behind each,
    // until one is suspended
    task suspend_port0();
      longint begin_cycle;
      for (int i = 0; i < 6; i++) begin
        env.send(bulk(1, 0, MAX_FRAME));
        for (int k = 0; k < 30; k++) begin
          arn_frame item;
          item          = express(2, 0, 1518);
          item.ready_ps = $time + longint'(k) * 1_000_000;
          env.send(item);
        end
      end
      begin_cycle = env.cycles();
      while (!(env.monitors[0].reassembly != null && env.monitors[0].state == 2 &&
               env.monitors[0].kind_seen == MPACKET_EXPRESS)) begin
        env.wait_cycles(1);
        if (env.cycles() - begin_cycle > 100_000) begin
          env.error("port 0 never suspended a preemptable frame for an express frame");
          return;
        end
      end
    endtask

    task enable();
      env.settings.set_pmac_mask(0, 8'h7F);
      env.settings.set_preemption(0, 1, 1);
      env.wait_cycles(500);
    endtask

    virtual task run();
      longint release_ps;
      env.wait_cycles(100);
      learn_stations();
      enable();

      // port reset while a fragment is on the line or suspended
      suspend_port0();
      if ($urandom_range(0, 1)) env.wait_cycles($urandom_range(50, 400));
      scoreboard.forgive_egress(0, longint'(1) << 62, longint'(1) << 62);
      scoreboard.cut_allowed[0] = 1;
      env.reset_port(0, 12);
      release_ps = $time;
      scoreboard.forgive_egress(0, release_ps + 1_200_000, release_ps);
      env.drain(1_000_000);
      scoreboard.cut_allowed[0] = 0;
      check(env.monitors[0].abandoned + env.monitors[0].reassembled > 0 || scoreboard.cut_frames > 0,
            "the port reset met no preemptable frame");

      // core reset while a frame is suspended: every queued frame is lost
      enable();
      suspend_port0();
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.drivers[p].pending.delete();
        scoreboard.cut_allowed[p]    = 1;
        scoreboard.ignore_ingress[p] = 1;
      end
      scoreboard.forgive();
      env.reset_core(12);
      model.reset();
      env.reset_buffer_settings();
      env.wait_init();
      env.wait_cycles(2000);
      for (int p = 0; p < NUM_PORTS; p++) begin
        scoreboard.ignore_ingress[p] = 0;
        scoreboard.cut_allowed[p]    = 0;
      end

      // the next preemptable frame starts with SMD-S and arrives whole
      learn_stations();
      enable();
      env.send(bulk(1, 0, 3000));
      env.send(express(2, 0, 64));
      env.drain();
      check(env.monitors[0].abandoned > 0, "no suspended frame was abandoned by a reset");
      check_merge_tx();
      env.check_counters(0, '1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mm_cut_edge: express request around the last permitted cut
  // ---------------------------------------------------------------------------
  // The cut before frame byte n is decided at the egress edge that takes
  // bytes n - 8 to n - 1, one XGMII cycle before the word holding them is on
  // the pins. The request of a 64-byte express frame is seen by every
  // decision from 142.4 ns after the edge that samples its last FCS byte and
  // by none before 133.6 ns (Port MAC section 3.5.4), because its VLAN tag is
  // stripped at egress. That window spans more than one decision step, so
  // the placed trials work the request edge out from the stages of the same
  // section instead: 12 ingress cycles, the first core edge after the write,
  // 40 core cycles, the first egress edge after the count moves and 3 egress
  // cycles. The ingress clock is aligned
  // so that neither crossing falls near an edge of its receiving clock.
  class arn_test_mm_cut_edge extends arn_tb_mm_test;
    localparam int     MIN_FRAGMENT      = 60;
    localparam int     EXPRESS_BYTES     = 64;
    localparam longint HALF_PS           = XGMII_PERIOD_PS / 2;
    localparam longint REQUEST_MIN_PS    = 133_600;
    localparam longint REQUEST_SPREAD_PS = 8_800;
    localparam longint REQUEST_MAX_PS    = REQUEST_MIN_PS + REQUEST_SPREAD_PS;
    localparam longint PLACE_TOLERANCE_PS = 200;

    // Stages of the request latency
    localparam int     RECEIVE_CYCLES    = 12;
    // VID 1 leaves untagged, and the strip of a 64-byte frame removes bytes
    // without removing a word, which costs the editor one more cycle. A copy
    // shows at its queue head 5 cycles after its delivery (Queue Manager,
    // section 2.3).
    localparam int     CORE_CYCLES       = 40 + 1;
    localparam int     COUNT_CYCLES      = 3;
    localparam longint CORE_HALF_FS      = 1_111_111;
    localparam longint EDGE_MARGIN_PS    = 400;

    function new(arn_tb_env test_env);
      super.new(test_env, 2_000_000);
    endfunction

    function bit permitted(int length, int n);
      return n % 8 == 0 && n >= MIN_FRAGMENT && length - n >= MIN_FRAGMENT;
    endfunction

    function longint decision_ps(longint start_edge_ps, int n);
      return start_edge_ps + longint'(n / 8 - 1) * XGMII_PERIOD_PS;
    endfunction

    // Testbench core edge k rises at (2k - 1) half periods
    function longint core_edge(longint k);
      return ((2 * k - 1) * CORE_HALF_FS) / 1000;
    endfunction

    function longint core_after(longint time_ps);
      longint k;
      k = (time_ps * 1000 / CORE_HALF_FS + 1) / 2;
      while (core_edge(k) <= time_ps) k++;
      while (k > 1 && core_edge(k - 1) > time_ps) k--;
      return k;
    endfunction

    // Egress edges lie on the grid of the preemptable frame's start edge
    function longint egress_after(longint grid_ps, longint time_ps);
      longint edge_ps;
      edge_ps = grid_ps + ((time_ps - grid_ps) / XGMII_PERIOD_PS) * XGMII_PERIOD_PS;
      while (edge_ps <= time_ps) edge_ps += XGMII_PERIOD_PS;
      while (edge_ps - XGMII_PERIOD_PS > time_ps) edge_ps -= XGMII_PERIOD_PS;
      return edge_ps;
    endfunction

    // Request edge of an express frame whose start word is sampled at
    // sample_ps. Close is set when a crossing lies within EDGE_MARGIN_PS of an
    // edge of its receiving clock, where the stages leave the edge open.
    function longint request_edge(longint sample_ps, int lane, longint grid_ps, output bit close);
      longint write_ps;
      longint first_core;
      longint move_ps;
      longint first_ps;
      write_ps   = sample_ps + longint'(RECEIVE_CYCLES + (lane == 4 ? 1 : 0)) * XGMII_PERIOD_PS;
      first_core = core_after(write_ps);
      close      = core_edge(first_core) - write_ps < EDGE_MARGIN_PS ||
                   write_ps - core_edge(first_core - 1) < EDGE_MARGIN_PS;
      move_ps    = core_edge(first_core + CORE_CYCLES);
      first_ps   = egress_after(grid_ps, move_ps);
      close     |= first_ps - move_ps < EDGE_MARGIN_PS ||
                   move_ps - (first_ps - XGMII_PERIOD_PS) < EDGE_MARGIN_PS;
      return first_ps + COUNT_CYCLES * XGMII_PERIOD_PS;
    endfunction

    // First permitted cut decided at or after a request, -1 for none
    function int cut_for(int length, longint start_edge_ps, longint request_ps);
      for (int n = 8; n < length; n += 8) begin
        if (permitted(length, n) && decision_ps(start_edge_ps, n) >= request_ps) return n;
      end
      return -1;
    endfunction

    // A request eligible from some time in [earliest_ps, latest_ps] cuts at
    // the first permitted point decided at or after that time. The outcome
    // lies from lowest to highest, or is the whole frame when whole is set.
    function void allowed_cuts(int length, longint start_edge_ps, longint earliest_ps,
                               longint latest_ps, output int lowest, output int highest,
                               output bit whole);
      lowest  = cut_for(length, start_edge_ps, earliest_ps);
      highest = cut_for(length, start_edge_ps, latest_ps);
      whole   = highest < 0;
    endfunction

    // Sends a preemptable frame of length data bytes (FCS excluded) from
    // port 1 to port 0 and waits for its start on the egress line
    task start_bulk(int length, arn_frame item, output arn_frame bulk, output longint start_edge_ps,
                    output bit started, output bit lane0);
      longint begin_cycle;
      bulk              = build_frame(station(0, 0), station(1, 0), length + 4);
      bulk.ingress_port = 1;
      bulk.ready_ps     = $time;
      scoreboard.watch_frame      = bulk;
      scoreboard.watch_copy       = null;
      scoreboard.watch_item       = null;
      scoreboard.watch_other      = item;
      scoreboard.watch_other_item = null;
      env.send(bulk);
      started     = 0;
      lane0       = 0;
      begin_cycle = env.cycles();
      while (!(env.monitors[0].state == 2 && env.monitors[0].kind_seen == MPACKET_PREEMPTABLE)) begin
        @(negedge env.xgmii_vif[0].clk);
        if (env.cycles() - begin_cycle > 20_000) begin
          env.error("the preemptable frame never started on port 0");
          return;
        end
      end
      start_edge_ps = env.monitors[0].current.start_ps - HALF_PS;
      started       = 1;
      lane0         = env.monitors[0].current.start_lane == 0;
    endtask

    // Outcome at the pins: the first cut or -1, after checking that the
    // express frame left after the preemptable one started
    task outcome(int length, arn_frame item, output int cut, output bit seen);
      cut  = -1;
      seen = 0;
      env.drain();
      if (scoreboard.watch_item == null || scoreboard.watch_other_item == null) begin
        env.error($sformatf("the frame of %0d bytes or its express frame was not seen at port 0",
                            length));
        return;
      end
      check(scoreboard.watch_item.cuts.size() <= 1, $sformatf(
            "a frame of %0d bytes was cut %0d times for one express frame", length,
            scoreboard.watch_item.cuts.size()));
      if (scoreboard.watch_item.cuts.size() > 0) cut = scoreboard.watch_item.cuts[0];
      seen = scoreboard.watch_other_item.start_ps > scoreboard.watch_item.start_ps;
    endtask

    // A request placed by the stages on the edge that takes the bytes ahead
    // of the last permitted cut (step 0), or on the edge after it (step 1).
    // Choice picks the core edge of the count move and the write's place in
    // its core cycle, so the trials vary the clock phases.
    task placed_trial(int length, int step, int choice, output int cut);
      arn_frame bulk;
      arn_frame item;
      longint   start_edge_ps;
      longint   request_ps;
      longint   first_ps;
      longint   move_core;
      longint   write_ps;
      longint   sample_ps;
      longint   predicted_ps;
      int       last_cut;
      int       expected;
      bit       started;
      bit       lane0;
      bit       seen;
      bit       close;
      cut      = -1;
      last_cut = ((length - MIN_FRAGMENT) / 8) * 8;
      item            = express(2, 0, EXPRESS_BYTES);
      item.start_lane = 0;
      start_bulk(length, item, bulk, start_edge_ps, started, lane0);
      if (!started) return;

      // Decisions are taken from a lane-0 start, which follows an idle line
      check(lane0, "the preemptable frame started in lane 4 after an idle line");
      if (!lane0) return;

      // Work back from the request edge to the ingress sampling edge
      request_ps = decision_ps(start_edge_ps, last_cut) + longint'(step) * XGMII_PERIOD_PS;
      first_ps   = request_ps - COUNT_CYCLES * XGMII_PERIOD_PS;
      move_core  = core_after(first_ps - XGMII_PERIOD_PS + EDGE_MARGIN_PS);
      if (choice % 2 == 1 && core_edge(move_core + 1) <= first_ps - EDGE_MARGIN_PS) move_core++;
      write_ps   = core_edge(move_core - CORE_CYCLES - 1) +
                   (core_edge(move_core - CORE_CYCLES) - core_edge(move_core - CORE_CYCLES - 1)) *
                   longint'(3 + 2 * ((choice / 2) % 2)) / 8;
      sample_ps  = write_ps - RECEIVE_CYCLES * XGMII_PERIOD_PS;
      if (sample_ps - HALF_PS - 200 <= $time + 4 * XGMII_PERIOD_PS) begin
        env.error($sformatf("express frame for step %0d cannot be placed in time", step));
        return;
      end
      env.align_clock(2, sample_ps);
      item.ready_ps = sample_ps - HALF_PS - 200;
      env.send(item);
      outcome(length, item, cut, seen);
      if (scoreboard.watch_other_item == null) return;

      // The prediction is made again from the edges that occurred
      check(item.start_ps + HALF_PS >= sample_ps - PLACE_TOLERANCE_PS &&
            item.start_ps + HALF_PS <= sample_ps + PLACE_TOLERANCE_PS, $sformatf(
            "express start word sampled at %0d ps, placed for %0d ps", item.start_ps + HALF_PS,
            sample_ps));
      start_edge_ps = scoreboard.watch_item.start_ps - HALF_PS;
      predicted_ps  = request_edge(item.start_ps + HALF_PS, item.start_lane, start_edge_ps, close);
      expected      = cut_for(length, start_edge_ps, predicted_ps);
      check(seen, "the placed express frame left before the preemptable frame started");
      check(!close, $sformatf("step %0d choice %0d: a crossing fell within %0d ps of a clock edge",
                             step, choice, EDGE_MARGIN_PS));
      check(predicted_ps == request_ps, $sformatf(
            "step %0d: request predicted at %0d ps, placed for %0d ps", step, predicted_ps,
            request_ps));
      check(cut == expected, $sformatf(
            "length %0d step %0d choice %0d: request at the edge that takes bytes %0d to %0d, cut %0d, expected %0d",
            length, step, choice, last_cut - 8 + 8 * step, last_cut - 1 + 8 * step, cut, expected));
      $display("mm_cut_edge: placed step %0d choice %0d, start word sampled %0d ps before the request, cut %0d, expected %0d",
               step, choice, request_ps - item.start_ps - HALF_PS, cut, expected);
    endtask

    // A 64-byte express frame from port 2 whose last byte is sampled offset_ps
    // after the preemptable frame's start edge (place set), or sent offset_ps
    // after the preemptable frame. The cut must be one that the latency
    // window of the last FCS byte allows. Late tells that the window allowed
    // only the whole frame with the request possible at the edge after the
    // last permitted cut.
    task window_trial(int length, bit place, longint offset_ps, output int cut, output bit late);
      arn_frame bulk;
      arn_frame item;
      longint   start_edge_ps;
      longint   arrival_ps;
      int       last_cut;
      int       lowest;
      int       highest;
      bit       whole;
      bit       started;
      bit       lane0;
      bit       seen;
      cut      = -1;
      late     = 0;
      last_cut = ((length - MIN_FRAGMENT) / 8) * 8;
      item            = express(2, 0, EXPRESS_BYTES);
      item.start_lane = 0;
      if (!place) begin
        item.ready_ps = $time + offset_ps;
        env.send(item);
      end
      start_bulk(length, item, bulk, start_edge_ps, started, lane0);
      if (!started) return;
      check(lane0 || !place, "the preemptable frame started in lane 4 after an idle line");
      if (place) begin
        // the last byte of a 64-byte lane-0 frame is sampled 8 cycles after its start word
        env.align_clock(2, start_edge_ps + offset_ps);
        item.ready_ps = start_edge_ps + offset_ps - 8 * XGMII_PERIOD_PS - HALF_PS - 200;
        if (item.ready_ps <= $time) begin
          env.error($sformatf("express frame for an offset of %0d ps cannot be placed", offset_ps));
          return;
        end
        env.send(item);
      end
      outcome(length, item, cut, seen);
      if (scoreboard.watch_other_item == null) return;
      start_edge_ps = scoreboard.watch_item.start_ps - HALF_PS;
      arrival_ps    = item.last_byte_ps + HALF_PS;
      // The decision edges are known for a lane-0 start only. A frame that
      // follows the express frame closely can start in lane 4, and then only
      // the length rules are checked.
      if (scoreboard.watch_item.start_lane != 0) begin
        check(cut < 0 || permitted(length, cut), $sformatf("length %0d cut at %0d", length, cut));
        return;
      end
      if (!seen) begin
        lowest  = -1;
        highest = -1;
        whole   = 1;
      end else begin
        allowed_cuts(length, start_edge_ps, arrival_ps + REQUEST_MIN_PS, arrival_ps + REQUEST_MAX_PS,
                     lowest, highest, whole);
      end
      check(cut <= last_cut, $sformatf("length %0d cut at %0d, after the last permitted %0d",
                                       length, cut, last_cut));
      check(cut < 0 ? whole : lowest >= 0 && cut >= lowest && (highest < 0 || cut <= highest),
            $sformatf("length %0d, express sampled %0d ps after the start edge: cut %0d, allowed %0d to %0d%s",
                      length, arrival_ps - start_edge_ps, cut, lowest,
                      highest < 0 ? last_cut : highest, whole ? " or whole" : ""));
      late = seen && lowest < 0 && arrival_ps + REQUEST_MIN_PS <= decision_ps(start_edge_ps, last_cut + 8);
      $display("mm_cut_edge: length %0d, express sampled %0d ps after the start edge, cut %0d, allowed %0d to %0d%s",
               length, arrival_ps - start_edge_ps, cut, lowest, highest < 0 ? last_cut : highest,
               whole ? " or whole" : "");
    endtask

    virtual task run();
      int  cut;
      bit  late;
      int  late_wholes;
      int  deepest;
      int  cuts_at_64;
      int  placed_cuts;
      int  placed_wholes;
      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_pmac_mask(0, 8'h7F);
      env.settings.set_preemption(0, 1, 1);
      env.wait_cycles(500);

      // Example of the cut rule: 1,000 bytes, last permitted cut at 936. Four
      // requests each on the edge that takes bytes 928 to 935 and on the edge
      // after it, with different clock phases.
      placed_cuts   = 0;
      placed_wholes = 0;
      for (int choice = 0; choice < 4; choice++) begin
        for (int step = 0; step <= 1; step++) begin
          placed_trial(1000, step, choice, cut);
          if (step == 0 && cut == 936) placed_cuts++;
          if (step == 1 && cut < 0) placed_wholes++;
        end
      end
      $display("FIGURE mm_cut_edge placed requests: %0d of 4 cut at 936, %0d of 4 sent whole (make top-default.mm_cut_edge)",
               placed_cuts, placed_wholes);

      // The last FCS byte swept in quarter cycles around the window that
      // reaches the edge taking bytes 928 to 935
      late_wholes = 0;
      deepest     = -1;
      for (longint offset_ps = decision_ps(0, 936) - REQUEST_MAX_PS - 3 * XGMII_PERIOD_PS;
           offset_ps <= decision_ps(0, 936) - REQUEST_MIN_PS + 2 * XGMII_PERIOD_PS;
           offset_ps += XGMII_PERIOD_PS / 4) begin
        window_trial(1000, 1, offset_ps + $urandom_range(0, 399), cut, late);
        if (late) begin
          late_wholes++;
          check(cut < 0, $sformatf("a request that can first be present when bytes 936 to 943 are taken cut at %0d",
                                   cut));
        end
        if (cut > deepest) deepest = cut;
      end
      check(deepest == 936, $sformatf("the deepest cut of the sweep was %0d, not 936", deepest));
      check(late_wholes > 0, "no trial of the sweep placed the request after the last permitted cut");
      $display("mm_cut_edge: %0d sweep trials allowed only the whole frame", late_wholes);

      // Requests from the frame's start: the express frame is sent at swept
      // times after the short frame enters. 124 bytes may be cut at 64 only,
      // 123 bytes never.
      for (int size = 123; size <= 124; size++) begin
        cuts_at_64 = 0;
        for (int k = 0; k < 48; k++) begin
          window_trial(size, 0, longint'(k) * HALF_PS, cut, late);
          if (size == 123) check(cut < 0, $sformatf("a frame of 123 bytes was cut at %0d", cut));
          cuts_at_64 += cut == 64;
        end
        if (size == 124) check(cuts_at_64 > 0, "no request cut a frame of 124 bytes at 64");
      end
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mm_hold: hold count of a gate list with Set-And-Hold-MAC entries
  // ---------------------------------------------------------------------------
  // Every entry keeps all gates open, so every open time is unlimited and the
  // guard hold never rises. The hold of the gated port then rises once a
  // cycle, at the Set-And-Hold-MAC entry, and MM_HOLD counts exactly those
  // entries. The count is read in the middle of the released part of a cycle,
  // far from any hold edge.
  class arn_test_mm_hold extends arn_tb_mm_test;
    localparam int     GATED_PORT      = 0;
    localparam int     EXPRESS_PORT    = 1;
    localparam int     BULK_PORT       = 2;
    localparam longint CYCLE_NS        = 6_000;
    localparam longint HOLD_NS         = 2_000;
    localparam longint HOLD_ADVANCE_NS = 180;
    localparam longint MIN_LATENCY_NS  = 80;
    localparam longint MARGIN_NS       = 400;
    localparam real    CORE_PERIOD_NS  = 2.2222;

    localparam logic [23:0] SCH_GATE_ENABLED  = 24'h200;
    localparam logic [23:0] SCH_CONFIG_CHANGE = 24'h204;
    localparam logic [23:0] SCH_GATE_STATUS   = 24'h208;
    localparam logic [23:0] SCH_BASE_HIGH     = 24'h210;
    localparam logic [23:0] SCH_BASE_LOW      = 24'h214;
    localparam logic [23:0] SCH_BASE_NS       = 24'h218;
    localparam logic [23:0] SCH_CYCLE_TIME    = 24'h21C;
    localparam logic [23:0] SCH_EXTENSION     = 24'h220;
    localparam logic [23:0] SCH_LIST_LENGTH   = 24'h224;
    localparam logic [23:0] SCH_ENTRY         = 24'h1000;

    logic [23:0] block;
    longint      base_ns;
    longint      last_count;
    int          reads;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
      block = SCH_BASE + 24'(GATED_PORT) * PORT_STRIDE;
    endfunction

    task read_ptp(output longint ns);
      logic [31:0] high;
      logic [31:0] low;
      logic [31:0] nanoseconds;
      env.read(TB_TIME_SEC_HIGH, high);
      env.read(TB_TIME_SEC_LOW, low);
      env.read(TB_TIME_NS, nanoseconds);
      ns = (longint'(high[15:0]) << 32 | longint'(low)) * 1_000_000_000 + longint'(nanoseconds[29:0]);
    endtask

    // Set-And-Hold-MAC entries whose start has passed at time t. The hold of
    // an entry rises between HOLD_ADVANCE plus MIN_LATENCY before its start
    // and its start, so the count is undecided near a start.
    function longint hold_entries(longint t);
      return t < base_ns ? 0 : (t - base_ns) / CYCLE_NS + 1;
    endfunction

    function bit near_start(longint t);
      longint phase;
      if (t < base_ns - CYCLE_NS) return 0;
      phase = ((t - base_ns) % CYCLE_NS + CYCLE_NS) % CYCLE_NS;
      return phase < MARGIN_NS || phase > CYCLE_NS - HOLD_ADVANCE_NS - MIN_LATENCY_NS - MARGIN_NS;
    endfunction

    // Reads MM_HOLD between two time captures in the released part of the
    // next cycle
    task check_hold(string label);
      longint      now_ns;
      longint      target_ns;
      longint      before_ns;
      longint      after_ns;
      logic [31:0] value;
      read_ptp(now_ns);
      target_ns = now_ns < base_ns ? base_ns - CYCLE_NS / 2 :
                  base_ns + ((now_ns - base_ns) / CYCLE_NS + 1) * CYCLE_NS + (HOLD_NS + CYCLE_NS) / 2;
      env.wait_cycles(int'(real'(target_ns - now_ns) / CORE_PERIOD_NS));
      read_ptp(before_ns);
      env.settings.read_mac(GATED_PORT, MAC_MM_HOLD, value);
      read_ptp(after_ns);
      check(!near_start(before_ns) && !near_start(after_ns) &&
            hold_entries(before_ns) == hold_entries(after_ns), $sformatf(
            "%s: MM_HOLD read between %0d and %0d ns, too close to a hold entry of the list based at %0d ns",
            label, before_ns, after_ns, base_ns));
      check(value == hold_entries(before_ns), $sformatf(
            "%s: MM_HOLD of port %0d is %0d at %0d ns, %0d Set-And-Hold-MAC entries have started",
            label, GATED_PORT, value, before_ns, hold_entries(before_ns)));
      last_count = hold_entries(before_ns);
      reads++;
    endtask

    // A list of one Set-And-Hold-MAC and one Set-And-Release-MAC entry, all
    // gates open in both
    task start_list();
      logic [31:0] status;
      longint      now_ns;
      int          polls;
      read_ptp(now_ns);
      base_ns = ((now_ns + 30_000) / 1_000) * 1_000;
      env.write(block + SCH_ENTRY, {22'd0, 2'd1, 8'hFF});
      env.write(block + SCH_ENTRY + 24'h4, 32'(HOLD_NS));
      env.write(block + SCH_ENTRY + 24'h8, {22'd0, 2'd2, 8'hFF});
      env.write(block + SCH_ENTRY + 24'hC, 32'(CYCLE_NS - HOLD_NS));
      env.write(block + SCH_LIST_LENGTH, 2);
      env.write(block + SCH_CYCLE_TIME, 32'(CYCLE_NS));
      env.write(block + SCH_EXTENSION, 0);
      env.write(block + SCH_BASE_HIGH, 32'((base_ns / 1_000_000_000) >> 32));
      env.write(block + SCH_BASE_LOW, 32'(base_ns / 1_000_000_000));
      env.write(block + SCH_BASE_NS, 32'(base_ns % 1_000_000_000));
      env.write(block + SCH_GATE_ENABLED, 1);
      env.write(block + SCH_CONFIG_CHANGE, 1);
      polls = 0;
      do begin
        env.read(block + SCH_GATE_STATUS, status);
        polls++;
      end while (status[1] && polls < 200);
      check(!status[1] && status[0], $sformatf("commit of the hold list: GATE_STATUS %08h", status));
    endtask

    // Class 0 frames from one port and class 7 frames from another, both to
    // the gated port, spread over a number of list cycles
    function void queue_traffic(int cycles, int smallest);
      for (int k = 0; k < cycles; k++) begin
        arn_frame item;
        item              = bulk(BULK_PORT, GATED_PORT, $urandom_range(smallest, MAX_FRAME));
        item.ready_ps     = $time + longint'(k) * CYCLE_NS * 1000;
        env.send(item);
        item              = express(EXPRESS_PORT, GATED_PORT, $urandom_range(64, 600));
        item.ready_ps     = $time + longint'(k) * CYCLE_NS * 1000 +
                            longint'($urandom_range(0, CYCLE_NS - 1)) * 1000;
        env.send(item);
      end
    endfunction

    virtual task run();
      logic [31:0] value;
      int          preempted;
      reads = 0;
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_pmac_mask(GATED_PORT, 8'h7F);
      start_list();
      check_hold("before the list starts");

      // Preemption off: the hold keeps class 0 frames from starting and
      // never cuts them, since each is sent whole with SMD-E
      queue_traffic(8, 64);
      for (int k = 0; k < 4; k++) check_hold("preemption off");
      env.drain(400_000);
      check_hold("preemption off, drained");
      check(env.monitors[GATED_PORT].reassembled == 0, $sformatf(
            "%0d frames cut on port %0d with preemption off",
            env.monitors[GATED_PORT].reassembled, GATED_PORT));

      // Preemption active: long class 0 frames are cut at every hold
      env.settings.set_preemption(GATED_PORT, 1, 1);
      env.wait_cycles(500);
      queue_traffic(10, 1_518);
      for (int k = 0; k < 4; k++) check_hold("preemption active");
      env.drain(400_000);
      check_hold("preemption active, drained");
      preempted = env.monitors[GATED_PORT].reassembled;
      check(preempted > 0, "no class 0 frame was cut at a hold");

      // Disabling the list releases the hold without another rising edge
      env.write(block + SCH_GATE_ENABLED, 0);
      env.wait_cycles(4 * int'(CYCLE_NS / CORE_PERIOD_NS));
      env.settings.read_mac(GATED_PORT, MAC_MM_HOLD, value);
      check(value == last_count, $sformatf("MM_HOLD moved from %0d to %0d after the list was disabled",
                                           last_count, value));
      for (int p = 0; p < NUM_PORTS; p++) begin
        compare_mac(p, MAC_MM_FRAG_TX, "MM_FRAG_TX", env.monitors[p].continuations_sent);
        if (p != GATED_PORT) compare_mac(p, MAC_MM_HOLD, "MM_HOLD", 0);
      end
      $display("FIGURE mm_hold MM_HOLD of port %0d matched %0d Set-And-Hold-MAC entries in %0d reads, %0d frames preempted (make top-default.mm_hold)",
               GATED_PORT, last_count, reads, preempted);
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // time_base: set, offset, wraps, rate and receive stamps against the pins
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } tb_ptp_value_t;

  class arn_test_time_base extends arn_tb_test;
    localparam longint    NS_PER_SECOND  = 1_000_000_000;
    localparam longint    CORE_HALF_FS   = 1_111_111;
    localparam int        RESET_INC_NS   = 2;
    localparam int        RESET_INC_FRAC = 32'h38E3_8E39;
    localparam int        RESET_RX_DELAY = 6;
    localparam int        STAMP_FRAMES   = 16;
    localparam int        RESET_SYNC     = 2;

    // Receive latency from the timestamp point to the stamped edge (Time
    // Base section 6.2, 5.42 to 7.64 ns) less RX_DELAY and up to 1 ns of
    // dropped fraction
    localparam real       STAMP_LOW_NS   = 5.42 - RESET_RX_DELAY - 1.0;
    localparam real       STAMP_HIGH_NS  = 7.64 - RESET_RX_DELAY;
    localparam longint    POINT_PS       = 6_400;
    localparam longint    LANE_PS        = 800;

    longint               inc_ns;
    longint               inc_frac;

    function new(arn_tb_env test_env);
      super.new(test_env, 400_000);
      inc_ns   = RESET_INC_NS;
      inc_frac = RESET_INC_FRAC;
    endfunction

    // Time after a number of increments, with the fraction carried into
    // nanoseconds and the nanoseconds into seconds modulo 2^48
    function tb_ptp_value_t advance(tb_ptp_value_t value, longint steps);
      longint        fraction;
      longint        ns;
      tb_ptp_value_t result;
      fraction    = longint'(value.frac) + steps * inc_frac;
      ns          = longint'(value.ns) + steps * inc_ns + (fraction >> 32);
      result.frac = fraction[31:0];
      result.ns   = 30'(ns % NS_PER_SECOND);
      result.sec  = value.sec + 48'(ns / NS_PER_SECOND);
      return result;
    endfunction

    // Signed offset in nanoseconds, borrowing from or carrying into seconds
    function tb_ptp_value_t add_ns(tb_ptp_value_t value, longint offset_ns);
      longint        ns;
      longint        seconds;
      tb_ptp_value_t result;
      ns      = longint'(value.ns) + offset_ns;
      seconds = ns / NS_PER_SECOND;
      ns      = ns % NS_PER_SECOND;
      if (ns < 0) begin
        ns      += NS_PER_SECOND;
        seconds -= 1;
      end
      result      = value;
      result.ns   = 30'(ns);
      result.sec  = value.sec + 48'(seconds);
      return result;
    endfunction

    function string show(tb_ptp_value_t value);
      return $sformatf("%0d s %0d ns %08h", value.sec, value.ns, value.frac);
    endfunction

    // The read of TIME_SEC_HIGH captures the time and the cycle count of one edge
    task snapshot(output tb_ptp_value_t value, output longint count);
      logic [31:0] word;
      env.read(TB_TIME_SEC_HIGH, word);
      value.sec[47:32] = word[15:0];
      env.read(TB_TIME_SEC_LOW, word);
      value.sec[31:0] = word;
      env.read(TB_TIME_NS, word);
      value.ns = word[29:0];
      env.read(TB_TIME_FRAC, word);
      value.frac = word;
      env.read(TB_CYCLE_LOW, word);
      count = word;
      env.read(TB_CYCLE_HIGH, word);
      count |= longint'(word[15:0]) << 32;
    endtask

    // Two snapshots must be exactly their cycle difference of increments apart
    task check_rate(string label);
      tb_ptp_value_t first;
      tb_ptp_value_t second;
      longint        first_count;
      longint        second_count;
      snapshot(first, first_count);
      env.wait_cycles($urandom_range(50, 3000));
      snapshot(second, second_count);
      check(second_count > first_count, $sformatf("%s: cycle count went from %0d to %0d", label,
                                                  first_count, second_count));
      check(second == advance(first, second_count - first_count), $sformatf(
            "%s: %s after %0d cycles from %s, expected %s", label, show(second),
            second_count - first_count, show(first),
            show(advance(first, second_count - first_count))));
    endtask

    // A value written at an unknown cycle must be reached from by whole
    // increments, at most limit of them
    task check_reached(string label, tb_ptp_value_t origin, int limit);
      tb_ptp_value_t value;
      longint        count;
      int            steps;
      snapshot(value, count);
      steps = -1;
      for (int k = 0; k <= limit && steps < 0; k++) if (advance(origin, k) == value) steps = k;
      check(steps >= 0, $sformatf("%s: %s is not %s plus up to %0d increments", label,
                                  show(value), show(origin), limit));
      $display("time_base: %s, %s after %0d increments", label, show(value), steps);
    endtask

    task set_time(tb_ptp_value_t value, logic [1:0] response = RESP_OKAY);
      env.write(TB_SET_SEC_HIGH, 32'(value.sec[47:32]));
      env.write(TB_SET_SEC_LOW, value.sec[31:0]);
      env.write(TB_SET_NS, 32'(value.ns), response);
    endtask

    task offset_time(longint seconds, longint ns);
      env.write(TB_OFFSET_SEC, 32'(seconds));
      env.write(TB_OFFSET_NS, 32'(ns));
    endtask

    // PTP frames trapped to the CPU, one at a time on an idle link, against
    // the PTP time of their timestamp point from a snapshot
    task check_stamps();
      tb_ptp_value_t anchor;
      longint        anchor_count;
      longint        anchor_ps;
      longint        anchor_ns;
      real           worst_low;
      real           worst_high;
      real           total;
      snapshot(anchor, anchor_count);

      // Edge 0 of the time base is the third rising edge that samples
      // core_rst_n high, after the switch's two-stage reset synchronizer.
      // Testbench edge k rises at (2k - 1) half periods, and the release
      // falls between edges core_release_cycle and core_release_cycle + 1.
      anchor_ps  = ((2 * (anchor_count + env.core_release_cycle + 1 + RESET_SYNC) - 1) *
                    CORE_HALF_FS) / 1000;
      anchor_ns  = longint'(anchor.sec) * NS_PER_SECOND + longint'(anchor.ns);
      worst_low  = 1.0e9;
      worst_high = -1.0e9;
      total      = 0.0;
      for (int i = 0; i < STAMP_FRAMES; i++) begin
        arn_frame item;
        longint   point_ps;
        longint   stamp_ns;
        real      expected_ns;
        real      error_ns;
        int       port;
        port              = i % NUM_PORTS;
        item              = build_frame(48'h011B_1900_0000, station(port, 1), 90, -1, 0,
                                        ETYPE_PTP);
        item.ingress_port = port;
        item.start_lane   = (i % 2) * 4;
        item.ready_ps     = $time + longint'($urandom_range(0, 6399));
        scoreboard.watch_frame = item;
        scoreboard.watch_item  = null;
        env.send(item);
        env.drain();
        if (scoreboard.watch_item == null) begin
          env.error($sformatf("PTP frame %0d did not reach the CPU", i));
          continue;
        end

        // The driver sets the start word at a falling edge, and the switch
        // samples it half a period later. The point lies 6.4 ns after the
        // start character, whose lane crosses 0.8 ns a lane after the edge.
        point_ps    = item.start_ps + XGMII_PERIOD_PS / 2 + LANE_PS * item.start_lane + POINT_PS;
        expected_ns = real'(anchor_ns) + real'(anchor.frac) / 4294967296.0 +
                      real'(point_ps - anchor_ps) / 1000.0;
        stamp_ns    = longint'(scoreboard.watch_item.user.sec) * NS_PER_SECOND +
                      longint'(scoreboard.watch_item.user.ns);
        error_ns    = real'(stamp_ns) - expected_ns;
        total      += error_ns;
        if (error_ns < worst_low) worst_low = error_ns;
        if (error_ns > worst_high) worst_high = error_ns;
        check(error_ns >= STAMP_LOW_NS && error_ns <= STAMP_HIGH_NS, $sformatf(
              "port %0d lane %0d stamp %0d ns is %.2f ns from its timestamp point, allowed %.2f to %.2f ns",
              port, item.start_lane, stamp_ns, error_ns, STAMP_LOW_NS, STAMP_HIGH_NS));
      end
      $display("FIGURE time_base receive stamp less PTP time of the timestamp point: %.2f to %.2f ns, mean %.2f ns over %0d frames, allowed %.2f to %.2f ns (make top-default.time_base)",
               worst_low, worst_high, total / STAMP_FRAMES, STAMP_FRAMES, STAMP_LOW_NS,
               STAMP_HIGH_NS);
    endtask

    virtual task run();
      tb_ptp_value_t value;
      tb_ptp_value_t earlier;
      longint        count;
      env.wait_cycles(100);
      check_rate("reset increment");

      // seconds and nanoseconds wrap together
      value = '{sec: 48'hFFFF_FFFF_FFFF, ns: 30'd999_999_990, frac: 32'd0};
      set_time(value);
      check_reached("set across both wraps", value, 5000);

      // a set of one second or more is refused and changes nothing
      snapshot(earlier, count);
      env.write(TB_SET_NS, 32'd1_000_000_000, RESP_SLVERR);
      check_reached("refused set", earlier, 5000);

      // offsets across a second in both directions
      value = '{sec: 48'd100, ns: 30'd500, frac: 32'd0};
      set_time(value);
      offset_time(0, -1000);
      check_reached("offset of -1,000 ns from 100 s + 500 ns", add_ns(value, -1000), 5000);
      value = '{sec: 48'd10, ns: 30'd600_000_000, frac: 32'd0};
      set_time(value);
      offset_time(2, 500_000_000);
      check_reached("offset of 2.5 s from 10.6 s", add_ns(value, 64'd2_500_000_000), 5000);

      // rate trim and back
      inc_ns   = 3;
      inc_frac = 32'h8000_0000;
      env.write(TB_INC_NS, 32'(inc_ns));
      env.write(TB_INC_FRAC, 32'(inc_frac));
      check_rate("increment 3.5 ns");
      inc_ns   = RESET_INC_NS;
      inc_frac = RESET_INC_FRAC;
      env.write(TB_INC_NS, 32'(inc_ns));
      env.write(TB_INC_FRAC, 32'(inc_frac));
      check_rate("reset increment again");

      // receive stamps after a set, at the reset RX_DELAY
      value = '{sec: 48'd1000, ns: 30'd123_456_789, frac: 32'd0};
      set_time(value);
      check_stamps();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // regs_header: every register of arn_regs.h read back at its reset value
  // ---------------------------------------------------------------------------
  class arn_test_regs_header extends arn_tb_test;
    string       names[$];
    logic [23:0] addresses[$];
    logic [31:0] values[$];

    function new(arn_tb_env test_env);
      super.new(test_env, 200_000);
    endfunction

    function void add_register(string name, logic [23:0] address, logic [31:0] value);
      names.push_back(name);
      addresses.push_back(address);
      values.push_back(value);
    endfunction

    // Port blocks repeat every 64 KiB, once per port of the build
    function void add_port_register(string name, logic [23:0] address, logic [31:0] value);
      for (int p = 0; p < NUM_PORTS; p++) begin
        add_register($sformatf("%s[%0d]", name, p), address + 24'(p) * 24'h1_0000, value);
      end
    endfunction

    // Table printed by a C program built against the header
    function void fill();
`ifdef ARN_TB_REGS_TABLE
`include "arn_regs_table.svh"
`endif
    endfunction

    virtual task run();
      env.wait_cycles(100);
      fill();
      check(names.size() > 0, "no register table from arn_regs.h was compiled in");
      foreach (names[i]) begin
        logic [31:0] expected;
        logic [31:0] value;
        expected = values[i];
        // The header gives the default build. The status registers can only
        // be read once the sweep is done, so they show its outcome.
        case (names[i])
          "MGMT_NUM_PORTS":            expected = NUM_PORTS;
          "MGMT_BUFFER_BYTES":         expected = BUFFER_BYTES;
          "MGMT_NUM_STREAMS":          expected = NUM_STREAMS;
          "BUFFER_MANAGER_STATUS":     expected = 32'h1;
          "QUEUE_MANAGER_STATUS":      expected = 32'h1;
          "QUEUE_MANAGER_FREE_DESC":   expected = NUM_DESC;
          default:                     ;
        endcase
        env.read(addresses[i], value);
        check(value == expected, $sformatf("%s at %06h reads %08h, header reset %08h", names[i],
                                           addresses[i], value, expected));
      end
      $display("regs_header: %0d registers compared", names.size());
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // axil_access: AXI4-Lite responses, strobes and overlapping accesses
  // ---------------------------------------------------------------------------
  class arn_test_axil_access extends arn_tb_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 200_000);
    endfunction

    virtual task run();
      logic [31:0] value;
      logic [31:0] pattern;
      logic [1:0]  response;
      env.wait_cycles(10);

      // scratch register, full and partial strobes
      for (int i = 0; i < 8; i++) begin
        pattern = $urandom();
        env.write(MGMT_SCRATCH, pattern);
        env.read(MGMT_SCRATCH, value);
        check(value == pattern, $sformatf("SCRATCH reads %08h after writing %08h", value, pattern));
      end
      env.write(MGMT_SCRATCH, ~pattern, RESP_SLVERR, 4'b0011);
      env.read(MGMT_SCRATCH, value);
      check(value == pattern, "a write with a partial strobe changed SCRATCH");

      // unknown offsets, read-only registers and unmapped blocks
      env.read(MGMT_BASE + 24'h0FFC, value, RESP_SLVERR);
      check(value == 0, "rdata not 0 with SLVERR");
      env.write(MGMT_BASE + 24'h0FFC, 32'h1, RESP_SLVERR);
      env.write(MGMT_ID, 32'h0);
      env.read(MGMT_ID, value);
      check(value == 32'h4152_4E54, "a write changed the read-only ID register");
      env.write(BM_SHARED_USED, 32'h5, RESP_SLVERR);
      env.read(24'h09_0000, value, RESP_DECERR);
      check(value == 0, "rdata not 0 with DECERR");
      env.write(24'h0F_0000, 32'h1, RESP_DECERR);
      if (NUM_PORTS < 16) begin
        env.read(24'h10_0000 + 24'(NUM_PORTS) * 24'h1_0000, value, RESP_DECERR);
        env.read(24'h20_0000 + 24'(NUM_PORTS) * 24'h1_0000, value, RESP_DECERR);
      end

      // a write and a read outstanding together
      for (int i = 0; i < 16; i++) begin
        logic [31:0] first;
        pattern = $urandom();
        env.read(MGMT_SCRATCH, first);
        fork
          env.write(MGMT_SCRATCH, pattern);
          env.read(MGMT_SCRATCH, value);
        join
        check(value == first || value == pattern,
              $sformatf("SCRATCH read %08h beside a write of %08h over %08h", value, pattern,
                        first));
        env.read(MGMT_SCRATCH, value);
        check(value == pattern, "SCRATCH lost an overlapping write");
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_test(string name, arn_tb_env env);
    arn_test_smoke          smoke;
    arn_test_traps          traps;
    arn_test_rx_errors      rx_errors;
    arn_test_line_rate      line_rate;
    arn_test_line_rate_shuffle line_rate_shuffle;
    arn_test_residence      residence;
    arn_test_reset_port     reset_port;
    arn_test_reset_core     reset_core;
    arn_test_cpu_stream     cpu_stream;
    arn_test_buffer_exhaust buffer_exhaust;
    arn_test_port_scaling   port_scaling;
    arn_test_port_overload  port_overload;
    arn_test_mm_frag_size   mm_frag_size;
    arn_test_time_base      time_base;
    arn_test_learning       learning;
    arn_test_vlan_edit      vlan_edit;
    arn_test_drop_storm     drop_storm;
    arn_test_flood_load     flood_load;
    arn_test_regs_header    regs_header;
    arn_test_mm_verify      mm_verify;
    arn_test_mm_rx_errors   mm_rx_errors;
    arn_test_mm_mixed       mm_mixed;
    arn_test_mm_reset       mm_reset;
    arn_test_mm_cut_edge    mm_cut_edge;
    arn_test_mm_hold        mm_hold;
    arn_test_axil_access    axil_access;
    case (name)
      "smoke":          begin smoke = new(env);          return smoke;          end
      "traps":          begin traps = new(env);          return traps;          end
      "rx_errors":      begin rx_errors = new(env);      return rx_errors;      end
      "line_rate":      begin line_rate = new(env);      return line_rate;      end
      "line_rate_shuffle": begin line_rate_shuffle = new(env); return line_rate_shuffle; end
      "residence_idle": begin residence = new(env, 0);   return residence;      end
      "residence_busy": begin residence = new(env, 1);   return residence;      end
      "reset_port":     begin reset_port = new(env);     return reset_port;     end
      "reset_core":     begin reset_core = new(env);     return reset_core;     end
      "cpu_stream":     begin cpu_stream = new(env);     return cpu_stream;     end
      "buffer_exhaust": begin buffer_exhaust = new(env); return buffer_exhaust; end
      "port_scaling":   begin port_scaling = new(env);   return port_scaling;   end
      "port_overload":  begin port_overload = new(env);  return port_overload;  end
      "mm_frag_size":   begin mm_frag_size = new(env);   return mm_frag_size;   end
      "time_base":      begin time_base = new(env);      return time_base;      end
      "learning":       begin learning = new(env);       return learning;       end
      "vlan_edit":      begin vlan_edit = new(env);      return vlan_edit;      end
      "drop_storm":     begin drop_storm = new(env);     return drop_storm;     end
      "flood_load":     begin flood_load = new(env);     return flood_load;     end
      "regs_header":    begin regs_header = new(env);    return regs_header;    end
      "mm_verify":      begin mm_verify = new(env);      return mm_verify;      end
      "mm_rx_errors":   begin mm_rx_errors = new(env);   return mm_rx_errors;   end
      "mm_mixed":       begin mm_mixed = new(env);       return mm_mixed;       end
      "mm_reset":       begin mm_reset = new(env);       return mm_reset;       end
      "mm_cut_edge":    begin mm_cut_edge = new(env);    return mm_cut_edge;    end
      "mm_hold":        begin mm_hold = new(env);        return mm_hold;        end
      "axil_access":    begin axil_access = new(env);    return axil_access;    end
      default:          return null;
    endcase
  endfunction

endpackage
