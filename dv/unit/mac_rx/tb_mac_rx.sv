// =============================================================================
// tb_mac_rx.sv : MAC merge receive unit testbench
// =============================================================================

// The line model and the reference model follow the port MAC specification,
// sections 2.6 to 2.11. Models are updated with blocking assignments inside
// clocked blocks.
/* verilator lint_off BLKSEQ */
module tb_mac_rx;
  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int          CORE_HALF_PS   = 1111;
  localparam int          XGMII_HALF_PS  = 3200;
  localparam longint      CORE_PERIOD_PS = 2222;
  localparam longint      LANE_PS        = 800;
  // Port MAC section 2.5: a receive stamp holds the time of a core edge 5.42
  // to 7.64 ns after the first byte after the SFD crosses the pins.
  localparam longint      STAMP_MIN_PS   = 5_420;
  localparam longint      STAMP_MAX_PS   = 7_646;
  localparam longint      WATCHDOG       = 64'd3_000_000;
  localparam logic [31:0] CRC_POLY       = 32'hEDB8_8320;
  localparam logic [31:0] MCRC_XOR       = 32'hFFFF_0000;
  localparam int          JUMBO          = 9216;

  localparam logic [7:0] CHAR_IDLE      = 8'h07;
  localparam logic [7:0] CHAR_START     = 8'hFB;
  localparam logic [7:0] CHAR_TERMINATE = 8'hFD;
  localparam logic [7:0] CHAR_ERROR     = 8'hFE;

  localparam logic [7:0] SMD_E = 8'hD5;
  localparam logic [7:0] SMD_V = 8'h07;
  localparam logic [7:0] SMD_R = 8'h19;

  localparam byte unsigned SMD_S [4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam byte unsigned SMD_C [4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam byte unsigned FRAG  [4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------
  // Clocks and DUT
  // ---------------------------------------------------------------------------
  logic core_clk;
  logic xgmii_clk;
  logic core_rst_n;
  logic xgmii_rst_n;

  logic       [63:0] xgmii_rxd;
  logic       [ 7:0] xgmii_rxc;
  logic              cfg_rx_enable;
  frame_len_t        cfg_max_len;
  logic       [1:0]  mac_fwd_valid;
  chan_word_t [1:0]  mac_fwd_word;
  timestamp_t [1:0]  mac_fwd_ts;
  logic       [1:0]  fwd_mac_ready;
  timestamp_t        tb_mac_rx_time;
  logic              mac_mgmt_rx_overflow;
  logic              rx_joint_active;
  logic [15:0]       port_drops_gray;
  logic              rx_tx_verify_seen;
  logic              rx_tx_respond_seen;
  logic [31:0]       ass_error_gray;
  logic [31:0]       smd_error_gray;
  logic [31:0]       ass_ok_gray;
  logic [31:0]       frag_gray;
  logic              port_rst_sync_n;

  // The port reset reaches the unit through the port MAC's synchronizer.
  arn_reset_sync u_port_reset_sync (
    .clk       (xgmii_clk),
    .rst_in_n  (xgmii_rst_n),
    .rst_out_n (port_rst_sync_n)
  );

  arn_mac_rx u_dut (
    .xgmii_clk                   (xgmii_clk),
    .port_rst_n                  (port_rst_sync_n),
    .core_clk                    (core_clk),
    .core_rst_n                  (core_rst_n),
    .xgmii_rxd                   (xgmii_rxd),
    .xgmii_rxc                   (xgmii_rxc),
    .cfg_rx_enable               (cfg_rx_enable),
    .cfg_max_len                 (cfg_max_len),
    .mac_fwd_valid               (mac_fwd_valid),
    .mac_fwd_word                (mac_fwd_word),
    .mac_fwd_ts                  (mac_fwd_ts),
    .fwd_mac_ready               (fwd_mac_ready),
    .tb_mac_rx_time              (tb_mac_rx_time),
    .mac_mgmt_rx_overflow        (mac_mgmt_rx_overflow),
    .rx_joint_active             (rx_joint_active),
    .decode_core_port_drops_gray (port_drops_gray),
    .rx_tx_verify_seen           (rx_tx_verify_seen),
    .rx_tx_respond_seen          (rx_tx_respond_seen),
    .mm_rx_ass_error_gray        (ass_error_gray),
    .mm_rx_smd_error_gray        (smd_error_gray),
    .mm_rx_ass_ok_gray           (ass_ok_gray),
    .mm_rx_frag_gray             (frag_gray)
  );

  initial begin
    core_clk  = 1'b0;
    xgmii_clk = 1'b0;
  end

  always #(CORE_HALF_PS) core_clk = !core_clk;
  always #(XGMII_HALF_PS) xgmii_clk = !xgmii_clk;

  longint cycle;

  always @(posedge core_clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d core cycles", cycle);
    end
  end

  // The port time carries the time of the previous core edge in picoseconds.
  always @(posedge core_clk) begin
    tb_mac_rx_time <= 78'($time);
  end

  int errors;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at %0t: %s", $time, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference CRC, one bit at a time
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] ref_fcs(bytes_t data);
    /*verilator no_inline_task*/
    logic [31:0] crc;
    logic        feedback;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      for (int b = 0; b < 8; b++) begin
        feedback = crc[0] ^ data[i][b];
        crc      = crc >> 1;
        if (feedback) begin
          crc = crc ^ CRC_POLY;
        end
      end
    end
    return ~crc;
  endfunction

  function automatic bytes_t slice_bytes(bytes_t data, int from, int to);
    /*verilator no_inline_task*/
    bytes_t result;
    for (int i = from; i < to; i++) begin
      result.push_back(data[i]);
    end
    return result;
  endfunction

  function automatic bytes_t random_bytes(int length);
    /*verilator no_inline_task*/
    bytes_t result;
    for (int i = 0; i < length; i++) begin
      result.push_back(8'($urandom));
    end
    return result;
  endfunction

  function automatic logic [31:0] gray_to_binary(logic [31:0] gray);
    logic [31:0] value;
    value[31] = gray[31];
    for (int i = 30; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Line driver
  // ---------------------------------------------------------------------------
  // Whole mPackets are queued in zero time. A word is taken every cycle, and a
  // short remainder is padded with idles, which leaves the queue empty, so the
  // next lane is always the queue size modulo 8.
  logic [8:0] line_q[$];
  int         line_tag_q[$];
  int         driven_tag;
  int         driven_lane;
  longint     smd_time[int];
  int         smd_lane[int];
  int         next_tag;

  initial begin
    xgmii_rxd  = {8{CHAR_IDLE}};
    xgmii_rxc  = '1;
    driven_tag = 0;
    next_tag   = 1;
  end

  always @(negedge xgmii_clk) begin
    driven_tag = 0;
    for (int lane = 0; lane < 8; lane++) begin
      if (line_q.size() != 0) begin
        {xgmii_rxc[lane], xgmii_rxd[8*lane +: 8]} = line_q.pop_front();
        if (line_tag_q[0] != 0) begin
          driven_tag  = line_tag_q[0];
          driven_lane = lane;
        end
        void'(line_tag_q.pop_front());
      end else begin
        xgmii_rxc[lane]         = 1'b1;
        xgmii_rxd[8*lane +: 8] = CHAR_IDLE;
      end
    end
  end

  always @(posedge xgmii_clk) begin
    if (driven_tag != 0) begin
      smd_time[driven_tag] = $time;
      smd_lane[driven_tag] = driven_lane;
    end
  end

  // The byte in lane i of a word crosses the pins 0.8 ns x i after the edge
  // that samples the word, and the timestamp point is the byte after the SFD.
  function automatic longint point_time(int tag);
    return smd_time[tag] + LANE_PS * longint'(smd_lane[tag] + 1);
  endfunction

  function automatic void line_push(logic control, byte unsigned value, int tag);
    line_q.push_back({control, value});
    line_tag_q.push_back(tag);
  endfunction

  function automatic void line_idle(int count);
    for (int i = 0; i < count; i++) begin
      line_push(1'b1, CHAR_IDLE, 0);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the receive side
  // ---------------------------------------------------------------------------
  typedef struct {
    rx_error_t error;
    bytes_t    data;
    int        tag;
    int        conts;
  } expect_t;

  typedef enum int {
    MP_EXPRESS,
    MP_START,
    MP_CONT,
    MP_VERIFY,
    MP_RESPOND,
    MP_UNKNOWN
  } mp_kind_t;

  expect_t expect_q [2][$];

  int     model_max_len;
  bit     model_enable;
  bit     model_open;
  int     model_frame_count;
  int     model_expect_frag;
  bit     model_cont_seen;
  int     model_tag;
  bytes_t model_data;
  int     model_ass_error;
  int     model_smd_error;
  int     model_ass_ok;
  int     model_frag_rx;
  int     model_port_drops;
  int     model_conts;
  int     model_verify;
  int     model_respond;

  function automatic void expect_frame(int channel, rx_error_t error, bytes_t data, int tag);
    expect_t entry;
    entry.error = error;
    entry.data  = data;
    entry.tag   = tag;
    entry.conts = (channel == 1) ? model_conts : 0;
    expect_q[channel].push_back(entry);
  endfunction

  function automatic void model_close(rx_error_t error);
    expect_frame(1, error, model_data, model_tag);
    if (error == RX_FRAGMENT) begin
      model_ass_error++;
    end
    model_open = 1'b0;
  endfunction

  function automatic mp_kind_t model_classify(byte unsigned smd6, byte unsigned smd7,
                                              output int frame_count, output int frag_count);
    mp_kind_t kind;
    bit       c_found;
    bit       f_found;
    kind        = MP_UNKNOWN;
    frame_count = 0;
    frag_count  = 0;
    c_found     = 1'b0;
    f_found     = 1'b0;
    if (smd6 == 8'h55) begin
      if (smd7 == SMD_E) begin
        kind = MP_EXPRESS;
      end else if (smd7 == SMD_V) begin
        kind = MP_VERIFY;
      end else if (smd7 == SMD_R) begin
        kind = MP_RESPOND;
      end else begin
        for (int i = 0; i < 4; i++) begin
          if (smd7 == SMD_S[i]) begin
            kind        = MP_START;
            frame_count = i;
          end
        end
      end
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (smd6 == SMD_C[i]) begin
          c_found     = 1'b1;
          frame_count = i;
        end
        if (smd7 == FRAG[i]) begin
          f_found    = 1'b1;
          frag_count = i;
        end
      end
      if (c_found && f_found) begin
        kind = MP_CONT;
      end
    end
    return kind;
  endfunction

  // Applies one mPacket as the line carries it. coding: the mPacket ends at
  // an error character after its data, and check is not sent.
  function automatic void model_mpacket(byte unsigned smd6, byte unsigned smd7, bytes_t data,
                                        logic [31:0] check, bit coding, int tag);
    mp_kind_t    kind;
    int          frame_count;
    int          frag_count;
    bit          take;
    logic [31:0] fcs;
    bytes_t      whole;
    int          total;

    kind = model_classify(smd6, smd7, frame_count, frag_count);
    take = 1'b0;

    case (kind)
      MP_EXPRESS: begin
        if (!model_enable) begin
          model_port_drops++;
        end else begin
          whole = data;
          for (int i = 0; i < 4; i++) begin
            whole.push_back(check[8*i +: 8]);
          end
          total = whole.size();
          if (coding) begin
            expect_frame(0, RX_CODING, data, tag);
          end else if (total > model_max_len) begin
            expect_frame(0, RX_OVERSIZE, data, tag);
          end else if (total < MIN_FRAME_BYTES) begin
            expect_frame(0, RX_RUNT, data, tag);
          end else if (check != ref_fcs(data)) begin
            expect_frame(0, RX_FCS, data, tag);
          end else begin
            expect_frame(0, RX_OK, data, tag);
          end
        end
      end
      MP_START: begin
        if (model_open) begin
          model_close(RX_FRAGMENT);
        end
        if (!model_enable) begin
          model_port_drops++;
        end else begin
          model_open        = 1'b1;
          model_frame_count = frame_count;
          model_expect_frag = 0;
          model_cont_seen   = 1'b0;
          model_tag         = tag;
          model_conts       = 0;
          model_data        = {};
          take              = 1'b1;
        end
      end
      MP_CONT: begin
        model_frag_rx++;
        if (!model_open) begin
          model_smd_error++;
        end else if (frame_count != model_frame_count || frag_count != model_expect_frag) begin
          model_close(RX_FRAGMENT);
        end else begin
          model_cont_seen   = 1'b1;
          model_conts++;
          model_expect_frag = (model_expect_frag + 1) % 4;
          take              = 1'b1;
        end
      end
      MP_VERIFY, MP_RESPOND: begin
        if (!coding && data.size() == 60 && check == (ref_fcs(data) ^ MCRC_XOR)) begin
          if (kind == MP_VERIFY) begin
            model_verify++;
          end else begin
            model_respond++;
          end
        end
      end
      default: begin
        model_smd_error++;
      end
    endcase

    if (take) begin
      foreach (data[i]) begin
        model_data.push_back(data[i]);
      end
      total = model_data.size() + 4;
      fcs   = ref_fcs(model_data);
      if (total > model_max_len) begin
        model_close(RX_OVERSIZE);
      end else if (coding) begin
        model_close(RX_CODING);
      end else if (data.size() == 0) begin
        model_close(model_cont_seen ? RX_FRAGMENT : RX_FCS);
      end else if (check == (fcs ^ MCRC_XOR)) begin
        // stays open
      end else if (check == fcs) begin
        if (total < MIN_FRAME_BYTES) begin
          model_close(RX_RUNT);
        end else begin
          if (model_cont_seen) begin
            model_ass_ok++;
          end
          model_close(RX_OK);
        end
      end else begin
        model_close(model_cont_seen ? RX_FRAGMENT : RX_FCS);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Line generator
  // ---------------------------------------------------------------------------
  // gap: idles after the previous terminate, at least 4. lane: 0, 4, or -1
  // for the first of the two after the gap.
  int gap_min;
  int gap_max;
  int force_lane;

  // Transmitter view of one preemptable frame, cut at the given points.
  bytes_t tx_frame;
  int     tx_frame_count;
  int     tx_cuts[$];

  // The sender is a class, whose methods are compiled out of line. As module
  // functions they were inlined at each of the hundred or so calls of the test
  // sequence, into 13 MB of C++.
  class line_sender;
    function void send_mpacket(byte unsigned smd6, byte unsigned smd7, bytes_t data,
                               logic [31:0] check, int error_at);
      int tag;
      int lane;
      tag = next_tag++;
      line_idle($urandom_range(gap_max, gap_min));
      lane = ($urandom_range(1, 0) == 1) ? 4 : 0;
      if (force_lane >= 0) begin
        lane = force_lane;
      end
      while ((line_q.size() % 8) != lane) begin
        line_idle(1);
      end
      line_push(1'b1, CHAR_START, 0);
      for (int i = 0; i < 5; i++) begin
        line_push(1'b0, 8'h55, 0);
      end
      line_push(1'b0, smd6, 0);
      line_push(1'b0, smd7, tag);
      for (int i = 0; i < data.size(); i++) begin
        if (i == error_at) begin
          break;
        end
        line_push(1'b0, data[i], 0);
      end
      if (error_at >= 0) begin
        line_push(1'b1, CHAR_ERROR, 0);
      end else begin
        for (int i = 0; i < 4; i++) begin
          line_push(1'b0, check[8*i +: 8], 0);
        end
        line_push(1'b1, CHAR_TERMINATE, 0);
      end
      model_mpacket(smd6, smd7, (error_at >= 0) ? slice_bytes(data, 0, error_at) : data, check,
                    error_at >= 0, tag);
    endfunction

    function void send_express(bytes_t data);
      send_mpacket(8'h55, SMD_E, data, ref_fcs(data), -1);
    endfunction

    function void tx_begin(int length, int fragments);
      int points[$];
      int cut;
      bit seen;
      tx_frame = random_bytes(length);
      tx_cuts  = {};
      for (int i = 1; i < fragments; i++) begin
        cut = $urandom_range(length - 1, 1);
        seen = 1'b0;
        foreach (points[p]) begin
          seen = seen || (points[p] == cut);
        end
        if (!seen) begin
          points.push_back(cut);
        end
      end
      points.sort();
      foreach (points[i]) begin
        tx_cuts.push_back(points[i]);
      end
      tx_cuts.push_back(length);
    endfunction

    // Sends fragment index of the current frame. flags: bit 0 bad check, bit 1
    // wrong fragment count, bit 2 wrong frame count, bit 3 error character.
    function void tx_fragment(int index, int flags);
      int          from;
      int          to;
      logic [31:0] check;
      byte unsigned smd6;
      byte unsigned smd7;
      int          frag;
      int          count;
      from  = (index == 0) ? 0 : tx_cuts[index - 1];
      to    = tx_cuts[index];
      check = ref_fcs(slice_bytes(tx_frame, 0, to));
      if (index != tx_cuts.size() - 1) begin
        check = check ^ MCRC_XOR;
      end
      if (flags[0]) begin
        check = check ^ 32'h0000_0010;
      end
      count = (tx_frame_count + (flags[2] ? 1 : 0)) % 4;
      frag  = (index - 1 + (flags[1] ? 1 : 0)) % 4;
      if (index == 0) begin
        smd6 = 8'h55;
        smd7 = SMD_S[count];
      end else begin
        smd6 = SMD_C[count];
        smd7 = FRAG[frag];
      end
      send_mpacket(smd6, smd7, slice_bytes(tx_frame, from, to), check,
                   flags[3] ? (to - from) / 2 : -1);
    endfunction

    function void tx_whole_frame(int length, int fragments, int express_max);
      tx_begin(length, fragments);
      for (int i = 0; i < tx_cuts.size(); i++) begin
        tx_fragment(i, 0);
        for (int e = $urandom_range(express_max, 0); e > 0; e--) begin
          send_express(random_bytes($urandom_range(300, 60)));
        end
      end
      tx_frame_count = (tx_frame_count + 1) % 4;
    endfunction
  endclass

  line_sender sender;

  function automatic bytes_t zero_bytes(int length);
    bytes_t result;
    for (int i = 0; i < length; i++) begin
      result.push_back(8'h00);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Core side monitor
  // ---------------------------------------------------------------------------
  int     ready_percent [2];
  bytes_t got_data [2];
  bit     got_open [2];
  longint got_ts [2];
  int     frames_checked [2];
  int     stamps_checked;
  longint stamp_low [2];
  longint stamp_high [2];
  longint stamp_sum [2];
  int     stamp_count [2];
  int     verify_pulses;
  int     respond_pulses;
  int     overflow_pulses;

  always @(posedge core_clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      fwd_mac_ready[ch] <= ($urandom_range(99, 0) < ready_percent[ch]);
    end
    if (mac_mgmt_rx_overflow) begin
      overflow_pulses++;
    end
  end

  always @(posedge xgmii_clk) begin
    if (rx_tx_verify_seen) begin
      verify_pulses++;
    end
    if (rx_tx_respond_seen) begin
      respond_pulses++;
    end
  end

  // While the preemptable channel is stalled, frames refused at their SMD-S
  // are skipped. A frame is matched to its entry by its timestamp.
  bit loose;
  int refused;
  int cut_frames;

  function automatic bit stamp_fits(int ch, int tag);
    longint offset;
    if (!smd_time.exists(tag)) begin
      return 1'b0;
    end
    offset = got_ts[ch] - point_time(tag);
    return (offset >= STAMP_MIN_PS) && (offset <= STAMP_MAX_PS);
  endfunction

  // A frame refused at its SMD-S leaves its continuations with no frame open.
  function automatic void refuse(expect_t entry);
    refused++;
    model_smd_error += entry.conts;
    if (entry.conts > 0 && entry.error == RX_OK) begin
      model_ass_ok--;
    end
  endfunction

  function automatic void check_frame(int ch);
    expect_t entry;
    rx_error_t error;
    error = mac_fwd_word[ch].error;
    if (loose && ch == 1) begin
      while (expect_q[ch].size() != 0 && !stamp_fits(ch, expect_q[ch][0].tag)) begin
        refuse(expect_q[ch].pop_front());
      end
      if (error == RX_OVERFLOW && expect_q[ch].size() != 0) begin
        void'(expect_q[ch].pop_front());
        frames_checked[ch]++;
        cut_frames++;
        return;
      end
    end
    if (expect_q[ch].size() == 0) begin
      fail($sformatf("channel %0d: unexpected frame of %0d bytes, code %s", ch,
                     got_data[ch].size(), error.name()));
      return;
    end
    entry = expect_q[ch].pop_front();
    frames_checked[ch]++;
    if (error != entry.error) begin
      fail($sformatf("channel %0d: code %s, expected %s (frame %0d, %0d bytes)", ch,
                     error.name(), entry.error.name(), frames_checked[ch], entry.data.size()));
      return;
    end
    if (entry.error == RX_OK) begin
      if (got_data[ch].size() != entry.data.size()) begin
        fail($sformatf("channel %0d: %0d bytes, expected %0d", ch, got_data[ch].size(),
                       entry.data.size()));
      end else begin
        foreach (entry.data[i]) begin
          if (got_data[ch][i] != entry.data[i]) begin
            fail($sformatf("channel %0d: byte %0d is %02x, expected %02x", ch, i,
                           got_data[ch][i], entry.data[i]));
            break;
          end
        end
      end
    end
    if (smd_time.exists(entry.tag)) begin
      longint offset;
      int     lane;
      offset = got_ts[ch] - point_time(entry.tag);
      lane   = (smd_lane[entry.tag] == 7) ? 0 : 1;
      stamps_checked++;
      if (offset < STAMP_MIN_PS || offset > STAMP_MAX_PS) begin
        fail($sformatf("channel %0d: lane-%0d start stamped %0d ps after its timestamp point",
                       ch, 4 * lane, offset));
      end
      if (offset < stamp_low[lane]) stamp_low[lane] = offset;
      if (offset > stamp_high[lane]) stamp_high[lane] = offset;
      stamp_sum[lane] += offset;
      stamp_count[lane]++;
    end else begin
      fail($sformatf("channel %0d: no SMD time for the frame", ch));
    end
  endfunction

  always @(posedge core_clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (mac_fwd_valid[ch] && fwd_mac_ready[ch]) begin
        if (mac_fwd_word[ch].start) begin
          if (got_open[ch]) begin
            fail($sformatf("channel %0d: start word inside a frame", ch));
          end
          got_open[ch] = 1'b1;
          got_data[ch] = {};
          got_ts[ch]   = longint'(mac_fwd_ts[ch]);
        end else if (!got_open[ch]) begin
          fail($sformatf("channel %0d: word outside a frame", ch));
        end
        for (int i = 0; i < int'(mac_fwd_word[ch].bytes); i++) begin
          got_data[ch].push_back(mac_fwd_word[ch].data[8*i +: 8]);
        end
        if (mac_fwd_word[ch].last) begin
          check_frame(ch);
          got_open[ch] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks at quiet points
  // ---------------------------------------------------------------------------
  task automatic wait_xgmii(int cycles);
    repeat (cycles) @(posedge xgmii_clk);
  endtask

  task automatic drain();
    while (line_q.size() != 0) begin
      @(posedge xgmii_clk);
    end
    wait_xgmii(60);
  endtask

  task automatic check_state(string phase);
    drain();
    for (int ch = 0; ch < 2; ch++) begin
      if (expect_q[ch].size() != 0) begin
        fail($sformatf("%s: channel %0d still expects %0d frames", phase, ch,
                       expect_q[ch].size()));
        expect_q[ch] = {};
      end
    end
    if (int'(gray_to_binary(ass_error_gray)) != model_ass_error) begin
      fail($sformatf("%s: AssError %0d, expected %0d", phase, gray_to_binary(ass_error_gray),
                     model_ass_error));
    end
    if (int'(gray_to_binary(smd_error_gray)) != model_smd_error) begin
      fail($sformatf("%s: SmdError %0d, expected %0d", phase, gray_to_binary(smd_error_gray),
                     model_smd_error));
    end
    if (int'(gray_to_binary(ass_ok_gray)) != model_ass_ok) begin
      fail($sformatf("%s: AssOk %0d, expected %0d", phase, gray_to_binary(ass_ok_gray),
                     model_ass_ok));
    end
    if (int'(gray_to_binary(frag_gray)) != model_frag_rx) begin
      fail($sformatf("%s: FragCountRx %0d, expected %0d", phase, gray_to_binary(frag_gray),
                     model_frag_rx));
    end
    if (int'(gray_to_binary({16'b0, port_drops_gray})) != model_port_drops) begin
      fail($sformatf("%s: port drops %0d, expected %0d", phase,
                     gray_to_binary({16'b0, port_drops_gray}), model_port_drops));
    end
    if (verify_pulses != model_verify || respond_pulses != model_respond) begin
      fail($sformatf("%s: verify %0d respond %0d, expected %0d and %0d", phase, verify_pulses,
                     respond_pulses, model_verify, model_respond));
    end
    $display("%s: express %0d preemptable %0d frames, AssError %0d SmdError %0d AssOk %0d FragRx %0d",
             phase, frames_checked[0], frames_checked[1], model_ass_error, model_smd_error,
             model_ass_ok, model_frag_rx);
  endtask

  // A reset of either domain closes the reassembly. After a port reset, a
  // frame whose start word the core has taken ends with RX_ABORT. A core
  // reset clears the core, so the monitor drops its open frames. Only the
  // port reset clears the counters.
  task automatic domain_reset(bit port);
    drain();
    if (model_open && port) begin
      expect_frame(1, RX_ABORT, model_data, model_tag);
    end
    model_open = 1'b0;
    if (port) begin
      model_ass_error  = 0;
      model_smd_error  = 0;
      model_ass_ok     = 0;
      model_frag_rx    = 0;
      model_port_drops = 0;
      xgmii_rst_n = 1'b0;
    end else begin
      core_rst_n = 1'b0;
      @(posedge core_clk);
      got_open[0] = 1'b0;
      got_open[1] = 1'b0;
    end
    wait (!rx_joint_active);
    wait_xgmii(4);
    xgmii_rst_n = 1'b1;
    core_rst_n  = 1'b1;
    wait (rx_joint_active);
    wait_xgmii(20);
  endtask

  // ---------------------------------------------------------------------------
  // Stamp figures per start lane
  // ---------------------------------------------------------------------------
  function automatic void clear_stamp_figures();
    for (int lane = 0; lane < 2; lane++) begin
      stamp_low[lane]   = 64'h7FFF_FFFF_FFFF_FFFF;
      stamp_high[lane]  = -64'sd1;
      stamp_sum[lane]   = 0;
      stamp_count[lane] = 0;
    end
  endfunction

  // Each lane spans nearly one core period and no more, and the lane means
  // agree to well under the 3.2 ns of a half word.
  function automatic void check_stamp_figures(string phase);
    real mean [2];
    for (int lane = 0; lane < 2; lane++) begin
      if (stamp_count[lane] == 0) begin
        fail($sformatf("%s: no stamp of a lane-%0d start", phase, 4 * lane));
        return;
      end
      mean[lane] = real'(stamp_sum[lane]) / real'(stamp_count[lane]);
      $display("FIGURE mac_rx %s: lane-%0d stamp less timestamp point %0d to %0d ps, mean %.0f ps over %0d frames (make unit-mac_rx)",
               phase, 4 * lane, stamp_low[lane], stamp_high[lane], mean[lane],
               stamp_count[lane]);
      if (stamp_high[lane] - stamp_low[lane] > CORE_PERIOD_PS + 4) begin
        fail($sformatf("%s: lane-%0d stamps spread over %0d ps", phase, 4 * lane,
                       stamp_high[lane] - stamp_low[lane]));
      end
      // a narrow spread means the starts did not sweep the clock phase
      if (stamp_high[lane] - stamp_low[lane] < CORE_PERIOD_PS - 300) begin
        fail($sformatf("%s: lane-%0d stamps spread over only %0d ps", phase, 4 * lane,
                       stamp_high[lane] - stamp_low[lane]));
      end
    end
    if (mean[0] - mean[1] > 300.0 || mean[1] - mean[0] > 300.0) begin
      fail($sformatf("%s: lane means %.0f and %.0f ps apart", phase, mean[0], mean[1]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    sender           = new;
    errors           = 0;
    cycle            = 0;
    model_open       = 1'b0;
    model_ass_error  = 0;
    model_smd_error  = 0;
    model_ass_ok     = 0;
    model_frag_rx    = 0;
    model_port_drops = 0;
    model_verify     = 0;
    model_respond    = 0;
    verify_pulses    = 0;
    respond_pulses   = 0;
    overflow_pulses  = 0;
    stamps_checked   = 0;
    loose            = 1'b0;
    refused          = 0;
    cut_frames       = 0;
    model_conts      = 0;
    for (int ch = 0; ch < 2; ch++) begin
      frames_checked[ch] = 0;
      got_open[ch]       = 1'b0;
    end
    clear_stamp_figures();
    force_lane       = -1;
    gap_min          = 4;
    gap_max          = 11;
    ready_percent[0] = 90;
    ready_percent[1] = 90;
    cfg_rx_enable    = 1'b1;
    cfg_max_len      = frame_len_t'(JUMBO);
    model_max_len    = JUMBO;
    model_enable     = 1'b1;
    tx_frame_count   = 0;
    // Resets start high so that their first fall is an edge, and assertions
    // wait until the reset has reached every flop.
    $assertoff;
    core_rst_n       = 1'b1;
    xgmii_rst_n      = 1'b1;
    #1;
    core_rst_n  = 1'b0;
    xgmii_rst_n = 1'b0;
    #20000;
    $asserton;
    core_rst_n  = 1'b1;
    xgmii_rst_n = 1'b1;
    wait (rx_joint_active);
    wait_xgmii(20);
    // flops behind a derived reset hold their power-up value until the
    // first clock edge
    verify_pulses  = 0;
    respond_pulses = 0;

    // -------------------------------------------------------------------------
    // Timestamp point of both start lanes
    // -------------------------------------------------------------------------
    // Starts alternate between the lanes, express and SMD-S, while the gaps
    // and the clock ratio move the start word across the core clock phase.
    // Both lanes must be stamped alike relative to their own point.
    for (int n = 0; n < 480; n++) begin
      force_lane = (n % 2 == 0) ? 0 : 4;
      if (n % 4 < 2) begin
        sender.send_express(random_bytes($urandom_range(200, 60)));
      end else begin
        sender.tx_whole_frame($urandom_range(200, 60), 1, 0);
      end
      if (n % 40 == 0) begin
        drain();
      end
    end
    force_lane = -1;
    check_state("start lanes");
    check_stamp_figures("start lanes");
    clear_stamp_figures();

    // -------------------------------------------------------------------------
    // Mixed traffic, express frames between fragments
    // -------------------------------------------------------------------------
    for (int n = 0; n < 160; n++) begin
      case ($urandom_range(3, 0))
        0: sender.send_express(random_bytes($urandom_range(1514, 60)));
        1: sender.tx_whole_frame($urandom_range(1514, 60), 1, 1);
        default: sender.tx_whole_frame($urandom_range(1514, 60), $urandom_range(9, 2), 2);
      endcase
      if (n % 16 == 0) begin
        drain();
      end
    end
    sender.tx_whole_frame(JUMBO - 4, 12, 1);
    sender.tx_whole_frame(JUMBO - 4, 1, 0);
    // one-byte fragments and back-to-back short gaps
    gap_max = 4;
    sender.tx_begin(200, 1);
    tx_cuts = {1, 2, 3, 9, 10, 100, 200};
    for (int i = 0; i < tx_cuts.size(); i++) begin
      sender.tx_fragment(i, 0);
    end
    tx_frame_count = (tx_frame_count + 1) % 4;
    for (int n = 0; n < 20; n++) begin
      sender.tx_whole_frame($urandom_range(400, 60), $urandom_range(4, 1), 1);
    end
    gap_max = 11;
    check_state("mixed");

    // -------------------------------------------------------------------------
    // Verify and respond mPackets
    // -------------------------------------------------------------------------
    begin
      bytes_t zeros;
      bytes_t other;
      zeros = zero_bytes(60);
      other = random_bytes(60);
      sender.send_mpacket(8'h55, SMD_V, zeros, ref_fcs(zeros) ^ MCRC_XOR, -1);
      sender.send_mpacket(8'h55, SMD_R, zeros, ref_fcs(zeros) ^ MCRC_XOR, -1);
      sender.send_mpacket(8'h55, SMD_V, zeros, ref_fcs(zeros) ^ MCRC_XOR ^ 32'h1, -1);
      sender.send_mpacket(8'h55, SMD_V, zeros, ref_fcs(zeros), -1);
      sender.send_mpacket(8'h55, SMD_R, zero_bytes(61), ref_fcs(zero_bytes(61)) ^ MCRC_XOR, -1);
      sender.send_mpacket(8'h55, SMD_R, zero_bytes(59), ref_fcs(zero_bytes(59)) ^ MCRC_XOR, -1);
      sender.send_mpacket(8'h55, SMD_V, other, ref_fcs(other) ^ MCRC_XOR, -1);
      sender.send_mpacket(8'h55, SMD_V, zeros, ref_fcs(zeros) ^ MCRC_XOR, 30);
      // between two fragments of an open frame
      sender.tx_begin(500, 2);
      sender.tx_fragment(0, 0);
      sender.send_mpacket(8'h55, SMD_V, zeros, ref_fcs(zeros) ^ MCRC_XOR, -1);
      sender.send_mpacket(8'h55, SMD_R, zeros, ref_fcs(zeros) ^ MCRC_XOR, -1);
      sender.tx_fragment(1, 0);
      tx_frame_count = (tx_frame_count + 1) % 4;
    end
    check_state("verify");

    // -------------------------------------------------------------------------
    // MM-A: four continuations lost, the fifth carries the expected count
    // -------------------------------------------------------------------------
    sender.tx_begin(1200, 8);
    tx_cuts = {150, 300, 450, 600, 750, 900, 1050, 1200};
    sender.tx_fragment(0, 0);
    sender.tx_fragment(5, 0);
    sender.tx_fragment(6, 0);
    sender.tx_fragment(7, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_whole_frame(300, 3, 1);
    check_state("MM-A");

    // -------------------------------------------------------------------------
    // MM-B: the partner is reset while a frame is suspended, and the next
    // frame's SMD-S is lost, so its continuation matches the open frame
    // -------------------------------------------------------------------------
    tx_frame_count = 0;
    sender.tx_begin(600, 3);
    sender.tx_fragment(0, 0);
    tx_frame_count = 0;
    sender.tx_begin(600, 3);
    tx_cuts = {200, 400, 600};
    sender.tx_fragment(1, 0);
    sender.tx_fragment(2, 0);
    tx_frame_count = 1;
    sender.tx_whole_frame(400, 2, 1);
    check_state("MM-B");

    // -------------------------------------------------------------------------
    // Port reset while a frame is suspended
    // -------------------------------------------------------------------------
    sender.tx_begin(900, 3);
    tx_cuts = {300, 600, 900};
    sender.tx_fragment(0, 0);
    domain_reset(1'b1);
    sender.tx_fragment(1, 0);
    sender.tx_fragment(2, 0);
    tx_frame_count = 0;
    sender.tx_whole_frame(700, 3, 1);
    sender.send_express(random_bytes(100));
    check_state("port reset");

    sender.tx_begin(900, 3);
    tx_cuts = {300, 600, 900};
    sender.tx_fragment(0, 0);
    domain_reset(1'b0);
    sender.tx_fragment(1, 0);
    sender.tx_fragment(2, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_whole_frame(700, 3, 1);
    sender.send_express(random_bytes(100));
    check_state("core reset");

    // -------------------------------------------------------------------------
    // MM-C: idle line and express frames while suspended
    // -------------------------------------------------------------------------
    sender.tx_begin(3000, 3);
    sender.tx_fragment(0, 0);
    drain();
    wait_xgmii(3000);
    for (int i = 0; i < 5; i++) begin
      sender.send_express(random_bytes($urandom_range(1514, 60)));
    end
    drain();
    wait_xgmii(2000);
    sender.tx_fragment(1, 0);
    sender.tx_fragment(2, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    check_state("MM-C");

    // -------------------------------------------------------------------------
    // MM-D: final fragment lost, express traffic, then a new frame
    // -------------------------------------------------------------------------
    sender.tx_begin(800, 4);
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 0);
    sender.tx_fragment(2, 0);
    for (int i = 0; i < 4; i++) begin
      sender.send_express(random_bytes($urandom_range(800, 60)));
    end
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_whole_frame(900, 4, 1);
    sender.send_express(random_bytes(64));
    check_state("MM-D");

    // -------------------------------------------------------------------------
    // Reassembly errors
    // -------------------------------------------------------------------------
    // bad mCRC in a continuation, then the rest of that frame
    sender.tx_begin(1000, 4);
    tx_cuts = {250, 500, 750, 1000};
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 1);
    sender.tx_fragment(2, 0);
    sender.tx_fragment(3, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // bad mCRC in the SMD-S fragment
    sender.tx_begin(600, 2);
    sender.tx_fragment(0, 1);
    sender.tx_fragment(1, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // SMD-C with no frame open
    sender.tx_begin(400, 2);
    sender.tx_fragment(1, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // skipped fragment count
    sender.tx_begin(900, 4);
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 0);
    sender.tx_fragment(3, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // wrong fragment count code and wrong frame count
    sender.tx_begin(900, 3);
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 2);
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_begin(900, 3);
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 4);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // bad final CRC after fragments, and a whole frame with a bad CRC
    sender.tx_begin(700, 3);
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 0);
    sender.tx_fragment(2, 1);
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_begin(700, 1);
    sender.tx_fragment(0, 1);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // error character in a continuation, then its frame's last fragment
    sender.tx_begin(700, 3);
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 8);
    sender.tx_fragment(2, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // unknown SMD, unknown fragment count code, between two fragments
    sender.tx_begin(700, 2);
    sender.tx_fragment(0, 0);
    sender.send_mpacket(8'h55, 8'h33, random_bytes(100), 32'h1234_5678, -1);
    sender.send_mpacket(SMD_C[tx_frame_count], 8'h11, random_bytes(100), 32'h1234_5678, -1);
    sender.tx_fragment(1, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // runt, whole and in fragments
    sender.tx_begin(40, 1);
    sender.tx_fragment(0, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_begin(50, 2);
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    // continuation with no data
    sender.tx_begin(300, 2);
    tx_cuts = {300, 300};
    sender.tx_fragment(0, 0);
    sender.tx_fragment(1, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_whole_frame(500, 3, 1);
    check_state("errors");

    // -------------------------------------------------------------------------
    // Length limit
    // -------------------------------------------------------------------------
    drain();
    cfg_rx_enable = 1'b0;
    model_enable  = 1'b0;
    wait_xgmii(10);
    cfg_max_len   = frame_len_t'(1518);
    model_max_len = 1518;
    wait_xgmii(10);
    cfg_rx_enable = 1'b1;
    model_enable  = 1'b1;
    wait_xgmii(10);
    sender.tx_whole_frame(1514, 3, 1);
    sender.tx_whole_frame(1515, 3, 1);
    sender.tx_begin(2000, 4);
    tx_cuts = {500, 1000, 1600, 2000};
    for (int i = 0; i < 4; i++) begin
      sender.tx_fragment(i, 0);
    end
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_whole_frame(3000, 1, 0);
    sender.tx_whole_frame(1000, 3, 1);
    drain();
    cfg_rx_enable = 1'b0;
    model_enable  = 1'b0;
    wait_xgmii(10);
    cfg_max_len   = frame_len_t'(JUMBO);
    model_max_len = JUMBO;
    wait_xgmii(10);
    cfg_rx_enable = 1'b1;
    model_enable  = 1'b1;
    wait_xgmii(10);
    check_state("length");

    // -------------------------------------------------------------------------
    // Receive disabled with a frame open
    // -------------------------------------------------------------------------
    sender.tx_begin(800, 2);
    sender.tx_fragment(0, 0);
    drain();
    cfg_rx_enable = 1'b0;
    model_enable  = 1'b0;
    wait_xgmii(10);
    sender.tx_fragment(1, 0);
    tx_frame_count = (tx_frame_count + 1) % 4;
    sender.tx_whole_frame(600, 2, 0);
    // a refused SMD-S still ends the open frame
    drain();
    cfg_rx_enable = 1'b1;
    model_enable  = 1'b1;
    wait_xgmii(10);
    sender.tx_begin(900, 3);
    sender.tx_fragment(0, 0);
    drain();
    cfg_rx_enable = 1'b0;
    model_enable  = 1'b0;
    wait_xgmii(10);
    begin
      bytes_t held;
      int     held_cuts[$];
      int     held_count;
      held       = tx_frame;
      held_cuts  = tx_cuts;
      held_count = tx_frame_count;
      tx_frame_count = (tx_frame_count + 1) % 4;
      sender.tx_whole_frame(600, 2, 0);
      tx_frame       = held;
      tx_cuts        = held_cuts;
      tx_frame_count = held_count;
      sender.tx_fragment(1, 0);
      sender.tx_fragment(2, 0);
      tx_frame_count = (tx_frame_count + 2) % 4;
    end
    for (int i = 0; i < 4; i++) begin
      sender.send_express(random_bytes(200));
    end
    drain();
    cfg_rx_enable = 1'b1;
    model_enable  = 1'b1;
    wait_xgmii(10);
    sender.tx_whole_frame(600, 3, 1);
    check_state("disabled");

    // -------------------------------------------------------------------------
    // Stalled preemptable channel, frames received whole
    // -------------------------------------------------------------------------
    begin
      int pulses_before;
      pulses_before    = overflow_pulses;
      loose            = 1'b1;
      ready_percent[1] = 0;
      for (int n = 0; n < 40; n++) begin
        sender.tx_whole_frame($urandom_range(700, 60), 1, 1);
        if (n == 20) begin
          drain();
          ready_percent[1] = 5;
        end
      end
      drain();
      ready_percent[1] = 90;
      wait_xgmii(200);
      while (expect_q[1].size() != 0) begin
        refuse(expect_q[1].pop_front());
      end
      loose = 1'b0;
      if (refused != overflow_pulses - pulses_before || refused == 0) begin
        fail($sformatf("stall: %0d frames refused, %0d overflow pulses", refused,
                       overflow_pulses - pulses_before));
      end
      $display("stall: %0d frames refused whole", refused);
      check_state("stall");

      // fragmented frames, cut in the middle of their reassembly
      refused          = 0;
      pulses_before    = overflow_pulses;
      loose            = 1'b1;
      ready_percent[1] = 0;
      for (int n = 0; n < 40; n++) begin
        sender.tx_whole_frame($urandom_range(1514, 60), $urandom_range(5, 1), 1);
        if (n == 20) begin
          drain();
          ready_percent[1] = 5;
        end
      end
      drain();
      ready_percent[1] = 90;
      wait_xgmii(200);
      while (expect_q[1].size() != 0) begin
        refuse(expect_q[1].pop_front());
      end
      loose = 1'b0;
      if (refused != overflow_pulses - pulses_before || refused == 0) begin
        fail($sformatf("stall in fragments: %0d frames refused, %0d overflow pulses", refused,
                       overflow_pulses - pulses_before));
      end
      $display("stall in fragments: %0d frames refused whole, %0d cut", refused, cut_frames);
      check_state("stall in fragments");
    end

    // -------------------------------------------------------------------------
    // Final traffic after the errors
    // -------------------------------------------------------------------------
    for (int n = 0; n < 40; n++) begin
      sender.tx_whole_frame($urandom_range(1514, 60), $urandom_range(5, 1), 1);
    end
    check_state("final");

    $display("frames checked: express %0d, preemptable %0d, timestamps %0d",
             frames_checked[0], frames_checked[1], stamps_checked);
    check_stamp_figures("all traffic");
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
