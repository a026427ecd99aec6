// =============================================================================
// arn_tb_bfm_pkg.sv : XGMII, AXI4-Lite and AXI4-Stream bus-functional models
// =============================================================================

package arn_tb_bfm_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;

  localparam logic [7:0] XGMII_IDLE      = 8'h07;
  localparam logic [7:0] XGMII_START     = 8'hFB;
  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;
  localparam logic [7:0] XGMII_ERROR     = 8'hFE;
  localparam logic [7:0] PREAMBLE_BYTE   = 8'h55;
  localparam logic [7:0] SFD_BYTE        = 8'hD5;
  localparam int         MIN_GAP         = 9;
  localparam int         AVERAGE_GAP     = 12;
  localparam longint     XGMII_PERIOD_PS = 6_400;
  localparam int         MAX_DEFICIT     = 3;

  // ---------------------------------------------------------------------------
  // Observed frame
  // ---------------------------------------------------------------------------
  class arn_observed;
    int            port;
    byte unsigned  data[$];                 // FCS included on XGMII, excluded on the CPU stream
    bit            fcs_ok;
    bit            coding_error;
    longint        start_ps;
    int            start_lane;
    longint        first_byte_ps;
    longint        end_ps;
    longint        first_byte_cycle;
    cpu_out_user_t user;
    bit            preemptable;             // started with SMD-S
    int            cuts[$];                 // frame byte at which each continuation began
    longint        fragment_end_ps[$];      // terminate of each fragment
  endclass

  // Receivers of BFM events
  virtual class arn_listener;
    pure virtual function void ingress_done(arn_frame item);
    pure virtual function void egress_frame(arn_observed item);
  endclass

  // ---------------------------------------------------------------------------
  // pcap file, nanosecond resolution
  // ---------------------------------------------------------------------------
  class arn_pcap_writer;
    int fd;

    function void put32(int unsigned value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    function void put16(int unsigned value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function new(string path);
      fd = $fopen(path, "wb");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      put32(32'hA1B2_3C4D);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    function void write(const ref byte unsigned data[$], input longint time_ps);
      longint ns;
      ns = time_ps / 1000;
      put32(int'(ns / 1_000_000_000));
      put32(int'(ns % 1_000_000_000));
      put32(data.size());
      put32(data.size());
      foreach (data[i]) $fwrite(fd, "%c", data[i]);
    endfunction

    function void close();
      $fclose(fd);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // XGMII driver
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [7:0] data;
    logic       control;
    byte        mark;                       // 1 start, 2 last byte
    arn_frame   item;
  } xgmii_char_t;

  class arn_xgmii_driver;
    int                     port;
    virtual arn_tb_xgmii_if vif;
    arn_listener            listener;
    arn_frame               pending[$];
    arn_frame               urgent[$];      // respond mPackets, ahead of frames
    xgmii_char_t            chars[$];
    int                     in_flight;
    longint                 appended;
    int                     gap_count;
    int                     deficit;
    bit                     enabled;
    int                     frame_count;    // of the next SMD-S
    int                     responds_sent;
    int                     verifies_sent;

    function new(int port_index, virtual arn_tb_xgmii_if port_vif);
      port      = port_index;
      vif       = port_vif;
      gap_count = 1000;
      enabled   = 1;
    endfunction

    function void push_char(logic [7:0] data, logic control, byte mark = 0,
                            arn_frame item = null);
      xgmii_char_t value;
      value.data    = data;
      value.control = control;
      value.mark    = mark;
      value.item    = item;
      chars.push_back(value);
      appended++;
      if (control && data == XGMII_IDLE && gap_count < 1000) gap_count++;
    endfunction

    // Idles up to the gap, then the deficit idle count picks lane 0 or 4
    function void append_gap(int gap_bytes, int start_lane);
      int extra;
      int remainder;
      bit idle_link;
      idle_link = gap_count >= gap_bytes + 4;
      extra     = gap_bytes > gap_count ? gap_bytes - gap_count : 0;
      remainder = int'((appended + extra) % 4);
      if (idle_link) begin
        deficit = 0;
        while ((appended + extra) % 8 != start_lane % 8) extra++;
      end else if (remainder != 0) begin
        if (deficit + remainder <= MAX_DEFICIT && extra >= remainder) begin
          extra   -= remainder;
          deficit += remainder;
        end else begin
          extra  += 4 - remainder;
          deficit = deficit > 4 - remainder ? deficit - (4 - remainder) : 0;
        end
      end
      repeat (extra) push_char(XGMII_IDLE, 1'b1);
    endfunction

    // One mPacket: start, seven header bytes, body with its check, terminate.
    // The start and last byte marks of a frame go on its first and last
    // mPacket.
    function void append_mpacket(arn_frame item, logic [7:0] header[7],
                                 const ref byte unsigned body[$], input bit first,
                                 input bit last, input int error_offset = -1);
      push_char(XGMII_START, 1'b1, first ? 1 : 0, item);
      foreach (header[i]) push_char(header[i], 1'b0);
      foreach (body[i]) begin
        byte mark;
        mark = (last && i == body.size() - 1) ? 2 : 0;
        if (i == error_offset) push_char(XGMII_ERROR, 1'b1, mark, item);
        else push_char(body[i], 1'b0, mark, item);
      end
      push_char(XGMII_TERMINATE, 1'b1);
      gap_count = 1;
    endfunction

    function void header_of(output logic [7:0] header[7], input logic [7:0] byte6,
                            input logic [7:0] byte7);
      for (int i = 0; i < 5; i++) header[i] = PREAMBLE_BYTE;
      header[5] = byte6;
      header[6] = byte7;
    endfunction

    function void append_frame(arn_frame item);
      byte unsigned body[$];
      logic [7:0]   header[7];
      append_gap(item.gap_bytes, item.start_lane);
      in_flight++;
      case (item.kind)
        MPACKET_VERIFY, MPACKET_RESPOND: begin
          logic [31:0] check;
          repeat (VERIFY_BYTES) body.push_back(8'h00);
          check = check_word(body, VERIFY_BYTES, 1);
          if (item.bad_mcrc_fragment == 0) check ^= 32'h1;
          for (int i = 0; i < 4; i++) body.push_back(check[8*i+:8]);
          header_of(header, PREAMBLE_BYTE, item.kind == MPACKET_VERIFY ? SMD_V : SMD_R);
          append_mpacket(item, header, body, 1, 1);
          if (item.kind == MPACKET_VERIFY) verifies_sent++;
          else responds_sent++;
        end
        MPACKET_PREEMPTABLE, MPACKET_CONTINUATION: append_fragments(item);
        default: begin
          body = item.data;
          append_fcs(body);
          if (item.error == STIM_BAD_FCS) body[body.size()-1] ^= 8'h01;
          header_of(header, PREAMBLE_BYTE, SMD_E);
          append_mpacket(item, header, body, 1, 1,
                         item.error == STIM_ERROR_CHAR ? item.error_offset : -1);
        end
      endcase
    endfunction

    // A preemptable frame cut before each of item.cuts. Every fragment but
    // the last ends with the mCRC of the frame so far, the last with the FCS.
    function void append_fragments(arn_frame item);
      int count;
      int bounds[$];
      int first_sent;
      int last_sent;
      count = item.frame_count >= 0 ? item.frame_count : frame_count;
      if (item.kind == MPACKET_PREEMPTABLE) frame_count = (frame_count + 1) % 4;
      bounds.push_back(0);
      foreach (item.cuts[i]) bounds.push_back(item.cuts[i]);
      bounds.push_back(item.data.size());
      first_sent = -1;
      last_sent  = -1;
      for (int f = bounds.size() - 2; f >= 0; f--) begin
        if (!dropped(item, f)) begin
          first_sent = f;
          if (last_sent < 0) last_sent = f;
        end
      end
      for (int f = 0; f < bounds.size() - 1; f++) begin
        byte unsigned body[$];
        logic [7:0]   header[7];
        logic [31:0]  check;
        bit           final_fragment;
        int           fragment_count;
        final_fragment = f == bounds.size() - 2;
        if (f > 0) begin
          append_gap(item.fragment_gap_bytes, $urandom_range(0, 1) * 4);
          if (f == 1) begin
            foreach (item.interleave[i]) begin
              append_frame(item.interleave[i]);
              append_gap(item.fragment_gap_bytes, $urandom_range(0, 1) * 4);
            end
          end
        end
        if (dropped(item, f)) continue;
        body  = item.data[bounds[f]:bounds[f+1]-1];
        check = check_word(item.data, bounds[f+1], !final_fragment);
        if (f == item.bad_mcrc_fragment) check ^= 32'h0000_0100;
        for (int i = 0; i < 4; i++) body.push_back(check[8*i+:8]);
        fragment_count = (f - 1 + (item.skip_count_fragment >= 0 && f >= item.skip_count_fragment
                                   ? 1 : 0)) % 4;
        if (f == 0 && item.kind == MPACKET_PREEMPTABLE) begin
          header_of(header, PREAMBLE_BYTE, SMD_S[count]);
        end else begin
          header_of(header, SMD_C[count], FRAG_CODE[f == 0 ? 0 : fragment_count]);
        end
        append_mpacket(item, header, body, f == first_sent, f == last_sent);
      end
    endfunction

    function bit dropped(arn_frame item, int fragment);
      foreach (item.drop_fragments[i]) if (item.drop_fragments[i] == fragment) return 1;
      return 0;
    endfunction

    function void send(arn_frame item);
      pending.push_back(item);
    endfunction

    // A respond or verify mPacket, sent at the next mPacket boundary
    function void send_urgent(mpacket_kind_e kind);
      arn_frame item;
      item      = new();
      item.kind = kind;
      urgent.push_back(item);
    endfunction

    function bit idle();
      return pending.size() == 0 && urgent.size() == 0 && in_flight == 0;
    endfunction

    function void begin_run();
      vif.rxd = {8{XGMII_IDLE}};
      vif.rxc = 8'hFF;
    endfunction

    // One word a falling edge. The testbench top calls step from a static
    // process, because a class waiting on a virtual interface clock is woken
    // at every time step of every clock to test its edge.
    function void step();
      logic [63:0] data;
      logic [ 7:0] control;

      // idle word with nothing to send
      if (chars.size() == 0 && !(enabled && (urgent.size() > 0 || (pending.size() > 0
                                              && $time >= pending[0].ready_ps)))) begin
        appended += 8;
        if (gap_count < 1000) gap_count = gap_count > 992 ? 1000 : gap_count + 8;
        vif.rxd = {8{XGMII_IDLE}};
        vif.rxc = 8'hFF;
        return;
      end

      while (chars.size() < 8) begin
        if (enabled && urgent.size() > 0) begin
          append_frame(urgent.pop_front());
        end else if (enabled && pending.size() > 0 && $time >= pending[0].ready_ps) begin
          append_frame(pending.pop_front());
        end else begin
          push_char(XGMII_IDLE, 1'b1);
        end
      end
      for (int lane = 0; lane < 8; lane++) begin
        xgmii_char_t value;
        value                = chars.pop_front();
        data[8*lane+:8]      = value.data;
        control[lane]        = value.control;
        if (value.mark == 1) value.item.start_ps = $time;
        if (value.mark == 2) begin
          value.item.last_byte_ps = $time;
          value.item.sent         = 1;
          in_flight--;
          if (listener != null && value.item.kind inside {MPACKET_EXPRESS, MPACKET_PREEMPTABLE}) begin
            listener.ingress_done(value.item);
          end
        end
      end
      vif.rxd = data;
      vif.rxc = control;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // XGMII monitor
  // ---------------------------------------------------------------------------
  class arn_xgmii_monitor;
    int                     port;
    bit                     receive_side;   // watch the driver instead of the switch
    virtual arn_tb_xgmii_if vif;
    virtual arn_tb_core_if  core_vif;
    arn_listener            listener;
    arn_pcap_writer         pcap;
    int                     errors;
    int                     frames;
    int                     state;          // 0 idle, 1 preamble, 2 data
    int                     preamble_count;
    int                     gap_count;
    int                     deficit;
    arn_observed            current;
    longint                 time_ps;
    longint                 bytes_seen;

    // MAC merge decode
    logic [7:0]             header[7];
    byte unsigned           body[$];
    int                     kind_seen;
    int                     mpacket_count;
    int                     fragment_count;
    arn_observed            reassembly;
    int                     reassembly_count;
    int                     expected_fragment;
    int                     fragment_start;
    int                     next_frame_count;
    bit                     check_frame_count = 1;
    bit                     check_cut_rule    = 1;
    bit                     abandon_allowed;
    int                     min_fragment      = 60;
    bit                     answer_verify;
    arn_xgmii_driver        partner;
    longint                 mpackets;
    int                     verifies_seen;
    int                     responds_seen;
    int                     fragments_seen;
    int                     continuations_sent;   // SMD-C headers since the port reset
    int                     reassembled;
    int                     preemptable_frames;
    int                     abandoned;
    int                     mm_notes;
    bit                     trace;

    // Measurement window: first start to last end, with preamble and gap
    bit                     window_open;
    longint                 window_frames;
    longint                 window_bytes;
    longint                 window_first_ps;
    longint                 window_last_ps;
    longint                 window_first_bytes;
    longint                 window_last_bytes;
    longint                 window_max_bytes;

    function new(int port_index, bit receive, virtual arn_tb_xgmii_if port_vif,
                 virtual arn_tb_core_if core, string pcap_path);
      port         = port_index;
      receive_side = receive;
      vif          = port_vif;
      core_vif     = core;
      pcap         = new(pcap_path);
      gap_count    = -1;
      trace        = $test$plusargs("MM_TRACE");
    endfunction

    function void open_window();
      window_open   = 1;
      window_frames = 0;
      window_bytes  = 0;
    endfunction

    // Line share of the window, the last gap included
    function real window_share();
      real span_ps;
      if (window_frames == 0) return 0.0;
      span_ps = real'(window_last_ps - window_first_ps) + 800.0 * AVERAGE_GAP;
      return real'(window_bytes) * 800.0 / span_ps;
    endfunction

    // Line share of an egress window that started one stored frame late
    // and ends one stored frame late. Store and forward shifts the window by
    // the difference between the last and the first frame, so that
    // difference is taken out before the share is compared with the offer.
    function real forwarded_share();
      real span_ps;
      if (window_frames == 0) return 0.0;
      span_ps = real'(window_last_ps - window_first_ps) + 800.0 * AVERAGE_GAP
              - 800.0 * real'(window_last_bytes - window_first_bytes);
      if (span_ps <= 0.0) return 0.0;
      return real'(window_bytes) * 800.0 / span_ps;
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR %0t xgmii %s %0d: %s", $time, receive_side ? "rx" : "tx", port, text);
    endfunction

    // The driver plants MAC merge errors on purpose, so on the receive side
    // they are only noted
    function void mm_error(string text);
      if (!receive_side) begin
        error(text);
      end else begin
        mm_notes++;
        $display("NOTE %0t xgmii rx %0d: %s", $time, port, text);
      end
    endfunction

    function void finish_frame(bit cut);
      current.end_ps       = time_ps;
      current.fcs_ok       = fcs_good(current.data);
      current.coding_error |= cut;
      pcap.write(current.data, current.start_ps);
      frames++;
      if (window_open) begin
        if (window_frames == 0) begin
          window_first_ps    = current.start_ps;
          window_first_bytes = current.data.size() + 8 + AVERAGE_GAP;
        end
        if (window_frames == 0 || current.data.size() + 8 + AVERAGE_GAP > window_max_bytes) begin
          window_max_bytes = current.data.size() + 8 + AVERAGE_GAP;
        end
        window_frames++;
        window_bytes      += current.data.size() + 8 + AVERAGE_GAP;
        window_last_ps     = time_ps;
        window_last_bytes  = current.data.size() + 8 + AVERAGE_GAP;
      end
      if (listener != null) listener.egress_frame(current);
      current = null;
    endfunction

    // Header of the mPacket: bytes 1 to 7 after the start
    function void classify();
      for (int i = 0; i < 5; i++) begin
        if (header[i] != PREAMBLE_BYTE) begin
          mm_error("bad preamble");
          kind_seen = -1;
          return;
        end
      end
      if (header[5] == PREAMBLE_BYTE) begin
        mpacket_count = code_index(header[6], SMD_S);
        case (header[6])
          SMD_E:   kind_seen = MPACKET_EXPRESS;
          SMD_V:   kind_seen = MPACKET_VERIFY;
          SMD_R:   kind_seen = MPACKET_RESPOND;
          default: kind_seen = mpacket_count >= 0 ? int'(MPACKET_PREEMPTABLE) : -1;
        endcase
        if (kind_seen < 0) mm_error($sformatf("unknown SMD %02h", header[6]));
      end else begin
        mpacket_count  = code_index(header[5], SMD_C);
        fragment_count = code_index(header[6], FRAG_CODE);
        kind_seen      = MPACKET_CONTINUATION;
        continuations_sent++;
        if (mpacket_count < 0 || fragment_count < 0) begin
          mm_error($sformatf("unknown SMD-C %02h or fragment count %02h", header[5], header[6]));
          kind_seen = -1;
        end
      end
    endfunction

    // Body bytes less the four check bytes, and whether the check is the
    // FCS or the mCRC of the frame so far
    function void end_mpacket(bit cut);
      logic [31:0] check;
      int          length;
      bit          fcs_match;
      bit          mcrc_match;
      mpackets++;
      if (trace) begin
        $display("TRACE %0t xgmii %s %0d: mPacket kind %0d frame count %0d fragment count %0d, %0d bytes%s",
                 $time, receive_side ? "rx" : "tx", port, kind_seen, mpacket_count, fragment_count,
                 body.size(), cut ? ", cut" : "");
      end
      if (kind_seen < 0) return;
      if (current != null && current.coding_error) cut = 1;

      // Express frames keep the old path, cut or not
      if (kind_seen == MPACKET_EXPRESS) begin
        current.data = body;
        finish_frame(cut);
        return;
      end

      if (kind_seen == MPACKET_VERIFY || kind_seen == MPACKET_RESPOND) begin
        bit good;
        good = !cut && body.size() == VERIFY_BYTES + 4;
        for (int i = 0; i < VERIFY_BYTES && good; i++) good = body[i] == 8'h00;
        if (good) good = take_check(body, VERIFY_BYTES) == check_word(body, VERIFY_BYTES, 1);
        if (!good) begin
          mm_error($sformatf("%s mPacket of %0d bytes with a bad body or mCRC",
                          kind_seen == MPACKET_VERIFY ? "verify" : "respond", body.size()));
          return;
        end
        if (kind_seen == MPACKET_VERIFY) begin
          verifies_seen++;
          if (answer_verify && partner != null) partner.send_urgent(MPACKET_RESPOND);
        end else begin
          responds_seen++;
        end
        return;
      end

      // Fragments of a preemptable frame
      if (kind_seen == MPACKET_PREEMPTABLE) begin
        if (reassembly != null) begin
          if (abandon_allowed) abandoned++;
          else mm_error("SMD-S while a preemptable frame is suspended");
          reassembly = null;
        end
        if (check_frame_count && mpacket_count != next_frame_count) begin
          mm_error($sformatf("SMD-S frame count %0d, expected %0d", mpacket_count, next_frame_count));
        end
        next_frame_count   = (mpacket_count + 1) % 4;
        preemptable_frames++;
        abandon_allowed    = 0;
        reassembly         = current;
        reassembly.preemptable = 1;
        fragment_start     = 0;
        expected_fragment  = 0;
        reassembly_count   = mpacket_count;
      end else begin
        if (reassembly == null) begin
          mm_error("SMD-C with no open frame");
          current = null;
          return;
        end
        fragments_seen++;
        if (mpacket_count != reassembly_count || fragment_count != expected_fragment) begin
          mm_error($sformatf("SMD-C frame count %0d fragment count %0d, expected %0d and %0d",
                          mpacket_count, fragment_count, reassembly_count, expected_fragment));
          // The receive side discards the frame as the partner would. The
          // transmit side has failed already and keeps the frame, so that
          // one fault does not turn every later frame into a mismatch.
          if (receive_side) begin
            reassembly = null;
            return;
          end
        end
        expected_fragment = (expected_fragment + 1) % 4;
        current = null;
      end

      if (cut || body.size() < 4) begin
        reassembly.data = {reassembly.data, body};
        current = reassembly;
        reassembly = null;
        finish_frame(1);
        return;
      end
      length = body.size() - 4;
      for (int i = 0; i < length; i++) reassembly.data.push_back(body[i]);
      check      = take_check(body, length);
      fcs_match  = check == check_word(reassembly.data, reassembly.data.size(), 0);
      mcrc_match = check == check_word(reassembly.data, reassembly.data.size(), 1);
      reassembly.fragment_end_ps.push_back(time_ps);
      if (mcrc_match) begin
        check_fragment(reassembly.data.size() - fragment_start, "fragment");
        if (reassembly.data.size() % 8 != 0 && check_cut_rule) begin
          mm_error($sformatf("fragment cut after %0d bytes, not a multiple of 8",
                          reassembly.data.size()));
        end
        reassembly.cuts.push_back(reassembly.data.size());
        fragment_start = reassembly.data.size();
        return;
      end
      if (!fcs_match) begin
        mm_error($sformatf("fragment with neither mCRC nor FCS after %0d frame bytes",
                           reassembly.data.size()));
        reassembly = null;
        return;
      end
      if (reassembly.cuts.size() > 0) begin
        check_fragment(reassembly.data.size() - fragment_start, "final fragment");
        reassembled++;
      end
      for (int i = 0; i < 4; i++) reassembly.data.push_back(check[8*i+:8]);
      current    = reassembly;
      reassembly = null;
      finish_frame(0);
    endfunction

    function logic [31:0] take_check(const ref byte unsigned data[$], input int length);
      logic [31:0] check;
      for (int i = 0; i < 4; i++) check[8*i+:8] = data[length+i];
      return check;
    endfunction

    // Every fragment, the last included, holds at least the minimum
    function void check_fragment(int length, string what);
      if (check_cut_rule && length < min_fragment) begin
        mm_error($sformatf("%s of %0d bytes, minimum %0d", what, length, min_fragment));
      end
    endfunction

    function void take(logic [7:0] data, logic control, int lane);
      case (state)
        0: begin
          if (control && data == XGMII_START) begin
            if (lane != 0 && lane != 4) error($sformatf("start in lane %0d", lane));
            if (gap_count >= 0) begin
              if (gap_count < MIN_GAP) error($sformatf("gap of %0d bytes", gap_count));
              deficit = deficit + AVERAGE_GAP - gap_count;
              if (deficit < 0) deficit = 0;
              if (deficit > MAX_DEFICIT) begin
                error($sformatf("idle deficit %0d after a gap of %0d", deficit, gap_count));
                deficit = 0;
              end
            end
            current                  = new();
            current.port             = port;
            current.start_ps         = time_ps;
            current.start_lane       = lane;
            state                    = 1;
            preamble_count           = 0;
            body.delete();
          end else if (control && data == XGMII_IDLE) begin
            if (gap_count >= 0 && gap_count < 1000) gap_count++;
          end else if (control && data == XGMII_ERROR) begin
            // error characters after a cut frame
            if (gap_count >= 0 && gap_count < 1000) gap_count++;
          end else begin
            error($sformatf("character %02h/%0d between frames", data, control));
          end
        end
        1: begin
          if (control) begin
            error("control character in the preamble");
            state     = 0;
            gap_count = -1;
            current   = null;
          end else begin
            header[preamble_count] = data;
            preamble_count++;
            if (preamble_count == 7) begin
              if (trace) begin
                $display("TRACE %0t xgmii %s %0d: header %02h %02h %02h %02h %02h %02h %02h", $time,
                         receive_side ? "rx" : "tx", port, header[0], header[1], header[2],
                         header[3], header[4], header[5], header[6]);
              end
              classify();
              state = 2;
            end
          end
        end
        default: begin
          if (!control) begin
            if (body.size() == 0) begin
              current.first_byte_ps    = time_ps;
              current.first_byte_cycle = core_vif.cycles;
            end
            body.push_back(data);
          end else if (data == XGMII_TERMINATE) begin
            end_mpacket(0);
            state     = 0;
            gap_count = 1;
          end else if (data == XGMII_ERROR) begin
            if (current != null) current.coding_error = 1;
          end else begin
            end_mpacket(1);
            state     = 0;
            gap_count = (data == XGMII_IDLE) ? 1 : -1;
          end
        end
      endcase
    endfunction

    // Bytes of the frame in progress on the line, 0 between frames
    function int busy_bytes();
      if (state == 2 && kind_seen == MPACKET_EXPRESS) return body.size();
      if (reassembly != null) return reassembly.data.size() + (state == 2 ? body.size() : 0);
      if (state == 2 && kind_seen == MPACKET_PREEMPTABLE) return body.size();
      return 0;
    endfunction

    // One word a falling edge, called by the testbench top
    function void step();
      logic [63:0] data;
      logic [ 7:0] control;
      time_ps = $time;
      if (receive_side) begin
        data    = vif.rxd;
        control = vif.rxc;
      end else begin
        data    = vif.txd;
        control = vif.txc;
      end
      // A reset restarts the frame count and may abandon a suspended frame
      if (vif.rst_n !== 1'b1) begin
        next_frame_count   = 0;
        abandon_allowed    = 1;
        continuations_sent = 0;
      end
      if (core_vif.rst_n !== 1'b1) abandon_allowed = 1;
      if ($isunknown({data, control})) begin
        if (vif.rst_n === 1'b1 && core_vif.rst_n === 1'b1) error("unknown value on the bus");
        if (state == 2) end_mpacket(1);
        state     = 0;
        gap_count = -1;
        return;
      end
      bytes_seen += 8;

      // whole idle and data words
      if (state == 0 && control == 8'hFF && data == {8{XGMII_IDLE}}) begin
        if (gap_count >= 0 && gap_count < 1000) begin
          gap_count = gap_count > 992 ? 1000 : gap_count + 8;
        end
        return;
      end
      if (state == 2 && control == 8'h00) begin
        if (body.size() == 0) begin
          current.first_byte_ps    = time_ps;
          current.first_byte_cycle = core_vif.cycles;
        end
        for (int lane = 0; lane < 8; lane++) body.push_back(data[8*lane+:8]);
        return;
      end

      for (int lane = 0; lane < 8; lane++) take(data[8*lane+:8], control[lane], lane);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------
  class arn_axil_master;
    virtual arn_tb_axil_if vif;
    int                    max_delay = 3;
    int                    timeout_cycles = 300_000;

    function new(virtual arn_tb_axil_if bus_vif);
      vif = bus_vif;
    endfunction

    function void init();
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.rready  = 0;
      vif.awprot  = 0;
      vif.arprot  = 0;
      vif.awaddr  = 0;
      vif.araddr  = 0;
      vif.wdata   = 0;
      vif.wstrb   = 0;
    endfunction

    task pause();
      repeat ($urandom_range(0, max_delay)) @(negedge vif.clk);
    endtask

    task wait_cycles(string what, ref int count);
      count++;
      if (count > timeout_cycles) $fatal(1, "AXI4-Lite %s not accepted in %0d cycles", what, count);
      @(negedge vif.clk);
    endtask

    task send_address(logic [23:0] address);
      int  count;
      bit  ready;
      pause();
      vif.awaddr  = address;
      vif.awprot  = 3'($urandom);
      vif.awvalid = 1;
      do begin
        ready = vif.awready;
        wait_cycles("write address", count);
      end while (!ready);
      vif.awvalid = 0;
    endtask

    task send_data(logic [31:0] data, logic [3:0] strobe);
      int count;
      bit ready;
      pause();
      vif.wdata  = data;
      vif.wstrb  = strobe;
      vif.wvalid = 1;
      do begin
        ready = vif.wready;
        wait_cycles("write data", count);
      end while (!ready);
      vif.wvalid = 0;
    endtask

    task write(logic [23:0] address, logic [31:0] data, output logic [1:0] response,
               input logic [3:0] strobe = 4'hF);
      int count;
      bit done;
      @(negedge vif.clk);
      fork
        send_address(address);
        send_data(data, strobe);
      join
      pause();
      vif.bready = 1;
      do begin
        done     = vif.bvalid;
        response = vif.bresp;
        wait_cycles("write response", count);
      end while (!done);
      vif.bready = 0;
    endtask

    // With immediate set, arvalid rises in the current cycle
    task read(logic [23:0] address, output logic [31:0] data, output logic [1:0] response,
              input bit immediate = 0);
      int count;
      bit ready;
      bit done;
      if (!immediate) begin
        @(negedge vif.clk);
        pause();
      end
      vif.araddr  = address;
      vif.arprot  = 3'($urandom);
      vif.arvalid = 1;
      do begin
        ready = vif.arready;
        wait_cycles("read address", count);
      end while (!ready);
      vif.arvalid = 0;
      pause();
      vif.rready = 1;
      count      = 0;
      do begin
        done     = vif.rvalid;
        data     = vif.rdata;
        response = vif.rresp;
        wait_cycles("read data", count);
      end while (!done);
      vif.rready = 0;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // CPU stream master, to s_axis_cpu
  // ---------------------------------------------------------------------------
  class arn_cpu_master;
    virtual arn_tb_core_if vif;
    arn_listener           listener;
    arn_frame              pending[$];
    int                    gap_percent = 20;
    longint                beats;
    longint                stall_cycles;

    function new(virtual arn_tb_core_if core_vif);
      vif = core_vif;
    endfunction

    function void send(arn_frame item);
      pending.push_back(item);
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    task run();
      vif.s_tvalid = 0;
      vif.s_tdata  = '0;
      vif.s_tkeep  = '0;
      vif.s_tlast  = 0;
      vif.s_tuser  = '0;
      forever begin
        arn_frame     item;
        cpu_in_user_t user;
        int           beat_count;
        @(negedge vif.clk);
        if (pending.size() == 0 || $time < pending[0].ready_ps) continue;
        item            = pending.pop_front();
        user            = '0;
        user.directed   = item.directed;
        user.port       = 4'(item.directed_port);
        user.tclass     = 3'(item.directed_class);
        user.ts_request = item.ts_request;
        user.tag        = 8'(item.ts_tag);
        beat_count      = (item.data.size() + 7) / 8;
        item.start_ps   = $time;
        for (int beat = 0; beat < beat_count; beat++) begin
          bit ready;
          while ($urandom_range(0, 99) < gap_percent) begin
            vif.s_tvalid = 0;
            @(negedge vif.clk);
          end
          for (int i = 0; i < 8; i++) begin
            int index;
            index = 8 * beat + i;
            vif.s_tdata[8*i+:8] = index < item.data.size() ? item.data[index] : 8'($urandom);
            vif.s_tkeep[i]      = index < item.data.size();
          end
          vif.s_tlast  = beat == beat_count - 1;
          // tuser is only sampled on the first beat
          vif.s_tuser  = beat == 0 ? user : cpu_in_user_t'($urandom);
          vif.s_tvalid = 1;
          do begin
            ready = vif.s_tready;
            @(negedge vif.clk);
            if (!ready) stall_cycles++;
          end while (!ready);
          beats++;
        end
        vif.s_tvalid      = 0;
        item.last_byte_ps = $time;
        item.sent         = 1;
        if (listener != null) listener.ingress_done(item);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // CPU stream slave, from m_axis_cpu
  // ---------------------------------------------------------------------------
  class arn_cpu_slave;
    virtual arn_tb_core_if vif;
    arn_listener           listener;
    int                    ready_percent = 100;
    int                    errors;
    arn_observed           current;
    longint                frames;

    function new(virtual arn_tb_core_if core_vif);
      vif = core_vif;
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR %0t m_axis_cpu: %s", $time, text);
    endfunction

    task run();
      vif.m_tready = 0;
      forever begin
        @(negedge vif.clk);
        vif.m_tready = $urandom_range(0, 99) < ready_percent;
        if (!(vif.m_tvalid && vif.m_tready)) continue;
        if (current == null) begin
          current               = new();
          current.port          = CPU_PORT;
          current.start_ps      = $time;
          current.first_byte_ps = $time;
          current.user          = vif.m_tuser;
          current.fcs_ok        = 1;
        end else if (vif.m_tuser != current.user) begin
          error("tuser changed inside a frame");
        end
        if (!vif.m_tlast && vif.m_tkeep != 8'hFF) error($sformatf("tkeep %02h before tlast",
                                                                 vif.m_tkeep));
        for (int i = 0; i < 8; i++) begin
          if (vif.m_tkeep[i]) begin
            if (i > 0 && !vif.m_tkeep[i-1]) error("tkeep not contiguous");
            current.data.push_back(vif.m_tdata[8*i+:8]);
          end
        end
        if (vif.m_tlast) begin
          if (vif.m_tkeep == 8'h00) error("empty last beat");
          current.end_ps = $time;
          frames++;
          if (listener != null) listener.egress_frame(current);
          current = null;
        end
      end
    endtask
  endclass

endpackage
