// =============================================================================
// arn_tb_stream_tests_pkg.sv : stream filtering and policing tests
// =============================================================================

package arn_tb_stream_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_ref_stream_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] PSFP_BASE              = 24'h07_0000;
  localparam logic [23:0] PSFP_GATE_INDEX        = PSFP_BASE + 24'h100;
  localparam logic [23:0] PSFP_GATE_CTRL         = PSFP_BASE + 24'h104;
  localparam logic [23:0] PSFP_GATE_LIST         = PSFP_BASE + 24'h108;
  localparam logic [23:0] PSFP_GATE_CYCLE_TIME   = PSFP_BASE + 24'h10C;
  localparam logic [23:0] PSFP_GATE_CYCLE_EXT    = PSFP_BASE + 24'h110;
  localparam logic [23:0] PSFP_GATE_BASE_NS      = PSFP_BASE + 24'h114;
  localparam logic [23:0] PSFP_GATE_BASE_SEC_LOW = PSFP_BASE + 24'h118;
  localparam logic [23:0] PSFP_GATE_BASE_SEC_HI  = PSFP_BASE + 24'h11C;
  localparam logic [23:0] PSFP_GATE_CMD          = PSFP_BASE + 24'h120;
  localparam logic [23:0] PSFP_GATE_OPER         = PSFP_BASE + 24'h124;
  localparam logic [23:0] PSFP_POOL_INDEX        = PSFP_BASE + 24'h200;
  localparam logic [23:0] PSFP_POOL_STATE        = PSFP_BASE + 24'h204;
  localparam logic [23:0] PSFP_POOL_INTERVAL     = PSFP_BASE + 24'h208;
  localparam logic [23:0] PSFP_POOL_CMD          = PSFP_BASE + 24'h20C;
  localparam logic [23:0] PSFP_METER_INDEX       = PSFP_BASE + 24'h300;
  localparam logic [23:0] PSFP_METER_CIR         = PSFP_BASE + 24'h304;
  localparam logic [23:0] PSFP_METER_CBS         = PSFP_BASE + 24'h308;
  localparam logic [23:0] PSFP_METER_EIR         = PSFP_BASE + 24'h30C;
  localparam logic [23:0] PSFP_METER_EBS         = PSFP_BASE + 24'h310;
  localparam logic [23:0] PSFP_METER_CTRL        = PSFP_BASE + 24'h314;
  localparam logic [23:0] PSFP_METER_CMD         = PSFP_BASE + 24'h318;
  localparam logic [23:0] PSFP_INVALID_RX_ENABLE = PSFP_BASE + 24'h600;
  localparam logic [23:0] PSFP_CLOSED_INVALID_RX = PSFP_BASE + 24'h680;
  localparam logic [23:0] PSFP_STREAM_BLOCKED    = PSFP_BASE + 24'h800;

  localparam logic [23:0] FWD_SID_MAC_LO         = FWD_BASE + 24'h400;
  localparam logic [23:0] FWD_SID_MAC_HI         = FWD_BASE + 24'h404;
  localparam logic [23:0] FWD_SID_HANDLE         = FWD_BASE + 24'h408;
  localparam logic [23:0] FWD_SID_CMD            = FWD_BASE + 24'h410;
  localparam logic [23:0] FWD_SID_REFUSED        = FWD_BASE + 24'h414;
  localparam logic [23:0] FWD_STREAM_COMMIT      = FWD_BASE + 24'h418;
  localparam logic [23:0] FWD_SF_INDEX           = FWD_BASE + 24'h500;
  localparam logic [23:0] FWD_SF_GATE            = FWD_BASE + 24'h504;
  localparam logic [23:0] FWD_SF_METER           = FWD_BASE + 24'h508;
  localparam logic [23:0] FWD_SF_SDU             = FWD_BASE + 24'h50C;
  localparam logic [23:0] FWD_SF_FRER            = FWD_BASE + 24'h510;
  localparam logic [23:0] FWD_SF_SPLIT           = FWD_BASE + 24'h514;
  localparam logic [23:0] FWD_SF_RTAG            = FWD_BASE + 24'h518;
  localparam logic [23:0] FWD_SF_CMD             = FWD_BASE + 24'h51C;

  localparam logic [23:0] FRER_BASE              = 24'h08_0000;
  localparam logic [23:0] FRER_RTAG_STRIP        = FRER_BASE + 24'h004;
  localparam logic [23:0] FRER_RCVY_INDEX        = FRER_BASE + 24'h010;
  localparam logic [23:0] FRER_RCVY_CONFIG       = FRER_BASE + 24'h014;
  localparam logic [23:0] FRER_RCVY_RESET_PERIOD = FRER_BASE + 24'h018;
  localparam logic [23:0] FRER_RCVY_COMMAND      = FRER_BASE + 24'h02C;
  localparam logic [23:0] FRER_RCVY_STATE        = FRER_BASE + 24'h030;
  localparam logic [23:0] FRER_SEQGEN_INDEX      = FRER_BASE + 24'h040;
  localparam logic [23:0] FRER_SEQGEN_VALUE      = FRER_BASE + 24'h044;
  localparam logic [23:0] FRER_SEQGEN_COMMAND    = FRER_BASE + 24'h048;

  localparam logic [23:0] SCH_CLASS_MODE         = 24'h000;
  localparam logic [23:0] SCH_IDLE_SLOPE         = 24'h040;

  localparam int          STAT_RX_FILTER         = 12;
  localparam int          STAT_RX_SDU            = 13;
  localparam int          STAT_STREAM_BASE       = 32'h8000;
  localparam int          STAT_FRER_BASE         = 32'h4000;

  localparam real         CORE_PERIOD_PS         = 2222.222;

  // ---------------------------------------------------------------------------
  // Start lanes seen at the receive pins
  // ---------------------------------------------------------------------------
  class arn_lane_recorder extends arn_listener;
    longint start_ps[NUM_PORTS][$];
    int     lane[NUM_PORTS][$];

    virtual function void ingress_done(arn_frame item);
    endfunction

    virtual function void egress_frame(arn_observed item);
      start_ps[item.port].push_back(item.start_ps);
      lane[item.port].push_back(item.start_lane);
    endfunction

    // Lane of the frame that started on a port within one word of a time,
    // -1 when none did
    function int lane_at(int port, longint time_ps);
      foreach (start_ps[port][i]) begin
        if (start_ps[port][i] >= time_ps - 100 && start_ps[port][i] <= time_ps + 6500) begin
          return lane[port][i];
        end
      end
      return -1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard with stream identification and policing
  // ---------------------------------------------------------------------------
  class arn_stream_scoreboard extends arn_scoreboard;
    arn_ref_stream streams;

    // Frames of each stream handle, and those the model left undecided
    arn_frame      stream_frames[int][$];
    int            stream_of[int unsigned];
    longint        dropped[int];
    longint        undecided_frames[int];

    // R-tag numbers of the copies that leave each port with one, in order
    int            rtag_numbers[NUM_PORTS][$];

    // Meter colour of every metered frame that passed, by frame id
    meter_color_e  color_of[int unsigned];

    // Trapped frames whose ingress timestamps place the PTP time, by frame
    // id, and each stamp less its timestamp point at the pins
    arn_frame      stamp_frames[int unsigned];
    longint        stamp_offsets[$];
    int            stamp_ports[$];
    arn_frame      stamped[$];
    longint        stamp_values_ps[$];

    // Stream copies to these ports may be refused at admission
    bit            lossy_egress[NUM_DEST];

    // Copies expected on each port and class
    longint        pushed[NUM_DEST][NUM_CLASSES];

    // Copies with an R-tag that left the recorded ports, FCS removed
    bit            record_rtag[NUM_DEST];
    byte unsigned  rtag_copies[NUM_DEST][$][$];

    function new(arn_ref_model ref_model, arn_ref_stream stream_model);
      super.new(ref_model);
      streams = stream_model;
    endfunction

    virtual function void ingress_done(arn_frame item);
      if (ignore_ingress[item.ingress_port]) return;
      count_pushed(item);
    endfunction

    // Copies added by one frame, per port and class
    function void count_pushed(arn_frame item);
      int earlier[NUM_DEST][NUM_CLASSES];
      foreach (expected[p, c]) earlier[p][c] = expected[p][c].size();
      stream_ingress(item);
      foreach (expected[p, c]) begin
        if (expected[p][c].size() > earlier[p][c]) pushed[p][c] += expected[p][c].size() - earlier[p][c];
      end
    endfunction

    function void stream_ingress(arn_frame item);
      arn_copy         copies[$];
      verdict_e        verdict;
      stream_verdict_e stream_verdict;
      int              vid;
      bit              dei;
      int              handle;
      bit              ipv_valid;
      int              ipv;
      bit              undecided;

      // VID after the PVID substitution, as forwarding keys the stream
      if (item.is_tagged()) begin
        vid = {item.data[14][3:0], item.data[15]};
        dei = item.data[14][4];
        if (vid == 0) vid = model.pvid[item.ingress_port];
      end else begin
        vid = model.pvid[item.ingress_port];
        dei = 0;
      end
      handle = streams.lookup(item, vid);
      if (handle < 0) begin
        super.ingress_done(item);
        return;
      end

      ingress_frames[item.ingress_port]++;
      verdict = model.forward(item, item.error, copies);
      verdicts[verdict]++;
      if (verdict != VERDICT_FORWARD) return;

      stream_verdict = streams.check(handle, item, dei,
                                     longint'(real'(item.last_byte_ps) / CORE_PERIOD_PS),
                                     ipv_valid, ipv, undecided);
      stream_frames[handle].push_back(item);
      stream_of[item.id] = handle;
      if (stream_verdict != STREAM_PASS) begin
        dropped[handle]++;
        return;
      end
      if (undecided) undecided_frames[handle]++;
      if (!apply_frer(handle, item, vid, dei, copies)) begin
        dropped[handle]++;
        return;
      end

      // a yellow frame leaves drop eligible in every tag that is added or rewritten
      if (streams.last_metered) color_of[item.id] = streams.last_color;
      if (streams.last_metered && streams.last_color == METER_YELLOW) begin
        foreach (copies[i]) begin
          if (copies[i].egress_port != CPU_PORT && copies[i].edit_kind inside {1, 3}) begin
            copies[i].data[14] = copies[i].data[14] | 8'h10;
          end
        end
      end

      // the IPV replaces the priority in the ingress port's class table
      foreach (copies[i]) begin
        if (ipv_valid) copies[i].tclass = model.priority_class[item.ingress_port][ipv];
        copies[i].may_drop = undecided || (lossy && item.ingress_port != CPU_PORT) ||
                             lossy_port[item.ingress_port] ||
                             lossy_egress[copies[i].egress_port];
        expected[copies[i].egress_port][copies[i].tclass].push_back(copies[i]);
      end
    endfunction

    // Ingress timestamp of a trapped frame that the test placed, against
    // its timestamp point at the pins
    virtual function void egress_frame(arn_observed item);
      if (item.port == CPU_PORT && item.data.size() >= 18) begin
        int unsigned id;
        longint      stamp_ps;
        id = {item.data[14], item.data[15], item.data[16], item.data[17]};
        if (stamp_frames.exists(id)) begin
          stamp_ps = longint'(item.user.sec) * 64'd1_000_000_000_000 +
                     longint'(item.user.ns) * 1000;
          stamp_offsets.push_back(stamp_ps - streams.point_ps(stamp_frames[id]));
          stamp_ports.push_back(stamp_frames[id].ingress_port);
          stamped.push_back(stamp_frames[id]);
          stamp_values_ps.push_back(stamp_ps);
        end
      end
      if (item.port != CPU_PORT && record_rtag[item.port] && item.fcs_ok &&
          item.data.size() > 20 && {item.data[12], item.data[13]} == 16'hF1C1) begin
        byte unsigned data[$];
        data = item.data[0:item.data.size()-5];
        rtag_copies[item.port].push_back(data);
      end
      super.egress_frame(item);
    endfunction

    // Split, recovery, sequence generation and the R-tag of every copy.
    // Returns 0 for a frame that recovery eliminates.
    function bit apply_frer(int handle, arn_frame item, int vid, bit dei,
                            ref arn_copy copies[$]);
      arn_stream_filter  settings;
      bit [NUM_DEST-1:0] present;
      int                rtag_at;
      int                number;
      bit                assigned;
      int                prio;

      settings = streams.filter(handle);
      rtag_at  = streams.rtag_offset(item);
      number = rtag_at >= 0 ? item.get16(rtag_at + 4) : 0;
      prio     = item.is_tagged() ? int'(item.data[14][7:5]) :
                                    model.default_priority[item.ingress_port];

      // split copies of a forwarded frame, edited like the others
      present = '0;
      foreach (copies[i]) present[copies[i].egress_port] = 1'b1;
      if (settings.split_mask != '0 && !present[CPU_PORT] && copies.size() > 0) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          arn_copy copy;
          if (!settings.split_mask[p] || present[p] || p == item.ingress_port) continue;
          copy             = new();
          copy.source      = item;
          copy.egress_port = p;
          copy.tclass      = copies[0].tclass;
          copy.complete_ps = item.last_byte_ps;
          model.edit_copy(copy, item.is_tagged(), vid, prio, dei);
          copies.push_back(copy);
        end
      end

      if (settings.recovery >= 0) begin
        if (!streams.recoveries[settings.recovery].decide_at(
                rtag_at >= 0, number, longint'(real'(item.last_byte_ps) / CORE_PERIOD_PS))) begin
          return 0;
        end
      end
      assigned = rtag_at < 0 && settings.seqgen;
      if (assigned) number = streams.take_sequence(handle);

      foreach (copies[i]) begin
        int port;
        int out_at;
        bit carry;
        port = copies[i].egress_port;
        if (port == CPU_PORT) continue;
        out_at = copies[i].vlan_id() >= 0 ? 16 : 12;
        if (rtag_at >= 0) begin
          carry = settings.rtag_mask[port] || !streams.rtag_strip[port];
          if (!carry) begin
            repeat (6) copies[i].data.delete(out_at);
            while (copies[i].data.size() < 60) copies[i].data.push_back(8'h00);
          end else begin
            rtag_numbers[port].push_back(number);
          end
        end else if (assigned && settings.rtag_mask[port]) begin
          copies[i].data.insert(out_at, 8'(number));
          copies[i].data.insert(out_at, 8'(number >> 8));
          copies[i].data.insert(out_at, 8'h00);
          copies[i].data.insert(out_at, 8'h00);
          copies[i].data.insert(out_at, 8'hC1);
          copies[i].data.insert(out_at, 8'hF1);
          rtag_numbers[port].push_back(number);
        end
      end
      return 1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stream test base: table, filter, gate and meter settings
  // ---------------------------------------------------------------------------
  virtual class arn_tb_stream_test extends arn_tb_traffic_test;
    arn_ref_stream        streams;
    arn_stream_scoreboard stream_board;
    longint               meter_write_cycle[int];

    function new(arn_tb_env test_env, longint watchdog);
      super.new(test_env, watchdog);
      streams      = new();
      stream_board = new(env.model, streams);
      env.scoreboard = stream_board;
      scoreboard     = stream_board;
      foreach (env.drivers[p]) begin
        env.drivers[p].listener  = stream_board;
        env.monitors[p].listener = stream_board;
      end
      env.cpu_master.listener = stream_board;
      env.cpu_slave.listener  = stream_board;
    endfunction

    task insert_stream(int vid, logic [47:0] mac, int handle);
      logic [31:0] status;
      streams.insert(vid, mac, handle);
      env.write(FWD_SID_MAC_LO, mac[31:0]);
      env.write(FWD_SID_MAC_HI, {4'h0, 12'(vid), mac[47:32]});
      env.write(FWD_SID_HANDLE, handle);
      env.write(FWD_SID_CMD, 1);
      env.settings.wait_command(FWD_SID_CMD, "stream identification");
      env.read(FWD_SID_CMD, status);
      check(!status[3], $sformatf("insert of stream %0d refused as full", handle));
    endtask

    task set_filter(int handle, int gate, int meter, int max_sdu, bit block_oversize,
                    int recovery = -1, bit seqgen = 0, bit [NUM_DEST-1:0] split_mask = '0,
                    bit [NUM_DEST-1:0] rtag_mask = '0);
      arn_stream_filter settings;
      logic [31:0]      frer_word;
      settings                = streams.filter(handle);
      settings.gate           = gate;
      settings.meter          = meter;
      settings.max_sdu        = max_sdu;
      settings.block_oversize = block_oversize;
      settings.recovery       = recovery;
      settings.seqgen         = seqgen;
      settings.split_mask     = split_mask;
      settings.rtag_mask      = rtag_mask;
      frer_word               = (32'(recovery >= 0) << 31) | (32'(seqgen) << 30) |
                                (recovery >= 0 ? 32'(recovery) : 32'h0);
      env.write(FWD_SF_INDEX, handle);
      env.write(FWD_SF_GATE, gate >= 0 ? (32'h8000_0000 | 32'(gate)) : 32'h0);
      env.write(FWD_SF_METER, meter >= 0 ? (32'h8000_0000 | 32'(meter)) : 32'h0);
      env.write(FWD_SF_SDU, (32'(block_oversize) << 31) | 32'(max_sdu));
      env.write(FWD_SF_FRER, frer_word);
      env.write(FWD_SF_SPLIT, 32'(split_mask));
      env.write(FWD_SF_RTAG, 32'(rtag_mask));
      env.write(FWD_SF_CMD, 2);
      env.settings.wait_command(FWD_SF_CMD, "stream filter");
    endtask

    task read_frer(int function_index, int k, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      env.write(STATS_INDEX, STAT_FRER_BASE + function_index * 8 + k);
      env.read(STATS_VALUE_LOW, low);
      env.read(STATS_VALUE_HIGH, high);
      value = {high, low};
    endtask

    // Eight recovery counters of one function against the model
    task compare_frer_counters(int function_index);
      string names[8] = '{"OUT_OF_ORDER", "PASSED", "DISCARDED", "LOST", "TAGLESS", "RESETS",
                          "LATENT_RESETS", "ROGUE"};
      for (int k = 0; k < 8; k++) begin
        longint value;
        longint expected;
        read_frer(function_index, k, value);
        expected = streams.recoveries[function_index].counters[k];
        check(value == expected, $sformatf("FRER function %0d counter %s is %0d, model %0d",
                                           function_index, names[k], value, expected));
      end
    endtask

    // Recovery settings of one function, vector algorithm
    task set_recovery(int function_index, int history, longint reset_period);
      env.write(FRER_RCVY_INDEX, function_index);
      env.write(FRER_RCVY_CONFIG, 32'(history) << 8);
      env.write(FRER_RCVY_RESET_PERIOD, 32'(reset_period));
      env.write(FRER_RCVY_COMMAND, 1);
      streams.recoveries[function_index].history_length = history;
      streams.recoveries[function_index].reset_period   = reset_period;
    endtask

    // Tagged frame with an R-tag after the VLAN tag
    function arn_frame rtag_stream_frame(int port, logic [47:0] dest, int size, int number,
                                         int pcp = 0);
      arn_frame item;
      item = build_frame(dest, station(port, 0), size - 6, 1, pcp);
      item.data.insert(16, 8'(number));
      item.data.insert(16, 8'(number >> 8));
      item.data.insert(16, 8'h00);
      item.data.insert(16, 8'h00);
      item.data.insert(16, 8'hC1);
      item.data.insert(16, 8'hF1);
      item.ingress_port = port;
      return item;
    endfunction

    // Swaps the banks and waits for the shadow copy
    task commit_streams();
      logic [31:0] status;
      logic [31:0] previous;
      env.read(FWD_STREAM_COMMIT, previous);
      env.write(FWD_STREAM_COMMIT, 1);
      for (int i = 0; i < 4 * NUM_STREAMS + 200; i++) begin
        env.read(FWD_STREAM_COMMIT, status);
        if (!status[0]) break;
      end
      check(!status[0], "stream table commit still busy");
      check(status[1] != previous[1], "stream table commit did not swap the banks");
    endtask

    task set_meter(int meter, longint cir, longint cbs, longint eir, longint ebs,
                   bit coupling, bit color_aware, bit drop_on_yellow, bit mark_red_enable,
                   bit timed = 0);
      arn_stream_meter state;
      logic [31:0]     status;
      state                 = streams.meters[meter];
      state.cir             = cir;
      state.cbs             = cbs;
      state.eir             = eir;
      state.ebs             = ebs;
      state.coupling        = coupling;
      state.color_aware     = color_aware;
      state.drop_on_yellow  = drop_on_yellow;
      state.mark_red_enable = mark_red_enable;
      state.timed           = timed;
      env.write(PSFP_METER_INDEX, meter);
      env.write(PSFP_METER_CIR, 32'(cir));
      env.write(PSFP_METER_CBS, 32'(cbs));
      env.write(PSFP_METER_EIR, 32'(eir));
      env.write(PSFP_METER_EBS, 32'(ebs));
      env.write(PSFP_METER_CTRL, {28'h0, mark_red_enable, drop_on_yellow, color_aware,
                                  coupling});
      env.write(PSFP_METER_CMD, 2);
      for (int i = 0; i < 50; i++) begin
        env.read(PSFP_METER_CMD, status);
        if (!status[0] && status[1]) break;
      end
      check(!status[0] && status[1], $sformatf("meter %0d write not done", meter));
      meter_write_cycle[meter] = env.cycles();
      state.load(env.cycles());
    endtask

    // PTP time now, from the time base
    task read_time(output longint seconds, output longint nanoseconds);
      logic [31:0] high;
      logic [31:0] low;
      logic [31:0] ns;
      env.read(TB_TIME_SEC_HIGH, high);
      env.read(TB_TIME_SEC_LOW, low);
      env.read(TB_TIME_NS, ns);
      seconds     = {high[15:0], low};
      nanoseconds = ns[29:0];
    endtask

    // Administrative state of a gate with an empty list, taking effect at a
    // base time 20 us ahead
    task set_gate_state(int gate, bit open, bit ipv_valid, int ipv);
      logic [31:0] status;
      logic [31:0] oper;
      longint      seconds;
      longint      nanoseconds;
      env.write(PSFP_GATE_INDEX, gate);
      env.write(PSFP_GATE_CTRL, (32'(ipv) << 2) | (32'(ipv_valid) << 1) | 32'(open));
      env.write(PSFP_GATE_LIST, 32'h0);
      env.write(PSFP_GATE_CYCLE_TIME, 100_000);
      env.write(PSFP_GATE_CYCLE_EXT, 0);
      read_time(seconds, nanoseconds);
      nanoseconds += 20_000;
      if (nanoseconds >= 1_000_000_000) begin
        nanoseconds -= 1_000_000_000;
        seconds++;
      end
      env.write(PSFP_GATE_BASE_NS, 32'(nanoseconds));
      env.write(PSFP_GATE_BASE_SEC_LOW, seconds[31:0]);
      env.write(PSFP_GATE_BASE_SEC_HI, 32'(seconds[47:32]));
      env.write(PSFP_GATE_CMD, 2);
      wait_gate_command(status);
      env.write(PSFP_GATE_CMD, 3);
      wait_gate_command(status);
      check(!status[2], $sformatf("commit of gate %0d refused", gate));
      env.write(PSFP_GATE_CMD, 1);
      wait_gate_command(status);
      env.read(PSFP_GATE_OPER, oper);
      check(oper[8], $sformatf("gate %0d shows no pending change after its commit (GATE_OPER %03h)",
                               gate, oper[8:0]));

      // the change happens at the base time
      do begin
        longint now_seconds;
        longint now_ns;
        env.wait_cycles(200);
        read_time(now_seconds, now_ns);
        if (now_seconds > seconds || (now_seconds == seconds && now_ns > nanoseconds + 2000)) break;
      end while (1);
      env.write(PSFP_GATE_CMD, 1);
      wait_gate_command(status);
      env.read(PSFP_GATE_OPER, oper);
      check(!oper[8], $sformatf("gate %0d change still pending 2 us after its base time", gate));
      check(oper[4:0] == {3'(ipv), ipv_valid, open},
            $sformatf("gate %0d operational state %02h, expected %02h", gate, oper[4:0],
                      {3'(ipv), ipv_valid, open}));
      streams.gates[gate].open      = open;
      streams.gates[gate].ipv_valid = ipv_valid;
      streams.gates[gate].ipv       = ipv;
    endtask

    task wait_gate_command(output logic [31:0] status);
      for (int i = 0; i < 100; i++) begin
        env.read(PSFP_GATE_CMD, status);
        if (!status[0] && status[1]) return;
      end
      env.error("gate command still busy");
    endtask

    // Credit-based class of one egress port, rate in Mb/s
    task set_credit_class(int port, int tclass, int rate_mbps);
      logic [23:0] base;
      logic [31:0] mode;
      base = SCH_BASE + 24'(port) * PORT_STRIDE;
      env.read(base + SCH_CLASS_MODE, mode);
      mode[2*tclass+:2] = 2'd1;
      env.write(base + SCH_IDLE_SLOPE + 24'(4 * tclass),
                32'(longint'(real'(rate_mbps) * 1.0e6 / 450.0e6 * 65536.0)));
      env.write(base + SCH_CLASS_MODE, mode);
    endtask

    // Six counters of every handle used, and the drop counters of the ports
    task check_stream_counters();
      string names[6] = '{"MATCHING", "PASSING", "NOT_PASSING", "PASSING_SDU",
                          "NOT_PASSING_SDU", "RED"};
      foreach (streams.counted[handle]) begin
        for (int k = 0; k < 6; k++) begin
          longint value;
          longint expected;
          read_stream_counter(handle, k, value);
          expected = streams.counter(handle, stream_counter_e'(k));
          check(value == expected, $sformatf("stream %0d counter %s is %0d, model %0d", handle,
                                             names[k], value, expected));
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.compare_counter(p, STAT_RX_FILTER, "RX_FILTER", streams.rx_filter[p]);
        env.compare_counter(p, STAT_RX_SDU, "RX_SDU", streams.rx_sdu[p]);
      end
    endtask

    task read_stream_counter(int handle, int k, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      env.write(STATS_INDEX, STAT_STREAM_BASE + handle * 8 + k);
      env.read(STATS_VALUE_LOW, low);
      env.read(STATS_VALUE_HIGH, high);
      value = {high, low};
    endtask

    // Station addresses of the stream destinations as static FDB entries, so
    // that no stream depends on learning
    task static_stations(int port, int first, int last);
      for (int index = first; index <= last; index++) begin
        env.settings.add_static(1, station(port, index), port);
      end
    endtask

    // Frame of a stream at a given time
    function arn_frame stream_frame(int port, logic [47:0] dest, int size, int pcp,
                                    longint ready_ps, int gap = 12);
      arn_frame item;
      item              = build_frame(dest, station(port, 0), size, 1, pcp);
      item.ingress_port = port;
      item.ready_ps     = ready_ps;
      item.gap_bytes    = gap;
      return item;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // psfp_meters: meter colours, maximum SDU and blocking, gate states with
  // IPV and GateClosedDueToInvalidRx, a commit under traffic, counters
  // ---------------------------------------------------------------------------
  class arn_test_psfp_meters extends arn_tb_stream_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
    endfunction

    // Back-to-back frames of one stream from port 0 to a station of port 1
    task burst(int index, int count, int smallest, int largest, int pcp = 0);
      for (int i = 0; i < count; i++) begin
        env.send(stream_frame(0, station(1, index), $urandom_range(smallest, largest), pcp,
                              $time));
      end
      env.drain();
    endtask

    task check_bits(logic [23:0] address, int bit_index, bit expected, string what);
      logic [31:0] value;
      env.read(address + 24'(4 * (bit_index / 32)), value);
      check(value[bit_index % 32] == expected,
            $sformatf("%s reads %0d, expected %0d", what, value[bit_index % 32], expected));
    endtask

    virtual task run();
      int          last;
      logic [31:0] refused;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(1, 1, 10);
      last = NUM_STREAMS - 1;

      // Streams at both ends of the handle range and between
      insert_stream(1, station(1, 1), 0);
      set_filter(0, -1, 3, 0, 0);
      set_meter(3, 0, $urandom_range(3000, 20000), 0, $urandom_range(2000, 10000), 0, 0, 0, 0);
      insert_stream(1, station(1, 2), last);
      set_filter(last, -1, 511, 0, 0);
      set_meter(511, 0, $urandom_range(2000, 6000), 0, $urandom_range(2000, 6000), 0, 0, 1, 1);
      insert_stream(1, station(1, 3), 5);
      set_filter(5, -1, -1, 500, 0);
      insert_stream(1, station(1, 4), 6);
      set_filter(6, -1, -1, 300, 1);
      insert_stream(1, station(1, 5), 9);
      set_filter(9, 10, -1, 0, 0);
      insert_stream(1, station(1, 6), 10);
      set_filter(10, 11, -1, 0, 0);
      insert_stream(1, station(1, 7), 12);
      set_filter(12, 255, -1, 0, 0);
      // two keys with one handle
      insert_stream(1, station(1, 8), last - 1);
      insert_stream(1, station(1, 9), last - 1);
      set_filter(last - 1, -1, -1, 1000, 0);
      commit_streams();
      env.read(FWD_SID_REFUSED, refused);
      check(refused == 0, $sformatf("SID_REFUSED is %0d", refused));

      // gates without a list hold their administrative state
      set_gate_state(10, 0, 0, 0);
      set_gate_state(11, 1, 1, 2);
      set_gate_state(255, 0, 0, 0);
      env.write(PSFP_INVALID_RX_ENABLE + 24'(4 * (255 / 32)), 32'h1 << (255 % 32));
      streams.gates[255].invalid_rx_enable = 1;

      // meters: green, then yellow, then red with no rate
      burst(1, 40, 64, 1518);
      burst(2, 20, 64, 1518);
      $display("psfp_meters: meter 3 %0d green %0d yellow %0d red, meter 511 %0d green %0d yellow %0d red",
               streams.color_count(3, METER_GREEN), streams.color_count(3, METER_YELLOW),
               streams.color_count(3, METER_RED), streams.color_count(511, METER_GREEN),
               streams.color_count(511, METER_YELLOW), streams.color_count(511, METER_RED));
      check(streams.color_count(3, METER_GREEN) > 0 && streams.color_count(3, METER_YELLOW) > 0 &&
            streams.color_count(3, METER_RED) > 0, "meter 3 did not see all three colours");
      check_bits(PSFP_BASE + 24'h400, 511, streams.meters[511].mark_red, "MarkAllFramesRed of meter 511");

      // MarkAllFramesRed is cleared by a meter write, which fills the buckets
      set_meter(511, 0, 4000, 0, 4000, 0, 0, 1, 1);
      burst(2, 8, 64, 1518);

      // maximum SDU without blocking, and with blocking until cleared
      burst(3, 20, 64, 1000);
      burst(4, 6, 64, 300);
      burst(4, 1, 400, 600);
      burst(4, 4, 64, 300);
      check_bits(PSFP_STREAM_BLOCKED, 6, 1, "STREAM_BLOCKED of handle 6");
      env.write(PSFP_STREAM_BLOCKED, 32'h1 << 6);
      streams.blocked[6] = 0;
      check_bits(PSFP_STREAM_BLOCKED, 6, 0, "STREAM_BLOCKED of handle 6 after the clear");
      burst(4, 4, 64, 300);
      burst(8, 6, 64, 1518);
      burst(9, 6, 64, 1518);

      // closed gate, and an open gate whose IPV sets the class
      burst(5, 5, 64, 1518);
      burst(6, 10, 64, 1518, 6);

      // GateClosedDueToInvalidRx latches at the drop and holds the gate closed
      check_bits(PSFP_CLOSED_INVALID_RX, 255, 0, "CLOSED_INVALID_RX of gate 255 before");
      burst(7, 1, 64, 200);
      check_bits(PSFP_CLOSED_INVALID_RX, 255, 1, "CLOSED_INVALID_RX of gate 255");
      set_gate_state(255, 1, 0, 0);
      burst(7, 3, 64, 200);
      env.write(PSFP_CLOSED_INVALID_RX + 24'(4 * (255 / 32)), 32'h1 << (255 % 32));
      streams.gates[255].closed_invalid_rx = 0;
      check_bits(PSFP_CLOSED_INVALID_RX, 255, 0, "CLOSED_INVALID_RX of gate 255 after the clear");
      burst(7, 3, 64, 200);

      // a new stream committed while stream 0 runs: frames before the commit
      // are not identified, frames after it are
      set_meter(3, 0, 30000, 0, 0, 0, 0, 0, 0);
      burst(10, 4, 600, 1000);
      insert_stream(1, station(1, 10), 40);
      set_filter(40, -1, -1, 500, 0);
      fork
        begin
          for (int i = 0; i < 30; i++) begin
            env.send(stream_frame(0, station(1, 1), 64, 0, $time));
            env.wait_cycles(40);
          end
        end
        begin
          env.wait_cycles(300);
          commit_streams();
        end
      join
      env.drain();
      burst(10, 4, 600, 1000);

      scoreboard.final_check();
      check_stream_counters();
      env.compare_counter(1, STAT_TX_CLASS_FRAMES + 2, "TX_CLASS_FRAMES class 2",
                          model.tclass_tx[1][2]);
      env.compare_counter(1, STAT_TX_CLASS_FRAMES + 6, "TX_CLASS_FRAMES class 6",
                          model.tclass_tx[1][6]);
      check(model.tclass_tx[1][2] == 10, $sformatf("%0d frames left in class 2 by IPV",
                                                   model.tclass_tx[1][2]));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // frer: sequence generation with split and R-tag insertion, recovery of
  // duplicates from two ports with loss, reordering and rogue numbers, R-tag
  // strip and keep at egress, counters
  // ---------------------------------------------------------------------------
  class arn_test_frer extends arn_tb_stream_test;
    localparam int FUNCTION = 7;
    localparam int HISTORY  = 8;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
    endfunction

    // Tagged frame with an R-tag after the VLAN tag
    function arn_frame tagged_frame(int port, logic [47:0] dest, int size, int number,
                                    longint ready_ps);
      arn_frame item;
      item = build_frame(dest, station(port, 0), size - 6, 1, 0);
      item.data.insert(16, 8'(number));
      item.data.insert(16, 8'(number >> 8));
      item.data.insert(16, 8'h00);
      item.data.insert(16, 8'h00);
      item.data.insert(16, 8'hC1);
      item.data.insert(16, 8'hF1);
      item.ingress_port = port;
      item.ready_ps     = ready_ps;
      return item;
    endfunction

    // One number sent on ports 4 and 5 at once, the same bytes on both
    task send_pair(int number, int size);
      arn_frame first;
      arn_frame second;
      first  = tagged_frame(4, station(6, 1), size, number, $time);
      second = first.copy();
      second.ingress_port = 5;
      second.ready_ps     = first.ready_ps;
      env.send(first);
      env.send(second);
    endtask

    task read_frer_counter(int function_index, int k, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      env.write(STATS_INDEX, STAT_FRER_BASE + function_index * 8 + k);
      env.read(STATS_VALUE_LOW, low);
      env.read(STATS_VALUE_HIGH, high);
      value = {high, low};
    endtask

    task check_frer_counters(int function_index);
      string names[8] = '{"OUT_OF_ORDER", "PASSED", "DISCARDED", "LOST", "TAGLESS", "RESETS",
                          "LATENT_RESETS", "ROGUE"};
      for (int k = 0; k < 8; k++) begin
        longint value;
        longint expected;
        read_frer_counter(function_index, k, value);
        expected = streams.recoveries[function_index].counters[k];
        check(value == expected, $sformatf("FRER function %0d counter %s is %0d, model %0d",
                                           function_index, names[k], value, expected));
      end
    endtask

    // R-tag numbers at the pins, decoded by tshark against the model
    function void check_rtags();
      string path;
      int    fd;
      int    status;
      path = {env.out_dir, "/rtag_expected.txt"};
      fd   = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      for (int p = 0; p < NUM_PORTS; p++) begin
        $fwrite(fd, "port %0d", p);
        foreach (stream_board.rtag_numbers[p][i]) begin
          $fwrite(fd, " %0d", stream_board.rtag_numbers[p][i]);
        end
        $fwrite(fd, "\n");
        $fflush(env.monitors[p].pcap.fd);
      end
      $fclose(fd);
      status = $system({"python3 dv/scripts/check_rtag.py ", env.out_dir});
      check(status == 0, "tshark decode of the R-tags failed");
    endfunction

    virtual task run();
      bit [NUM_DEST-1:0] split;
      bit [NUM_DEST-1:0] rtag;
      bit [NUM_DEST-1:0] strip;
      logic [31:0]       value;
      int                order[$];

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(1, 1, 1);
      static_stations(6, 1, 1);

      // generation, split to ports 2 and 3, R-tag on ports 1 and 2
      split = '0;
      split[2] = 1'b1;
      split[3] = 1'b1;
      rtag  = '0;
      rtag[1] = 1'b1;
      rtag[2] = 1'b1;
      insert_stream(1, station(1, 1), 20);
      set_filter(20, -1, -1, 0, 0, -1, 1, split, rtag);

      // recovery, stripped on port 6 and kept on the split port 7
      split = '0;
      split[7] = 1'b1;
      rtag  = '0;
      rtag[7] = 1'b1;
      insert_stream(1, station(6, 1), 21);
      set_filter(21, -1, -1, 0, 0, FUNCTION, 0, split, rtag);
      commit_streams();

      strip    = '0;
      strip[6] = 1'b1;
      strip[7] = 1'b1;
      streams.rtag_strip = strip;
      env.write(FRER_RTAG_STRIP, 32'(strip));
      env.write(FRER_RCVY_INDEX, FUNCTION);
      env.write(FRER_RCVY_CONFIG, 32'(HISTORY) << 8);
      env.write(FRER_RCVY_RESET_PERIOD, 0);
      env.write(FRER_RCVY_COMMAND, 1);
      streams.recoveries[FUNCTION].history_length = HISTORY;

      // numbers 0 to 29 from the generator, then the generator set to 65,530
      // so that it wraps
      for (int i = 0; i < 30; i++) begin
        env.send(stream_frame(0, station(1, 1), $urandom_range(100, 1518), 0, $time));
      end
      env.drain();
      env.write(FRER_SEQGEN_INDEX, 20);
      env.write(FRER_SEQGEN_COMMAND, 2);
      env.read(FRER_SEQGEN_VALUE, value);
      check(value[15:0] == 16'(streams.generators[20]),
            $sformatf("generator 20 reads %0d, model %0d", value[15:0], streams.generators[20]));
      env.write(FRER_SEQGEN_VALUE, 65530);
      env.write(FRER_SEQGEN_COMMAND, 1);
      streams.generators[20] = 65530;
      for (int i = 0; i < 12; i++) begin
        env.send(stream_frame(0, station(1, 1), $urandom_range(100, 400), 0, $time));
      end
      env.drain();

      // duplicates from two ports, numbers 10, 11 and 25 lost on both
      for (int n = 0; n < 40; n++) begin
        if (n inside {10, 11, 25}) continue;
        send_pair(n, $urandom_range(100, 600));
      end
      env.drain();

      // one port only, spaced out: reordered, repeated, lost and rogue
      order = '{40, 42, 41, 44, 43, 45, 45, 48, 47, 40, 60, 49, 53, 52, 50, 54};
      foreach (order[i]) begin
        env.send(tagged_frame(4, station(6, 1), $urandom_range(100, 300), order[i], $time));
        env.drain();
      end

      // a reset of the function takes any number again
      env.write(FRER_RCVY_INDEX, FUNCTION);
      env.write(FRER_RCVY_COMMAND, 3);
      streams.recoveries[FUNCTION].take_any = 1;
      streams.recoveries[FUNCTION].history  = '0;
      for (int n = 1000; n < 1010; n++) send_pair(n, $urandom_range(100, 600));
      env.drain();

      scoreboard.final_check();
      check_stream_counters();
      check_frer_counters(FUNCTION);
      check_rtags();
      $display("frer: function %0d passed %0d, discarded %0d, lost %0d, out of order %0d, rogue %0d",
               FUNCTION, streams.recoveries[FUNCTION].counters[FRER_PASSED],
               streams.recoveries[FUNCTION].counters[FRER_DISCARDED],
               streams.recoveries[FUNCTION].counters[FRER_LOST],
               streams.recoveries[FUNCTION].counters[FRER_OUT_OF_ORDER],
               streams.recoveries[FUNCTION].counters[FRER_ROGUE]);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stream_fill: NUM_STREAMS keys inserted, handles at both ends of the range,
  // every stream identified by one frame
  // ---------------------------------------------------------------------------
  class arn_test_stream_fill extends arn_tb_stream_test;
    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000 + 400 * NUM_STREAMS);
    endfunction

    function logic [47:0] stream_mac(int handle);
      return {8'h02, 8'h55, 16'(handle), 16'($urandom)};
    endfunction

    // Insert whose refusal is read from the status that ends the command
    task insert_fast(logic [47:0] mac, int handle);
      logic [31:0] status;
      streams.insert(1, mac, handle);
      env.write(FWD_SID_MAC_LO, mac[31:0]);
      env.write(FWD_SID_MAC_HI, {4'h0, 12'd1, mac[47:32]});
      env.write(FWD_SID_HANDLE, handle);
      env.write(FWD_SID_CMD, 1);
      for (int i = 0; i < 200; i++) begin
        env.read(FWD_SID_CMD, status);
        if (!status[0] && status[1]) break;
      end
      check(!status[0] && status[1], $sformatf("insert of stream %0d still busy", handle));
      check(!status[3], $sformatf("insert of stream %0d refused as full", handle));
    endtask

    virtual task run();
      logic [47:0]       macs[NUM_STREAMS];
      logic [31:0]       refused;
      int                missing;
      string             build;
      bit [NUM_DEST-1:0] member;
      int                pauses;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);

      // The table is filled and read back without random bus pauses, which
      // would add several cycles to each of about ten accesses a stream.
      pauses             = env.axil.max_delay;
      env.axil.max_delay = 0;

      // every handle once, each with its own key
      for (int handle = 0; handle < NUM_STREAMS; handle++) begin
        macs[handle] = stream_mac(handle);
        insert_fast(macs[handle], handle);
      end
      env.read(FWD_SID_REFUSED, refused);
      check(refused == 0, $sformatf("%0d of %0d stream inserts refused", refused, NUM_STREAMS));
      commit_streams();

      // VLAN 1 narrowed to ports 0 and 1, so each unknown unicast floods to
      // the other port alone and the two ports send at once
      member    = '0;
      member[0] = 1'b1;
      member[1] = 1'b1;
      env.settings.set_vlan(1, member, '1, 1);

      // one frame per stream, flooded as an unknown unicast
      for (int handle = 0; handle < NUM_STREAMS; handle++) begin
        arn_frame item;
        int       port;
        port              = handle % 2;
        item              = build_frame(macs[handle], station(port, 0), 64, 1, 0);
        item.ingress_port = port;
        item.ready_ps     = $time;
        env.send(item);
      end
      env.drain();
      scoreboard.final_check();

      missing = 0;
      for (int handle = 0; handle < NUM_STREAMS; handle++) begin
        longint value;
        read_stream_counter(handle, STREAM_MATCHING, value);
        if (value != 1) begin
          missing++;
          if (missing <= 10) env.error($sformatf("stream %0d MATCHING is %0d, expected 1",
                                                 handle, value));
        end
      end
      env.axil.max_delay = pauses;
      build = "default";
      if (NUM_STREAMS == 256) build = "small";
      if (NUM_STREAMS == 4096) build = "large";
      $display("FIGURE stream_fill: %0d of %0d streams identified, %0d inserts refused (make top-%s.stream_fill)",
               NUM_STREAMS - missing, NUM_STREAMS, refused, build);
      check(missing == 0, $sformatf("%0d streams not identified", missing));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // psfp_meter_rates: colours at random rates and burst sizes against the
  // meter model, in each mode, with back-to-back frames of one meter
  // ---------------------------------------------------------------------------
  class arn_test_psfp_meter_rates extends arn_tb_stream_test;
    // Frame times are taken from the last byte at the pins. The meter update
    // follows by a fixed pipeline plus the receive crossing and the word
    // position of the terminate, which these slacks cover.
    localparam longint SLACK_CYCLES       = 8;
    localparam longint GROUP_SLACK_CYCLES = 16;
    localparam int     FRAMES_PER_CASE    = 32;
    localparam int     GROUP_ROUNDS       = 12;

    typedef struct {
      string name;
      bit    coupling;
      bit    color_aware;
      bit    drop_on_yellow;
      bit    mark_red_enable;
      bit    group;
    } meter_case_t;

    meter_case_t cases[$];
    int          meter_of[$];
    int          ports[3];

    function new(arn_tb_env test_env);
      super.new(test_env, 4_000_000);
    endfunction

    function longint rate(int mbps);
      return longint'(real'(mbps) * 1.0e6 / 8.0 / 450.0e6 * 16777216.0);
    endfunction

    function longint cycle_of(longint time_ps);
      return longint'(real'(time_ps) / CORE_PERIOD_PS);
    endfunction

    function int pick_size();
      int pick;
      pick = $urandom_range(0, 19);
      if (pick < 5) return 64;
      if (pick == 19) return $urandom_range(1519, 4000);
      return $urandom_range(65, 1518);
    endfunction

    // Tagged frame of a metered stream, VLAN 1, with the DEI given
    function arn_frame meter_frame(int port, int index, int size, bit dei);
      arn_frame item;
      item              = build_frame(station(1, index), station(0, 0), size, 1, 0);
      item.data[14]     = item.data[14] | (dei ? 8'h10 : 8'h00);
      item.ingress_port = port;
      return item;
    endfunction

    // Colour of a frame whose last byte falls between two times, taking
    // several frames at once on a copy of the meter. Red is refused when
    // the frames of a group would share it, because the port that takes the
    // red frame is not known.
    function bit plan(arn_stream_meter state, int size, bit dei, longint ready_ps, int copies);
      arn_stream_meter twin;
      longint          low;
      longint          high;
      twin = state.clone();
      low  = cycle_of(ready_ps + longint'(size + 8) * 800 - 6400);
      high = cycle_of(ready_ps + longint'(size + 8 + 40) * 800 + 6400);
      for (int i = 0; i < copies; i++) begin
        int color;
        color = twin.predict(size, dei, low, high);
        if (color < 0) return 0;
        if (copies > 1 && color == METER_RED) return 0;
        void'(twin.charge(size, dei, (low + high) / 2));
      end
      return 1;
    endfunction

    // Frames of one case from port 0, or identical frames from three ports
    // at once for a group, each planned so that the model decides its colour
    task run_case(int index, meter_case_t settings);
      arn_stream_meter state;
      int              meter;
      int              rounds;
      int              copies;

      meter  = meter_of[index];
      state  = streams.meters[meter];
      copies = settings.group ? 3 : 1;
      rounds = settings.group ? GROUP_ROUNDS : FRAMES_PER_CASE;
      for (int k = 0; k < rounds; k++) begin
        longint   ready_ps;
        int       pick;
        int       size;
        bit       dei;
        bit       decided;
        arn_frame items[3];

        pick     = $urandom_range(0, 99);
        ready_ps = $time;
        if (pick >= 92) ready_ps += longint'($urandom_range(2_000, 15_000)) * 1000;
        else if (pick >= 60) ready_ps += longint'($urandom_range(100, 2000)) * 1000;
        dei = settings.color_aware ? 1'($urandom_range(0, 1)) : 1'b0;

        decided = 0;
        for (int attempt = 0; attempt < 64 && !decided; attempt++) begin
          if (attempt == 32) ready_ps += 60_000_000;
          size    = pick_size();
          decided = plan(state, size, dei, ready_ps, copies);
        end
        if (!decided) env.error($sformatf("meter %0d: no frame size found whose colour is decided",
                                          meter));

        items[0]          = meter_frame(0, index + 1, size, dei);
        items[0].ready_ps = ready_ps;
        for (int i = 1; i < copies; i++) begin
          items[i]              = items[0].copy();
          items[i].ingress_port = ports[i];
          items[i].ready_ps     = ready_ps;
        end
        for (int i = 0; i < copies; i++) env.send(items[i]);
        for (int i = 0; i < copies; i++) begin
          while (!items[i].sent) env.wait_cycles(1);
        end
      end
      env.drain();
    endtask

    task check_mark_red(int meter, string when);
      logic [31:0] value;
      env.read(PSFP_BASE + 24'h400 + 24'(4 * (meter / 32)), value);
      check(value[meter % 32] == streams.meters[meter].mark_red,
            $sformatf("MarkAllFramesRed of meter %0d reads %0d %s, model %0d", meter,
                      value[meter % 32], when, streams.meters[meter].mark_red));
    endtask

    virtual task run();
      bit [NUM_DEST-1:0] member;
      bit [NUM_DEST-1:0] untagged;
      longint            totals[3];

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);

      // port 1 sends tagged, so the DEI of every passing frame is seen; ports
      // 2 and 3 repeat the frames of port 0 and must not move its station
      member   = '1;
      untagged = '1;
      untagged[1] = 1'b0;
      env.settings.set_vlan(1, member, untagged, 1);
      ports = '{0, 2, 3};
      env.settings.set_port(2, 1, 0, 0);
      env.settings.set_port(3, 1, 0, 0);

      cases.push_back('{"colour-blind",                0, 0, 0, 0, 0});
      cases.push_back('{"colour-blind, coupled",       1, 0, 0, 0, 0});
      cases.push_back('{"colour-aware",                0, 1, 0, 0, 0});
      cases.push_back('{"colour-aware, coupled",       1, 1, 0, 0, 0});
      cases.push_back('{"DropOnYellow",                0, 0, 1, 0, 0});
      cases.push_back('{"MarkAllFramesRedEnable",      0, 0, 0, 1, 0});
      cases.push_back('{"three ports back to back",    0, 0, 0, 0, 1});
      cases.push_back('{"three ports back to back, coupled", 1, 0, 0, 0, 1});

      // one stream and one meter per case, meters spread over the range
      foreach (cases[i]) begin
        int meter;
        meter = i == 0 ? 0 : i == cases.size() - 1 ? 511 : $urandom_range(64 * i, 64 * i + 63);
        meter_of.push_back(meter);
        static_stations(1, i + 1, i + 1);
        insert_stream(1, station(1, i + 1), 200 + i);
        set_filter(200 + i, -1, meter, 0, 0);
      end
      commit_streams();

      foreach (cases[i]) begin
        longint cir;
        longint eir;
        longint cbs;
        longint ebs;
        int     meter;
        meter = meter_of[i];
        cir   = rate($urandom_range(100, 2500));
        eir   = $urandom_range(0, 4) == 0 ? 0 : rate($urandom_range(50, 1500));
        cbs   = $urandom_range(1600, 12_000);
        ebs   = $urandom_range(1600, 12_000);
        set_meter(meter, cir, cbs, eir, ebs, cases[i].coupling, cases[i].color_aware,
                  cases[i].drop_on_yellow, cases[i].mark_red_enable, 1);
        streams.meters[meter].slack = cases[i].group ? GROUP_SLACK_CYCLES : SLACK_CYCLES;
        $display("psfp_meter_rates: case %0d (%s) meter %0d CIR %0d CBS %0d EIR %0d EBS %0d",
                 i, cases[i].name, meter, cir, cbs, eir, ebs);
        run_case(i, cases[i]);
        for (int extra = 0; extra < 3 && cases[i].mark_red_enable && !streams.meters[meter].mark_red;
             extra++) begin
          run_case(i, cases[i]);
        end
        check_mark_red(meter, "after the case");

        // MarkAllFramesRed cleared by software, then metering goes on
        if (cases[i].mark_red_enable) begin
          check(streams.meters[meter].mark_red, "MarkAllFramesRed was never set");
          env.write(PSFP_BASE + 24'h400 + 24'(4 * (meter / 32)), 32'h1 << (meter % 32));
          streams.meters[meter].mark_red = 0;
          check_mark_red(meter, "after the clear");
          run_case(i, cases[i]);
        end
      end

      scoreboard.final_check();
      check_stream_counters();

      // colours of each case: passing frames matched byte for byte with their
      // DEI at port 1, red from the stream counter
      totals = '{0, 0, 0};
      foreach (cases[i]) begin
        int       meter;
        int       handle;
        longint   seen[3];
        longint   model_count[3];
        longint   red_counter;
        arn_frame frames[$];
        meter  = meter_of[i];
        handle = 200 + i;
        seen   = '{0, 0, 0};
        if (stream_board.stream_frames.exists(handle)) frames = stream_board.stream_frames[handle];
        foreach (frames[k]) begin
          if (frames[k].egress_start_ps != 0 && stream_board.color_of.exists(frames[k].id)) begin
            seen[stream_board.color_of[frames[k].id]]++;
          end
        end
        for (int c = 0; c < 3; c++) begin
          model_count[c] = streams.color_count(meter, meter_color_e'(c));
          totals[c] += model_count[c];
        end
        read_stream_counter(handle, STREAM_RED, red_counter);
        $display("FIGURE psfp_meter_rates case %0d (%s): model %0d green %0d yellow %0d red, seen %0d green %0d yellow, RED counter %0d, %0d ambiguous (make top-default.psfp_meter_rates)",
                 i, cases[i].name, model_count[0], model_count[1], model_count[2], seen[0],
                 seen[1], red_counter, streams.meters[meter].ambiguous);
        check(streams.meters[meter].ambiguous == 0,
              $sformatf("meter %0d: %0d frames whose colour the frame times leave open", meter,
                        streams.meters[meter].ambiguous));
        check(seen[0] == model_count[0], $sformatf("meter %0d: %0d green frames seen, model %0d",
                                                   meter, seen[0], model_count[0]));
        check(seen[1] == (cases[i].drop_on_yellow ? 0 : model_count[1]),
              $sformatf("meter %0d: %0d yellow frames seen, model %0d", meter, seen[1],
                        model_count[1]));
        check(red_counter == model_count[2] + (cases[i].drop_on_yellow ? model_count[1] : 0),
              $sformatf("meter %0d: RED counter %0d, model %0d red and %0d yellow", meter,
                        red_counter, model_count[2], model_count[1]));
      end
      check(totals[0] > 0 && totals[1] > 0 && totals[2] > 0,
            $sformatf("the cases did not give every colour (%0d green, %0d yellow, %0d red)",
                      totals[0], totals[1], totals[2]));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // psfp_gate_lists: stream gates on their own lists, frames stamped on both
  // sides of every change and across a list swap, IPV classes and
  // GateClosedDueToInvalidRx
  // ---------------------------------------------------------------------------
  class arn_test_psfp_gate_lists extends arn_tb_stream_test;
    // Distance of a placed timestamp from its change
    localparam longint PLACE_NS      = 15;
    localparam int     STAMP_FRAMES  = 12;
    // Receive stamp spread allowed by the time base: +/- 1.11 ns of crossing
    // jitter and up to 1 ns from the dropped fraction
    localparam longint STAMP_SPREAD_PS = 3220;

    // Stamp error against the PTP time of the timestamp point at the reset
    // receive delay (Time Base, section 6.3)
    localparam real    STAMP_LOW_NS       = -1.58;
    localparam real    STAMP_HIGH_NS      = 1.64;
    localparam int     RESET_RX_DELAY     = 6;

    // Edge 0 of the time base is the third rising edge that samples
    // core_rst_n high (Time Base, section 2).
    localparam int     RESET_SYNC_STAGES  = 2;
    localparam longint CORE_HALF_FS       = 1_111_111;
    localparam real    RESET_INCREMENT_PS = 2222.22222225;

    longint offset_ps;
    int     placed[4];
    arn_lane_recorder lanes;

    function new(arn_tb_env test_env, longint watchdog = 2_000_000);
      super.new(test_env, watchdog);
      lanes = new();
      foreach (env.rx_monitors[p]) env.rx_monitors[p].listener = lanes;
    endfunction

    // PTP time and simulation time of the edge that a snapshot captured
    task snapshot(output real ptp_ps, output longint edge_ps);
      logic [31:0] word;
      longint      seconds;
      longint      nanoseconds;
      longint      fraction;
      longint      count;
      longint      edge_count;
      env.read(TB_TIME_SEC_HIGH, word);
      seconds = longint'(word[15:0]) << 32;
      env.read(TB_TIME_SEC_LOW, word);
      seconds |= longint'(word);
      env.read(TB_TIME_NS, word);
      nanoseconds = word[29:0];
      env.read(TB_TIME_FRAC, word);
      fraction = word;
      env.read(TB_CYCLE_LOW, word);
      count = word;
      env.read(TB_CYCLE_HIGH, word);
      count |= longint'(word[15:0]) << 32;
      edge_count = count + env.core_release_cycle + RESET_SYNC_STAGES + 1;
      edge_ps    = ((2 * edge_count - 1) * CORE_HALF_FS) / 1000;
      ptp_ps  = real'(seconds) * 1.0e12 + real'(nanoseconds) * 1000.0 +
                real'(fraction) * 1000.0 / 4294967296.0;
    endtask

    // PTP time at a simulation time, from a snapshot, with the reset increment
    function real ptp_at(real anchor_ps, longint edge_ps, longint time_ps);
      return anchor_ps + real'(time_ps - edge_ps) * RESET_INCREMENT_PS / (2.0 * CORE_HALF_FS / 1000.0);
    endfunction

    // PTP time of the receive pins from trapped frames, checked against a
    // snapshot of the time registers
    task measure_stamps(string name);
      real    anchor_ps;
      longint edge_ps;
      longint lowest;
      longint highest;
      real    worst_low;
      real    worst_high;
      int     first;
      first = stream_board.stamped.size();
      snapshot(anchor_ps, edge_ps);
      for (int i = 0; i < STAMP_FRAMES; i++) begin
        arn_frame item;
        int       port;
        port = i % 2 == 0 ? 0 : i % 4 == 1 ? 2 : 3;
        item = build_frame(48'h011B_1900_0000, station(port, 0), 64, -1, 0, 16'h88F7);
        item.ingress_port = port;
        item.start_lane   = (i / 4) % 2 == 0 ? 0 : 4;
        item.ready_ps     = $time + longint'($urandom_range(0, 6399));
        stream_board.stamp_frames[item.id] = item;
        env.send(item);
        env.wait_cycles($urandom_range(400, 900));
      end
      env.drain();
      check(stream_board.stamped.size() - first == STAMP_FRAMES,
            $sformatf("%0d of %0d trapped frames gave a timestamp",
                      stream_board.stamped.size() - first, STAMP_FRAMES));
      if (stream_board.stamped.size() == first) return;

      // spread of the stamps against their points
      lowest     = stream_board.stamp_offsets[first];
      highest    = lowest;
      worst_low  = 1.0e9;
      worst_high = -1.0e9;
      for (int i = first; i < stream_board.stamped.size(); i++) begin
        arn_frame    item;
        logic [31:0] delay;
        real         error_ns;
        real         low_ns;
        real         high_ns;
        longint      point;
        item  = stream_board.stamped[i];
        point = streams.point_ps(item);
        if (stream_board.stamp_offsets[i] < lowest) lowest = stream_board.stamp_offsets[i];
        if (stream_board.stamp_offsets[i] > highest) highest = stream_board.stamp_offsets[i];
        check(lanes.lane_at(item.ingress_port, item.start_ps) == item.start_lane,
              $sformatf("trapped frame %0d started in lane %0d, sent for lane %0d", item.id,
                        lanes.lane_at(item.ingress_port, item.start_ps), item.start_lane));

        // the stamp is the PTP time of its point within the stated accuracy
        env.read(TB_RX_DELAY + 24'(8 * item.ingress_port), delay);
        low_ns   = STAMP_LOW_NS + real'(RESET_RX_DELAY) - real'(delay[15:0]);
        high_ns  = STAMP_HIGH_NS + real'(RESET_RX_DELAY) - real'(delay[15:0]);
        error_ns = (real'(stream_board.stamp_values_ps[i]) - ptp_at(anchor_ps, edge_ps, point)) /
                   1000.0;
        if (error_ns < worst_low) worst_low = error_ns;
        if (error_ns > worst_high) worst_high = error_ns;
        $display("%s: trapped frame from port %0d lane %0d, stamp less point %0d ps, less snapshot time %.2f ns",
                 name, item.ingress_port, item.start_lane, stream_board.stamp_offsets[i],
                 error_ns);
        check(error_ns >= low_ns && error_ns <= high_ns,
              $sformatf("port %0d lane %0d stamp is %.2f ns from the snapshot time of its point, allowed %.2f to %.2f ns",
                        item.ingress_port, item.start_lane, error_ns, low_ns, high_ns));
      end
      offset_ps             = (lowest + highest) / 2;
      streams.stamp_low_ps  = lowest - 1000;
      streams.stamp_high_ps = highest + 1000;
      $display("FIGURE %s: receive timestamps less their points spread over %0d ps on %0d trapped frames, %.2f to %.2f ns from the snapshot time (make top-default.%s)",
               name, highest - lowest, STAMP_FRAMES, worst_low, worst_high, name);
      check(highest - lowest <= STAMP_SPREAD_PS,
            $sformatf("receive timestamps spread over %0d ps", highest - lowest));
    endtask

    // Every placed stream frame started in the lane its stamp was placed for
    function void check_lanes();
      int wrong;
      wrong = 0;
      foreach (stream_board.stream_frames[handle]) begin
        foreach (stream_board.stream_frames[handle][i]) begin
          arn_frame item;
          item = stream_board.stream_frames[handle][i];
          if (lanes.lane_at(item.ingress_port, item.start_ps) != item.start_lane) wrong++;
        end
      end
      check(wrong == 0, $sformatf("%0d stream frames started in another lane than placed", wrong));
    endfunction

    task wait_pool_command();
      logic [31:0] status;
      for (int i = 0; i < 100; i++) begin
        env.read(PSFP_POOL_CMD, status);
        if (!status[0] && status[1]) return;
      end
      env.error("pool command still busy");
    endtask

    task read_ptp_ns(output longint now_ns);
      longint seconds;
      longint nanoseconds;
      read_time(seconds, nanoseconds);
      now_ns = seconds * 1_000_000_000 + nanoseconds;
    endtask

    // Pool entries from a pool base, then the gate window and a commit
    task commit_list(int gate, int pool_base, arn_gate_list list);
      logic [31:0] status;
      logic [31:0] oper;
      foreach (list.entries[i]) begin
        env.write(PSFP_POOL_INDEX, pool_base + i);
        env.write(PSFP_POOL_STATE, {27'h0, 3'(list.entries[i].ipv), list.entries[i].ipv_valid,
                                    list.entries[i].open});
        env.write(PSFP_POOL_INTERVAL, 32'(list.entries[i].interval_ns));
        env.write(PSFP_POOL_CMD, 2);
        wait_pool_command();
      end
      env.write(PSFP_GATE_INDEX, gate);
      env.write(PSFP_GATE_CTRL, {27'h0, 3'(list.admin.ipv), list.admin.ipv_valid,
                                 list.admin.open});
      env.write(PSFP_GATE_LIST, (32'(list.entries.size()) << 16) | 32'(pool_base));
      env.write(PSFP_GATE_CYCLE_TIME, 32'(list.cycle_ns));
      env.write(PSFP_GATE_CYCLE_EXT, 32'(list.extension_ns));
      env.write(PSFP_GATE_BASE_NS, 32'(list.change_ns % 1_000_000_000));
      env.write(PSFP_GATE_BASE_SEC_LOW, 32'(list.change_ns / 1_000_000_000));
      env.write(PSFP_GATE_BASE_SEC_HI, 32'h0);
      env.write(PSFP_GATE_CMD, 2);
      wait_gate_command(status);
      env.write(PSFP_GATE_CMD, 3);
      wait_gate_command(status);
      check(!status[2], $sformatf("commit of the list of gate %0d refused", gate));
      env.write(PSFP_GATE_CMD, 1);
      wait_gate_command(status);
      env.read(PSFP_GATE_OPER, oper);
      check(oper[8], $sformatf("gate %0d shows no pending change after its commit", gate));
      streams.gates[gate].lists.push_back(list);
    endtask

    function arn_gate_list new_list(longint change_ns, longint extension_ns = 0);
      arn_gate_list list;
      list              = new();
      list.change_ns    = change_ns;
      list.extension_ns = extension_ns;
      list.admin.open   = 1'b1;
      return list;
    endfunction

    function void add_entry(arn_gate_list list, bit open, bit ipv_valid, int ipv,
                            longint interval_ns);
      arn_gate_entry_t entry;
      entry.open        = open;
      entry.ipv_valid   = ipv_valid;
      entry.ipv         = ipv;
      entry.interval_ns = interval_ns;
      list.entries.push_back(entry);
      list.cycle_ns += interval_ns;
    endfunction

    // Gate state in the present time epoch, from the model
    function arn_gate_state_t model_state(int gate, longint stamp_ns);
      bit undecided;
      return streams.gates[gate].state_in_epoch(stamp_ns, streams.epoch_from_ps.size() - 1,
                                                undecided);
    endfunction

    // Changes of a gate's state between two times, from the model, found
    // in 100 ns steps and then to the nanosecond
    function void changes_of(int gate, longint from_ns, longint to_ns, ref longint changes[$]);
      changes.delete();
      for (longint t = from_ns; t + 100 <= to_ns; t += 100) begin
        if (model_state(gate, t) != model_state(gate, t + 100)) begin
          longint low;
          longint high;
          low  = t;
          high = t + 100;
          while (high - low > 1) begin
            longint middle;
            middle = (low + high) / 2;
            if (model_state(gate, middle) == model_state(gate, low)) low = middle;
            else high = middle;
          end
          changes.push_back(high);
        end
      end
    endfunction

    // Frame whose ingress timestamp falls near a PTP time. The driver starts
    // it at the first port clock edge after its ready time, in lane 0.
    function arn_frame placed_frame(int port, int index, int size, longint stamp_ns);
      arn_frame item;
      item            = stream_frame(port, station(1, index), size, 0, 0);
      item.start_lane = 0;
      item.ready_ps   = stamp_ns * 1000 - offset_ps - XGMII_WORD_PS * 3 / 2;
      return item;
    endfunction

    // Around every change: a long frame from one port stamped just before
    // it, a short one from another just after it, and one from a third in
    // the middle of every interval
    function void place_frames(int gate, int index, longint from_ns, longint to_ns,
                               int before_port = 0, int after_port = 2, int middle_port = 3);
      longint          changes[$];
      changes_of(gate, from_ns, to_ns, changes);
      foreach (changes[i]) begin
        arn_gate_state_t state_before;
        arn_gate_state_t state_after;
        state_before = model_state(gate, changes[i] - 1);
        state_after  = model_state(gate, changes[i]);
        env.send(placed_frame(before_port, index, $urandom_range(1000, 1518),
                              changes[i] - PLACE_NS));
        env.send(placed_frame(after_port, index, $urandom_range(64, 300), changes[i] + PLACE_NS));
        if (state_before.open && !state_after.open) placed[0]++;
        if (!state_before.open && state_after.open) placed[1]++;
        if (i + 1 < changes.size()) begin
          env.send(placed_frame(middle_port, index, $urandom_range(64, 1518),
                                (changes[i] + changes[i+1]) / 2));
        end
      end
    endfunction

    task wait_until_ptp(longint target_ns);
      longint now_ns;
      do begin
        env.wait_cycles(500);
        read_ptp_ns(now_ns);
      end while (now_ns < target_ns);
    endtask

    task check_latch(int gate, bit expected, string when);
      logic [31:0] value;
      env.read(PSFP_CLOSED_INVALID_RX + 24'(4 * (gate / 32)), value);
      check(value[gate % 32] == expected,
            $sformatf("CLOSED_INVALID_RX of gate %0d reads %0d %s, expected %0d", gate,
                      value[gate % 32], when, expected));
    endtask

    virtual task run();
      arn_gate_list list;
      longint       now_ns;
      longint       base_ns;
      longint       swap_ns;
      longint       end_ns;
      logic [31:0]  refused;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(1, 1, 3);

      measure_stamps("psfp_gate_lists");

      // Streams: list swap, IPV list, GateClosedDueToInvalidRx
      insert_stream(1, station(1, 1), 40);
      set_filter(40, 20, -1, 0, 0);
      insert_stream(1, station(1, 2), 41);
      set_filter(41, 21, -1, 0, 0);
      insert_stream(1, station(1, 3), 42);
      set_filter(42, 22, -1, 0, 0);
      commit_streams();
      env.read(FWD_SID_REFUSED, refused);
      check(refused == 0, $sformatf("SID_REFUSED is %0d", refused));

      // gate 20: a list whose last entry holds past the intervals, then a
      // swap 1.5 us into its third cycle, to a list cut by its cycle time.
      // The running list's extension of 3 us suppresses the third cycle, as
      // OperCycleTimeExtension does in IEEE 802.1Q. The new list's 1 us
      // would not.
      read_ptp_ns(now_ns);
      base_ns = now_ns + 60_000 + $urandom_range(0, 999);
      list    = new_list(base_ns, 3000);
      add_entry(list, 1, 0, 0, 100 * $urandom_range(30, 60));
      add_entry(list, 0, 0, 0, 100 * $urandom_range(20, 40));
      add_entry(list, 1, 0, 0, 100 * $urandom_range(30, 50));
      add_entry(list, 0, 0, 0, 100 * $urandom_range(30, 50));
      list.cycle_ns += $urandom_range(0, 2000);
      commit_list(20, 100, list);
      place_frames(20, 1, base_ns - 5000, base_ns + list.cycle_ns);

      // a gate with a change pending refuses the next commit
      swap_ns = base_ns + 2 * list.cycle_ns + 1500;
      wait_until_ptp(base_ns + 500);
      read_ptp_ns(now_ns);
      check(now_ns + 5000 < base_ns + list.cycle_ns,
            "the swap is committed too late to place the frames of the second cycle");
      base_ns = base_ns + list.cycle_ns;
      list    = new_list(swap_ns, 1000);
      add_entry(list, 0, 0, 0, 3000);
      add_entry(list, 1, 0, 0, 100 * $urandom_range(40, 70));
      add_entry(list, 0, 0, 0, 5000);
      list.cycle_ns -= $urandom_range(0, 1500);
      commit_list(20, 200, list);
      end_ns = swap_ns + 3 * list.cycle_ns;
      place_frames(20, 1, base_ns, end_ns);

      // Two frames stamped in the suppressed third cycle, before the change.
      // The running list's extension holds its closed last entry there,
      // while the new list's would start the cycle with its open first entry.
      env.send(placed_frame(6, 1, 64, swap_ns - 1000));
      env.send(placed_frame(6, 1, 64, swap_ns - 500));
      check(!model_state(20, swap_ns - 1000).open && !model_state(20, swap_ns - 500).open,
            "the model does not hold the gate closed before the change");

      // gate 21: open with IPV 5, closed, open with IPV 2, open without IPV
      base_ns = end_ns + 20_000;
      list    = new_list(base_ns);
      add_entry(list, 1, 1, 5, 3000);
      add_entry(list, 0, 0, 0, 2000);
      add_entry(list, 1, 1, 2, 3000);
      add_entry(list, 1, 0, 0, 2000);
      commit_list(21, 300, list);
      end_ns = base_ns + 3 * list.cycle_ns;
      place_frames(21, 2, base_ns - 5000, end_ns);
      wait_until_ptp(end_ns + 5000);
      env.drain();

      // gate 22: a frame stamped while closed latches the gate closed until
      // software clears it
      read_ptp_ns(now_ns);
      base_ns = now_ns + 30_000;
      list    = new_list(base_ns);
      add_entry(list, 1, 0, 0, 5000);
      add_entry(list, 0, 0, 0, 5000);
      env.write(PSFP_INVALID_RX_ENABLE + 24'(4 * (22 / 32)), 32'h1 << (22 % 32));
      streams.gates[22].invalid_rx_enable = 1;
      commit_list(22, 400, list);
      for (int k = 0; k < 2; k++) env.send(placed_frame(3, 3, 200, base_ns + k * 10_000 + 2500));
      env.send(placed_frame(3, 3, 200, base_ns + 2 * 10_000 + 7500));
      for (int k = 3; k < 5; k++) env.send(placed_frame(3, 3, 200, base_ns + k * 10_000 + 2500));
      wait_until_ptp(base_ns + 5 * 10_000);
      env.drain();
      check_latch(22, 1, "after a frame in the closed window");
      env.write(PSFP_CLOSED_INVALID_RX + 24'(4 * (22 / 32)), 32'h1 << (22 % 32));
      streams.gates[22].closed_invalid_rx = 0;
      check_latch(22, 0, "after the clear");
      read_ptp_ns(now_ns);
      base_ns = list.cycle_start(now_ns) + 3 * list.cycle_ns;
      env.send(placed_frame(3, 3, 200, base_ns + 2500));
      env.send(placed_frame(2, 3, 64, base_ns + 5000 + PLACE_NS));
      env.send(placed_frame(3, 3, 200, base_ns + 10_000 + 2500));
      wait_until_ptp(base_ns + 20_000);
      env.drain();
      check_latch(22, 1, "after a frame stamped just after the close");

      scoreboard.final_check();
      check_stream_counters();
      check_lanes();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.compare_counter(1, STAT_TX_CLASS_FRAMES + c, $sformatf("TX_CLASS_FRAMES class %0d", c),
                            model.tclass_tx[1][c]);
      end
      $display("FIGURE psfp_gate_lists: %0d closes and %0d opens with frames stamped %0d ns on both sides, %0d verdicts left open by the stamp spread (make top-default.psfp_gate_lists)",
               placed[0], placed[1], PLACE_NS, streams.gate_ambiguous);
      check(streams.gate_ambiguous == 0,
            $sformatf("%0d gate verdicts depend on where in the stamp spread the frame fell",
                      streams.gate_ambiguous));
      check(placed[0] >= 8 && placed[1] >= 8, "too few gate changes placed");
      check(model.tclass_tx[1][5] > 0 && model.tclass_tx[1][2] > 0,
            "no frame passed with an IPV of 5 or 2");
      check(streams.counter(42, STREAM_NOT_PASSING) == 5,
            $sformatf("gate 22 dropped %0d frames, the sequence has 5",
                      streams.counter(42, STREAM_NOT_PASSING)));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // psfp_gate_step: forward and backward steps of the PTP time while stream
  // gates run their lists, and a gate that holds one state
  // ---------------------------------------------------------------------------
  class arn_test_psfp_gate_step extends arn_test_psfp_gate_lists;
    // Gates with a list or one state at the step, for the restart bound
    localparam int     STEP_GATES     = 3;
    localparam longint RESTART_CYCLES = (STEP_GATES + 2) * 256 + 16;
    localparam longint PROBE_NS       = 700;

    longint steps_ns[2];

    function new(arn_tb_env test_env);
      super.new(test_env, 2_500_000);
    endfunction

    // Frames for the gates with lists and the holding gate over a window:
    // at every change of the model's state and a 64-byte probe every
    // PROBE_NS from port 5
    function void place_window(longint from_ns, longint to_ns);
      place_frames(40, 1, from_ns, to_ns, 0, 2, 3);
      place_frames(41, 2, from_ns, to_ns, 6, 7, 4);

      // probes keep 100 ns from every change, so the stamp spread never
      // decides them
      for (longint t = from_ns; t < to_ns; t += PROBE_NS) begin
        int     index;
        longint stamp_ns;
        index    = 1 + ((t - from_ns) / PROBE_NS) % 3;
        stamp_ns = t;
        for (int attempt = 0; attempt < 6; attempt++) begin
          if (model_state(39 + index, stamp_ns - 100) == model_state(39 + index, stamp_ns + 100)) break;
          stamp_ns += 100;
        end
        env.send(placed_frame(5, index, 64, stamp_ns));
      end
    endfunction

    // A step of the PTP time by an offset, then frames from just after it
    // to two cycles past the restart bound
    task step_time(longint shift_ns, ref real anchor_ps, ref longint anchor_edge_ps);
      longint from_ps;
      longint until_ps;
      longint last_ns;
      real    after_ps;
      longint after_edge_ps;
      real    expected_ps;
      env.write(TB_OFFSET_SEC, 32'h0);
      from_ps = $time;
      env.write(TB_OFFSET_NS, 32'(shift_ns));

      // the offset applies four edges after the write is taken, which can
      // follow the response
      env.wait_cycles(20);
      until_ps = $time;
      streams.step(shift_ns * 1000, from_ps, until_ps, (from_ps + offset_ps) / 1000 - 10,
                   (until_ps + offset_ps) / 1000 + 10, RESTART_CYCLES);
      offset_ps += shift_ns * 1000;

      // the time registers moved by exactly the offset
      snapshot(after_ps, after_edge_ps);
      expected_ps = ptp_at(anchor_ps, anchor_edge_ps, after_edge_ps) + real'(shift_ns) * 1000.0;
      check(after_ps - expected_ps < 10.0 && expected_ps - after_ps < 10.0,
            $sformatf("time after an offset of %0d ns is %.0f ps from the snapshot before it",
                      shift_ns, after_ps - expected_ps));
      anchor_ps      = after_ps;
      anchor_edge_ps = after_edge_ps;

      last_ns = 0;
      foreach (streams.gates[g]) begin
        if (streams.gates[g].restarts.exists(streams.epoch_from_ps.size() - 1)) begin
          arn_gate_restart rule;
          rule = streams.gates[g].restarts[streams.epoch_from_ps.size() - 1];
          if (rule.bound_ns + 2 * rule.list.cycle_ns > last_ns) begin
            last_ns = rule.bound_ns + 2 * rule.list.cycle_ns;
          end
        end
      end
      place_window((until_ps + offset_ps) / 1000 + 2000, last_ns);
      wait_until_ptp(last_ns + 3000);
      env.drain();
    endtask

    virtual task run();
      arn_gate_list list;
      longint       now_ns;
      longint       base_ns;
      longint       end_ns;
      real          anchor_ps;
      longint       anchor_edge_ps;
      int           passed_undecided;
      int           after_bound;
      logic [31:0]  refused;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(1, 1, 3);
      measure_stamps("psfp_gate_step");

      // gates 40 and 41 with lists, gate 42 open with IPV 3 for good
      insert_stream(1, station(1, 1), 60);
      set_filter(60, 40, -1, 0, 0);
      insert_stream(1, station(1, 2), 61);
      set_filter(61, 41, -1, 0, 0);
      insert_stream(1, station(1, 3), 62);
      set_filter(62, 42, -1, 0, 0);
      commit_streams();
      env.read(FWD_SID_REFUSED, refused);
      check(refused == 0, $sformatf("SID_REFUSED is %0d", refused));
      set_gate_state(42, 1, 1, 3);

      read_ptp_ns(now_ns);
      base_ns = now_ns + 40_000 + $urandom_range(0, 999);
      list    = new_list(base_ns);
      add_entry(list, 1, 1, 4, 100 * $urandom_range(30, 50));
      add_entry(list, 0, 0, 0, 3000);
      add_entry(list, 1, 0, 0, 100 * $urandom_range(20, 30));
      add_entry(list, 0, 0, 0, 2500);
      list.cycle_ns += $urandom_range(0, 1500);
      commit_list(40, 100, list);
      end_ns = base_ns + 2 * list.cycle_ns;
      list = new_list(base_ns + 1000);
      add_entry(list, 0, 0, 0, 2000);
      add_entry(list, 1, 1, 6, 3000);
      add_entry(list, 0, 0, 0, 100 * $urandom_range(25, 40));
      commit_list(41, 200, list);

      // both lists running before the steps
      wait_until_ptp(base_ns - 20_000);
      place_window(base_ns - 5000, end_ns);
      wait_until_ptp(end_ns + 3000);
      env.drain();

      // a forward step of 3 to 4 ms, then a backward step of 1 to 2 ms
      snapshot(anchor_ps, anchor_edge_ps);
      steps_ns[0] = 3_000_000 + $urandom_range(0, 999_999);
      steps_ns[1] = -(1_000_000 + longint'($urandom_range(0, 999_999)));
      foreach (steps_ns[i]) step_time(steps_ns[i], anchor_ps, anchor_edge_ps);

      // frames whose gate may have been closed for its restart
      scoreboard.final_check();
      passed_undecided = 0;
      foreach (streams.gate_questions[i]) begin
        bit passed;
        passed = streams.gate_questions[i].egress_start_ps != 0;
        if (passed) passed_undecided++;
        streams.settle_gate(i, passed);
      end

      // frames stamped past the restart bound
      after_bound = 0;
      for (int handle = 60; handle <= 61; handle++) begin
        foreach (stream_board.stream_frames[handle][i]) begin
          arn_frame item;
          int       epoch;
          longint   stamp_ns;
          item  = stream_board.stream_frames[handle][i];
          epoch = streams.epoch_of(streams.point_ps(item));
          if (epoch == 0) continue;
          stamp_ns = (streams.point_ps(item) + offset_ps) / 1000;
          if (epoch == 1) stamp_ns -= steps_ns[1];
          if (stamp_ns >= streams.gates[40 + handle - 60].restarts[epoch].bound_ns) after_bound++;
        end
      end

      check_stream_counters();
      check_lanes();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.compare_counter(1, STAT_TX_CLASS_FRAMES + c, $sformatf("TX_CLASS_FRAMES class %0d", c),
                            model.tclass_tx[1][c]);
      end
      $display("FIGURE psfp_gate_step: steps of %0d and %0d ns, %0d frames stamped past the restart bound, %0d of %0d frames within it passed, %0d verdicts left open by the stamp spread (make top-default.psfp_gate_step)",
               steps_ns[0], steps_ns[1], after_bound, passed_undecided,
               streams.gate_questions.size(), streams.gate_ambiguous);
      check(streams.gate_ambiguous == 0,
            $sformatf("%0d gate verdicts depend on where in the stamp spread the frame fell",
                      streams.gate_ambiguous));
      check(after_bound >= 20, $sformatf("only %0d frames stamped past the restart bound",
                                         after_bound));
      check(model.tclass_tx[1][3] > 0, "no frame of the holding gate passed with IPV 3");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // frer_exhaust: copy A of a recovered number refused by an exhausted
  // buffer, copy B of that number from the other port delivered
  // ---------------------------------------------------------------------------
  class arn_test_frer_exhaust extends arn_tb_stream_test;
    localparam int FUNCTION = 9;
    localparam int HANDLE   = 30;
    localparam int HISTORY  = 8;
    localparam int ROUNDS   = 3;
    localparam int PER_ROUND = 4;
    localparam int PCP      = 0;

    int flood_ports[$];

    function new(arn_tb_env test_env);
      super.new(test_env, 3_000_000);
    endfunction

    // Tagged frame with an R-tag after the VLAN tag, from the station of port 4
    function arn_frame rtag_frame(int port, int size, int number, longint ready_ps);
      arn_frame item;
      item = build_frame(station(6, 1), station(4, 0), size - 6, 1, PCP);
      item.data.insert(16, 8'(number));
      item.data.insert(16, 8'(number >> 8));
      item.data.insert(16, 8'h00);
      item.data.insert(16, 8'h00);
      item.data.insert(16, 8'hC1);
      item.data.insert(16, 8'hF1);
      item.ingress_port = port;
      item.ready_ps     = ready_ps;
      return item;
    endfunction

    task read_frer_counter(int k, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      env.write(STATS_INDEX, STAT_FRER_BASE + FUNCTION * 8 + k);
      env.read(STATS_VALUE_LOW, low);
      env.read(STATS_VALUE_HIGH, high);
      value = {high, low};
    endtask

    virtual task run();
      arn_frame first_copies[$];
      arn_frame second_copies[$];
      longint   refused_first;
      longint   passed;
      longint   discarded;
      longint   rogue;
      int       missing;
      int       twice;
      int       number;
      int       tclass;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(6, 1, 1);
      tclass = model.priority_class[4][PCP];

      // Recovery on the stream, R-tags kept on every port so that the
      // numbers are seen at port 6
      insert_stream(1, station(6, 1), HANDLE);
      set_filter(HANDLE, -1, -1, 0, 0, FUNCTION);
      commit_streams();
      streams.rtag_strip = '0;
      env.write(FRER_RTAG_STRIP, 32'h0);
      env.write(FRER_RCVY_INDEX, FUNCTION);
      env.write(FRER_RCVY_CONFIG, 32'(HISTORY) << 8);
      env.write(FRER_RCVY_RESET_PERIOD, 0);
      env.write(FRER_RCVY_COMMAND, 1);

      // The scoreboard expects both copies of a number and may miss either.
      // Recovery lets exactly one through, which is checked below.
      streams.filter(HANDLE).recovery = -1;

      // Small reservations everywhere, and the stream in the class of the
      // flood, so that its copies A meet a full queue at port 6
      for (int q = 0; q < NUM_QUEUES; q++) env.settings.set_queue_reserve(q, 2, 1);
      flood_ports = '{0, 1, 2, 3, 7};
      foreach (flood_ports[i]) scoreboard.lossy_port[flood_ports[i]] = 1;
      scoreboard.lossy_port[4] = 1;
      scoreboard.lossy_port[5] = 1;

      number = 0;
      for (int round = 0; round < ROUNDS; round++) begin
        longint start_ps;
        start_ps = $time;
        for (int i = 0; i < 45; i++) begin
          foreach (flood_ports[k]) begin
            arn_frame item;
            item              = build_frame(48'hFFFF_FFFF_FFFF, station(flood_ports[k], 0),
                                            1518);
            item.ingress_port = flood_ports[k];
            item.ready_ps     = start_ps;
            env.send(item);
          end
        end

        // copy A while the flood fills the buffer
        for (int j = 0; j < PER_ROUND; j++) begin
          arn_frame item;
          item = rtag_frame(4, $urandom_range(2000, 6000), number + j,
                            start_ps + longint'(22_000 + 8_000 * j) * 1000);
          first_copies.push_back(item);
          env.send(item);
        end
        env.drain(400_000);

        // copy B of the same numbers once the buffer has drained
        for (int j = 0; j < PER_ROUND; j++) begin
          arn_frame item;
          item              = first_copies[number + j].copy();
          item.ingress_port = 5;
          item.data[item.data.size() - 1] = item.data[item.data.size() - 1] ^ 8'hFF;
          item.ready_ps     = $time + longint'(j) * 1_000_000;
          second_copies.push_back(item);
          env.send(item);
        end
        env.drain();
        number += PER_ROUND;
      end
      scoreboard.final_check();

      // every number leaves port 6 exactly once; copy B differs from copy A
      // in its last byte, so the copy that left is known
      missing       = 0;
      twice         = 0;
      refused_first = 0;
      foreach (first_copies[n]) begin
        int seen;
        seen = (first_copies[n].egress_start_ps != 0) + (second_copies[n].egress_start_ps != 0);
        if (first_copies[n].egress_start_ps == 0) refused_first++;
        if (seen == 0) missing++;
        if (seen > 1) twice++;
        if (seen != 1) env.error($sformatf("number %0d left port 6 %0d times", n, seen));
      end

      read_frer_counter(FRER_PASSED, passed);
      read_frer_counter(FRER_DISCARDED, discarded);
      read_frer_counter(FRER_ROGUE, rogue);
      $display("FIGURE frer_exhaust: %0d numbers, %0d copies A refused at port 6 class %0d, %0d missing, %0d delivered twice, PASSED %0d, DISCARDED %0d (make top-default.frer_exhaust)",
               number, refused_first, tclass, missing, twice, passed, discarded);
      check(refused_first > 0, "the exhausted buffer never refused a copy A of the stream");
      check(missing == 0, $sformatf("%0d numbers were lost", missing));
      check(twice == 0, $sformatf("%0d numbers were delivered twice", twice));
      check(passed == number, $sformatf("PASSED is %0d for %0d numbers", passed, number));
      check(discarded + refused_first == number,
            $sformatf("DISCARDED %0d and %0d refused copies do not add up to %0d numbers",
                      discarded, refused_first, number));
      check(rogue == 0, $sformatf("ROGUE is %0d", rogue));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // psfp_ipv_class: internal priority values through non-identity class
  // tables of the ingress ports, with another table on the egress port
  // ---------------------------------------------------------------------------
  class arn_test_psfp_ipv_class extends arn_tb_stream_test;
    localparam int FRAMES = 160;

    int shift_of[NUM_DEST];

    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
    endfunction

    // Class table of a port rotated by a shift, so no priority keeps its class
    task rotate_classes(int port, int shift);
      shift_of[port] = shift;
      for (int prio = 0; prio < 8; prio++) env.settings.set_priority_class(port, prio, (prio + shift) % 8);
    endtask

    virtual task run();
      bit [NUM_DEST-1:0] member;
      bit [NUM_DEST-1:0] untagged;
      int                shifts[$];
      int                ipv_frames;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(1, 1, 4);

      // port 1 sends VLAN 1 tagged, so the PCP of every frame is seen
      member      = '1;
      untagged    = '1;
      untagged[1] = 1'b0;
      env.settings.set_vlan(1, member, untagged, 1);
      env.settings.set_port(3, 1, 6, 1);

      shifts = '{1, 2, 3, 4, 5, 6, 7};
      shifts.shuffle();
      rotate_classes(0, shifts[0]);
      rotate_classes(3, shifts[1]);
      rotate_classes(1, shifts[2]);
      $display("psfp_ipv_class: class table shifts %0d on port 0, %0d on port 3, %0d on egress port 1",
               shifts[0], shifts[1], shifts[2]);

      // open gates with IPV 5, with IPV 0 and without IPV, and a stream
      // without a gate
      insert_stream(1, station(1, 1), 50);
      set_filter(50, 30, -1, 0, 0);
      insert_stream(1, station(1, 2), 51);
      set_filter(51, 31, -1, 0, 0);
      insert_stream(1, station(1, 3), 52);
      set_filter(52, 32, -1, 0, 0);
      insert_stream(1, station(1, 4), 53);
      set_filter(53, -1, -1, 0, 0);
      commit_streams();
      set_gate_state(30, 1, 1, 5);
      set_gate_state(31, 1, 1, 0);
      set_gate_state(32, 1, 0, 0);

      // tagged frames at every PCP and untagged frames at the default
      // priority, from ports 0 and 3
      for (int k = 0; k < FRAMES; k++) begin
        arn_frame item;
        int       port;
        int       index;
        int       size;
        port  = k % 2 == 0 ? 0 : 3;
        index = $urandom_range(1, 4);
        size  = $urandom_range(64, 700);
        if ($urandom_range(0, 3) == 0) begin
          item              = build_frame(station(1, index), station(port, 0), size);
          item.ingress_port = port;
          item.ready_ps     = $time;
        end else begin
          item = stream_frame(port, station(1, index), size, $urandom_range(0, 7), $time);
        end
        env.send(item);
        if (k % 16 == 15) env.wait_cycles(2000);
      end
      env.drain();

      scoreboard.final_check();
      check_stream_counters();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.compare_counter(1, STAT_TX_CLASS_FRAMES + c, $sformatf("TX_CLASS_FRAMES class %0d", c),
                            model.tclass_tx[1][c]);
      end

      // the streams with an IPV left only in the classes of their IPV
      ipv_frames = 0;
      for (int handle = 50; handle <= 51; handle++) begin
        foreach (stream_board.stream_frames[handle][i]) begin
          if (stream_board.stream_frames[handle][i].egress_start_ps != 0) ipv_frames++;
        end
      end
      $display("FIGURE psfp_ipv_class: %0d frames with an IPV left port 1, classes on port 1 %0d %0d %0d %0d %0d %0d %0d %0d (make top-default.psfp_ipv_class)",
               ipv_frames, model.tclass_tx[1][0], model.tclass_tx[1][1], model.tclass_tx[1][2],
               model.tclass_tx[1][3], model.tclass_tx[1][4], model.tclass_tx[1][5],
               model.tclass_tx[1][6], model.tclass_tx[1][7]);
      check(ipv_frames > 20, $sformatf("only %0d frames with an IPV left", ipv_frames));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // frer_wrap_timeout: recovery numbers across the wrap at 65,536, with
  // frames just inside and just past the reset timeout
  // ---------------------------------------------------------------------------
  class arn_test_frer_wrap_timeout extends arn_tb_stream_test;
    localparam int     FUNCTION     = 20;
    localparam int     HANDLE       = 80;
    localparam int     HISTORY      = 8;
    localparam longint PERIOD       = 3000;
    // Distance from the deadline of the frames placed around it, and the
    // uncertainty of a decision cycle taken from the last byte at the pins
    localparam longint RACE_CYCLES  = 300;
    localparam longint SLACK_CYCLES = 40;
    localparam longint SHORT_CYCLES = 600;
    // One sweep round at the slot bound of FRER section 5.2
    localparam longint SWEEP_CYCLES = 256 * (2 * NUM_CHANNELS + 2);

    typedef enum int {
      AFTER_SHORT,
      BEFORE_DEADLINE,
      AFTER_DEADLINE
    } place_e;

    function new(arn_tb_env test_env);
      super.new(test_env, 800_000);
    endfunction

    virtual task run();
      arn_recovery recovery;
      int          numbers[$];
      place_e      places[$];
      arn_frame    previous;
      logic [31:0] state;
      longint      now_cycle;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(6, 1, 1);

      insert_stream(1, station(6, 1), HANDLE);
      set_filter(HANDLE, -1, -1, 0, 0, FUNCTION);
      commit_streams();
      streams.rtag_strip = '0;
      env.write(FRER_RTAG_STRIP, 32'h0);
      set_recovery(FUNCTION, HISTORY, PERIOD);
      recovery       = streams.recoveries[FUNCTION];
      recovery.slack = SLACK_CYCLES;

      // numbers and their placement: across the wrap with a loss and a
      // reorder, a timeout taken just before 0, numbers from before the
      // timeout passed again, a duplicate, rogue numbers before and after a
      // timeout, and the wrap once more after a timeout
      numbers = '{65528, 65529, 65531, 65530, 65533, 65535, 0, 65534, 65535, 0, 2, 65533, 1,
                  40000, 40000, 40001, 40001, 65535, 40002, 65535, 0, 1};
      places  = '{AFTER_SHORT, AFTER_SHORT, AFTER_SHORT, AFTER_SHORT, AFTER_SHORT,
                  BEFORE_DEADLINE, AFTER_DEADLINE, AFTER_SHORT, AFTER_SHORT, AFTER_SHORT,
                  BEFORE_DEADLINE, BEFORE_DEADLINE, AFTER_DEADLINE, AFTER_SHORT, AFTER_DEADLINE,
                  AFTER_SHORT, AFTER_SHORT, BEFORE_DEADLINE, BEFORE_DEADLINE, AFTER_DEADLINE,
                  AFTER_SHORT, AFTER_SHORT};
      previous = null;
      foreach (numbers[i]) begin
        arn_frame item;
        int       size;
        longint   target;
        size = $urandom_range(100, 400);
        item = rtag_stream_frame(4, station(6, 1), size, numbers[i]);
        if (previous == null) begin
          item.ready_ps = $time;
        end else begin
          case (places[i])
            BEFORE_DEADLINE: target = recovery.deadline - RACE_CYCLES;
            AFTER_DEADLINE:  target = recovery.deadline + RACE_CYCLES;
            default:         target = longint'(real'(previous.last_byte_ps) / CORE_PERIOD_PS) +
                                      SHORT_CYCLES;
          endcase
          if (places[i] != AFTER_SHORT && !recovery.armed) begin
            env.error($sformatf("number %0d is placed at a deadline, but the model's timeout is stopped",
                                numbers[i]));
          end
          item.ready_ps = longint'(real'(target) * CORE_PERIOD_PS) - longint'(size + 8) * 800;
        end
        env.send(item);
        while (!item.sent) env.wait_cycles(8);
        previous = item;
      end
      env.drain();

      // the sweep applies the last timeout without a frame
      env.wait_cycles(int'(PERIOD + 2 * SWEEP_CYCLES));
      now_cycle = longint'(real'($time) / CORE_PERIOD_PS);
      recovery.expire(now_cycle);

      scoreboard.final_check();
      check_stream_counters();
      compare_frer_counters(FUNCTION);
      env.write(FRER_RCVY_INDEX, FUNCTION);
      env.write(FRER_RCVY_COMMAND, 2);
      env.read(FRER_RCVY_STATE, state);
      check(state[15:0] == 16'(recovery.recov_seq) && state[16] == recovery.take_any &&
            state[17] == recovery.armed,
            $sformatf("RCVY_STATE number %0d take_any %0d armed %0d, model %0d %0d %0d", state[15:0],
                      state[16], state[17], recovery.recov_seq, recovery.take_any, recovery.armed));
      $display("FIGURE frer_wrap_timeout: %0d frames, resets %0d, passed %0d, discarded %0d, rogue %0d, lost %0d, out of order %0d, %0d decisions within %0d cycles of a deadline (make top-default.frer_wrap_timeout)",
               numbers.size(), recovery.counters[FRER_RESETS], recovery.counters[FRER_PASSED],
               recovery.counters[FRER_DISCARDED], recovery.counters[FRER_ROGUE],
               recovery.counters[FRER_LOST], recovery.counters[FRER_OUT_OF_ORDER], recovery.races,
               SLACK_CYCLES);
      check(recovery.races == 0, $sformatf("%0d frames were decided too close to a deadline",
                                           recovery.races));
      check(recovery.counters[FRER_RESETS] >= 4,
            $sformatf("only %0d timeouts in the model", recovery.counters[FRER_RESETS]));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // frer_split_exhaust: split copies of a generated stream meet an empty
  // shared pool, and their numbers are recovered on the far side
  // ---------------------------------------------------------------------------
  class arn_test_frer_split_exhaust extends arn_tb_stream_test;
    localparam int HANDLE       = 70;
    localparam int FAR_HANDLE   = 71;
    localparam int FAR_FUNCTION = 12;
    localparam int HISTORY      = 8;
    localparam int PCP          = 5;
    localparam int FLOOD_FRAMES = 40;
    localparam int SMALL_FRAMES = 600;
    localparam int STREAM_FRAMES = 70;
    localparam int FLOOD_CELLS  = (1518 - 4 + 31) / 32 * NUM_DEST;

    int flood_ports[$] = '{4, 5, 6, 7};

    function new(arn_tb_env test_env);
      super.new(test_env, 2_500_000);
    endfunction

    // Number carried by a recorded copy, whose R-tag is at byte 12
    function int number_of(int port, int index);
      return {stream_board.rtag_copies[port][index][16], stream_board.rtag_copies[port][index][17]};
    endfunction

    // Every copy that admission refused was counted on its port and class
    task check_queue_drops();
      for (int p = 0; p < NUM_DEST; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint value;
          longint missing;
          env.read_counter(p, STAT_QUEUE_DROP + c, value);
          missing = stream_board.pushed[p][c] - model.tclass_tx[p][c];
          check(value == missing, $sformatf("port %0d QUEUE_DROP class %0d is %0d, %0d copies never left",
                                            p, c, value, missing));
        end
      end
    endtask

    virtual task run();
      bit [NUM_DEST-1:0] split;
      bit [NUM_DEST-1:0] member;
      logic [31:0]       value;
      longint            pool;
      longint            most_used;
      longint            start_ps;
      int                refused_split[NUM_DEST];
      int                numbers;
      int                index[NUM_DEST];
      int                both_lost;

      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(1, 1, 1);

      // The CPU leaves VLAN 1, because more than 64 queued CPU copies of the
      // short broadcasts would lose their timestamps (Queue Manager, section 6).
      member           = '1;
      member[CPU_PORT] = 1'b0;
      env.settings.set_vlan(1, member, '1, 1);

      // generation on the stream, split to ports 2 and 3 with an R-tag there
      split    = '0;
      split[2] = 1'b1;
      split[3] = 1'b1;
      insert_stream(1, station(1, 1), HANDLE);
      set_filter(HANDLE, -1, -1, 0, 0, -1, 1, split, split);
      commit_streams();

      // The stream's class holds a reservation on port 1 only, so its split
      // copies take shared cells. A threshold shift of +7 keeps the dynamic
      // threshold from refusing before the pool is empty.
      for (int q = 0; q < NUM_QUEUES; q++) env.settings.set_queue_reserve(q, 2, 1);
      env.settings.set_queue_reserve(8 * 1 + PCP, 160, 16);
      env.settings.set_queue_reserve(8 * 2 + PCP, 0, 0);
      env.settings.set_queue_reserve(8 * 3 + PCP, 0, 0);
      env.write(BM_THRESHOLD_SHIFT, 7);
      env.read(BM_SHARED_POOL, value);
      pool = $signed(value);

      foreach (flood_ports[i]) scoreboard.lossy_port[flood_ports[i]] = 1;
      stream_board.lossy_egress[2] = 1;
      stream_board.lossy_egress[3] = 1;
      stream_board.record_rtag[2]  = 1;
      stream_board.record_rtag[3]  = 1;

      // broadcasts at line rate from four ports, and the stream from port 0
      // before, during and after the pool is full. Long broadcasts fill the
      // pool, and short ones then keep its free space below a stream frame.
      start_ps = $time;
      foreach (flood_ports[i]) begin
        for (int k = 0; k < FLOOD_FRAMES + SMALL_FRAMES; k++) begin
          arn_frame item;
          item              = build_frame(48'hFFFF_FFFF_FFFF, station(flood_ports[i], 0),
                                          k < FLOOD_FRAMES ? 1518 : 64);
          item.ingress_port = flood_ports[i];
          item.ready_ps     = start_ps;
          env.send(item);
        end
      end
      for (int k = 0; k < STREAM_FRAMES; k++) begin
        env.send(stream_frame(0, station(1, 1), $urandom_range(128, 1000), PCP,
                              start_ps + longint'(k) * 1_700_000));
      end
      most_used = 0;
      while (!env.ingress_idle()) begin
        env.wait_cycles(400);
        env.read(BM_SHARED_USED, value);
        if (longint'(value) > most_used) most_used = value;
      end
      env.drain(400_000);

      // refused copies counted, every cell back
      check_queue_drops();
      env.check_buffer_idle();
      env.write(BM_THRESHOLD_SHIFT, 0);
      env.write(FRER_SEQGEN_INDEX, HANDLE);
      env.write(FRER_SEQGEN_COMMAND, 2);
      env.read(FRER_SEQGEN_VALUE, value);
      check(value[15:0] == 16'(streams.generators[HANDLE]),
            $sformatf("generator %0d reads %0d, model %0d", HANDLE, value[15:0],
                      streams.generators[HANDLE]));
      numbers = streams.generators[HANDLE];
      for (int p = 2; p <= 3; p++) refused_split[p] = numbers - stream_board.rtag_copies[p].size();
      $display("FIGURE frer_split_exhaust: %0d numbers, split copies refused %0d on port 2 and %0d on port 3, shared use up to %0d of %0d cells (make top-default.frer_split_exhaust)",
               numbers, refused_split[2], refused_split[3], most_used, pool);
      check(numbers == STREAM_FRAMES, $sformatf("%0d numbers taken for %0d frames", numbers,
                                                STREAM_FRAMES));
      check(most_used >= pool - 2 * FLOOD_CELLS,
            $sformatf("shared use reached only %0d of %0d cells", most_used, pool));
      check(refused_split[2] >= STREAM_FRAMES / 5 && refused_split[3] >= STREAM_FRAMES / 5,
            "fewer than one split copy in five was refused, so few met the empty pool");
      check(stream_board.rtag_copies[2].size() > 0 && stream_board.rtag_copies[3].size() > 0,
            "no split copy was admitted");

      // Far side: the copies of ports 2 and 3 come back on ports 4 and 5,
      // VLAN 2, to a recovery function in front of port 6
      member    = '0;
      member[4] = 1'b1;
      member[5] = 1'b1;
      member[6] = 1'b1;
      env.settings.set_vlan(2, member, '1, 0);
      env.settings.set_port(4, 2, 0, 0);
      env.settings.set_port(5, 2, 0, 0);
      env.settings.add_static(2, station(1, 1), 6);
      insert_stream(2, station(1, 1), FAR_HANDLE);
      set_filter(FAR_HANDLE, -1, -1, 0, 0, FAR_FUNCTION);
      commit_streams();
      streams.rtag_strip    = '0;
      streams.rtag_strip[6] = 1'b1;
      env.write(FRER_RTAG_STRIP, 32'h1 << 6);
      set_recovery(FAR_FUNCTION, HISTORY, 0);
      foreach (scoreboard.lossy_port[p]) scoreboard.lossy_port[p] = 0;
      stream_board.lossy_egress[2] = 0;
      stream_board.lossy_egress[3] = 0;

      // each number on both paths at once, where its copy exists
      index     = '{default: 0};
      both_lost = 0;
      for (int n = 0; n < numbers; n++) begin
        arn_frame sent[$];
        for (int p = 2; p <= 3; p++) begin
          if (index[p] < stream_board.rtag_copies[p].size() &&
              number_of(p, index[p]) == n) begin
            arn_frame item;
            item              = new();
            item.data         = stream_board.rtag_copies[p][index[p]];
            item.ingress_port = p + 2;
            item.ready_ps     = $time;
            sent.push_back(item);
            index[p]++;
          end
        end
        if (sent.size() == 0) both_lost++;
        foreach (sent[i]) env.send(sent[i]);
        foreach (sent[i]) while (!sent[i].sent) env.wait_cycles(8);
      end
      env.drain();
      for (int p = 2; p <= 3; p++) begin
        check(index[p] == stream_board.rtag_copies[p].size(),
              $sformatf("port %0d carried numbers out of order or twice", p));
      end

      scoreboard.final_check();
      check_stream_counters();
      compare_frer_counters(FAR_FUNCTION);
      $display("FIGURE frer_split_exhaust far side: %0d numbers lost on both paths, recovery passed %0d, discarded %0d, lost %0d (make top-default.frer_split_exhaust)",
               both_lost, streams.recoveries[FAR_FUNCTION].counters[FRER_PASSED],
               streams.recoveries[FAR_FUNCTION].counters[FRER_DISCARDED],
               streams.recoveries[FAR_FUNCTION].counters[FRER_LOST]);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_stream_test(string name, arn_tb_env env);
    arn_test_psfp_meters psfp_meters;
    arn_test_frer        frer;
    arn_test_stream_fill stream_fill;
    arn_test_psfp_meter_rates psfp_meter_rates;
    arn_test_psfp_gate_lists psfp_gate_lists;
    arn_test_frer_exhaust frer_exhaust;
    arn_test_psfp_ipv_class psfp_ipv_class;
    arn_test_frer_wrap_timeout frer_wrap_timeout;
    arn_test_frer_split_exhaust frer_split_exhaust;
    arn_test_psfp_gate_step psfp_gate_step;
    case (name)
      "psfp_meters": begin psfp_meters = new(env); return psfp_meters; end
      "frer":        begin frer = new(env);        return frer;        end
      "stream_fill": begin stream_fill = new(env); return stream_fill; end
      "psfp_meter_rates": begin psfp_meter_rates = new(env); return psfp_meter_rates; end
      "psfp_gate_lists": begin psfp_gate_lists = new(env); return psfp_gate_lists; end
      "frer_exhaust": begin frer_exhaust = new(env); return frer_exhaust; end
      "psfp_ipv_class": begin psfp_ipv_class = new(env); return psfp_ipv_class; end
      "frer_wrap_timeout": begin frer_wrap_timeout = new(env); return frer_wrap_timeout; end
      "frer_split_exhaust": begin frer_split_exhaust = new(env); return frer_split_exhaust; end
      "psfp_gate_step": begin psfp_gate_step = new(env); return psfp_gate_step; end
      default:       return null;
    endcase
  endfunction

endpackage
