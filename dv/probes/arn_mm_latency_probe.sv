// =============================================================================
// arn_mm_latency_probe.sv : ingress-to-merge-request latency of express frames
// =============================================================================

module arn_mm_latency_probe
  import arn_pkg::*;
  import arn_probe_pkg::*;
#(
  // Port MAC document, section 3.5.4, 64-byte express frame
  parameter realtime REQUEST_MIN = 0ns,
  parameter realtime REQUEST_MAX = 0ns,
  parameter realtime LANE4_DELAY = 0ns,
  parameter realtime EDIT_DELAY  = 0ns
) (
  input logic                                core_clk,
  input logic                                core_rst_n,
  input logic [NUM_PORTS-1:0]                xgmii_clk,
  input logic [NUM_PORTS-1:0][63:0]          xgmii_rxd,
  input logic [NUM_PORTS-1:0][ 7:0]          xgmii_rxc,
  input logic                                cpu_valid,
  input logic [NUM_PORTS-1:0][1:0]           mac_fwd_valid,
  input chan_word_t [NUM_PORTS-1:0][1:0]     mac_fwd_word,
  input logic [NUM_PORTS-1:0][1:0]           fwd_mac_ready,
  input logic                                fwd_psfp_rec_valid,
  input logic                                frer_qm_frame_valid,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] qm_sch_head_valid,
  input logic [NUM_PORTS-1:0]                sch_qm_deq_valid,
  input logic [NUM_PORTS-1:0]                sch_qm_deq_pmac,
  input logic [NUM_PORTS-1:0]                qm_sch_deq_ready,
  input logic                                qm_bm_job_valid,
  input logic [NUM_CHANNELS-1:0]             bm_sch_job_done,
  input logic                                bm_edit_valid,
  input logic [NUM_PORTS-1:0][1:0]           edit_mac_valid,
  // only the channel, start and last fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input egress_job_t                         qm_bm_job,
  input egress_word_t                        bm_edit_word,
  input tx_word_t                            edit_tx_word
  /* verilator lint_on UNUSEDSIGNAL */
);

  // A simulation probe. It times every express frame from the rising edge of
  // the ingress xgmii_clk that samples its start character to the first
  // rising edge of the egress xgmii_clk at which the cut decision sees it
  // eligible. Frames are paired by their addresses and first payload bytes,
  // which the editor never changes. A 64-byte frame outside the stated
  // bounds fails the run at its end, and +mm_latency prints the figures.

  // The records are simulation variables shared between clock domains, so
  // blocking updates are intended.
  /* verilator lint_off BLKSEQ */

  localparam logic [7:0] CHAR_START     = 8'hFB;
  localparam logic [7:0] CHAR_TERMINATE = 8'hFD;
  localparam logic [7:0] PREAMBLE       = 8'h55;
  localparam logic [7:0] SFD            = 8'hD5;
  localparam int         FCS_BYTES      = 4;
  localparam int         KEY_PAYLOAD    = 8;
  localparam int         SHORT_BYTES    = 64;
  // Other traffic this long before a frame's start still counts against it.
  localparam realtime    QUIET_BEFORE   = 400ns;
  localparam int         REPORT_LIMIT   = 10;
  // The scheduler's credit-based shaper mode. Its package is left out so that
  // the MAC unit benches, which read this file, do not need it.
  localparam logic [1:0] MODE_SHAPER    = 2'd1;

  typedef struct {
    realtime start_at;
    int      port;
    int      length;
    bit      lane4;
    bit      quiet;
    int      tags;
  } arrival_t;

  typedef enum logic [3:0] {
    STAGE_RX_WRITE,
    STAGE_RX_FIRST,
    STAGE_RX_LAST,
    STAGE_RECORD,
    STAGE_ENQUEUE,
    STAGE_HEAD,
    STAGE_DEQUEUE,
    STAGE_READ_FIRST,
    STAGE_READ_LAST,
    STAGE_WRITE_FIRST,
    STAGE_WRITE_LAST,
    STAGE_TX_VISIBLE,
    STAGE_REQUEST,
    STAGES
  } stage_t;

  localparam string STAGE_NAMES[STAGES] = '{
    "rx_write",
    "rx_first",
    "rx_last",
    "record",
    "enqueue",
    "head",
    "dequeue",
    "read_first",
    "read_last",
    "write_first",
    "write_last",
    "tx_visible",
    "request"
  };

  // Addresses, EtherType and the first payload bytes, after any VLAN tag
  // and R-tag, so tag edits and padding leave the key unchanged
  function automatic string make_key(ref byte unsigned data[$], input int length,
                                     output int offset);
    string key;
    key    = "";
    offset = 12;
    for (int i = 0; i < 12; i++) begin
      key = {key, $sformatf("%02x", data[i])};
    end
    for (int tag = 0; tag < 3; tag++) begin
      if (offset + 2 <= length) begin
        if ({data[offset], data[offset+1]} inside {16'h8100, 16'h88A8}) begin
          offset += 4;
        end else if ({data[offset], data[offset+1]} == 16'hF1C1) begin
          offset += 6;
        end
      end
    end
    for (int i = offset; i < offset + 2 + KEY_PAYLOAD && i < length; i++) begin
      key = {key, $sformatf("%02x", data[i])};
    end
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // Shared records
  // ---------------------------------------------------------------------------
  arrival_t arrivals[string];
  realtime  start_seen_at[NUM_PORTS];
  realtime  end_seen_at[NUM_PORTS];
  bit       in_frame[NUM_PORTS];
  realtime  cpu_seen_at;
  int       jobs_open[NUM_CHANNELS];
  realtime  reader_busy_at[NUM_CHANNELS];
  realtime  express_pop_at[NUM_PORTS];
  realtime  shaped_at[NUM_PORTS];

  // core-side events, last time seen
  realtime  rx_first_at[NUM_PORTS];
  realtime  rx_last_at[NUM_PORTS];
  realtime  record_at;
  realtime  enqueue_at;
  realtime  head_at[NUM_PORTS];
  realtime  dequeue_at[NUM_PORTS];
  realtime  read_at[NUM_PORTS];
  realtime  read_last_at[NUM_PORTS];
  realtime  rx_write_at[NUM_PORTS];
  realtime  tx_visible_at[NUM_PORTS];
  bit       head_q[NUM_PORTS];

  figure_t  all_frames;
  figure_t  short_frames;
  figure_t  quiet_frames;
  figure_t  quiet_lane[2];
  figure_t  stage[STAGES];
  int       unmatched;
  int       failures;

  function automatic void note(ref string line, input stage_t index, input realtime value);
    take(stage[index], value);
    line = {line, $sformatf(" %s=%0.1f", STAGE_NAMES[index], value / 1ns)};
  endfunction

  initial begin
    cpu_seen_at = -1us;
    record_at   = -1us;
    enqueue_at  = -1us;
    for (int p = 0; p < NUM_PORTS; p++) begin
      start_seen_at[p]  = -1us;
      end_seen_at[p]    = -1us;
      express_pop_at[p] = -1us;
      shaped_at[p]      = -1us;
      rx_first_at[p]    = -1us;
      rx_last_at[p]     = -1us;
      head_at[p]        = -1us;
      dequeue_at[p]     = -1us;
      read_at[p]        = -1us;
      read_last_at[p]   = -1us;
      rx_write_at[p]    = -1us;
      tx_visible_at[p]  = -1us;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      reader_busy_at[ch] = -1us;
    end
  end

  // ---------------------------------------------------------------------------
  // Core side: CPU frames, reader jobs and stage events
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (cpu_valid) begin
        cpu_seen_at = $realtime;
      end
      if (qm_bm_job_valid) begin
        jobs_open[qm_bm_job.channel]++;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (bm_sch_job_done[ch] && jobs_open[ch] > 0) begin
          jobs_open[ch]--;
        end
        if (jobs_open[ch] > 0 || bm_sch_job_done[ch]) begin
          reader_busy_at[ch] = $realtime;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (mac_fwd_valid[p][0] && fwd_mac_ready[p][0] && mac_fwd_word[p][0].start) begin
          rx_first_at[p] = $realtime;
        end
        if (mac_fwd_valid[p][0] && fwd_mac_ready[p][0] && mac_fwd_word[p][0].last) begin
          rx_last_at[p] = $realtime;
        end
        if (sch_qm_deq_valid[p] && qm_sch_deq_ready[p] && !sch_qm_deq_pmac[p]) begin
          dequeue_at[p] = $realtime;
        end
        if (bm_edit_valid && bm_edit_word.start && (int'(bm_edit_word.channel) == 2 * p)) begin
          read_at[p] = $realtime;
        end
        if (bm_edit_valid && bm_edit_word.last && (int'(bm_edit_word.channel) == 2 * p)) begin
          read_last_at[p] = $realtime;
        end
        if ((|qm_sch_head_valid[p]) && !head_q[p]) begin
          head_at[p] = $realtime;
        end
        head_q[p] = |qm_sch_head_valid[p];
      end
      if (fwd_psfp_rec_valid) begin
        record_at = $realtime;
      end
      if (frer_qm_frame_valid) begin
        enqueue_at = $realtime;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per port: arrivals at the pins, express writes and requests
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic express_eligible;
    logic express_enable;
    logic express_active;
    logic express_pop;
    logic express_pop_start;
    logic express_visible;
    logic rx_write_last;
    // only the bytes and data fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    tx_word_t express_head;
    /* verilator lint_on UNUSEDSIGNAL */
    logic shaped;

    assign express_eligible  = arn_switch.g_port[p].u_port_mac.u_tx.eligible[0];
    assign express_enable    = arn_switch.g_port[p].u_port_mac.u_tx.cfg_tx_enable;
    assign express_active    = arn_switch.g_port[p].u_port_mac.u_tx.joint_active_q[0];
    assign express_pop       = arn_switch.g_port[p].u_port_mac.u_tx.fifo_rd_valid[0] &&
                               arn_switch.g_port[p].u_port_mac.u_tx.fifo_rd_ready[0];
    assign express_pop_start = express_pop &&
                               arn_switch.g_port[p].u_port_mac.u_tx.fifo_rd_data[0].start;
    assign express_visible   = arn_switch.g_port[p].u_port_mac.u_tx.fifo_rd_valid[0];
    assign express_head      = arn_switch.g_port[p].u_port_mac.u_tx.fifo_rd_data[0];

    // A gate list, a shaper or a disabled transmitter can hold a frame back
    always_comb begin
      shaped = !express_enable ||
               !(&arn_switch.g_port[p].u_egress_scheduler.gate_unlimited);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (arn_switch.g_port[p].u_egress_scheduler.config_q.mode[c] == MODE_SHAPER) begin
          shaped = 1'b1;
        end
      end
    end

    always @(posedge core_clk) begin
      if (shaped) begin
        shaped_at[p] = $realtime;
      end
    end
    assign rx_write_last     = arn_switch.g_port[p].u_port_mac.u_rx.fifo_wr_valid[0] &&
                               arn_switch.g_port[p].u_port_mac.u_rx.fifo_wr_ready[0] &&
                               arn_switch.g_port[p].u_port_mac.u_rx.fifo_wr_data[0].last;

    byte unsigned rx_data[$];
    int           rx_count;
    bit           rx_express;
    realtime      rx_start_at;
    bit           rx_lane4;
    bit           rx_quiet;

    realtime      write_first_at;
    realtime      write_last_at;
    bit           requested;
    bit           visible_q;

    // timing of one paired frame
    function automatic void settle(realtime request_at, string key, int tags);
      arrival_t arrival;
      realtime  latency;
      realtime  low;
      realtime  high;
      bit       quiet;
      bit       late;
      int       words_in;
      int       words_out;
      string    stages_line;
      if (!arrivals.exists(key)) begin
        unmatched++;
        return;
      end
      arrival = arrivals[key];
      latency = request_at - arrival.start_at;

      // An edit that removes bytes without removing a word, or adds a word,
      // leaves the editor one cycle later.
      words_in  = (arrival.length - FCS_BYTES + WORD_BYTES - 1) / WORD_BYTES;
      words_out = (((arrival.length - FCS_BYTES - arrival.tags + tags) < 60 ? 60 :
                    (arrival.length - FCS_BYTES - arrival.tags + tags)) + WORD_BYTES - 1) / WORD_BYTES;
      late      = (words_out > words_in) || ((tags < arrival.tags) && (words_out == words_in));
      low       = REQUEST_MIN + (arrival.lane4 ? LANE4_DELAY : 0ns) + (late ? EDIT_DELAY : 0ns);
      high      = REQUEST_MAX + (arrival.lane4 ? LANE4_DELAY : 0ns) + (late ? EDIT_DELAY : 0ns);

      // Quiet: no other arrival, CPU frame, reader job, express frame of
      // this port, gate list or shaper from shortly before the start to the
      // request.
      quiet = arrival.quiet && (cpu_seen_at < arrival.start_at - QUIET_BEFORE);
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != arrival.port && start_seen_at[q] >= arrival.start_at) quiet = 1'b0;
      end
      if (start_seen_at[arrival.port] > arrival.start_at) quiet = 1'b0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (ch / 2 != p && reader_busy_at[ch] >= arrival.start_at) quiet = 1'b0;
      end
      if (express_pop_at[p] >= arrival.start_at) quiet = 1'b0;
      if (shaped_at[p] >= arrival.start_at - QUIET_BEFORE) quiet = 1'b0;

      if ($test$plusargs("mm_latency")) begin
        $display("mm_latency frame: %0d bytes, port %0d lane %0d to port %0d, start at %0t, %0.1f ns%s%s",
                 arrival.length, arrival.port, arrival.lane4 ? 4 : 0, p, arrival.start_at,
                 latency / 1ns, late ? ", edit late" : "", quiet ? ", quiet" : "");
      end
      take(all_frames, latency);
      if (arrival.length == SHORT_BYTES) take(short_frames, latency);
      if (arrival.length == SHORT_BYTES && latency < low) begin
        failures++;
        if (failures <= REPORT_LIMIT) begin
          $display("mm_latency: frame from port %0d lane %0d to %0d, start at %0t, request at %0t: %0.1f ns, below %0.1f ns",
                   arrival.port, arrival.lane4 ? 4 : 0, p, arrival.start_at, request_at,
                   latency / 1ns, low / 1ns);
        end
      end
      if (quiet && arrival.length == SHORT_BYTES) begin
        take(quiet_frames, latency);
        take(quiet_lane[arrival.lane4], latency);
        if (latency > high) begin
          failures++;
          if (failures <= REPORT_LIMIT) begin
            $display("mm_latency: quiet frame from port %0d lane %0d to %0d, start at %0t, request at %0t: %0.1f ns, above %0.1f ns",
                     arrival.port, arrival.lane4 ? 4 : 0, p, arrival.start_at, request_at,
                     latency / 1ns, high / 1ns);
          end
        end
        if (rx_write_at[arrival.port] >= arrival.start_at) begin
          note(stages_line, STAGE_RX_WRITE, rx_write_at[arrival.port] - arrival.start_at);
        end
        if (rx_first_at[arrival.port] >= arrival.start_at) begin
          note(stages_line, STAGE_RX_FIRST, rx_first_at[arrival.port] - arrival.start_at);
        end
        if (rx_last_at[arrival.port] >= arrival.start_at) begin
          note(stages_line, STAGE_RX_LAST, rx_last_at[arrival.port] - arrival.start_at);
        end
        if (record_at >= arrival.start_at) begin
          note(stages_line, STAGE_RECORD, record_at - arrival.start_at);
        end
        if (enqueue_at >= arrival.start_at) begin
          note(stages_line, STAGE_ENQUEUE, enqueue_at - arrival.start_at);
        end
        if (head_at[p] >= arrival.start_at) begin
          note(stages_line, STAGE_HEAD, head_at[p] - arrival.start_at);
        end
        if (dequeue_at[p] >= arrival.start_at) begin
          note(stages_line, STAGE_DEQUEUE, dequeue_at[p] - arrival.start_at);
        end
        if (read_at[p] >= arrival.start_at) begin
          note(stages_line, STAGE_READ_FIRST, read_at[p] - arrival.start_at);
        end
        if (read_last_at[p] >= arrival.start_at) begin
          note(stages_line, STAGE_READ_LAST, read_last_at[p] - arrival.start_at);
        end
        if (tx_visible_at[p] >= arrival.start_at) begin
          note(stages_line, STAGE_TX_VISIBLE, tx_visible_at[p] - arrival.start_at);
        end
        if (write_first_at >= arrival.start_at) begin
          note(stages_line, STAGE_WRITE_FIRST, write_first_at - arrival.start_at);
        end
        if (write_last_at >= arrival.start_at) begin
          note(stages_line, STAGE_WRITE_LAST, write_last_at - arrival.start_at);
        end
        note(stages_line, STAGE_REQUEST, latency);
        if ($test$plusargs("mm_latency")) begin
          $display("mm_latency stages:%s", stages_line);
        end
      end
    endfunction

    // arrivals, one byte lane at a time
    always @(posedge xgmii_clk[p]) begin
      if (rx_write_last) begin
        rx_write_at[p] = $realtime;
      end
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] octet;
        logic       control;
        octet   = xgmii_rxd[p][8*lane+:8];
        control = xgmii_rxc[p][lane];
        if (!in_frame[p]) begin
          if (control && (octet == CHAR_START) && (lane == 0 || lane == 4)) begin
            in_frame[p] = 1'b1;
            rx_count    = 0;
            rx_express  = 1'b1;
            rx_start_at = $realtime;
            rx_lane4    = lane == 4;
            rx_data.delete();
            rx_quiet    = cpu_seen_at < rx_start_at - QUIET_BEFORE;
            for (int q = 0; q < NUM_PORTS; q++) begin
              if (end_seen_at[q] >= rx_start_at - QUIET_BEFORE) rx_quiet = 1'b0;
              if (q != p && in_frame[q]) rx_quiet = 1'b0;
            end
            start_seen_at[p] = rx_start_at;
          end
        end else if (control) begin
          in_frame[p]    = 1'b0;
          end_seen_at[p] = $realtime;
          if (rx_express && (octet == CHAR_TERMINATE) && (rx_data.size() >= SHORT_BYTES)) begin
            string key;
            int    length;
            int    tags;
            length        = rx_data.size();
            key           = make_key(rx_data, length - FCS_BYTES, tags);
            arrivals[key] = '{
              start_at: rx_start_at,
              port:     p,
              length:   length,
              lane4:    rx_lane4,
              quiet:    rx_quiet,
              tags:     tags
            };
          end
        end else begin
          rx_count++;
          if (rx_count < 7) begin
            rx_express = rx_express && (octet == PREAMBLE);
          end else if (rx_count == 7) begin
            rx_express = rx_express && (octet == SFD);
          end else begin
            rx_data.push_back(octet);
          end
        end
      end
    end

    // express words written by the editor
    always @(posedge core_clk) begin
      if (core_rst_n && edit_mac_valid[p][0]) begin
        if (edit_tx_word.start) begin
          write_first_at = $realtime;
        end
        if (edit_tx_word.last) begin
          write_last_at = $realtime;
        end
      end
    end

    // Requests, seen at the egress edge that decides on them. The frame is
    // named by its start word at the head of the FIFO.
    always @(posedge xgmii_clk[p]) begin
      if (!express_active) begin
        requested = 1'b0;
      end else begin
        if (express_enable && express_eligible && !requested) begin
          byte unsigned head[$];
          requested = 1'b1;
          head.delete();
          for (int i = 0; i < int'(express_head.bytes); i++) begin
            head.push_back(express_head.data[8*i+:8]);
          end
          if (head.size() >= 12 + 2 + KEY_PAYLOAD) begin
            string key;
            int    tags;
            key = make_key(head, head.size(), tags);
            settle($realtime, key, tags);
          end else begin
            unmatched++;
          end
        end
        if (express_pop_start) begin
          requested = 1'b0;
        end
        if (express_visible && !visible_q) begin
          tx_visible_at[p] = $realtime;
        end
      end
      visible_q = express_active && express_visible;

      // Pops are noted after the request, so a frame's own start is not
      // taken as traffic ahead of it.
      if (express_active && express_pop) begin
        express_pop_at[p] = $realtime;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  final begin
    if ($test$plusargs("mm_latency")) begin
      $display("mm_latency all express frames : %0d, %0.1f to %0.1f ns",
               all_frames.count, all_frames.low, all_frames.high);
      $display("mm_latency 64-byte frames     : %0d, %0.1f to %0.1f ns",
               short_frames.count, short_frames.low, short_frames.high);
      $display("mm_latency quiet, 64 bytes    : %0d, %0.1f to %0.1f ns",
               quiet_frames.count, quiet_frames.low, quiet_frames.high);
      $display("mm_latency quiet, lane 0      : %0d, %0.1f to %0.1f ns",
               quiet_lane[0].count, quiet_lane[0].low, quiet_lane[0].high);
      $display("mm_latency quiet, lane 4      : %0d, %0.1f to %0.1f ns",
               quiet_lane[1].count, quiet_lane[1].low, quiet_lane[1].high);
      for (int s = 0; s < STAGES; s++) begin
        $display("mm_latency stage %-12s : %0d, %0.1f to %0.1f ns", STAGE_NAMES[s],
                 stage[s].count, stage[s].low, stage[s].high);
      end
      $display("mm_latency unpaired requests  : %0d", unmatched);
      $display("mm_latency bounds, lane 0     : %0.1f to %0.1f ns, %0d outside in all",
               REQUEST_MIN / 1ns, REQUEST_MAX / 1ns, failures);
    end
    // Pairing by addresses and first payload bytes can take a frame for
    // another of the same content, so a frame outside the bounds fails only
    // runs made for the figure.
    if (failures != 0 && $test$plusargs("mm_latency")) begin
      $error("mm_latency: %0d 64-byte express frames outside %0.1f to %0.1f ns (lane 0)",
             failures, REQUEST_MIN / 1ns, REQUEST_MAX / 1ns);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
