// =============================================================================
// tb_mac_tx.sv : MAC merge transmit unit testbench
// =============================================================================

// The line monitor decodes every mPacket from the format and rules of the
// port MAC specification, section 3.5, and reassembles preemptable frames on
// its own CRC model. Models are updated with blocking assignments inside
// clocked blocks.
/* verilator lint_off BLKSEQ */
module tb_mac_tx;
  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int          PORT          = 2;
  localparam int          CORE_HALF_PS  = 1111;
  localparam int          XGMII_HALF_PS = 3200;
  localparam int          SEED          = 11;
  localparam longint      WATCHDOG      = 64'd12_000_000;
  localparam logic [31:0] CRC_POLY      = 32'hEDB8_8320;
  localparam longint      REPORT_LAG_PS = 64_000;

  localparam logic [REG_AW-1:0] ADDR_CONTROL    = 'h00;
  localparam logic [REG_AW-1:0] ADDR_THRESHOLD  = 'h08;
  localparam logic [REG_AW-1:0] ADDR_MM_CONTROL = 'h18;
  localparam logic [REG_AW-1:0] ADDR_MM_VERIFY  = 'h1C;
  localparam logic [REG_AW-1:0] ADDR_MM_STATUS  = 'h20;
  localparam logic [REG_AW-1:0] ADDR_MM_FRAG_TX = 'h24;
  localparam logic [REG_AW-1:0] ADDR_MM_HOLD    = 'h28;

  localparam int STATUS_INITIAL   = 1;
  localparam int STATUS_VERIFYING = 2;
  localparam int STATUS_SUCCEEDED = 3;
  localparam int STATUS_FAILED    = 4;
  localparam int STATUS_DISABLED  = 5;

  // delimiters as the specification lists them
  localparam byte unsigned SMD_E = 8'hD5;
  localparam byte unsigned SMD_V = 8'h07;
  localparam byte unsigned SMD_R = 8'h19;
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

  logic       [63:0]     xgmii_rxd;
  logic       [ 7:0]     xgmii_rxc;
  logic       [63:0]     xgmii_txd;
  logic       [ 7:0]     xgmii_txc;
  logic       [1:0]      mac_fwd_valid;
  chan_word_t [1:0]      mac_fwd_word;
  timestamp_t [1:0]      mac_fwd_ts;
  logic       [1:0]      edit_mac_valid;
  tx_word_t              edit_mac_word;
  logic       [1:0][5:0] mac_bm_tx_free;
  tx_ts_t                mac_mgmt_tx_ts;
  logic                  mac_mgmt_rx_overflow;
  logic                  sch_mac_hold;
  logic                  mac_sch_preempt_active;
  logic                  mac_sch_pmac_busy;
  frame_len_t            mac_sch_pmac_sent;
  pmac_ended_t           mac_sch_pmac_ended;
  logic       [1:0]      mac_sch_add_frag_size;
  logic                  mac_sch_pmac_flush;
  logic                  mac_bm_pmac_reserve;
  logic                  bm_mac_stop;
  logic                  mac_bm_stopped;
  logic                  mac_bm_tx_enable;
  reg_req_t              mgmt_mac_req;
  reg_rsp_t              mac_mgmt_rsp;

  arn_port_mac #(
    .PORT (PORT)
  ) u_dut (
    .xgmii_clk              (xgmii_clk),
    .xgmii_rst_n            (xgmii_rst_n),
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n),
    .init_done              (1'b1),
    .xgmii_rxd              (xgmii_rxd),
    .xgmii_rxc              (xgmii_rxc),
    .xgmii_txd              (xgmii_txd),
    .xgmii_txc              (xgmii_txc),
    .mac_fwd_valid          (mac_fwd_valid),
    .mac_fwd_word           (mac_fwd_word),
    .mac_fwd_ts             (mac_fwd_ts),
    .fwd_mac_ready          (2'b11),
    .edit_mac_valid         (edit_mac_valid),
    .edit_mac_word          (edit_mac_word),
    .mac_bm_tx_free         (mac_bm_tx_free),
    .tb_mac_rx_time         ('0),
    .tb_mac_tx_time         ('0),
    .mac_mgmt_tx_ts         (mac_mgmt_tx_ts),
    .mgmt_mac_tx_ts_ready   (1'b1),
    .mac_mgmt_rx_overflow   (mac_mgmt_rx_overflow),
    .sch_mac_hold           (sch_mac_hold),
    .mac_sch_preempt_active (mac_sch_preempt_active),
    .mac_sch_pmac_busy      (mac_sch_pmac_busy),
    .mac_sch_pmac_sent      (mac_sch_pmac_sent),
    .mac_sch_pmac_ended     (mac_sch_pmac_ended),
    .mac_sch_add_frag_size  (mac_sch_add_frag_size),
    .mac_sch_pmac_flush     (mac_sch_pmac_flush),
    .mac_bm_pmac_reserve    (mac_bm_pmac_reserve),
    .bm_mac_stop            (bm_mac_stop),
    .mac_bm_stopped         (mac_bm_stopped),
    .mac_bm_tx_enable       (mac_bm_tx_enable),
    .mgmt_mac_req           (mgmt_mac_req),
    .mac_mgmt_rsp           (mac_mgmt_rsp)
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

  function automatic void fail(string message);
    $fatal(1, "[%0d] %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference CRC and checks, from IEEE 802.3 and section 3.5.1
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] crc_step(logic [31:0] crc, byte unsigned value);
    logic feedback;
    for (int b = 0; b < 8; b++) begin
      feedback = crc[0] ^ value[b];
      crc      = crc >> 1;
      if (feedback) begin
        crc = crc ^ CRC_POLY;
      end
    end
    return crc;
  endfunction

  // FCS bytes in wire order
  function automatic bytes_t fcs_bytes(logic [31:0] crc);
    bytes_t result;
    logic [31:0] value;
    value = ~crc;
    for (int i = 0; i < 4; i++) begin
      result.push_back(value[8*i +: 8]);
    end
    return result;
  endfunction

  // the mCRC keeps the first two FCS bytes and complements the last two
  function automatic bytes_t mcrc_bytes(logic [31:0] crc);
    bytes_t result;
    result    = fcs_bytes(crc);
    result[2] = ~result[2];
    result[3] = ~result[3];
    return result;
  endfunction

  function automatic bit same_bytes(bytes_t a, bytes_t b);
    if (a.size() != b.size()) begin
      return 1'b0;
    end
    foreach (a[i]) begin
      if (a[i] != b[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Transmit driver at the core side
  // ===========================================================================
  bytes_t   expect_frames [2][$];
  tx_word_t tx_words [2][$];
  int       next_id;
  logic [1:0] wrote_q;

  task automatic queue_frame(int channel, int length);
    bytes_t   payload;
    tx_word_t word;
    for (int i = 0; i < length; i++) begin
      payload.push_back(8'($urandom));
    end
    {payload[3], payload[2], payload[1], payload[0]} = next_id++;
    payload[4] = 8'(channel);
    expect_frames[channel].push_back(payload);
    for (int offset = 0; offset < length; offset += 32) begin
      word       = '0;
      word.start = (offset == 0);
      word.last  = (offset + 32 >= length);
      word.bytes = word_bytes_t'((length - offset > 32) ? 32 : length - offset);
      for (int i = 0; i < int'(word.bytes); i++) begin
        word.data[8*i +: 8] = payload[offset + i];
      end
      tx_words[channel].push_back(word);
    end
  endtask

  // core edge that wrote the last express word
  longint     express_last_ps;

  // Core cycles from one preemptable word to the next, 1 for every cycle
  int         pmac_period = 1;
  int         pmac_wait;

  // The write of the previous cycle is not yet in the free count.
  function automatic bit room(int channel);
    return int'(mac_bm_tx_free[channel]) > int'(wrote_q[channel]) &&
           (channel == 0 || pmac_wait == 0);
  endfunction

  always @(posedge core_clk) begin
    int         channel;
    logic [1:0] wrote;
    edit_mac_valid <= '0;
    wrote           = '0;
    if (core_rst_n) begin
      channel = $urandom_range(1);
      if (tx_words[channel].size() == 0 || !room(channel)) begin
        channel = 1 - channel;
      end
      if (tx_words[channel].size() != 0 && room(channel)) begin
        tx_word_t word;
        word                     = tx_words[channel].pop_front();
        edit_mac_valid[channel] <= 1'b1;
        edit_mac_word           <= word;
        wrote[channel]           = 1'b1;
        // the MAC takes the word at the next core edge
        if (channel == 0 && word.last) begin
          express_last_ps = $time + 2 * CORE_HALF_PS;
        end
      end
    end
    if (wrote[1]) begin
      pmac_wait = pmac_period - 1;
    end else if (pmac_wait > 0) begin
      pmac_wait--;
    end
    wrote_q = wrote;
  end

  // ===========================================================================
  // Line monitor
  // ===========================================================================
  typedef enum int {
    KIND_EXPRESS,
    KIND_START,
    KIND_CONTINUE,
    KIND_VERIFY,
    KIND_RESPOND
  } kind_t;

  bytes_t      line_bytes;
  bit          line_in_packet;
  longint      line_position;
  longint      line_end_position;
  int          gap_min;
  int          line_pmac_data;
  bit          line_pmac_packet;
  kind_t       line_kind;

  // reassembly state of the monitor
  bit          open_frame;
  int          open_count;
  int          open_fragment;
  int          next_start_count;
  bytes_t      open_data;
  logic [31:0] open_crc;
  int          open_fragment_start;
  int          cuts [$];
  longint      cut_end_ps;

  // results
  int          frames_express;
  int          frames_pmac;
  int          frames_whole_sfd;
  int          frames_cut;
  int          fragments;
  int          verifies;
  int          responds;
  int          aborted;
  longint      verify_ps [$];
  int          min_fragment;
  bit          expect_lost;
  int          lost_frames;

  // pins progress of the preemptable frame, for the report check: the upper
  // count includes the check bytes of the fragment on the line, the lower
  // count only bytes known to be data
  int          pins_frame;
  int          pins_base;
  int          pins_fragment;
  int          pins_upper;
  int          pins_lower;
  bit          pins_busy;
  int          pins_ended;                                     // preemptable frames ended at the pins

  // Transmit stop, section 3.6. Starts decided before the synchronized stop
  // took effect may reach the pins up to four XGMII cycles after the stop,
  // and one more when the clocks share an edge.
  localparam longint STOP_START_PS  = 32_000;
  localparam int     STOP_IDLE_MAX  = 12;
  localparam int     STOP_FALL_MAX  = 12;
  localparam int     CORE_PERIOD_PS = 2 * CORE_HALF_PS;

  longint stop_rise_ps;
  longint stop_fall_ps;
  bit     stop_seen_low;
  bit     stop_acked;
  bit     stop_reset;
  longint stop_ack_ps;
  int     stop_ack_cycles;
  int     stop_fall_cycles_max;
  bit     stopped_seen_q;
  longint line_end_ps;
  longint line_start_ps;
  int     line_end_lane;
  bit     line_packet_stopped;
  bit     line_start_late;

  function automatic bit fifo_kind(kind_t kind);
    return kind == KIND_EXPRESS || kind == KIND_START || kind == KIND_CONTINUE;
  endfunction

  // called once the kind of an mPacket is known and at its end
  function automatic void stop_check_packet();
    if (!fifo_kind(line_kind)) return;
    if (line_start_late) fail("mPacket from a transmit FIFO started under the stop");
    if (line_packet_stopped) fail("mPacket from a transmit FIFO on the pins while stopped");
  endfunction

  function automatic void deliver(int channel, bytes_t data);
    bytes_t expected;
    forever begin
      if (expect_frames[channel].size() == 0) begin
        fail($sformatf("phantom frame on channel %0d", channel));
      end
      expected = expect_frames[channel].pop_front();
      if (same_bytes(expected, data)) begin
        break;
      end
      if (!expect_lost) begin
        fail($sformatf("channel %0d frame differs from the next expected one", channel));
      end
      lost_frames++;
    end
  endfunction

  // the cut rule of section 3.5.4, checked on every frame that was cut
  function automatic void check_cuts(int length);
    int start;
    start = 0;
    foreach (cuts[i]) begin
      if (cuts[i] % 8 != 0) begin
        fail($sformatf("cut after %0d bytes, not a multiple of 8", cuts[i]));
      end
      if (cuts[i] - start < min_fragment) begin
        fail($sformatf("fragment of %0d bytes, minimum %0d", cuts[i] - start, min_fragment));
      end
      if (length - cuts[i] < min_fragment) begin
        fail($sformatf("remainder of %0d bytes after a cut, minimum %0d", length - cuts[i],
                       min_fragment));
      end
      start = cuts[i];
    end
  endfunction

  function automatic void packet_done();
    bytes_t payload;
    bytes_t check;
    int     size;
    size = line_bytes.size();
    if (size < 7 + 4) begin
      fail("mPacket shorter than its delimiter and check");
    end
    for (int i = 7; i < size - 4; i++) begin
      payload.push_back(line_bytes[i]);
    end
    for (int i = size - 4; i < size; i++) begin
      check.push_back(line_bytes[i]);
    end

    unique case (line_kind)
      KIND_EXPRESS: begin
        logic [31:0] crc;
        crc = 32'hFFFF_FFFF;
        foreach (payload[i]) crc = crc_step(crc, payload[i]);
        if (!same_bytes(check, fcs_bytes(crc))) begin
          fail("express mPacket with a wrong FCS");
        end
        if (payload[4] > 1) begin
          fail("frame of an unknown channel");
        end
        if (payload[4] == 1) begin
          frames_whole_sfd++;
        end else begin
          frames_express++;
        end
        deliver(int'(payload[4]), payload);
      end
      KIND_VERIFY, KIND_RESPOND: begin
        logic [31:0] crc;
        crc = 32'hFFFF_FFFF;
        if (payload.size() != 60) begin
          fail($sformatf("verify or respond with %0d bytes", payload.size()));
        end
        foreach (payload[i]) begin
          if (payload[i] != 0) fail("verify or respond with a nonzero byte");
          crc = crc_step(crc, payload[i]);
        end
        if (!same_bytes(check, mcrc_bytes(crc))) begin
          fail("verify or respond with a wrong mCRC");
        end
        if (line_kind == KIND_VERIFY) begin
          verifies++;
          verify_ps.push_back($time);
        end else begin
          responds++;
        end
      end
      KIND_START, KIND_CONTINUE: begin
        foreach (payload[i]) begin
          open_crc = crc_step(open_crc, payload[i]);
          open_data.push_back(payload[i]);
        end
        if (same_bytes(check, fcs_bytes(open_crc))) begin
          check_cuts(open_data.size());
          if (cuts.size() > 0) frames_cut++;
          frames_pmac++;
          deliver(1, open_data);
          open_frame = 1'b0;
        end else if (same_bytes(check, mcrc_bytes(open_crc))) begin
          cuts.push_back(open_data.size());
          cut_end_ps          = $time;
          open_fragment_start = open_data.size();
        end else begin
          fail("fragment check is neither the FCS nor the mCRC");
        end
      end
      default: begin
      end
    endcase
  endfunction

  function automatic void packet_begin();
    // bytes 0 to 6 after the start character
    bit preamble6;
    bit preamble5;
    preamble6 = 1'b1;
    preamble5 = 1'b1;
    for (int i = 0; i < 6; i++) begin
      if (line_bytes[i] != 8'h55) preamble6 = 1'b0;
      if (i < 5 && line_bytes[i] != 8'h55) preamble5 = 1'b0;
    end
    line_pmac_packet = 1'b0;
    if (preamble6 && line_bytes[6] == SMD_E) begin
      line_kind = KIND_EXPRESS;
      return;
    end
    if (preamble6 && line_bytes[6] == SMD_V) begin
      line_kind = KIND_VERIFY;
      return;
    end
    if (preamble6 && line_bytes[6] == SMD_R) begin
      line_kind = KIND_RESPOND;
      return;
    end
    for (int f = 0; f < 4; f++) begin
      if (preamble6 && line_bytes[6] == SMD_S[f]) begin
        if (open_frame) fail("SMD-S while a frame is open");
        if (f != next_start_count) fail($sformatf("SMD-S count %0d, expected %0d", f, next_start_count));
        next_start_count    = (f + 1) % 4;
        line_kind           = KIND_START;
        line_pmac_packet    = 1'b1;
        open_frame          = 1'b1;
        open_count          = f;
        open_fragment       = 0;
        open_crc            = 32'hFFFF_FFFF;
        open_fragment_start = 0;
        open_data.delete();
        cuts.delete();
        return;
      end
    end
    for (int f = 0; f < 4; f++) begin
      if (preamble5 && line_bytes[5] == SMD_C[f]) begin
        if (!open_frame) fail("SMD-C without an open frame");
        if (f != open_count) fail("SMD-C with the frame count of another frame");
        if (line_bytes[6] != FRAG[open_fragment]) begin
          fail($sformatf("fragment count %h, expected %h", line_bytes[6], FRAG[open_fragment]));
        end
        open_fragment    = (open_fragment + 1) % 4;
        line_kind        = KIND_CONTINUE;
        line_pmac_packet = 1'b1;
        fragments++;
        return;
      end
    end
    fail($sformatf("unknown delimiter %h %h", line_bytes[5], line_bytes[6]));
  endfunction

  // The line is sampled at the rising edge, before the MAC updates it.
  always @(posedge xgmii_clk) begin
    logic [7:0] value;
    logic       control;
    if (!xgmii_rst_n) begin
      // a port reset abandons the open frame and restarts the frame count
      open_frame       = 1'b0;
      line_in_packet    = 1'b0;
      line_end_position = -1;
      next_start_count  = 0;
      pins_busy        = 1'b0;
    end else begin
      // this word still carries the mPacket that is open at its start
      if (line_in_packet && u_dut.u_tx.stopped_q) line_packet_stopped = 1'b1;
      for (int lane = 0; lane < 8; lane++) begin
        value   = xgmii_txd[8*lane +: 8];
        control = xgmii_txc[lane];
        if (!line_in_packet) begin
          if (control && value == 8'hFB) begin
            if (lane != 0 && lane != 4) fail("start outside lanes 0 and 4");
            // the word was launched at the edge before
            line_start_ps       = $time - 2 * XGMII_HALF_PS;
            line_packet_stopped = u_dut.u_tx.stopped_q;
            line_start_late     = bm_mac_stop && ($time - stop_rise_ps > STOP_START_PS);
            // section 3.2: at least 9 bytes from a terminate to the next start
            if (line_end_position >= 0) begin
              if (line_position - line_end_position < 9) begin
                fail($sformatf("gap of %0d bytes after an mPacket", line_position - line_end_position));
              end
              if (line_position - line_end_position < gap_min) gap_min = int'(line_position - line_end_position);
              // a start later than the deficit idle count allows goes to lane 0
              if (line_position - line_end_position >= 16 && lane != 0) begin
                fail($sformatf("start in lane %0d after a gap of %0d bytes", lane,
                               line_position - line_end_position));
              end
            end
            line_in_packet = 1'b1;
            line_bytes.delete();
          end
        end else if (control) begin
          if (line_bytes.size() >= 7) stop_check_packet();
          line_end_ps   = $time;
          line_end_lane = lane;
          if (value == 8'hFD && line_bytes.size() >= 7) begin
            packet_done();
            line_end_position = line_position;
          end else begin
            // error character, cut packet, after which the gap is not checked
            aborted++;
            line_end_position = -1;
            if (line_pmac_packet) open_frame = 1'b0;
          end
          line_in_packet = 1'b0;
          if (line_pmac_packet) pins_base = pins_base + pins_fragment - 4;
          pins_fragment = 0;
          if (line_pmac_packet && !open_frame) begin
            pins_busy = 1'b0;
            pins_ended++;
          end
          line_pmac_packet = 1'b0;
        end else begin
          line_bytes.push_back(value);
          if (line_bytes.size() == 7) begin
            packet_begin();
            stop_check_packet();
            if (line_kind == KIND_START) begin
              pins_busy = 1'b1;
              pins_frame++;
              pins_base = 0;
            end
            pins_fragment = 0;
          end else if (line_bytes.size() > 7 && line_pmac_packet) begin
            pins_fragment++;
          end
          pins_upper = pins_base + pins_fragment;
          pins_lower = pins_base + ((pins_fragment > 4) ? pins_fragment - 4 : 0);
        end
        line_position++;
      end
      report_history_push();
    end
  end

  // ===========================================================================
  // Progress report check
  // ===========================================================================
  // Section 3.5.6: at every core edge busy and sent equal the port values of
  // some XGMII cycle that ended at most 64 ns earlier. The pins count here
  // includes the check bytes of the last word, so it is an upper bound, and
  // sent must reach the count of 64 ns before.
  typedef struct {
    longint time_ps;
    int     frame;
    bit     busy;
    int     lower;
    int     ended;
  } pins_sample_t;

  pins_sample_t report_history [$];
  longint       report_checks;
  longint       report_lag_max_ps;

  function automatic void report_history_push();
    report_history.push_back('{time_ps: $time, frame: pins_frame, busy: pins_busy,
                               lower: pins_lower, ended: pins_ended});
    while (report_history.size() > 40) begin
      void'(report_history.pop_front());
    end
  endfunction

  always @(posedge core_clk) begin
    int  oldest;
    bit  found;
    longint lag;
    if (core_rst_n && xgmii_rst_n && report_history.size() == 40 &&
        u_dut.verify_tx_preempt_active) begin
      oldest = -1;
      for (int i = report_history.size() - 1; i >= 0; i--) begin
        if ($time - report_history[i].time_ps > REPORT_LAG_PS) begin
          oldest = i;
          break;
        end
      end
      // the window from the last sample older than the lag to now holds one frame
      if (oldest >= 0 && report_history[oldest].frame == pins_frame &&
          report_history[oldest].busy && pins_busy) begin
        report_checks++;
        if (!mac_sch_pmac_busy) begin
          fail("mac_sch_pmac_busy low inside a preemptable frame");
        end
        if (int'(mac_sch_pmac_sent) > pins_upper) begin
          fail($sformatf("mac_sch_pmac_sent %0d ahead of the pins %0d", mac_sch_pmac_sent,
                         pins_upper));
        end
        if (int'(mac_sch_pmac_sent) < report_history[oldest].lower) begin
          fail($sformatf("mac_sch_pmac_sent %0d lags the pins %0d of 64 ns ago",
                         mac_sch_pmac_sent, report_history[oldest].lower));
        end
        found = 1'b0;
        for (int i = report_history.size() - 1; i >= 0 && !found; i--) begin
          if (report_history[i].lower <= int'(mac_sch_pmac_sent)) begin
            found = 1'b1;
            lag   = $time - report_history[i].time_ps;
            if (lag > report_lag_max_ps) report_lag_max_ps = lag;
          end
        end
      end
    end
  end

  // Ended count: never ahead of the frames whose last data byte has reached
  // the pins, and at least the count at the pins 64 ns earlier. It is judged
  // from a quiet line on, while ended_check is set.
  int     report_ended;
  int     report_ended_last;
  int     ended_base_report;
  int     ended_base_pins;
  bit     ended_check;
  longint ended_checks;

  always @(posedge core_clk) begin
    int oldest;
    int reported;
    report_ended      = report_ended + int'(pmac_ended_t'(mac_sch_pmac_ended
                                                         - pmac_ended_t'(report_ended_last)));
    report_ended_last = int'(mac_sch_pmac_ended);
    if (ended_check) begin
      if (mac_sch_pmac_flush) fail("preemptable channel flushed without a reset");
      reported = report_ended - ended_base_report;
      if (reported > pins_ended - ended_base_pins + int'(pins_busy)) begin
        fail($sformatf("ended count %0d ahead of %0d frames at the pins", reported,
                       pins_ended - ended_base_pins));
      end
      oldest = -1;
      for (int i = report_history.size() - 1; i >= 0; i--) begin
        if ($time - report_history[i].time_ps > REPORT_LAG_PS) begin
          oldest = i;
          break;
        end
      end
      if (oldest >= 0 && reported < report_history[oldest].ended - ended_base_pins) begin
        fail($sformatf("ended count %0d behind %0d frames at the pins 64 ns ago", reported,
                       report_history[oldest].ended - ended_base_pins));
      end
      ended_checks++;
    end
  end

  task automatic ended_start();
    wait_core(100);
    ended_base_report = report_ended;
    ended_base_pins   = pins_ended;
    ended_check       = 1'b1;
  endtask

  task automatic ended_finish(string name, int expected);
    int reported;
    wait_core(100);
    reported = report_ended - ended_base_report;
    ended_check = 1'b0;
    if (reported != expected || pins_ended - ended_base_pins != expected) begin
      fail($sformatf("%s: ended count %0d, %0d frames at the pins, %0d sent", name, reported,
                     pins_ended - ended_base_pins, expected));
    end
  endtask

  // ===========================================================================
  // Transmit stop
  // ===========================================================================
  // The reader's side of the four-phase handshake. A stop is acknowledged by
  // a rise of mac_bm_stopped after the report was seen low since the stop
  // rose. Latencies are counted in core cycles from the edge that raised or
  // lowered the stop to the first edge that samples the new report.

  task automatic set_stop(bit value);
    if (value && !bm_mac_stop) begin
      stop_rise_ps  = $time;
      stop_seen_low = 1'b0;
      stop_acked    = 1'b0;
    end
    if (!value && bm_mac_stop) begin
      stop_fall_ps = $time;
    end
    bm_mac_stop = value;
  endtask

  always @(posedge core_clk) begin
    int cycles;
    if (bm_mac_stop) begin
      if (!mac_bm_stopped) begin
        if (stop_acked && !stop_reset) fail("mac_bm_stopped fell while the stop was high");
        stop_seen_low = 1'b1;
        stop_acked    = 1'b0;
      end else if (stop_seen_low && !stop_acked) begin
        stop_acked      = 1'b1;
        stop_ack_ps     = $time;
        stop_ack_cycles = int'(($time - stop_rise_ps) / CORE_PERIOD_PS);
      end
    end else if (core_rst_n && mac_bm_stopped) begin
      cycles = int'(($time - stop_fall_ps) / CORE_PERIOD_PS);
      if (cycles > STOP_FALL_MAX) begin
        fail($sformatf("mac_bm_stopped still high %0d core cycles after the stop fell", cycles));
      end
    end else if (stopped_seen_q && !mac_bm_stopped) begin
      cycles = int'(($time - stop_fall_ps) / CORE_PERIOD_PS);
      if (cycles > stop_fall_cycles_max) stop_fall_cycles_max = cycles;
    end
    stopped_seen_q = mac_bm_stopped;
  end

  // Waits for the acknowledgement and returns its latency in core cycles.
  task automatic wait_stopped(int limit_cycles, output int latency);
    int guard;
    guard = 0;
    while (!stop_acked) begin
      @(posedge core_clk);
      guard++;
      if (guard > limit_cycles) begin
        fail($sformatf("stop not acknowledged within %0d core cycles", limit_cycles));
      end
    end
    latency = stop_ack_cycles;
  endtask

  task automatic release_stop();
    set_stop(1'b0);
    wait_core(STOP_FALL_MAX + 2);
    if (mac_bm_stopped) fail("mac_bm_stopped high after the release");
  endtask

  // The stop must hold every start back, so nothing may reach the pins.
  task automatic expect_quiet(int cycles, string name);
    int express_before;
    int pmac_before;
    int fragments_before;
    express_before   = frames_express + frames_whole_sfd;
    pmac_before      = frames_pmac;
    fragments_before = fragments;
    for (int i = 0; i < cycles; i++) begin
      @(posedge core_clk);
      if (line_in_packet && line_bytes.size() >= 7 && fifo_kind(line_kind)) begin
        fail($sformatf("%s: mPacket from a transmit FIFO on the line", name));
      end
    end
    if (frames_express + frames_whole_sfd != express_before || frames_pmac != pmac_before ||
        fragments != fragments_before) begin
      fail($sformatf("%s: frame or fragment sent", name));
    end
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic reg_access(bit write, logic [REG_AW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    mgmt_mac_req.valid <= 1'b1;
    mgmt_mac_req.write <= write;
    mgmt_mac_req.addr  <= addr;
    mgmt_mac_req.wdata <= wdata;
    do begin
      @(posedge core_clk);
    end while (!mac_mgmt_rsp.ready);
    rdata = mac_mgmt_rsp.rdata;
    if (mac_mgmt_rsp.error) begin
      fail($sformatf("register access to %h refused", addr));
    end
    mgmt_mac_req.valid <= 1'b0;
    @(posedge core_clk);
  endtask

  task automatic reg_write(logic [REG_AW-1:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    reg_access(1'b1, addr, wdata, rdata);
    if (addr == ADDR_CONTROL && mac_bm_tx_enable != wdata[1]) begin
      fail("mac_bm_tx_enable differs from TX_ENABLE");
    end
  endtask

  task automatic reg_read(logic [REG_AW-1:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  task automatic reg_expect(logic [REG_AW-1:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    reg_access(1'b0, addr, '0, rdata);
    if (rdata != expected) begin
      fail($sformatf("register %h reads %h, expected %h", addr, rdata, expected));
    end
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic wait_core(int cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while (expect_frames[0].size() + expect_frames[1].size() > 0) begin
      @(posedge core_clk);
      guard++;
      if (guard > 2_000_000) begin
        fail($sformatf("%0d express and %0d preemptable frames never arrived",
                       expect_frames[0].size(), expect_frames[1].size()));
      end
      if (expect_lost && tx_words[0].size() + tx_words[1].size() == 0 && guard > 20_000) begin
        lost_frames += expect_frames[0].size() + expect_frames[1].size();
        expect_frames[0].delete();
        expect_frames[1].delete();
      end
    end
    wait_core(100);
  endtask

  task automatic wait_status(int status, int limit_cycles);
    logic [31:0] value;
    for (int i = 0; i < limit_cycles; i += 64) begin
      reg_read(ADDR_MM_STATUS, value);
      if (int'(value[2:0]) == status) return;
      wait_core(60);
    end
    reg_read(ADDR_MM_STATUS, value);
    fail($sformatf("verify status %0d, expected %0d", value[2:0], status));
  endtask

  // enables preemption without verification, which takes it into use at once
  task automatic preempt_without_verify(int add_frag_size);
    reg_write(ADDR_MM_CONTROL, 32'h0);
    wait_core(40);
    reg_write(ADDR_MM_CONTROL, 32'h2 | (add_frag_size << 2));
    reg_write(ADDR_MM_CONTROL, 32'h3 | (add_frag_size << 2));
    min_fragment = 64 * (1 + add_frag_size) - 4;
    wait_status(STATUS_DISABLED, 2000);
    wait_core(40);
    if (!mac_sch_preempt_active) fail("preemption not active with verification disabled");
  endtask

  int holds;

  task automatic set_hold(bit value);
    if (value && !sch_mac_hold) holds++;
    sch_mac_hold = value;
  endtask

  // The partner's verify or respond mPacket, from section 3.5.1, in lane 0.
  task automatic pulse_rx(bit respond);
    logic [31:0] crc;
    bytes_t      packet;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 6; i++) packet.push_back(8'h55);
    packet.push_back(respond ? SMD_R : SMD_V);
    for (int i = 0; i < 60; i++) begin
      packet.push_back(8'h00);
      crc = crc_step(crc, 8'h00);
    end
    packet = {packet, mcrc_bytes(crc)};
    @(posedge xgmii_clk);
    xgmii_rxd <= {packet[6], packet[5], packet[4], packet[3], packet[2], packet[1], packet[0],
                  8'hFB};
    xgmii_rxc <= 8'h01;
    for (int word = 0; word < 9; word++) begin
      @(posedge xgmii_clk);
      for (int lane = 0; lane < 8; lane++) begin
        if (7 + 8 * word + lane < packet.size()) begin
          xgmii_rxd[8*lane +: 8] <= packet[7 + 8 * word + lane];
          xgmii_rxc[lane]        <= 1'b0;
        end else if (7 + 8 * word + lane == packet.size()) begin
          xgmii_rxd[8*lane +: 8] <= 8'hFD;
          xgmii_rxc[lane]        <= 1'b1;
        end else begin
          xgmii_rxd[8*lane +: 8] <= 8'h07;
          xgmii_rxc[lane]        <= 1'b1;
        end
      end
    end
    @(posedge xgmii_clk);
    xgmii_rxd <= {8{8'h07}};
    xgmii_rxc <= 8'hFF;
  endtask

  task automatic wait_kind_start(kind_t kind);
    int guard;
    guard = 0;
    do begin
      @(posedge xgmii_clk);
      guard++;
      if (guard > 200_000) fail("awaited mPacket never started");
    end while (!(line_in_packet && line_bytes.size() >= 7 && line_kind == kind));
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    int          prior;
    int          prior_aborted;
    longint      time_ps;

    void'($urandom(SEED));
    $assertoff;
    cycle          = 0;
    core_rst_n     = 1'b1;
    xgmii_rst_n    = 1'b1;
    edit_mac_valid = '0;
    edit_mac_word  = '0;
    xgmii_rxd      = {8{8'h07}};
    xgmii_rxc      = 8'hFF;
    mgmt_mac_req   = '0;
    sch_mac_hold   = 1'b0;
    bm_mac_stop    = 1'b0;
    min_fragment   = 60;
    gap_min        = 1 << 30;
    #1;
    core_rst_n  = 1'b0;
    xgmii_rst_n = 1'b0;
    #20000;
    $asserton;
    xgmii_rst_n = 1'b1;
    #10000;
    @(posedge core_clk);
    #1;
    core_rst_n = 1'b1;
    wait_core(40);

    // -------------------------------------------------------------------------
    // Registers after reset
    // -------------------------------------------------------------------------
    reg_expect(ADDR_MM_CONTROL, 32'h0);
    reg_expect(ADDR_MM_VERIFY, 32'h30A);
    reg_expect(ADDR_MM_STATUS, STATUS_INITIAL);
    reg_expect(ADDR_MM_FRAG_TX, 32'h0);
    reg_expect(ADDR_MM_HOLD, 32'h0);
    $display("case merge_registers: done");

    // -------------------------------------------------------------------------
    // Preemption off: preemptable frames whole with SMD-E
    // -------------------------------------------------------------------------
    for (int i = 0; i < 30; i++) begin
      queue_frame($urandom_range(1), $urandom_range(400, 60));
    end
    wait_drained();
    if (frames_pmac != 0 || fragments != 0 || verifies != 0) begin
      fail("merge mPackets sent while preemption is off");
    end
    $display("case inactive_whole: %0d express, %0d preemptable sent with SMD-E", frames_express,
             frames_whole_sfd);

    // -------------------------------------------------------------------------
    // Verification fails without a respond
    // -------------------------------------------------------------------------
    reg_write(ADDR_MM_VERIFY, 32'h301);
    reg_write(ADDR_MM_CONTROL, 32'h1);
    wait_status(STATUS_VERIFYING, 4000);
    prior = frames_whole_sfd;
    for (int i = 0; i < 20; i++) begin
      queue_frame(1, $urandom_range(1500, 200));
      queue_frame(0, $urandom_range(200, 60));
    end
    wait_status(STATUS_FAILED, 2_000_000);
    wait_drained();
    if (verifies != 3) fail($sformatf("%0d verify mPackets prior FAILED, expected 3", verifies));
    for (int i = 1; i < 3; i++) begin
      time_ps = verify_ps[i] - verify_ps[i-1];
      // one millisecond from the end of a verify to the next, which may wait
      // for a frame of up to 1,500 bytes on the line
      if (time_ps < 64'd1_000_000_000 || time_ps > 64'd1_002_000_000) begin
        fail($sformatf("verify mPackets %0d ps apart", time_ps));
      end
    end
    if (frames_pmac != 0 || fragments != 0) fail("preemption used after a failed verification");
    if (mac_sch_preempt_active) fail("preemption active after a failed verification");
    $display("case verify_fail: 3 verify mPackets, status FAILED, %0d preemptable frames whole",
             frames_whole_sfd - prior);

    // -------------------------------------------------------------------------
    // Verification succeeds on a respond
    // -------------------------------------------------------------------------
    reg_write(ADDR_MM_CONTROL, 32'h0);
    wait_status(STATUS_INITIAL, 2000);
    verifies = 0;
    reg_write(ADDR_MM_CONTROL, 32'h1);
    wait_kind_start(KIND_VERIFY);
    wait_core(200);
    pulse_rx(1'b1);
    wait_status(STATUS_SUCCEEDED, 4000);
    wait_core(20);
    if (!mac_sch_preempt_active) fail("preemption not active after a successful verification");
    reg_read(ADDR_MM_STATUS, value);
    if (!value[4]) fail("MM_STATUS does not show preemption active");
    $display("case verify_succeed: status SUCCEEDED after %0d verify mPacket", verifies);

    // A respond that arrives before any verify was sent is ignored.
    reg_write(ADDR_MM_CONTROL, 32'h0);
    wait_status(STATUS_INITIAL, 2000);
    reg_write(ADDR_MM_CONTROL, 32'h1);
    wait_status(STATUS_VERIFYING, 2000);
    reg_write(ADDR_MM_CONTROL, 32'h0);
    wait_status(STATUS_INITIAL, 2000);
    pulse_rx(1'b1);
    wait_core(100);
    reg_expect(ADDR_MM_STATUS, STATUS_INITIAL);

    // -------------------------------------------------------------------------
    // Answering the partner
    // -------------------------------------------------------------------------
    // Two verify mPackets arrive while transmit is disabled, so the first
    // respond is still pending when the second arrives.
    prior = responds;
    reg_write(ADDR_CONTROL, 32'h1);
    wait_core(40);
    pulse_rx(1'b0);
    wait_core(40);
    pulse_rx(1'b0);
    wait_core(400);
    if (responds != prior) fail("respond sent while transmit is disabled");
    reg_write(ADDR_CONTROL, 32'h3);
    wait_core(2000);
    if (responds != prior + 1) fail($sformatf("%0d responds to two verify mPackets", responds - prior));
    pulse_rx(1'b0);
    wait_core(2000);
    if (responds != prior + 2) fail("no respond to a later verify");
    $display("case respond: two responds to three verify mPackets, the first two merged");

    // -------------------------------------------------------------------------
    // Verification disabled
    // -------------------------------------------------------------------------
    prior = verifies;
    preempt_without_verify(0);
    wait_core(5000);
    if (verifies != prior) fail("verify mPacket sent with verification disabled");
    $display("case verify_disabled: status DISABLED, preemption active, no verify mPacket");

    // -------------------------------------------------------------------------
    // Cut at the last permitted byte and the byte after, by hold
    // -------------------------------------------------------------------------
    // L = 124 leaves a remainder of 60 after a cut at 64, the last permitted
    // point; L = 123 leaves 59, so no cut is permitted.
    for (int add = 0; add < 2; add++) begin
      int lengths [2];
      preempt_without_verify(add);
      lengths[0] = 2 * min_fragment + 4;
      lengths[1] = 2 * min_fragment + 3;
      for (int k = 0; k < 2; k++) begin
        prior = fragments;
        queue_frame(1, lengths[k]);
        wait_kind_start(KIND_START);
        set_hold(1'b1);
        wait_core(3000);
        set_hold(1'b0);
        wait_drained();
        if (k == 0) begin
          if (fragments != prior + 1 || cuts.size() != 1 || cuts[0] != min_fragment + 4) begin
            fail($sformatf("length %0d: %0d cuts, expected one after byte %0d", lengths[k],
                           fragments - prior, min_fragment + 3));
          end
        end else if (fragments != prior) begin
          fail($sformatf("length %0d cut, no cut is permitted", lengths[k]));
        end
      end
      $display("case cut_boundary: addFragSize %0d, length %0d cut after byte %0d, length %0d whole",
               add, lengths[0], min_fragment + 3, lengths[1]);
    end

    // -------------------------------------------------------------------------
    // Cut against the time of the express request
    // -------------------------------------------------------------------------
    // A 64-byte express frame is written in steps of half a core cycle after
    // a 1,000-byte preemptable frame has started. Ordered by the core edge
    // that wrote its last word, the cuts must never move back. From that edge
    // to the end of the cut fragment at the pins, the time may spread by the
    // synchronizer uncertainty of one XGMII cycle and the decision step of
    // one more, for fragments that started in the same lane.
    begin
      longint write_rel [$];
      int     cut_at [$];
      longint end_lag [$];
      longint lag_min;
      longint lag_max;
      int     order [$];
      preempt_without_verify(0);
      wait_drained();
      for (int k = 0; k < 64; k++) begin
        longint start_ps;
        queue_frame(1, 1000);
        wait_kind_start(KIND_START);
        start_ps = $time;
        #(longint'(300_000) + longint'(k) * CORE_HALF_PS);
        queue_frame(0, 60);
        wait_drained();
        if (cuts.size() != 1) begin
          fail($sformatf("sweep step %0d: %0d cuts for one express frame", k, cuts.size()));
        end else begin
          write_rel.push_back(express_last_ps - start_ps);
          cut_at.push_back(cuts[0]);
          end_lag.push_back(cut_end_ps - express_last_ps);
        end
      end
      foreach (write_rel[i]) order.push_back(i);
      order.sort(i) with (write_rel[i]);
      lag_min = end_lag[0];
      lag_max = end_lag[0];
      for (int i = 1; i < order.size(); i++) begin
        if (cut_at[order[i]] < cut_at[order[i-1]]) begin
          fail($sformatf("express written %0d ps after the start cut at %0d, one written %0d ps cut at %0d",
                         write_rel[order[i]], cut_at[order[i]], write_rel[order[i-1]],
                         cut_at[order[i-1]]));
        end
      end
      foreach (end_lag[i]) begin
        if (end_lag[i] < lag_min) lag_min = end_lag[i];
        if (end_lag[i] > lag_max) lag_max = end_lag[i];
      end
      if (lag_max - lag_min > 4 * XGMII_HALF_PS + 2 * CORE_HALF_PS) begin
        fail($sformatf("last express write to cut fragment end spreads from %0d to %0d ps",
                       lag_min, lag_max));
      end
      $display("case cut_sweep: %0d steps, cuts %0d to %0d never moving back, write to fragment end %0d to %0d ps",
               order.size(), cut_at[order[0]], cut_at[order[order.size()-1]], lag_min, lag_max);
    end

    // -------------------------------------------------------------------------
    // Cut with a starved preemptable FIFO
    // -------------------------------------------------------------------------
    // With TX_THRESHOLD 1 a frame starts at four words, the fewest that
    // section 4 allows, and its words then arrive one every four core cycles,
    // the slowest delivery that section 3.1 allows, so the queue runs nearly
    // empty. With hold raised as the frame starts, the cut must
    // fall at the first permitted point for every minimum fragment. At one
    // word every eight core cycles, below that delivery, the cut may come
    // late, but it must come and keep the rule.
    reg_write(ADDR_CONTROL, 32'h1);
    reg_write(ADDR_THRESHOLD, 32'h1);
    reg_write(ADDR_CONTROL, 32'h3);
    for (int slow = 0; slow < 2; slow++) begin
      int late [4];
      for (int add = 0; add < 4; add++) begin
        int length;
        int first_cut;
        preempt_without_verify(add);
        wait_drained();
        pmac_period = slow ? 8 : 4;
        length      = 3 * min_fragment + 133;
        first_cut   = ((min_fragment + 7) / 8) * 8;
        prior       = fragments;
        queue_frame(1, length);
        wait_kind_start(KIND_START);
        set_hold(1'b1);
        wait_core(3000);
        set_hold(1'b0);
        wait_drained();
        if (fragments != prior + 1 || cuts.size() != 1) begin
          fail($sformatf("starved length %0d, period %0d: %0d cuts, expected one", length,
                         pmac_period, fragments - prior));
        end else if (!slow && cuts[0] != first_cut) begin
          fail($sformatf("starved length %0d, period %0d: cut after byte %0d, expected %0d",
                         length, pmac_period, cuts[0] - 1, first_cut - 1));
        end
        late[add] = (cuts.size() == 1) ? cuts[0] - first_cut : -1;
      end
      $display("case cut_starved: one word every %0d core cycles, cuts late by %0d %0d %0d %0d bytes for addFragSize 0 to 3",
               slow ? 8 : 4, late[0], late[1], late[2], late[3]);
    end
    pmac_period = 1;

    // -------------------------------------------------------------------------
    // Resume with few words in hand
    // -------------------------------------------------------------------------
    // Only five words of a 1,000-byte frame are written. Hold from its start
    // cuts it after byte 63, which leaves three words in hand, and hold is
    // released at once. Section 3.5.3: the fragment must not resume before a
    // fourth word is written, which is held back for 200 core cycles.
    begin
      tx_word_t held [$];
      int       aborted_before;
      int       guard;
      preempt_without_verify(0);
      wait_drained();
      prior          = fragments;
      aborted_before = aborted;
      queue_frame(1, 1000);
      held.delete();
      while (tx_words[1].size() > 5) begin
        held.push_front(tx_words[1].pop_back());
      end
      wait_kind_start(KIND_START);
      set_hold(1'b1);
      guard = 0;
      while (cuts.size() == 0) begin
        @(posedge xgmii_clk);
        guard++;
        if (guard > 2_000) fail("held frame of five words was never cut");
      end
      set_hold(1'b0);
      if (cuts[0] != 64) begin
        fail($sformatf("held frame cut after byte %0d, expected 63", cuts[0] - 1));
      end
      for (int i = 0; i < 200; i++) begin
        @(posedge core_clk);
        if (fragments != prior) begin
          fail($sformatf("fragment resumed %0d core cycles after the release with three words in hand", i));
        end
      end
      tx_words[1] = {tx_words[1], held};
      wait_drained();
      if (fragments != prior + 1 || aborted != aborted_before) begin
        fail($sformatf("after the late word: %0d continuations, %0d aborted, expected 1 and 0",
                       fragments - prior, aborted - aborted_before));
      end
      $display("case resume_starved: no resume on three words in hand, frame whole after the fourth");
    end

    reg_write(ADDR_CONTROL, 32'h1);
    reg_write(ADDR_THRESHOLD, 32'h4);
    reg_write(ADDR_CONTROL, 32'h3);

    // -------------------------------------------------------------------------
    // Hold and release
    // -------------------------------------------------------------------------
    preempt_without_verify(0);
    prior = frames_pmac;
    set_hold(1'b1);
    wait_core(20);
    for (int i = 0; i < 10; i++) begin
      queue_frame(1, $urandom_range(300, 60));
    end
    for (int i = 0; i < 10; i++) begin
      queue_frame(0, $urandom_range(300, 60));
    end
    wait_core(20_000);
    if (frames_pmac != prior || expect_frames[0].size() != 0) begin
      fail("preemptable frame started under hold, or express frames held back");
    end
    set_hold(1'b0);
    wait_drained();
    if (frames_pmac != prior + 10) fail("held frames not sent after the release");
    $display("case hold_release: 10 express frames passed the hold, 10 preemptable after release");

    // -------------------------------------------------------------------------
    // Mixed traffic with random hold and express arrivals
    // -------------------------------------------------------------------------
    for (int add = 0; add < 4; add++) begin
      preempt_without_verify(add % 2 == 0 ? add : 3);
      for (int i = 0; i < 40; i++) begin
        queue_frame(1, ($urandom_range(7) == 0) ? $urandom_range(9212, 2000) : $urandom_range(1500, 60));
        for (int e = $urandom_range(3); e > 0; e--) begin
          queue_frame(0, $urandom_range(300, 60));
        end
      end
      fork
        begin
          while (expect_frames[0].size() + expect_frames[1].size() > 0) begin
            wait_core($urandom_range(3000, 100));
            set_hold(1'b1);
            wait_core($urandom_range(400, 20));
            set_hold(1'b0);
          end
        end
        wait_drained();
      join
    end
    if (frames_cut == 0) fail("no frame was cut in mixed traffic");
    reg_read(ADDR_MM_FRAG_TX, value);
    if (int'(value) != fragments) begin
      fail($sformatf("MM_FRAG_TX %0d, %0d continuation fragments seen", value, fragments));
    end
    reg_read(ADDR_MM_HOLD, value);
    if (int'(value) != holds) fail($sformatf("MM_HOLD %0d, %0d holds", value, holds));
    $display("case mixed: %0d preemptable frames, %0d cut, %0d continuation fragments, %0d express",
             frames_pmac, frames_cut, fragments, frames_express);
    $display("case report: %0d checks, largest lag of sent %0d ps, limit %0d ps", report_checks,
             report_lag_max_ps, REPORT_LAG_PS);

    // -------------------------------------------------------------------------
    // Ended count with back-to-back 64-byte preemptable frames
    // -------------------------------------------------------------------------
    // Each frame takes 67.2 ns on the line, about as long as one report, so
    // the count must move by frames and not by edges of busy. Then longer
    // frames cut by express frames and hold pulses.
    preempt_without_verify(0);
    begin
      int prior;
      int prior_express;
      int prior_cut;
      ended_start();
      prior = frames_pmac;
      for (int i = 0; i < 300; i++) queue_frame(1, 60);
      wait_drained();
      ended_finish("report_ended", 300);
      if (frames_pmac != prior + 300) fail("report_ended: preemptable frames lost");
      $display("case report_ended: 300 back-to-back 64-byte preemptable frames, ended count equal to the frames at the pins in %0d checks",
               ended_checks);

      for (int add = 0; add < 4; add++) begin
        preempt_without_verify(add);
        if (mac_sch_add_frag_size != 2'(add)) fail("report_ended: addFragSize not reported");
        ended_start();
        prior         = frames_pmac;
        prior_express = frames_express;
        prior_cut     = frames_cut;
        for (int i = 0; i < 60; i++) begin
          queue_frame(1, ($urandom_range(3) == 0) ? 60 : $urandom_range(1500, 300));
          if ($urandom_range(1) == 0) queue_frame(0, $urandom_range(200, 60));
        end
        fork
          begin
            while (expect_frames[0].size() + expect_frames[1].size() > 0) begin
              wait_core($urandom_range(600, 100));
              set_hold(1'b1);
              wait_core($urandom_range(200, 20));
              set_hold(1'b0);
            end
          end
          wait_drained();
        join
        ended_finish("report_ended", 60);
        if (frames_cut == prior_cut) fail("report_ended: no preemptable frame was cut");
        if (frames_pmac != prior + 60) fail("report_ended: preemptable frames lost");
        $display("case report_ended: addFragSize %0d, 60 preemptable frames (%0d cut) with %0d express frames, ended count exact",
                 add, frames_cut - prior_cut, frames_express - prior_express);
      end
    end

    // -------------------------------------------------------------------------
    // Port reset while a frame is suspended
    // -------------------------------------------------------------------------
    preempt_without_verify(0);
    queue_frame(1, 2000);
    wait_kind_start(KIND_START);
    set_hold(1'b1);
    wait_core(2000);
    if (!open_frame) fail("frame not suspended by hold");
    expect_lost = 1'b1;
    prior = frames_pmac;
    xgmii_rst_n = 1'b0;
    wait_core(100);
    xgmii_rst_n = 1'b1;
    set_hold(1'b0);
    wait_core(2000);
    wait_drained();
    expect_lost = 1'b0;
    // an aborted SMD-S mPacket is sent again whole, so aborts are counted
    prior_aborted = aborted;
    for (int i = 0; i < 10; i++) begin
      queue_frame($urandom_range(1), $urandom_range(1500, 60));
    end
    wait_drained();
    if (frames_pmac == prior) fail("no preemptable frame after the port reset");
    if (aborted != prior_aborted) fail("mPacket aborted after the port reset");
    $display("case port_reset_suspended: frame abandoned, %0d preemptable frames after, frame count from 0",
             frames_pmac - prior);

    // -------------------------------------------------------------------------
    // Port and core resets while a fragment is on the line
    // -------------------------------------------------------------------------
    for (int which = 0; which < 2; which++) begin
      preempt_without_verify(0);
      queue_frame(1, 3000);
      wait_kind_start(KIND_START);
      wait_core(200);
      if (!line_in_packet || !line_pmac_packet) fail("fragment no longer on the line");
      expect_lost = 1'b1;
      prior = aborted;
      if (which == 0) begin
        xgmii_rst_n = 1'b0;
        wait_core(100);
        xgmii_rst_n = 1'b1;
      end else begin
        core_rst_n = 1'b0;
        wait_core(50);
        @(posedge core_clk);
        #1;
        core_rst_n = 1'b1;
        // a core reset ends the fragment with an error character
        wait_core(20);
        if (aborted != prior + 1) fail("fragment not ended with an error character");
        pins_busy = 1'b0;
      end
      wait_core(3000);
      wait_drained();
      expect_lost = 1'b0;
      prior_aborted = aborted;
      for (int i = 0; i < 10; i++) begin
        queue_frame($urandom_range(1), $urandom_range(1500, 60));
      end
      wait_drained();
      if (aborted != prior_aborted) fail("mPacket aborted after the reset");
      $display("case %s_reset_on_line: fragment cut, frame abandoned, later frames intact",
               (which == 0) ? "port" : "core");
    end

    // -------------------------------------------------------------------------
    // Core reset while a frame is suspended
    // -------------------------------------------------------------------------
    // An express frame is on the line as well when the reset comes.
    preempt_without_verify(0);
    queue_frame(1, 3000);
    wait_kind_start(KIND_START);
    set_hold(1'b1);
    wait_core(2000);
    if (!open_frame) fail("frame not suspended by hold");
    queue_frame(0, 6000);
    wait_kind_start(KIND_EXPRESS);
    wait_core(200);
    expect_lost = 1'b1;
    prior = fragments;
    core_rst_n = 1'b0;
    wait_core(50);
    @(posedge core_clk);
    #1;
    core_rst_n = 1'b1;
    // the suspended frame is abandoned without a trace on the line
    pins_busy = 1'b0;
    set_hold(1'b0);
    wait_core(3000);
    wait_drained();
    expect_lost = 1'b0;
    if (fragments != prior) fail("continuation fragment after a core reset");
    reg_expect(ADDR_MM_STATUS, STATUS_INITIAL);
    for (int i = 0; i < 10; i++) begin
      queue_frame($urandom_range(1), $urandom_range(1500, 60));
    end
    wait_drained();
    $display("case core_reset_suspended: frame abandoned, no continuation, verification back to INITIAL");

    // The partner discards the abandoned frame at the next SMD-S, which the
    // monitor would report as an error, so its reassembly is closed here.
    preempt_without_verify(0);
    open_frame = 1'b0;
    prior = frames_pmac;
    queue_frame(1, 500);
    wait_drained();
    if (frames_pmac != prior + 1) fail("no SMD-S frame after the core reset");

    // -------------------------------------------------------------------------
    // Transmit stop on an idle line
    // -------------------------------------------------------------------------
    // Section 3.6: the stop is acknowledged within STOP_IDLE_MAX core cycles
    // at every phase of the clocks, and it holds back every frame queued
    // under it. A verify from the partner is still answered.
    preempt_without_verify(0);
    wait_drained();
    begin
      int latency;
      int idle_min;
      int idle_max;
      int prior_responds;
      idle_min = 1 << 30;
      idle_max = 0;
      for (int k = 0; k < 40; k++) begin
        wait_core($urandom_range(9, 1));
        set_stop(1'b1);
        wait_stopped(STOP_IDLE_MAX + 2, latency);
        if (latency > STOP_IDLE_MAX) fail($sformatf("stop_idle: acknowledged after %0d core cycles", latency));
        if (latency < idle_min) idle_min = latency;
        if (latency > idle_max) idle_max = latency;
        wait_core($urandom_range(30, 1));
        release_stop();
      end
      set_stop(1'b1);
      wait_stopped(STOP_IDLE_MAX + 2, latency);
      for (int i = 0; i < 4; i++) begin
        queue_frame(0, $urandom_range(300, 60));
        queue_frame(1, $urandom_range(1500, 60));
      end
      expect_quiet(5000, "stop_idle");
      prior_responds = responds;
      pulse_rx(1'b0);
      wait_core(2000);
      if (responds != prior_responds + 1) fail("stop_idle: verify not answered while stopped");
      expect_quiet(200, "stop_idle");
      release_stop();
      wait_drained();
      $display("case stop_idle: 41 stops acknowledged in %0d to %0d core cycles, 8 frames held until the release, one respond sent while stopped",
               idle_min, idle_max);

      // From the fall of the stop to the start character of a 64-byte
      // express frame that was eligible under it.
      begin
        longint start_min;
        longint start_max;
        longint start_lag;
        start_min = 1 << 30;
        start_max = 0;
        for (int k = 0; k < 40; k++) begin
          set_stop(1'b1);
          wait_stopped(STOP_IDLE_MAX + 2, latency);
          queue_frame(0, 60);
          wait_core(100 + $urandom_range(9));
          set_stop(1'b0);
          wait_kind_start(KIND_EXPRESS);
          start_lag = line_start_ps - stop_fall_ps;
          if (start_lag < start_min) start_min = start_lag;
          if (start_lag > start_max) start_max = start_lag;
          wait_drained();
        end
        $display("case stop_idle: release to the start character of an eligible frame %0d to %0d ps",
                 start_min, start_max);
      end
    end

    // -------------------------------------------------------------------------
    // Stop during an express frame
    // -------------------------------------------------------------------------
    // The express frame on the line ends whole, and the stop is acknowledged
    // once its last character has left the pins, within two XGMII cycles and
    // the three core edges of the crossing. The frames behind it wait.
    begin
      int latency;
      int after_end;
      int prior_express;
      int prior_abort;
      prior_express = frames_express;
      prior_abort   = aborted;
      queue_frame(0, 9212);
      queue_frame(0, 200);
      queue_frame(1, 600);
      wait_kind_start(KIND_EXPRESS);
      set_stop(1'b1);
      wait_stopped(5000, latency);
      after_end = int'((stop_ack_ps - line_end_ps) / CORE_PERIOD_PS);
      if (frames_express != prior_express + 1 || aborted != prior_abort) begin
        fail("stop_express: the frame on the line was not sent whole");
      end
      if (after_end < 0 || after_end > 9) begin
        fail($sformatf("stop_express: acknowledged %0d core cycles after the frame left the pins", after_end));
      end
      expect_quiet(3000, "stop_express");
      release_stop();
      wait_drained();
      $display("case stop_express: 9,212-byte frame whole, acknowledged %0d core cycles after the stop, %0d after its end at the pins",
               latency, after_end);
    end

    // -------------------------------------------------------------------------
    // Stop during a preemptable frame
    // -------------------------------------------------------------------------
    // The stop is raised one slice later at each step of a sweep over the
    // frame. The first step cuts at the first permitted point, the cut never
    // moves back, it lies at most 64 bytes after the byte on the pins when
    // the stop rose, and once the rest cannot be cut the frame ends whole.
    // The continuation waits for the release at every step.
    for (int a = 0; a < 2; a++) begin
      int add;
      int length;
      int first_cut;
      int last_cut;
      int prev_cut;
      int cut_steps;
      int whole_steps;
      int worst_cut;
      int worst_whole;
      add         = a ? 3 : 0;
      length      = a ? 1000 : 400;
      preempt_without_verify(add);
      wait_drained();
      first_cut   = ((min_fragment + 7) / 8) * 8;
      last_cut    = ((length - min_fragment) / 8) * 8;
      prev_cut    = 0;
      cut_steps   = 0;
      whole_steps = 0;
      worst_cut   = 0;
      worst_whole = 0;
      for (int k = 0; k * 8 < length + 64; k++) begin
        int latency;
        int at_pins;
        int prior_fragments;
        prior_fragments = fragments;
        queue_frame(1, length);
        wait_kind_start(KIND_START);
        #(longint'(k) * 2 * XGMII_HALF_PS);
        @(posedge core_clk);
        at_pins = (line_in_packet && line_kind == KIND_START) ? line_bytes.size() - 7 : length;
        set_stop(1'b1);
        wait_stopped(2000, latency);
        expect_quiet(300, "stop_pmac");
        release_stop();
        wait_drained();
        if (cuts.size() > 1 || fragments != prior_fragments + cuts.size()) begin
          fail($sformatf("stop_pmac step %0d: %0d cuts, %0d continuations", k, cuts.size(),
                         fragments - prior_fragments));
        end
        if (cuts.size() == 1) begin
          if (k == 0 && cuts[0] != first_cut) begin
            fail($sformatf("stop_pmac: stop from the start cut after byte %0d, expected %0d",
                           cuts[0] - 1, first_cut - 1));
          end
          if (cuts[0] < prev_cut || whole_steps > 0) begin
            fail($sformatf("stop_pmac step %0d: cut after byte %0d moved back", k, cuts[0] - 1));
          end
          if (cuts[0] > first_cut && cuts[0] > at_pins + 64) begin
            fail($sformatf("stop_pmac step %0d: cut after byte %0d, byte %0d on the pins at the stop",
                           k, cuts[0] - 1, at_pins));
          end
          prev_cut = cuts[0];
          cut_steps++;
          if (latency > worst_cut) worst_cut = latency;
        end else begin
          if (at_pins + 64 < last_cut) begin
            fail($sformatf("stop_pmac step %0d: not cut with byte %0d on the pins at the stop",
                           k, at_pins));
          end
          whole_steps++;
          if (latency > worst_whole) worst_whole = latency;
        end
      end
      $display("case stop_pmac: addFragSize %0d, %0d-byte frames, %0d steps cut after bytes %0d to %0d, %0d whole, worst acknowledgement %0d core cycles cut and %0d whole",
               add, length, cut_steps, first_cut - 1, prev_cut - 1, whole_steps, worst_cut,
               worst_whole);
    end

    // -------------------------------------------------------------------------
    // Stop on frames that cannot be cut
    // -------------------------------------------------------------------------
    // A frame of 2M + 3 bytes with addFragSize 3, and a 9,212-byte
    // preemptable frame started with SMD-E while preemption is off, end
    // whole before the stop is acknowledged.
    begin
      int latency_short;
      int latency_long;
      int prior_fragments;
      int prior_whole;
      preempt_without_verify(3);
      wait_drained();
      prior_fragments = fragments;
      queue_frame(1, 2 * min_fragment + 3);
      wait_kind_start(KIND_START);
      set_stop(1'b1);
      wait_stopped(2000, latency_short);
      if (fragments != prior_fragments || cuts.size() != 0 || open_frame) begin
        fail("stop_uncut: frame of 2M + 3 bytes cut");
      end
      release_stop();
      wait_drained();
      reg_write(ADDR_MM_CONTROL, 32'h0);
      wait_status(STATUS_INITIAL, 2000);
      wait_core(40);
      prior_whole = frames_whole_sfd;
      queue_frame(1, 9212);
      wait_kind_start(KIND_EXPRESS);
      set_stop(1'b1);
      wait_stopped(5000, latency_long);
      if (frames_whole_sfd != prior_whole + 1) fail("stop_uncut: SMD-E frame not sent whole");
      release_stop();
      wait_drained();
      $display("case stop_uncut: %0d-byte frame whole after %0d core cycles, 9,212-byte SMD-E frame whole after %0d",
               2 * min_fragment + 3, latency_short, latency_long);
    end

    // -------------------------------------------------------------------------
    // Stop against the end of every mPacket
    // -------------------------------------------------------------------------
    // Back-to-back frames of random lengths on both channels end in every
    // lane and start in both, and short stops come at random times. Where
    // the stop was in effect before the last mPacket ended, the report must
    // rise with the pins quiet and within the three core edges of its
    // crossing after the last character.
    preempt_without_verify(1);
    wait_drained();
    begin
      int stops;
      int checked;
      int tail_max;
      int end_lanes [8];
      stops    = 0;
      checked  = 0;
      tail_max = 0;
      foreach (end_lanes[i]) end_lanes[i] = 0;
      for (int i = 0; i < 150; i++) begin
        queue_frame(1, $urandom_range(700, 60));
        if ($urandom_range(1) == 0) queue_frame(0, $urandom_range(200, 60));
      end
      fork
        begin
          while (expect_frames[0].size() + expect_frames[1].size() > 0) begin
            int latency;
            int after_end;
            wait_core($urandom_range(300, 20));
            set_stop(1'b1);
            wait_stopped(5000, latency);
            if (line_end_ps - stop_rise_ps > 52_000) begin
              after_end = int'((stop_ack_ps - line_end_ps) / CORE_PERIOD_PS);
              if (after_end < 0 || after_end > 3) begin
                fail($sformatf("stop_tail: acknowledged %0d core cycles after the last character in lane %0d",
                               after_end, line_end_lane));
              end
              if (after_end > tail_max) tail_max = after_end;
              end_lanes[line_end_lane]++;
              checked++;
            end
            stops++;
            wait_core($urandom_range(40, 1));
            release_stop();
          end
        end
        wait_drained();
      join
      $display("case stop_tail: %0d stops, %0d after an mPacket end, acknowledged at most %0d core cycles after it, ends in lanes 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
               stops, checked, tail_max, end_lanes[0], end_lanes[1], end_lanes[2], end_lanes[3],
               end_lanes[4], end_lanes[5], end_lanes[6], end_lanes[7]);
    end

    // -------------------------------------------------------------------------
    // Stop and hold together
    // -------------------------------------------------------------------------
    // Hold first, stop first and both at once. Whichever comes first parks
    // the frame, and it resumes only when both are low. Express frames pass
    // the hold once the stop is released.
    preempt_without_verify(0);
    begin
      int latency [3];
      for (int order = 0; order < 3; order++) begin
        int prior_fragments;
        int guard;
        wait_drained();
        prior_fragments = fragments;
        queue_frame(1, 2000);
        wait_kind_start(KIND_START);
        if (order == 0) begin
          set_hold(1'b1);
          guard = 0;
          while (cuts.size() == 0 || line_in_packet) begin
            @(posedge core_clk);
            guard++;
            if (guard > 2000) fail("stop_hold: frame not cut by hold");
          end
          wait_core(20);
          set_stop(1'b1);
          wait_stopped(STOP_IDLE_MAX + 2, latency[order]);
          set_hold(1'b0);
          expect_quiet(1000, "stop_hold, hold released under the stop");
          release_stop();
        end else if (order == 1) begin
          set_stop(1'b1);
          wait_stopped(2000, latency[order]);
          set_hold(1'b1);
          wait_core(20);
          release_stop();
          queue_frame(0, 100);
          guard = 0;
          while (expect_frames[0].size() != 0) begin
            @(posedge core_clk);
            guard++;
            if (guard > 2000) fail("stop_hold: express frame held back by hold");
          end
          wait_core(500);
          if (fragments != prior_fragments) fail("stop_hold: resumed under hold after the release of the stop");
          set_hold(1'b0);
        end else begin
          set_hold(1'b1);
          set_stop(1'b1);
          wait_stopped(2000, latency[order]);
          expect_quiet(1000, "stop_hold, both");
          set_hold(1'b0);
          release_stop();
        end
        wait_drained();
        if (fragments != prior_fragments + 1 || cuts.size() != 1) begin
          fail($sformatf("stop_hold order %0d: %0d continuations, %0d cuts", order,
                         fragments - prior_fragments, cuts.size()));
        end
      end
      $display("case stop_hold: hold then stop acknowledged in %0d core cycles, stop then hold in %0d, both in %0d, one resume each after both fell",
               latency[0], latency[1], latency[2]);
    end

    // -------------------------------------------------------------------------
    // Release of the stop and the four-word rule
    // -------------------------------------------------------------------------
    // As in resume_starved with the stop in place of hold, the continuation
    // of a cut that leaves three words in hand waits after the release until
    // a fourth word is written. Frames whose first three words are written
    // under the stop do not start at the release either.
    begin
      tx_word_t held [$];
      tx_word_t held_express [$];
      int       prior_fragments;
      int       prior_express;
      int       prior_abort;
      int       latency;
      int       guard;
      preempt_without_verify(0);
      wait_drained();
      prior_fragments = fragments;
      prior_abort     = aborted;
      queue_frame(1, 1000);
      held.delete();
      while (tx_words[1].size() > 5) held.push_front(tx_words[1].pop_back());
      wait_kind_start(KIND_START);
      set_stop(1'b1);
      wait_stopped(2000, latency);
      if (cuts.size() != 1 || cuts[0] != 64) fail("stop_release: frame of five words not cut after byte 63");
      release_stop();
      for (int i = 0; i < 200; i++) begin
        @(posedge core_clk);
        if (fragments != prior_fragments) begin
          fail($sformatf("stop_release: resumed %0d core cycles after the release with three words in hand", i));
        end
      end
      tx_words[1] = {tx_words[1], held};
      wait_drained();
      if (fragments != prior_fragments + 1 || aborted != prior_abort) fail("stop_release: frame not whole after the fourth word");

      prior_express = frames_express;
      set_stop(1'b1);
      wait_stopped(STOP_IDLE_MAX + 2, latency);
      queue_frame(0, 1000);
      queue_frame(1, 1000);
      held_express.delete();
      held.delete();
      while (tx_words[0].size() > 3) held_express.push_front(tx_words[0].pop_back());
      while (tx_words[1].size() > 3) held.push_front(tx_words[1].pop_back());
      wait_core(200);
      release_stop();
      for (int i = 0; i < 200; i++) begin
        @(posedge core_clk);
        if (line_in_packet) fail("stop_release: frame started on three words after the release");
      end
      tx_words[0] = {tx_words[0], held_express};
      tx_words[1] = {tx_words[1], held};
      wait_drained();
      if (frames_express != prior_express + 1) fail("stop_release: express frame lost");
      $display("case stop_release: no resume and no start on three words after the release, frames whole after the fourth");
    end

    // -------------------------------------------------------------------------
    // Stop with TX_ENABLE clear
    // -------------------------------------------------------------------------
    // mac_bm_tx_enable follows TX_ENABLE. A suspended fragment resumes while
    // TX_ENABLE is clear (section 3.5.3), but not under the stop, and new
    // frames wait for TX_ENABLE after the release.
    begin
      int latency;
      int prior_fragments;
      int prior_pmac;
      int guard;
      preempt_without_verify(0);
      wait_drained();
      if (!mac_bm_tx_enable) fail("mac_bm_tx_enable low with TX_ENABLE set");
      prior_fragments = fragments;
      prior_pmac      = frames_pmac;
      queue_frame(1, 2000);
      wait_kind_start(KIND_START);
      set_hold(1'b1);
      guard = 0;
      while (cuts.size() == 0 || line_in_packet) begin
        @(posedge core_clk);
        guard++;
        if (guard > 2000) fail("stop_tx_disabled: frame not cut by hold");
      end
      reg_write(ADDR_CONTROL, 32'h1);
      queue_frame(0, 200);
      queue_frame(1, 300);
      set_stop(1'b1);
      wait_stopped(STOP_IDLE_MAX + 2, latency);
      set_hold(1'b0);
      expect_quiet(2000, "stop_tx_disabled");
      release_stop();
      guard = 0;
      while (frames_pmac == prior_pmac) begin
        @(posedge core_clk);
        guard++;
        if (guard > 5000) fail("stop_tx_disabled: suspended frame not resumed after the release");
      end
      if (fragments != prior_fragments + 1) fail("stop_tx_disabled: suspended frame not resumed once");
      expect_quiet(2000, "stop_tx_disabled, TX_ENABLE clear");
      set_stop(1'b1);
      wait_stopped(STOP_IDLE_MAX + 2, latency);
      release_stop();
      expect_quiet(500, "stop_tx_disabled, TX_ENABLE clear");
      reg_write(ADDR_CONTROL, 32'h3);
      wait_drained();
      $display("case stop_tx_disabled: acknowledged in %0d core cycles, suspended frame resumed after the release, queued frames after TX_ENABLE",
               latency);
    end

    // -------------------------------------------------------------------------
    // Joint transmit reset while stopped
    // -------------------------------------------------------------------------
    // A core reset, which resets both transmit FIFOs jointly, and a port reset
    // while a frame is parked under the stop. The parked frame is abandoned,
    // the report falls with the reset and rises again while the stop stays
    // high, and nothing is sent until the release.
    for (int which = 0; which < 2; which++) begin
      int     latency;
      int     again;
      int     prior_fragments;
      int     guard;
      longint release_ps;
      preempt_without_verify(0);
      wait_drained();
      queue_frame(1, 3000);
      wait_kind_start(KIND_START);
      set_stop(1'b1);
      wait_stopped(2000, latency);
      if (!open_frame || line_in_packet) fail("stop_reset: frame not parked by the stop");
      expect_lost     = 1'b1;
      prior_fragments = fragments;
      stop_reset      = 1'b1;
      if (which == 0) begin
        core_rst_n = 1'b0;
        wait_core(50);
        @(posedge core_clk);
        #1;
        core_rst_n = 1'b1;
        pins_busy  = 1'b0;
      end else begin
        xgmii_rst_n = 1'b0;
        wait_core(100);
        xgmii_rst_n = 1'b1;
      end
      release_ps = $time;
      guard = 0;
      while (!stop_acked) begin
        @(posedge core_clk);
        guard++;
        if (guard > STOP_IDLE_MAX + 4) fail("stop_reset: stop not acknowledged again after the reset");
      end
      again      = int'((stop_ack_ps - release_ps) / CORE_PERIOD_PS);
      stop_reset = 1'b0;
      // the core copy takes the port flop again through its two stages
      if (which == 0 && again > 3) fail($sformatf("stop_reset: acknowledged %0d core cycles after the core reset", again));
      if (which == 0) begin
        reg_expect(ADDR_MM_STATUS, STATUS_INITIAL);
        if (!mac_bm_tx_enable) fail("stop_reset: mac_bm_tx_enable not at its reset value");
      end
      for (int i = 0; i < 4; i++) begin
        queue_frame($urandom_range(1), $urandom_range(1500, 60));
      end
      expect_quiet(3000, "stop_reset");
      release_stop();
      wait_drained();
      expect_lost = 1'b0;
      if (fragments != prior_fragments) fail("stop_reset: continuation of the parked frame sent");
      // the partner discards the abandoned frame at the next SMD-S
      open_frame = 1'b0;
      $display("case stop_%s_reset: parked frame abandoned, acknowledged again %0d core cycles after the reset",
               (which == 0) ? "core" : "port", again);
    end

    $display("stop releases: report low at most %0d core cycles after every release", stop_fall_cycles_max);
    $display("frames lost to resets: %0d, aborted mPackets: %0d, shortest gap %0d bytes",
             lost_frames, aborted, gap_min);
    $display("PASS");
    $finish;
  end

endmodule
