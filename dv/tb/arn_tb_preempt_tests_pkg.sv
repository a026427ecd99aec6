// =============================================================================
// arn_tb_preempt_tests_pkg.sv : preemptable traffic through scheduled gates
// =============================================================================

package arn_tb_preempt_tests_pkg;
  import arn_pkg::*;
  import arn_ref_gate_pkg::*;
  import arn_ref_preempt_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_gate_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers and constants
  // ---------------------------------------------------------------------------
  localparam logic [23:0] SCH_GUARD_BAND_REG    = 24'h010;
  localparam logic [23:0] SCH_HOLD_ADVANCE_REG  = 24'h268;
  localparam logic [23:0] SCH_SPREAD_REG        = 24'h264;
  localparam logic [23:0] SCH_MIN_LATENCY_REG   = 24'h260;

  localparam int          OP_SET_GATES          = 0;
  localparam int          OP_HOLD_MAC           = 1;
  localparam int          OP_RELEASE_MAC        = 2;

  localparam real         BYTE_NS               = 0.8;
  localparam real         LANE_NS               = 0.8;
  localparam real         CORE_PERIOD_NS        = 2.222222;
  localparam real         XGMII_PERIOD_NS       = 6.4;
  localparam longint      RESET_HOLD_ADVANCE_NS = 180;
  localparam longint      RESET_SPREAD_NS       = 64;

  // Hold into the port domain: the registered output and a two-stage
  // synchronizer with its phase
  localparam real         HOLD_SYNC_NS          = CORE_PERIOD_NS + 3.0 * XGMII_PERIOD_NS;

  // A decision for cut n is taken when bytes n - 8 to n - 1 are taken, one
  // or two XGMII cycles before they are on the pins
  localparam real         DECISION_LEAD_NS      = 2.0 * XGMII_PERIOD_NS + 7.0 * LANE_NS;

  // ---------------------------------------------------------------------------
  // One frame at the pins of the gated port
  // ---------------------------------------------------------------------------
  class arn_pin_frame;
    int           tclass;
    bit           preemptable;
    int           frame_count;
    int           next_fragment;
    byte unsigned data[$];
    real          byte_ns[$];              // PTP time of every frame byte
    int           cuts[$];
    real          fragment_start_ns[$];    // start character of every fragment
    real          fragment_end_ns[$];      // last check byte of every fragment
    logic [31:0]  crc_state = 32'hFFFF_FFFF;
  endclass

  // ---------------------------------------------------------------------------
  // mPacket monitor of one gated port
  // ---------------------------------------------------------------------------
  // Decodes every mPacket at the transmit pins on its own, from the start
  // character to the terminate, and places lane i of a word 0.8 ns x i after
  // the edge that launches it.
  class arn_mpacket_monitor;
    arn_tb_env              env;
    virtual arn_tb_xgmii_if vif;
    int                     port;
    int                     class_of_ingress[NUM_PORTS];
    bit                     running;

    // PTP time of a simulation time
    longint                 anchor_ps;
    real                    anchor_ns;
    real                    tolerance_ns;

    // Gate windows
    arn_ref_gate_windows    windows[8];
    real                    spread_ns;
    real                    guard_ns;
    int                     min_fragment;

    // List hold periods in PTP time: the latest rise and the earliest fall
    // in the scheduler, and the entry start after which no preemptable byte
    // may reach the pins until the release
    real                    hold_from_ns[$];
    real                    hold_until_ns[$];
    real                    hold_entry_ns[$];

    // Decoder
    int                     state;
    logic [7:0]             header[7];
    int                     header_count;
    real                    mpacket_start_ns;
    byte unsigned           body[$];
    real                    body_ns[$];
    arn_pin_frame           open_frame;
    int                     next_frame_count;
    bit                     count_known;

    // Frames expected once each, by content
    int                     expected[string];
    int                     expected_total;

    // Results
    int                     errors;
    int                     frames[8];
    int                     fragments[8];
    int                     cut_frames;
    int                     resumed_later;
    int                     cut_by_express;
    int                     hold_cuts;
    int                     mpackets;
    int                     not_expected;
    real                    least_open_ns;
    real                    least_close_ns;
    real                    least_hold_ns;
    int                     worst_run;
    bit                     last_kind_cut;

    function new(arn_tb_env test_env, int gated_port);
      env            = test_env;
      port           = gated_port;
      vif            = arn_tb_env::xgmii_vif[gated_port];
      spread_ns      = real'(RESET_SPREAD_NS);
      least_open_ns  = 1.0e18;
      least_close_ns = 1.0e18;
      least_hold_ns  = 1.0e18;
      foreach (class_of_ingress[p]) class_of_ingress[p] = -1;
    endfunction

    function void error(string text);
      errors++;
      env.error($sformatf("port %0d pins: %s", port, text));
    endfunction

    function real ptp_of(longint time_ps);
      return anchor_ns + real'(time_ps - anchor_ps) / 1000.0 * (PTP_INCREMENT_NS / CORE_PERIOD_NS);
    endfunction

    function longint ps_of(real ptp_ns);
      return anchor_ps + longint'((ptp_ns - anchor_ns) * 1000.0 * CORE_PERIOD_NS / PTP_INCREMENT_NS);
    endfunction

    function void set_schedule(arn_ref_gate schedule);
      for (int c = 0; c < 8; c++) windows[c] = new(schedule, c);
    endfunction

    // List hold periods from a schedule of list cycles. The hold rises
    // within one core cycle after entry start less HOLD_ADVANCE at the
    // latest, and falls no earlier than the release entry less
    // HOLD_ADVANCE and MIN_LATENCY.
    function void add_hold_periods(arn_gate_list list, longint start_ns, int cycles,
                                   longint advance_ns, longint min_latency_ns);
      for (int cycle = 0; cycle < cycles; cycle++) begin
        longint offset = 0;
        for (int k = 0; k < list.length(); k++) begin
          longint entry_ns = start_ns + cycle * list.cycle_time + offset;
          if (list.operation[k] == OP_HOLD_MAC) begin
            hold_from_ns.push_back(real'(entry_ns - advance_ns) + PTP_INCREMENT_NS);
            hold_entry_ns.push_back(real'(entry_ns));
          end
          if (list.operation[k] == OP_RELEASE_MAC && hold_from_ns.size() > hold_until_ns.size()) begin
            hold_until_ns.push_back(real'(entry_ns - advance_ns - min_latency_ns));
          end
          offset += list.interval[k];
        end
      end
      if (hold_until_ns.size() < hold_from_ns.size()) hold_until_ns.push_back(1.0e18);
    endfunction

    // Hold period that holds a time, -1 if none
    function int hold_at(real time_ns);
      foreach (hold_from_ns[k]) begin
        if (time_ns >= hold_from_ns[k] && time_ns < hold_until_ns[k]) return k;
      end
      return -1;
    endfunction

    function string key_of(const ref byte unsigned data[$], input int length);
      string text = "";
      for (int i = 0; i < length; i++) text = {text, $sformatf("%02h", data[i])};
      return text;
    endfunction

    function void expect_frame(arn_frame item);
      string key = key_of(item.data, item.data.size());
      if (!expected.exists(key)) expected[key] = 0;
      expected[key]++;
      expected_total++;
    endfunction

    function int missing();
      int total = 0;
      foreach (expected[key]) total += expected[key];
      return total;
    endfunction

    function int class_of(const ref byte unsigned data[$]);
      if (data.size() <= 8 || data[8] >= NUM_PORTS) return -1;
      return class_of_ingress[data[8]];
    endfunction

    // Gate check of one mPacket of a class
    function void check_span(int tclass, real first_ns, real last_ns, string what);
      real open_margin;
      real close_margin;
      real least;
      if (tclass < 0 || windows[tclass] == null) return;
      least = windows[tclass].margin(first_ns, last_ns, spread_ns, guard_ns, open_margin,
                                     close_margin);
      if (open_margin < least_open_ns) least_open_ns = open_margin;
      if (close_margin < least_close_ns) least_close_ns = close_margin;
      if (least < -tolerance_ns) begin
        error($sformatf("class %0d %s at %0.1f to %0.1f ns crosses a closed gate by %0.1f ns (opening margin %0.1f, close margin %0.1f)",
                        tclass, what, first_ns, last_ns, -least, open_margin, close_margin));
      end
    endfunction

    // No preemptable mPacket starts once the list hold has reached the MAC
    function void check_start(int frame_count);
      int period = hold_at(mpacket_start_ns - XGMII_PERIOD_NS - HOLD_SYNC_NS - tolerance_ns);
      if (period >= 0 && hold_at(mpacket_start_ns + tolerance_ns) == period) begin
        error($sformatf("preemptable mPacket with frame count %0d starts at %0.1f ns, %0.1f ns into the list hold",
                        frame_count, mpacket_start_ns, mpacket_start_ns - hold_from_ns[period]));
      end
    endfunction

    // No preemptable byte between a Set-And-Hold-MAC entry and the release
    function void check_hold_bytes(real first_ns, real last_ns, int tclass);
      foreach (hold_entry_ns[k]) begin
        real margin = hold_entry_ns[k] - last_ns;
        if (first_ns >= hold_until_ns[k] || last_ns < hold_entry_ns[k] - 2_000.0) continue;
        if (margin < least_hold_ns) least_hold_ns = margin;
        if (margin < -tolerance_ns) begin
          error($sformatf("class %0d fragment at %0.1f to %0.1f ns runs %0.1f ns past Set-And-Hold-MAC at %0.1f ns",
                          tclass, first_ns, last_ns, -margin, hold_entry_ns[k]));
        end
      end
    endfunction

    // A frame is whole: its cuts against the rule of its length, the cut
    // at a list hold, and its content against the frames sent
    function void complete(arn_pin_frame item, int length);
      string key;
      int    run;
      if (item.cuts.size() > 0) cut_frames++;
      for (int k = 0; k < item.cuts.size(); k++) begin
        int from = k == 0 ? 0 : item.cuts[k - 1];
        if (!mm_cut_permitted(length, from, item.cuts[k], min_fragment)) begin
          error($sformatf("class %0d frame of %0d bytes cut at byte %0d after a fragment from byte %0d, minimum %0d",
                          item.tclass, length, item.cuts[k], from, min_fragment));
        end
      end

      // After the list hold is seen, a fragment ends at its first permitted cut
      for (int k = 0; k <= item.cuts.size(); k++) begin
        int from = k == 0 ? 0 : item.cuts[k - 1];
        int to   = k < item.cuts.size() ? item.cuts[k] : length;
        run = to - from;
        if (run > worst_run && item.preemptable) worst_run = run;
        if (!item.preemptable) continue;
        for (int n = from + MM_CUT_ALIGN; n < to; n += MM_CUT_ALIGN) begin
          real decision_ns;
          int  period;
          if (!mm_cut_permitted(length, from, n, min_fragment)) continue;
          decision_ns = item.byte_ns[n - MM_CUT_ALIGN] - DECISION_LEAD_NS;
          period      = hold_at(decision_ns - HOLD_SYNC_NS - tolerance_ns);
          if (period < 0 || hold_at(decision_ns + tolerance_ns) != period) continue;
          error($sformatf("class %0d frame of %0d bytes not cut at byte %0d, permitted and decided at %0.1f ns, %0.1f ns after the list hold at %0.1f ns, fragment bytes %0d to %0d",
                          item.tclass, length, n, decision_ns, decision_ns - hold_from_ns[period],
                          hold_from_ns[period], from, to - 1));
          break;
        end
      end

      key = key_of(item.data, length);
      if (expected.exists(key) && expected[key] > 0) begin
        expected[key]--;
      end else begin
        not_expected++;
        error($sformatf("class %0d frame of %0d bytes not expected or seen twice", item.tclass,
                        length));
      end
      if (item.tclass >= 0) frames[item.tclass]++;
    endfunction

    // -------------------------------------------------------------------------
    // End of an mPacket
    // -------------------------------------------------------------------------
    function void end_mpacket(real end_ns);
      mm_kind_e    kind;
      int          frame_count;
      int          fragment_count;
      logic [31:0] check;
      int          length;
      mpackets++;
      for (int i = 0; i < 5; i++) begin
        if (header[i] != MM_PREAMBLE) begin
          error($sformatf("preamble byte %0d is %02h", i + 1, header[i]));
          return;
        end
      end
      kind           = MM_KIND_UNKNOWN;
      frame_count    = -1;
      fragment_count = -1;
      if (header[5] == MM_PREAMBLE) begin
        if (header[6] == MM_SMD_E) kind = MM_KIND_EXPRESS;
        else if (header[6] == MM_SMD_V) kind = MM_KIND_VERIFY;
        else if (header[6] == MM_SMD_R) kind = MM_KIND_RESPOND;
        else begin
          frame_count = mm_code_of(header[6], MM_SMD_S);
          if (frame_count >= 0) kind = MM_KIND_INITIAL;
        end
      end else begin
        frame_count    = mm_code_of(header[5], MM_SMD_C);
        fragment_count = mm_code_of(header[6], MM_FRAGMENT);
        if (frame_count >= 0 && fragment_count >= 0) kind = MM_KIND_CONTINUATION;
      end
      if (kind == MM_KIND_UNKNOWN) begin
        error($sformatf("unknown SMD %02h %02h", header[5], header[6]));
        return;
      end
      if (body.size() < 4) begin
        error($sformatf("mPacket of %0d bytes", body.size()));
        return;
      end
      length = body.size() - 4;
      for (int i = 0; i < 4; i++) check[8*i+:8] = body[length+i];

      case (kind)
        MM_KIND_VERIFY, MM_KIND_RESPOND: begin
          logic [31:0] crc = 32'hFFFF_FFFF;
          bit          zeros = length == MM_VERIFY_BYTES;
          for (int i = 0; i < length; i++) begin
            crc = mm_crc_update(crc, body[i]);
            if (body[i] != 0) zeros = 0;
          end
          if (!zeros || check != mm_mcrc_of(crc)) error("verify or respond mPacket malformed");
        end

        MM_KIND_EXPRESS: begin
          arn_pin_frame item = new();
          logic [31:0]  crc = 32'hFFFF_FFFF;
          for (int i = 0; i < length; i++) begin
            crc = mm_crc_update(crc, body[i]);
            item.data.push_back(body[i]);
            item.byte_ns.push_back(body_ns[i]);
          end
          item.tclass = class_of(item.data);
          if (check != mm_fcs_of(crc)) error($sformatf("express frame of %0d bytes with a bad FCS", length));
          check_span(item.tclass, mpacket_start_ns, end_ns, "express frame");
          if (last_kind_cut) cut_by_express++;
          last_kind_cut = 0;
          if (item.tclass >= 0) begin
            fragments[item.tclass]++;
            complete(item, length);
          end
        end

        default: begin
          arn_pin_frame item;
          if (kind == MM_KIND_INITIAL) begin
            if (open_frame != null) begin
              error($sformatf("SMD-S while the class %0d frame with count %0d is suspended after %0d bytes",
                              open_frame.tclass, open_frame.frame_count, open_frame.data.size()));
            end
            if (count_known && frame_count != next_frame_count) begin
              error($sformatf("SMD-S frame count %0d, expected %0d", frame_count, next_frame_count));
            end
            count_known      = 1;
            next_frame_count = (frame_count + 1) % 4;
            item             = new();
            item.preemptable = 1;
            item.frame_count = frame_count;
            open_frame       = item;
            check_start(frame_count);
          end else begin
            if (open_frame == null) begin
              error($sformatf("SMD-C with frame count %0d and no open frame", frame_count));
              return;
            end
            item = open_frame;
            if (frame_count != item.frame_count || fragment_count != item.next_fragment) begin
              error($sformatf("SMD-C frame count %0d fragment count %0d, expected %0d and %0d",
                              frame_count, fragment_count, item.frame_count, item.next_fragment));
            end
            item.next_fragment = (item.next_fragment + 1) % 4;
            check_start(frame_count);
            if (item.fragment_end_ns.size() > 0 && item.tclass >= 0 && windows[item.tclass] != null &&
                windows[item.tclass].window_at(mpacket_start_ns) !=
                windows[item.tclass].window_at(item.fragment_end_ns[$])) begin
              resumed_later++;
            end
          end
          for (int i = 0; i < length; i++) begin
            item.crc_state = mm_crc_update(item.crc_state, body[i]);
            item.data.push_back(body[i]);
            item.byte_ns.push_back(body_ns[i]);
          end
          if (kind == MM_KIND_INITIAL) item.tclass = class_of(item.data);
          check_hold_bytes(mpacket_start_ns, end_ns, item.tclass);
          item.fragment_start_ns.push_back(mpacket_start_ns);
          item.fragment_end_ns.push_back(end_ns);
          if (item.tclass >= 0) fragments[item.tclass]++;
          check_span(item.tclass, mpacket_start_ns, end_ns,
                     $sformatf("fragment %0d of a %s frame", item.fragment_end_ns.size() - 1,
                               item.cuts.size() > 0 || check != mm_fcs_of(item.crc_state) ? "cut" : "whole"));
          if (check == mm_fcs_of(item.crc_state)) begin
            open_frame    = null;
            last_kind_cut = 0;
            complete(item, item.data.size());
            return;
          end
          if (check != mm_mcrc_of(item.crc_state)) begin
            error($sformatf("class %0d fragment ends after %0d frame bytes with neither mCRC nor FCS",
                            item.tclass, item.data.size()));
            open_frame = null;
            return;
          end
          item.cuts.push_back(item.data.size());
          if (hold_at(end_ns) >= 0) hold_cuts++;
          last_kind_cut = 1;
          return;
        end
      endcase
      if (kind != MM_KIND_EXPRESS) last_kind_cut = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Byte decoder
    // -------------------------------------------------------------------------
    function void take(logic [7:0] data, logic control, int lane, real time_ns);
      case (state)
        0: begin
          if (control && data == XGMII_START) begin
            if (lane != 0 && lane != 4) error($sformatf("start in lane %0d", lane));
            mpacket_start_ns = time_ns;
            header_count     = 0;
            body.delete();
            body_ns.delete();
            state = 1;
          end else if (!(control && (data == XGMII_IDLE || data == XGMII_ERROR))) begin
            error($sformatf("character %02h/%0d between mPackets", data, control));
          end
        end
        1: begin
          if (control) begin
            error("control character in the preamble");
            state = 0;
          end else begin
            header[header_count] = data;
            header_count++;
            if (header_count == 7) state = 2;
          end
        end
        default: begin
          if (!control) begin
            body.push_back(data);
            body_ns.push_back(time_ns);
          end else begin
            if (data != XGMII_TERMINATE) begin
              error($sformatf("mPacket ended by %02h after %0d bytes", data, body.size()));
            end else begin
              end_mpacket(time_ns - LANE_NS);
            end
            state = 0;
          end
        end
      endcase
    endfunction

    task run();
      running = 1;
      forever begin
        longint launch_ps;
        logic [63:0] data;
        logic [7:0]  control;
        @(posedge vif.clk);
        launch_ps = $time;
        @(negedge vif.clk);
        data    = vif.txd;
        control = vif.txc;
        if (!running) continue;
        if ($isunknown({data, control}) || vif.rst_n !== 1'b1) begin
          state = 0;
          continue;
        end
        for (int lane = 0; lane < 8; lane++) begin
          take(data[8*lane+:8], control[lane], lane,
               ptp_of(launch_ps) + LANE_NS * real'(lane));
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Common set-up of the preemption tests
  // ---------------------------------------------------------------------------
  class arn_test_preempt_base extends arn_test_gate_timing;
    arn_mpacket_monitor pins;
    int                 express;
    int                 preempt;
    int                 other;
    longint             list_start_ns;

    function new(arn_tb_env test_env, longint watchdog);
      super.new(test_env, watchdog);
    endfunction

    // Gated port and its three sources, preemption verified with the partner
    task set_up(logic [7:0] pmac_mask, int express_class, int preempt_class, int other_class,
                int add_frag_size);
      verify_status_e status;
      port    = $urandom_range(0, NUM_PORTS - 1);
      express = (port + 1) % NUM_PORTS;
      preempt = (port + 2) % NUM_PORTS;
      other   = (port + 3) % NUM_PORTS;
      block   = arn_tb_gate_tests_pkg::SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();
      env.settings.set_port(express, 1, express_class, 1);
      env.settings.set_port(preempt, 1, preempt_class, 1);
      env.settings.set_port(other, 1, other_class, 1);
      env.settings.set_pmac_mask(port, pmac_mask);
      env.monitors[port].answer_verify = 1;
      env.settings.set_preemption(port, 1, 0, add_frag_size);
      env.settings.wait_verify(port, VERIFY_SUCCEEDED, 200_000, status);
      check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s", port, status.name()));

      pins = new(env, port);
      pins.class_of_ingress[express] = express_class;
      pins.class_of_ingress[preempt] = preempt_class;
      pins.class_of_ingress[other]   = other_class;
      pins.min_fragment              = mm_min_fragment(add_frag_size);
      fork
        pins.run();
      join_none
    endtask

    // Capture lies between the address handshake and the read data
    function void place_pins();
      pins.anchor_ps    = anchor_ps + 1111 + read_cycles * 2222 / 2;
      pins.anchor_ns    = real'(anchor_ns) + 0.5;
      pins.tolerance_ns = real'(read_cycles) * PTP_INCREMENT_NS / 2.0 + 1.0;
    endfunction

    // Starts a list in the future and models it for a number of cycles
    task start_list(arn_gate_list list, int cycles);
      calibrate();
      list.base_ns = anchor_ns + 20_000;
      load_list(list);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(list.base_ns);
      schedule.clear();
      schedule.hold(0, 8'hFF);
      void'(schedule.run(list, list.base_ns, list.base_ns + cycles * list.cycle_time));
      calibrate();
      place_pins();
      pins.set_schedule(schedule);
      list_start_ns = list.base_ns;
    endtask

    // One frame to the gated port with its first byte ready at a simulation time
    function arn_frame send_at(int ingress, int size, longint ready_ps);
      arn_frame item;
      item              = build_frame(station(port, 0), station(ingress, 0), size);
      item.ingress_port = ingress;
      item.ready_ps     = ready_ps;
      env.send(item);
      pins.expect_frame(item);
      return item;
    endfunction

    // Simulation time of a PTP time, not earlier than now
    function longint sim_at(real ptp_ns);
      longint time_ps = pins.ps_of(ptp_ns);
      return time_ps > $time ? time_ps : $time;
    endfunction

    function string margin_text(real margin_ns);
      return margin_ns > 1.0e12 ? "none" : $sformatf("%0.1f ns", margin_ns);
    endfunction

    task finish_checks(string name, longint end_ns);
      check(real'(ptp_at(env.cycles())) < real'(end_ns), "traffic outlasted the modelled schedule");
      check_anchor();
      check(pins.missing() == 0,
            $sformatf("%0d of %0d frames never seen whole at the pins", pins.missing(),
                      pins.expected_total));
      check(pins.open_frame == null, "a preemptable frame is still open at the end");
      $display("FIGURE %s %0d mPackets, %0d frames, %0d cut, %0d resumed in a later window, %0d cuts followed by an express frame, least margin %s after an opening and %s before a close with %0.1f ns spread and %0.1f ns guard band, tolerance %0.1f ns (make top-default.%s)",
               name, pins.mpackets, pins.expected_total - pins.missing(), pins.cut_frames,
               pins.resumed_later, pins.cut_by_express, margin_text(pins.least_open_ns),
               margin_text(pins.least_close_ns),
               pins.spread_ns, pins.guard_ns, pins.tolerance_ns, name);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Express bursts just before a preemptable close
  // ---------------------------------------------------------------------------
  // Class 2 is preemptable and open for the first 5 us of an 8-us cycle,
  // class 7 is express and open for the first 7 us. In every other cycle four
  // class 2 frames wait at the opening, sized so that the last one ends 400
  // to 900 ns before the close and fits whole when it is picked. A burst of
  // class 7 frames reaches the pins while that frame is on the line, at one
  // of six offsets before the close, and is longer than the room left, so the
  // remainder no longer fits. The cycle after it carries only the remainder.
  class arn_test_preempt_gate_burst extends arn_test_preempt_base;
    localparam int     CYCLES        = 26;
    localparam longint CYCLE_NS      = 8_000;
    localparam longint CLOSE_NS      = 5_000;
    localparam int     GUARD_BYTES   = 16;
    localparam int     FRAMES        = 4;
    localparam longint SLACK_NS[6]   = '{400, 500, 600, 700, 800, 900};
    localparam longint OFFSETS[6]    = '{1_000, 1_100, 1_250, 1_400, 1_600, 1_900};

    // Start character to the request of a 64-byte express frame, and the
    // request to the pins, from Port MAC section 3.5.4
    localparam real    EXPRESS_PATH_NS = 200.0;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
    endfunction

    virtual task run();
      arn_gate_list list;
      set_up(8'h04, 7, 2, 2, 0);
      write_sch(SCH_GUARD_BAND_REG, GUARD_BYTES);
      pins.guard_ns = real'(GUARD_BYTES) * BYTE_NS;

      list = new();
      list.add(8'h84, CLOSE_NS);
      list.add(8'h80, 2_000);
      list.add(8'h00, 1_000);
      list.cycle_time = CYCLE_NS;
      list.extension  = 0;
      start_list(list, CYCLES + 8);

      for (int cycle = 1; cycle < CYCLES; cycle++) begin
        real    cycle_ns = real'(list_start_ns + cycle * CYCLE_NS);
        int     step     = (cycle / 2) % 6;
        longint busy_ns  = CLOSE_NS - SLACK_NS[step];
        int     frame_wire = int'(real'(busy_ns) / BYTE_NS) / FRAMES;
        int     burst    = 3 + (cycle / 2) % 3;
        real    at_ns;

        if (cycle % 2 == 1) begin
          // queued while the gate is closed, 8 preamble and 12 gap bytes a frame
          for (int k = 0; k < FRAMES; k++) begin
            void'(send_at(preempt, frame_wire - 20 - $urandom_range(0, 8),
                          sim_at(cycle_ns - 2_800.0 + real'(k) * 500.0)));
          end

          // the burst, stored and forwarded frame by frame
          at_ns = cycle_ns + real'(CLOSE_NS - OFFSETS[step]) - EXPRESS_PATH_NS -
                  real'($urandom_range(0, 60));
          for (int k = 0; k < burst; k++) begin
            int size = k == 0 ? 64 : $urandom_range(100, 250);
            void'(send_at(express, size, sim_at(at_ns - real'(size) * BYTE_NS)));
            at_ns += real'(size + 20) * BYTE_NS;
          end
        end else if (cycle % 4 == 0) begin
          // express frames late in the class 7 window
          void'(send_at(express, $urandom_range(64, 1000),
                        sim_at(cycle_ns + 6_000.0 + real'($urandom_range(0, 400)))));
        end
        env.wait_cycles(int'(real'(CYCLE_NS) / PTP_INCREMENT_NS));
      end
      env.drain(400_000, 6_000);

      check(pins.resumed_later > 0, "no preemptable remainder waited for the next window");
      check(pins.cut_by_express > 0, "no preemptable frame was cut for an express frame");
      check(pins.frames[7] > 0 && pins.frames[2] > 0,
            $sformatf("classes 7 and 2 sent %0d and %0d frames", pins.frames[7], pins.frames[2]));
      finish_checks("preempt_gate_burst", list_start_ns + (CYCLES + 8) * CYCLE_NS);
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Preemptable floods through a gate that opens and closes
  // ---------------------------------------------------------------------------
  // Class 1 (64-byte flood) and class 3 (mixed sizes) are preemptable and
  // open for 2.5 us of a 4-us cycle. Express class 6 is open throughout and
  // sends between them.
  class arn_test_preempt_flood_gates extends arn_test_preempt_base;
    localparam int     CYCLES     = 100;
    localparam longint CYCLE_NS   = 4_000;
    localparam int     FLOODS     = 3;
    localparam int     FLOOD_64   = 240;
    localparam int     FLOOD_MIX  = 40;
    localparam int     SPACING    = 14;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_200_000);
    endfunction

    virtual task run();
      arn_gate_list list;
      set_up(8'h0A, 6, 1, 3, 0);

      list = new();
      list.add(8'hFF, 2_500);
      list.add(8'h40, 1_500);
      list.cycle_time = CYCLE_NS;
      list.extension  = 0;
      start_list(list, CYCLES);

      for (int flood = 0; flood < FLOODS; flood++) begin
        real    from_ns = real'(list_start_ns + (2 + flood * SPACING) * CYCLE_NS) +
                          real'($urandom_range(0, 3_999));
        longint from_ps = sim_at(from_ns);

        // back to back at line rate: 64 bytes, 8 of preamble, 12 of gap
        for (int k = 0; k < FLOOD_64; k++) begin
          void'(send_at(preempt, 64, from_ps + longint'(k) * 67_200));
        end
        for (int k = 0; k < FLOOD_MIX; k++) begin
          void'(send_at(other, k % 4 == 0 ? 64 : $urandom_range(64, 1518),
                        from_ps + longint'(k) * 400_000));
        end
        for (int k = 0; k < 24; k++) begin
          void'(send_at(express, $urandom_range(64, 256),
                        from_ps + longint'(k) * 700_000 + $urandom_range(0, 300) * 1000));
        end
        env.wait_cycles(int'(real'(SPACING * CYCLE_NS) / PTP_INCREMENT_NS));
      end
      env.drain(400_000, 6_000);

      check(pins.frames[1] == FLOODS * FLOOD_64,
            $sformatf("class 1 sent %0d of %0d frames", pins.frames[1], FLOODS * FLOOD_64));
      check(pins.frames[3] == FLOODS * FLOOD_MIX,
            $sformatf("class 3 sent %0d of %0d frames", pins.frames[3], FLOODS * FLOOD_MIX));
      check(pins.cut_frames > 0, "no preemptable frame was cut");
      finish_checks("preempt_flood_gates", list_start_ns + CYCLES * CYCLE_NS);
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // addFragSize 1 to 3 against Set-And-Hold-MAC and Set-And-Release-MAC
  // ---------------------------------------------------------------------------
  // Classes 2 (preemptable) and 7 (express) are open throughout a 5-us cycle
  // whose last 2 us start with Set-And-Hold-MAC, and Set-And-Release-MAC
  // starts the cycle. Only the list hold keeps class 2 off the line in the
  // held window. HOLD_ADVANCE grows by 128 byte times for every step of
  // addFragSize, the growth of the longest run to a permitted cut. Frames of
  // 2M + 3 bytes and just below cannot be cut once they have started.
  class arn_test_preempt_frag_size extends arn_test_preempt_base;
    localparam int     CYCLES   = 24;
    localparam longint CYCLE_NS = 5_000;

    int     checked_cuts[4];

    function new(arn_tb_env test_env);
      super.new(test_env, 1_800_000);
    endfunction

    // ADD_FRAG_SIZE changes only while PREEMPT_ENABLE is clear
    task frag_size(int add_frag_size);
      verify_status_e status;
      env.settings.set_preemption(port, 0, 0, add_frag_size);
      env.wait_cycles(200);
      env.settings.set_preemption(port, 1, 0, add_frag_size);
      env.settings.wait_verify(port, VERIFY_SUCCEEDED, 200_000, status);
      check(status == VERIFY_SUCCEEDED, $sformatf("port %0d verify status %s with addFragSize %0d",
                                                  port, status.name(), add_frag_size));
      pins.min_fragment = mm_min_fragment(add_frag_size);
    endtask

    virtual task run();
      set_up(8'h04, 7, 2, 2, 0);
      for (int add_frag_size = 1; add_frag_size <= 3; add_frag_size++) begin
        arn_gate_list list;
        longint       advance_ns;
        int           minimum;
        int           errors_before;
        int           cuts_before;
        minimum    = mm_min_fragment(add_frag_size);
        advance_ns = RESET_HOLD_ADVANCE_NS + (longint'(128 * add_frag_size) * 8 + 9) / 10;
        frag_size(add_frag_size);
        write_sch(SCH_HOLD_ADVANCE_REG, 32'(advance_ns));

        list = new();
        list.add(8'h84, 3_000, OP_RELEASE_MAC);
        list.add(8'h84, 2_000, OP_HOLD_MAC);
        list.cycle_time = CYCLE_NS;
        list.extension  = 0;
        pins.least_close_ns = 1.0e18;
        pins.worst_run      = 0;
        cuts_before         = pins.hold_cuts;
        errors_before       = pins.errors;
        start_list(list, CYCLES + 12);
        pins.hold_from_ns.delete();
        pins.hold_until_ns.delete();
        pins.hold_entry_ns.delete();
        pins.least_hold_ns = 1.0e18;
        pins.add_hold_periods(list, list_start_ns, CYCLES + 12, advance_ns, min_latency_ns);

        for (int cycle = 1; cycle < CYCLES; cycle++) begin
          real cycle_ns = real'(list_start_ns + cycle * CYCLE_NS);
          // frames that run 2M + 3 bytes and less without a permitted cut
          for (int k = 0; k < 6; k++) begin
            int size = k % 2 == 0 ? 4 + 2 * minimum + 3 - 8 * ((cycle + k) % 3)
                                  : $urandom_range(64, 1518);
            void'(send_at(preempt, size, sim_at(cycle_ns - 3_000.0 + real'(k) * 400.0)));
          end
          void'(send_at(express, $urandom_range(64, 300),
                        sim_at(cycle_ns + real'($urandom_range(200, 4_600)))));
          env.wait_cycles(int'(real'(CYCLE_NS) / PTP_INCREMENT_NS));
        end
        env.drain(400_000, 6_000);
        write_sch(SCH_GATE_ENABLED, 0);

        checked_cuts[add_frag_size] = pins.hold_cuts - cuts_before;
        check(pins.hold_cuts > cuts_before,
              $sformatf("no preemptable frame was cut at the list hold with addFragSize %0d",
                        add_frag_size));
        $display("FIGURE preempt_frag_size addFragSize %0d HOLD_ADVANCE %0d ns: %0d cuts in a list hold, last preemptable byte %s before Set-And-Hold-MAC at the least, longest fragment %0d bytes, %0d errors (make top-default.preempt_frag_size)",
                 add_frag_size, advance_ns, checked_cuts[add_frag_size], margin_text(pins.least_hold_ns),
                 pins.worst_run, pins.errors - errors_before);
      end
      finish_checks("preempt_frag_size", list_start_ns + (CYCLES + 12) * CYCLE_NS);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_preempt_test(string name, arn_tb_env env);
    arn_test_preempt_gate_burst  gate_burst;
    arn_test_preempt_flood_gates flood_gates;
    arn_test_preempt_frag_size   frag_size;
    case (name)
      "preempt_gate_burst":  begin gate_burst = new(env);  return gate_burst;  end
      "preempt_flood_gates": begin flood_gates = new(env); return flood_gates; end
      "preempt_frag_size":   begin frag_size = new(env);   return frag_size;   end
      default:               return null;
    endcase
  endfunction

endpackage
