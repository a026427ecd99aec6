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
  // takes lowest, and with a lowest of 0 another port takes 1.
  class arn_test_flood_threshold extends arn_test_flood_read;
    int     lowest;
    int     highest;
    int     threshold[NUM_PORTS];
    longint underruns;

    function new(arn_tb_env test_env, int frames_per_port, int lowest_words, int highest_words);
      super.new(test_env, 1, 0);
      flood_frames = frames_per_port;
      lowest       = lowest_words;
      highest      = highest_words;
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

    virtual task configure();
      set_thresholds();
      super.configure();
    endtask

    virtual function string port_label(int port);
      return $sformatf("port %0d at TX_THRESHOLD %0d:", port, threshold[port]);
    endfunction

    virtual function string flood_figure(string counts);
      return $sformatf("TX_THRESHOLD %0d to %0d, %s, %0d underruns", lowest, highest, counts,
                       underruns);
    endfunction

    // Underruns are read ahead of the accounting so that its FIGURE line
    // can carry them
    virtual task check_flood(longint kept_before[NUM_PORTS], longint lost_before[NUM_PORTS],
                             longint drops_before[NUM_DEST]);
      read_underruns(underruns);
      account(kept_before, lost_before, drops_before);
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
