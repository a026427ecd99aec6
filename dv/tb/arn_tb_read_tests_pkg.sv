// =============================================================================
// arn_tb_read_tests_pkg.sv : floods against the frame port limit and threshold
// =============================================================================

package arn_tb_read_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_overload_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] BM_FRAME_PORT_LIMIT = BM_BASE + 24'h01C;
  localparam int          FRAME_PORT_MAX      = 10;
  localparam logic [23:0] MAC_CONTROL         = 24'h000;
  localparam logic [23:0] MAC_TX_THRESHOLD    = 24'h008;

  // ---------------------------------------------------------------------------
  // Flood with a frame port limit and a frame size range
  // ---------------------------------------------------------------------------
  // The limit is written and read back before the flood of flood_preempt,
  // and a value above 10 must read back as 10. With least_copies set, every
  // port must have sent at least that many flood copies by the end.
  class arn_test_flood_read extends arn_test_flood_preempt;
    int limit;
    int least_copies;

    function new(arn_tb_env test_env, bit with_preemption, int frame_port_limit);
      super.new(test_env, with_preemption);
      limit        = frame_port_limit;
      least_copies = 0;
    endfunction

    task set_limit();
      logic [31:0] value;
      int          expected;
      expected = limit > FRAME_PORT_MAX ? FRAME_PORT_MAX : limit;
      env.write(BM_FRAME_PORT_LIMIT, 32'(limit));
      env.read(BM_FRAME_PORT_LIMIT, value);
      $display("FRAME_PORT_LIMIT written %0d, reads %0d", limit, value);
      check(value == 32'(expected), $sformatf(
            "FRAME_PORT_LIMIT written %0d reads %0d, expected %0d", limit, value, expected));
    endtask

    // Flood copies that each port sent
    function void check_starts();
      int sent[NUM_PORTS] = '{default: 0};
      foreach (flood[i]) begin
        longint id;
        id = longint'(flood[i].id);
        if (!ledger.delivered.exists(id)) continue;
        for (int p = 0; p < NUM_PORTS; p++) sent[p] += int'(ledger.delivered[id][p]);
      end
      $display("flood copies sent per port: %p", sent);
      foreach (sent[p]) begin
        check(sent[p] >= least_copies, $sformatf(
              "port %0d sent %0d flood copies, fewer than %0d", p, sent[p], least_copies));
      end
    endfunction

    virtual task run();
      if (limit > 0) set_limit();
      super.run();
      if (least_copies > 0) check_starts();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Flood with a low transmit threshold on every port
  // ---------------------------------------------------------------------------
  // Every port takes a TX_THRESHOLD of lowest to highest before the set-up of
  // flood_preempt, then receives frames_per_port frames. One port always
  // takes lowest, and with a lowest of 0 another port takes 1. The frame
  // count of flood_preempt is fixed at 18, so the flood and its accounting
  // are sized here.
  class arn_test_flood_threshold extends arn_test_flood_read;
    int frames;
    int lowest;
    int highest;
    int threshold[NUM_PORTS];

    function new(arn_tb_env test_env, int frames_per_port, int lowest_words, int highest_words);
      super.new(test_env, 1, 0);
      frames  = frames_per_port;
      lowest  = lowest_words;
      highest = highest_words;
    endfunction

    function logic [23:0] mac_register(int port, logic [23:0] offset);
      return arn_tb_env_pkg::MAC_BASE + 24'(port) * PORT_STRIDE + offset;
    endfunction

    // The port domain takes a new threshold only while TX_ENABLE is clear
    task set_thresholds();
      int first;
      int second;
      foreach (threshold[p]) threshold[p] = $urandom_range(lowest, highest);
      first = $urandom_range(0, NUM_PORTS - 1);
      threshold[first] = lowest;
      if (lowest == 0) begin
        second = (first + 1 + $urandom_range(0, NUM_PORTS - 2)) % NUM_PORTS;
        threshold[second] = 1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [31:0] value;
        env.write(mac_register(p, MAC_CONTROL), 32'h1);
        env.write(mac_register(p, MAC_TX_THRESHOLD), 32'(threshold[p]));
        env.write(mac_register(p, MAC_CONTROL), 32'h3);
        env.read(mac_register(p, MAC_TX_THRESHOLD), value);
        check(value == 32'(threshold[p]), $sformatf("port %0d TX_THRESHOLD written %0d reads %0d",
                                                    p, threshold[p], value));
      end
      $display("flood: TX_THRESHOLD %p", threshold);
    endtask

    function void queue_frames();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < frames; i++) begin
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
    function void count_sums(const ref int values[$], input int count, input int top,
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

    // The checks of flood_preempt for frames_per_port frames a port
    task account_frames(longint kept_before[NUM_PORTS], longint lost_before[NUM_PORTS],
                        longint drops_before[NUM_DEST], longint underruns);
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
      top      = frames * NUM_DEST;
      reach    = new[NUM_PORTS * top + 1];
      reach[0] = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit     sums[];
        bit     next[];
        longint port_lost;
        port_lost   = lost[p] - lost_before[p];
        lost_total += port_lost;
        check(kept[p] - kept_before[p] == frames - port_lost, $sformatf(
              "port %0d: RX_FRAMES rose by %0d and %0d frames were lost at ingress, of %0d sent",
              p, kept[p] - kept_before[p], port_lost, frames));
        check(port_lost >= 0 && port_lost <= unseen[p].size(), $sformatf(
              "port %0d: %0d frames lost at ingress, only %0d had no copy delivered", p, port_lost,
              unseen[p].size()));
        if (port_lost < 0 || port_lost > unseen[p].size()) continue;
        count_sums(unseen[p], int'(port_lost), top, sums);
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
      $display("FIGURE %s: TX_THRESHOLD %0d to %0d, %0d frames, %0d copies expected, %0d delivered, %0d refused at admission, %0d frames lost at ingress, %0d underruns (make top-%s.%s)",
               env.name, lowest, highest, flood.size(), expected_total, delivered_total,
               refused_total, lost_total, underruns, build, env.name);
      rest = expected_total - delivered_total - refused_total;
      check(rest >= 0 && rest < reach.size() && reach[rest], $sformatf(
            "%0d copies missing, %0d refused at admission, and no choice of the %0d frames lost at ingress accounts for the other %0d",
            expected_total - delivered_total, refused_total, lost_total, rest));
    endtask

    virtual task run();
      longint kept_before[NUM_PORTS];
      longint lost_before[NUM_PORTS];
      longint drops_before[NUM_DEST];
      longint underruns;

      ledger = new(scoreboard);
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.drivers[p].listener  = ledger;
        env.monitors[p].listener = ledger;
      end
      env.cpu_master.listener = ledger;
      env.cpu_slave.listener  = ledger;
      env.cpu_slave.ready_percent = 100;

      env.wait_cycles(100);
      set_thresholds();
      configure();
      learn_stations();

      read_ingress(kept_before, lost_before);
      read_refusals(drops_before);
      scoreboard.lossy      = 1;
      scoreboard.reorder_ps = FLOOD_REORDER_PS;
      queue_frames();
      env.drain(1_000_000);
      scoreboard.lossy      = 0;
      scoreboard.reorder_ps = arn_scoreboard::REORDER_DEFAULT_PS;

      // Underruns of the flood
      underruns = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [31:0] value;
        env.settings.read_mac(p, MAC_TX_UNDERRUNS, value);
        underruns += longint'(value[15:0]);
        check(value[15:0] == 0, $sformatf("port %0d at TX_THRESHOLD %0d: TX_UNDERRUNS is %0d", p,
                                          threshold[p], value[15:0]));
      end

      account_frames(kept_before, lost_before, drops_before, underruns);
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_read_test(string name, arn_tb_env env);
    arn_test_flood_read      flood;
    arn_test_flood_threshold threshold;
    case (name)
      "flood_limit_max": begin
        flood           = new(env, 0, 15);
        flood.pmac_zero = 1;
      end
      "flood_short", "flood_short_default": begin
        flood          = new(env, 1, name == "flood_short" ? 0 : 15);
        flood.smallest = 97;
        flood.largest  = 160;
      end
      "flood_limit_low": begin
        flood              = new(env, 1, 1);
        flood.least_copies = 4;
      end
      "flood_threshold_low": begin
        if (NUM_PORTS > 8) threshold = new(env, 18, 2, 3);
        else threshold = new(env, 26, 0, 3);
        return threshold;
      end
      default: return null;
    endcase
    return flood;
  endfunction

endpackage
