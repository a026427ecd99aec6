// =============================================================================
// tb_mm_tx_formal.sv : proof of the transmitted fragment order
// =============================================================================

// The transmit MAC with its preemptable queue sends frames that arrive freely
// on both channels, under a free hold and a free transmit stop, while
// preemption is active. The XGMII
// output is decoded lane by lane and every mPacket is judged against the
// frames given to the MAC. The CRC keeps its initial value in this proof
// (arn_crc32_64.sv in this folder), so only the kind of check is judged.
module tb_mm_tx_formal
  import arn_pkg::*;
(
  input logic        xgmii_clk,
  input logic [1:0]  free_offer,
  input frame_len_t [1:0] free_len,
  input logic        free_hold,
  input logic        free_stop,
  input logic [1:0]  free_add_frag_size
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int EXPRESS     = 0;
  localparam int PMAC        = 1;
  localparam int LEN_MIN     = 60;
  localparam int EXPRESS_MAX = 64;
  localparam int PMAC_MAX    = 128;                            // one cut at ADD_FRAG_SIZE 0
  localparam int CW          = $clog2(PORT_TX_FIFO_DEPTH) + 1;

  localparam logic [7:0] END_EXPRESS    = 8'h01;              // last byte of a frame
  localparam logic [7:0] END_PMAC       = 8'h02;
  localparam logic [7:0] CHAR_START     = 8'hFB;
  localparam logic [7:0] CHAR_TERMINATE = 8'hFD;
  localparam logic [7:0] CHAR_IDLE      = 8'h07;
  localparam logic [7:0] PREAMBLE       = 8'h55;
  localparam logic [7:0] SMD_E          = 8'hD5;
  localparam logic [3:0][7:0] SMD_S      = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SMD_C      = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FRAG_COUNT = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [31:0] FCS            = 32'h0000_0000;      // CRC at its start value
  localparam logic [31:0] MCRC           = 32'hFFFF_0000;      // last two bytes inverted

  // ---------------------------------------------------------------------------
  // Reset and configuration
  // ---------------------------------------------------------------------------
  logic       rst_n = 1'b0;
  logic [1:0] add_frag_size;

  always_ff @(posedge xgmii_clk) begin
    rst_n <= 1'b1;
  end

  always_ff @(posedge xgmii_clk) begin
    if (!rst_n) begin
      add_frag_size <= free_add_frag_size;
    end
  end

  // ---------------------------------------------------------------------------
  // Frames at the FIFO read sides
  // ---------------------------------------------------------------------------
  // A frame is offered freely between frames. Once its start word is taken,
  // every further word is ready at once, as a FIFO holding the whole frame.
  // Every data byte is 0 but the last byte of a frame, which names its
  // channel, so the decode finds the end of every frame without counting.
  tx_word_t   [1:0]              fifo_word;
  logic       [1:0]              fifo_valid;
  logic       [1:0]              fifo_ready;
  logic       [1:0]              in_frame_q;
  frame_len_t [1:0]              left_q;
  frame_len_t [1:0]              word_left;
  logic       [1:0]              take;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      word_left[ch]  = in_frame_q[ch] ? left_q[ch] : free_len[ch];
      fifo_valid[ch] = rst_n && (in_frame_q[ch] || free_offer[ch]);
      take[ch]       = fifo_valid[ch] && fifo_ready[ch];

      fifo_word[ch].start      = !in_frame_q[ch];
      fifo_word[ch].last       = word_left[ch] <= frame_len_t'(WORD_BYTES);
      fifo_word[ch].bytes      = (word_left[ch] <= frame_len_t'(WORD_BYTES))
                                 ? word_bytes_t'(word_left[ch]) : word_bytes_t'(WORD_BYTES);
      fifo_word[ch].ts_request = 1'b0;
      fifo_word[ch].ts_tag     = '0;
      fifo_word[ch].data       = '0;
      if (fifo_word[ch].last) begin
        fifo_word[ch].data[8*(fifo_word[ch].bytes - 1'b1) +: 8] = (ch == EXPRESS) ? END_EXPRESS : END_PMAC;
      end
    end
  end

  always_comb begin
    assume (free_len[EXPRESS] >= frame_len_t'(LEN_MIN));
    assume (free_len[EXPRESS] <= frame_len_t'(EXPRESS_MAX));
    assume (free_len[PMAC] >= frame_len_t'(LEN_MIN));
    assume (free_len[PMAC] <= frame_len_t'(PMAC_MAX));
  end

  always_ff @(posedge xgmii_clk) begin
    if (!rst_n) begin
      in_frame_q <= '0;
      left_q     <= '0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (take[ch]) begin
          in_frame_q[ch] <= !fifo_word[ch].last;
          left_q[ch]     <= word_left[ch] - frame_len_t'(WORD_BYTES);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MAC under proof
  // ---------------------------------------------------------------------------
  logic [63:0] xgmii_txd;
  logic [7:0]  xgmii_txc;
  logic [1:0][CW-1:0] fifo_level;

  assign fifo_level = {CW'(PORT_TX_FIFO_DEPTH), CW'(PORT_TX_FIFO_DEPTH)};

  // The data registers have no reset and are written before they are read,
  // so they start at 0 here.
  always_comb begin
    if (!rst_n) begin
      for (int i = 0; i < 9; i++) begin
        assume (u_mac_tx.u_queue.mem_q[i].data == '0);
      end
      assume (u_mac_tx.word_data_q == '0);
      assume (u_mac_tx.u_line.slice_data_q == '0);
    end
  end

  arn_mac_tx u_mac_tx (
    .xgmii_clk                 (xgmii_clk),
    .port_rst_n                (rst_n),
    .joint_rst_n               ({rst_n, rst_n}),
    .fifo_rd_valid             (fifo_valid),
    .fifo_rd_ready             (fifo_ready),
    .fifo_rd_data              (fifo_word),
    .fifo_rd_level             (fifo_level),
    .core_tx_frames_gray       ('0),
    .fifo_rd_in_reset          ('0),
    .fifo_wr_in_reset          ('0),
    .cfg_tx_enable             (1'b1),
    .cfg_tx_threshold          (5'd4),
    .cfg_add_frag_size         (add_frag_size),
    .verify_tx_preempt_active  (1'b1),
    .verify_tx_verify_pending  (1'b0),
    .verify_tx_respond_pending (1'b0),
    .hold_tx_hold              (free_hold),
    .stop_tx_stop              (free_stop),
    .tx_verify_verify_taken    (),
    .tx_verify_verify_sent     (),
    .tx_verify_respond_taken   (),
    .tx_report_pmac_start      (),
    .tx_report_pmac_bytes      (),
    .tx_report_pmac_done       (),
    .tx_report_frag_sent       (),
    .xgmii_txd                 (xgmii_txd),
    .xgmii_txc                 (xgmii_txc),
    .tx_core_stamp_toggle      (),
    .tx_core_lane4_toggle      (),
    .tx_core_underrun_gray     ()
  );

  // ---------------------------------------------------------------------------
  // XGMII decode
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LINE_IDLE,
    LINE_HEADER,
    LINE_DATA
  } line_state_t;

  typedef enum logic [1:0] {
    PACKET_EXPRESS,
    PACKET_START,
    PACKET_CONTINUE
  } packet_t;

  typedef struct packed {
    line_state_t     state;
    logic [2:0]      position;
    logic [7:0]      byte6;
    packet_t         packet;
    logic [3:0][7:0] tail;                                     // last four bytes, 0 oldest
    logic [2:0]      tail_count;
    logic            ended;                                    // the frame's last byte has passed
    // preemptable frame
    logic            open;
    logic            on_line;
    logic [1:0]      frame;
    logic [1:0]      next_frame;
    logic [1:0]      next_fragment;
  } monitor_t;

  monitor_t   monitor_q;
  monitor_t   monitor_next;

  // per lane events, judged below
  logic [7:0] lane_bad;
  logic [7:0] lane_header_ok;
  logic [7:0] lane_end_ok;
  logic [7:0] lane_fragment_end;

  always_comb begin
    automatic monitor_t m = monitor_q;
    automatic logic [7:0] data;
    automatic logic       control;
    automatic logic [7:0] end_own;
    automatic logic [7:0] end_other;
    lane_bad          = '0;
    lane_header_ok    = '1;
    lane_end_ok       = '1;
    lane_fragment_end = '0;
    for (int lane = 0; lane < 8; lane++) begin
      data    = xgmii_txd[8*lane +: 8];
      control = xgmii_txc[lane];
      unique case (m.state)
        LINE_IDLE: begin
          if (control && (data == CHAR_START)) begin
            m.state    = LINE_HEADER;
            m.position = 3'd1;
          end else if (!(control && (data == CHAR_IDLE))) begin
            lane_bad[lane] = 1'b1;
          end
        end
        LINE_HEADER: begin
          if (control) begin
            lane_bad[lane] = 1'b1;
          end
          if (m.position == 3'd6) begin
            m.byte6 = data;
          end else if ((m.position != 3'd7) && (data != PREAMBLE)) begin
            lane_bad[lane] = 1'b1;
          end
          if (m.position == 3'd7) begin
            m.state      = LINE_DATA;
            m.tail_count = '0;
            m.ended      = 1'b0;
            if ((m.byte6 == PREAMBLE) && (data == SMD_E)) begin
              m.packet = PACKET_EXPRESS;
            end else if ((m.byte6 == PREAMBLE) && (data == SMD_S[m.next_frame])) begin
              m.packet = PACKET_START;
              lane_header_ok[lane] = !m.open;
              m.open          = 1'b1;
              m.on_line       = 1'b1;
              m.frame         = m.next_frame;
              m.next_frame    = m.next_frame + 1'b1;
              m.next_fragment = '0;
            end else if ((m.byte6 == SMD_C[m.frame]) && (data == FRAG_COUNT[m.next_fragment])) begin
              m.packet = PACKET_CONTINUE;
              lane_header_ok[lane] = m.open && !m.on_line;
              m.on_line       = 1'b1;
              m.next_fragment = m.next_fragment + 1'b1;
            end else begin
              // any other delimiter, a wrong frame or fragment count included
              lane_header_ok[lane] = 1'b0;
            end
          end
          m.position = m.position + 1'b1;
        end
        default: begin
          end_own   = (m.packet == PACKET_EXPRESS) ? END_EXPRESS : END_PMAC;
          end_other = (m.packet == PACKET_EXPRESS) ? END_PMAC : END_EXPRESS;
          if (control && (data == CHAR_TERMINATE)) begin
            m.state = LINE_IDLE;
            if (m.packet == PACKET_EXPRESS) begin
              // an express frame is never cut
              lane_end_ok[lane] = (m.tail_count == 3'd4) && (m.tail == FCS) && m.ended;
            end else if (m.ended) begin
              lane_end_ok[lane] = (m.tail_count == 3'd4) && (m.tail == FCS);
              m.open    = 1'b0;
              m.on_line = 1'b0;
            end else begin
              lane_end_ok[lane]       = (m.tail_count == 3'd4) && (m.tail == MCRC);
              lane_fragment_end[lane] = 1'b1;
              m.on_line = 1'b0;
            end
          end else if (control) begin
            lane_bad[lane] = 1'b1;
          end else begin
            // The oldest of the last four bytes is frame data. Nothing may
            // follow the last byte of a frame in its mPacket.
            if (m.tail_count == 3'd4) begin
              if (m.ended || (m.tail[0] == end_other)) begin
                lane_bad[lane] = 1'b1;
              end
              if (m.tail[0] == end_own) begin
                m.ended = 1'b1;
              end
            end else begin
              m.tail_count = m.tail_count + 1'b1;
            end
            m.tail = {data, m.tail[3:1]};
          end
        end
      endcase
    end
    monitor_next = m;
  end

  always_ff @(posedge xgmii_clk) begin
    if (!rst_n) begin
      monitor_q <= '0;
    end else begin
      monitor_q <= monitor_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (lane_bad == '0);
      assert (lane_header_ok == '1);
      assert (lane_end_ok == '1);
    end
  end

  // Transmit stop. A start character on the pins was decided two edges
  // earlier, and every mPacket here comes from a FIFO, so the pins stay idle
  // while the report is high.
  logic [1:0] stop_past_q;
  logic       start_seen;

  always_ff @(posedge xgmii_clk) begin
    stop_past_q <= {stop_past_q[0], free_stop};
  end

  always_comb begin
    start_seen = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      if (xgmii_txc[lane] && (xgmii_txd[8*lane +: 8] == CHAR_START)) begin
        start_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge xgmii_clk) begin
    if (rst_n && $past(rst_n) && $past(rst_n, 2)) begin
      assert (!start_seen || !stop_past_q[1]);
    end
    if (rst_n && u_mac_tx.stopped_q) begin
      assert ((xgmii_txc == 8'hFF) && (xgmii_txd == {8{CHAR_IDLE}}));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // Two preemptable frames are sent whole in two or more fragments each.
  logic [1:0] fragmented_done_q;
  logic       fragmented_end;

  always_comb begin
    fragmented_end = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      if ((xgmii_txc[lane] && (xgmii_txd[8*lane +: 8] == CHAR_TERMINATE)) &&
          (monitor_q.state == LINE_DATA) && (monitor_q.packet == PACKET_CONTINUE) &&
          monitor_q.open) begin
        fragmented_end = 1'b1;
      end
    end
  end

  always_ff @(posedge xgmii_clk) begin
    if (!rst_n) begin
      fragmented_done_q <= '0;
    end else if (fragmented_end && !monitor_next.open && (fragmented_done_q != 2'd3)) begin
      fragmented_done_q <= fragmented_done_q + 1'b1;
    end
  end

  // A fragment ends with the mCRC, so the cut path is reached.
`ifdef ARN_FORMAL_COVER
  always_ff @(posedge xgmii_clk) begin
    if (rst_n) begin
      cover (lane_fragment_end != '0);
    end
  end
`endif

`ifdef ARN_FORMAL_COVER_TWO
  localparam logic       HOLD_STATE  = 1'b1;                  // TX_DATA
  localparam logic [1:0] HOLD_SOURCE = 2'd1;                  // SRC_PMAC

  // The cover sends preemptable frames of 124 bytes back to back, the
  // shortest that can be cut at ADD_FRAG_SIZE 0. Hold is high exactly while
  // a preemptable fragment is sent, so every frame is cut at its first
  // permitted point and resumes at once.
  always_comb begin
    assume (!free_offer[EXPRESS]);
    assume (free_offer[PMAC]);
    assume (free_len[PMAC] == frame_len_t'(2 * LEN_MIN + 4));
    assume (free_add_frag_size == '0);
    assume (free_hold == ((u_mac_tx.state_q == HOLD_STATE) && (u_mac_tx.source_q == HOLD_SOURCE)));
    assume (!free_stop);
  end

  always_ff @(posedge xgmii_clk) begin
    if (rst_n) begin
      cover (fragmented_done_q == 2'd2);
    end
  end
`endif

endmodule
