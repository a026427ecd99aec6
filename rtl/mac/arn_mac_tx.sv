// =============================================================================
// arn_mac_tx.sv : XGMII transmit with MAC merge, FCS, mCRC and gap
// =============================================================================

module arn_mac_tx
  import arn_pkg::*;
#(
  parameter  int FIFO_DEPTH  = PORT_TX_FIFO_DEPTH,
  parameter  int FRAME_W     = 6,
  parameter  int THRESHOLD_W = 5,
  localparam int CW          = $clog2(FIFO_DEPTH) + 1
) (
  input  logic                           xgmii_clk,
  input  logic                           port_rst_n,
  input  logic [1:0]                     joint_rst_n,

  // FIFO read sides, index 0 express
  input  logic [1:0]                     fifo_rd_valid,
  output logic [1:0]                     fifo_rd_ready,
  input  tx_word_t [1:0]                 fifo_rd_data,
  input  logic [1:0][CW-1:0]             fifo_rd_level,
  input  logic [1:0][FRAME_W-1:0]        core_tx_frames_gray,
  input  logic [1:0]                     fifo_rd_in_reset,
  input  logic [1:0]                     fifo_wr_in_reset,

  input  logic                           cfg_tx_enable,
  input  logic [THRESHOLD_W-1:0]         cfg_tx_threshold,
  input  logic [1:0]                     cfg_add_frag_size,

  // MAC merge control, port domain
  input  logic                           verify_tx_preempt_active,
  input  logic                           verify_tx_verify_pending,
  input  logic                           verify_tx_respond_pending,
  input  logic                           hold_tx_hold,
  input  logic                           stop_tx_stop,
  output logic                           tx_verify_verify_taken,
  output logic                           tx_verify_verify_sent,
  output logic                           tx_verify_respond_taken,

  // preemptable frame progress and fragment count
  output logic                           tx_report_pmac_start,
  output logic [3:0]                     tx_report_pmac_bytes,
  output logic                           tx_report_pmac_done,
  output logic                           tx_report_frag_sent,

  output logic [63:0]                    xgmii_txd,
  output logic [ 7:0]                    xgmii_txc,

  output logic [1:0]                     tx_core_stamp_toggle,
  output logic [1:0]                     tx_core_lane4_toggle,
  output logic [15:0]                    tx_core_underrun_gray,
  output logic                           tx_core_pmac_reserve,
  output logic                           tx_core_stopped
);

  // ---------------------------------------------------------------------------
  // Delimiters
  // ---------------------------------------------------------------------------
  // Bytes 6 and 7 of the preamble, byte 6 in the low half.
  localparam logic [7:0]  BYTE_PREAMBLE  = 8'h55;
  localparam logic [7:0]  SMD_E          = 8'hD5;
  localparam logic [7:0]  SMD_V          = 8'h07;
  localparam logic [7:0]  SMD_R          = 8'h19;
  localparam logic [3:0][7:0] SMD_S      = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SMD_C      = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FRAG_COUNT = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  localparam logic [31:0] CRC_INIT       = 32'hFFFF_FFFF;
  // The last two bytes of the check on the wire carry x^15 to x^0.
  localparam logic [31:0] MCRC_MASK      = 32'hFFFF_0000;
  localparam int          FCS_BYTES      = 4;
  localparam int          GAP_BYTES      = 12;
  localparam int          SLOTS          = WORD_BYTES / 8;
  localparam int          CONTROL_BYTES  = 60;
  localparam int          QUEUE_DEPTH    = 9;
  localparam int          QUEUE_CW       = $clog2(QUEUE_DEPTH + 1);
  localparam int          TAIL_W         = $clog2(QUEUE_DEPTH * WORD_BYTES + 1);
  localparam int          REMAIN_W       = TAIL_W + 1;

  typedef enum logic [1:0] {
    SLICE_IDLE,
    SLICE_PREAMBLE,
    SLICE_DATA,
    SLICE_ABORT
  } slice_kind_t;

  typedef enum logic {
    TX_IDLE,
    TX_DATA
  } tx_state_t;

  typedef enum logic [1:0] {
    SRC_EXPRESS,
    SRC_PMAC,
    SRC_CONTROL
  } source_t;

  typedef logic [$clog2(SLOTS):0] slot_t;

  // ---------------------------------------------------------------------------
  // Preemptable word queue
  // ---------------------------------------------------------------------------
  logic                pm_fifo_ready;
  logic                queue_head_valid;
  // The stamp tag stays on the core side.
  /* verilator lint_off UNUSEDSIGNAL */
  tx_word_t            queue_head_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                queue_next_valid;
  logic                queue_next_start;
  logic                queue_pop;
  logic [QUEUE_CW-1:0] queue_count;
  logic                queue_last_present;
  logic [TAIL_W-1:0]   queue_tail_bytes;

  arn_mm_tx_queue #(
    .DEPTH (QUEUE_DEPTH)
  ) u_queue (
    .xgmii_clk          (xgmii_clk),
    .joint_rst_n        (joint_rst_n[1]),
    .fifo_rd_valid      (fifo_rd_valid[1]),
    .fifo_rd_ready      (pm_fifo_ready),
    .fifo_rd_data       (fifo_rd_data[1]),
    .queue_head_valid   (queue_head_valid),
    .queue_head_word    (queue_head_word),
    .queue_next_valid   (queue_next_valid),
    .queue_next_start   (queue_next_start),
    .queue_pop          (queue_pop),
    .queue_count        (queue_count),
    .queue_last_present (queue_last_present),
    .queue_tail_bytes   (queue_tail_bytes)
  );

  // ---------------------------------------------------------------------------
  // Channel readiness
  // ---------------------------------------------------------------------------
  // A frame may start once the threshold is reached or its last word is in the
  // FIFO. The complete-frame count from the core is compared with the last
  // words already read.
  tx_state_t               state_q;
  source_t                 source_q;
  logic                    pm_open_q;
  logic [1:0]              joint_active_q;
  logic [1:0]              eligible;
  logic                    express_stray;
  logic                    pm_stray;
  logic                    pop_start;
  logic                    pop_next;
  logic [1:0][FRAME_W-1:0] frames_gray_sync;
  logic [1:0][FRAME_W-1:0] frames_written;
  logic [1:0][FRAME_W-1:0] lasts_read_q;
  logic [FRAME_W-1:0]      pm_complete_diff;
  logic                    express_complete;
  logic                    pm_complete;
  logic                    resume_ready;
  logic [CW:0]             pm_level;

  function automatic logic [FRAME_W-1:0] gray_to_bin(logic [FRAME_W-1:0] gray);
    logic [FRAME_W-1:0] bin;
    bin[FRAME_W-1] = gray[FRAME_W-1];
    for (int i = FRAME_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  for (genvar ch = 0; ch < 2; ch++) begin : g_chan

    arn_sync #(
      .WIDTH       (FRAME_W),
      .STAGES      (3),
      .RESET_VALUE ('0)
    ) u_frames_sync (
      .clk   (xgmii_clk),
      .rst_n (joint_rst_n[ch]),
      .d     (core_tx_frames_gray[ch]),
      .q     (frames_gray_sync[ch])
    );

    assign frames_written[ch] = gray_to_bin(frames_gray_sync[ch]);

    logic               active_q;
    logic [FRAME_W-1:0] lasts_q;

    always_ff @(posedge xgmii_clk or negedge joint_rst_n[ch]) begin
      if (!joint_rst_n[ch]) begin
        active_q <= 1'b0;
        lasts_q  <= '0;
      end else begin
        active_q <= 1'b1;
        if (fifo_rd_valid[ch] && fifo_rd_ready[ch] && fifo_rd_data[ch].last) begin
          lasts_q <= lasts_q + 1'b1;
        end
      end
    end

    assign joint_active_q[ch] = active_q;
    assign lasts_read_q[ch]   = lasts_q;

  end

  // A long frame fills its FIFO to FIFO_DEPTH - 3 at least (Buffer Manager, section 5).
  // Below four words a frame starts only with its last word in hand, because
  // the reader ranks its next words as a start and cannot bring them within
  // the few cycles that a line fed from one to three words allows.
  localparam int THRESHOLD_MAX = FIFO_DEPTH - 4;
  logic [CW-1:0] threshold;

  always_comb begin
    if (int'(cfg_tx_threshold) > THRESHOLD_MAX) begin
      threshold = CW'(THRESHOLD_MAX);
    end else if (int'(cfg_tx_threshold) < START_WORDS) begin
      threshold = CW'(START_WORDS);
    end else begin
      threshold = CW'(cfg_tx_threshold);
    end
  end

  // express channel, read straight from its FIFO
  assign express_complete = frames_written[0] != lasts_read_q[0];
  assign eligible[0]      = joint_active_q[0] && fifo_rd_valid[0] && fifo_rd_data[0].start &&
                            ((fifo_rd_level[0] >= threshold) || express_complete);
  assign express_stray    = joint_active_q[0] && fifo_rd_valid[0] && !fifo_rd_data[0].start &&
                            !((state_q == TX_DATA) && (source_q == SRC_EXPRESS));

  // The queue takes last words ahead of the crossed frame count, so only a
  // positive difference means a whole frame in the FIFO.
  assign pm_complete_diff = frames_written[1] - lasts_read_q[1];
  assign pm_complete      = !pm_complete_diff[FRAME_W-1] && (pm_complete_diff != '0);
  assign pm_level         = (CW + 1)'(fifo_rd_level[1]) + (CW + 1)'(queue_count);
  assign eligible[1]      = joint_active_q[1] && queue_head_valid && queue_head_word.start &&
                            ((pm_level >= (CW + 1)'(threshold)) || pm_complete ||
                             queue_last_present || queue_head_word.last);
  assign pm_stray         = joint_active_q[1] && queue_head_valid && !queue_head_word.start &&
                            !pm_open_q;

  // A cut may leave less than a minimum fragment in hand and hold may end at
  // once, so a resume waits for four words as well.
  assign resume_ready     = (pm_level >= (CW + 1)'(START_WORDS)) || pm_complete ||
                            queue_last_present || queue_head_word.last;

  assign fifo_rd_ready[0] = pop_start || pop_next || express_stray;
  assign fifo_rd_ready[1] = pm_fifo_ready;

  // ---------------------------------------------------------------------------
  // Preemptable line reserve
  // ---------------------------------------------------------------------------
  // The queue takes the preemptable FIFO's words ahead of the line, so the
  // FIFO level alone does not show what the line has left. The words of both
  // are compared with the buffer manager's urgent level of four words, plus
  // one word for the crossing to the core.
  //
  // The reserve is also high while no preemptable frame is open. The reader
  // then takes a low reserve as a frame on the line, because the progress
  // report lags the start by up to 64 ns, which is most of the four words a
  // frame starts with.
  localparam int RESERVE_WORDS = 5;

  always_ff @(posedge xgmii_clk or negedge joint_rst_n[1]) begin
    if (!joint_rst_n[1]) begin
      tx_core_pmac_reserve <= 1'b1;
    end else begin
      tx_core_pmac_reserve <= (pm_level >= (CW + 1)'(RESERVE_WORDS)) || !pm_open_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] word_data_q;
  word_bytes_t       word_bytes_q;
  logic              word_last_q;
  slot_t             slot_q;
  logic              abort_next_q;
  logic [31:0]       crc_q;
  logic [31:0]       crc_next;
  logic              respond_q;

  // preemptable frame context, kept while the frame is suspended
  logic              pm_smds_q;
  slot_t             pm_slot_q;
  logic [31:0]       pm_crc_q;
  frame_len_t        pm_frag_bytes_q;
  logic [1:0]        pm_frame_count_q;
  logic [1:0]        pm_open_count_q;
  logic [1:0]        pm_frag_count_q;

  logic        swap_q;
  logic [1:0]  deficit_q;
  logic [1:0]  wait_q;
  logic        next_swap_q;
  logic        next_exact_q;
  logic [1:0]  next_deficit_q;

  // ---------------------------------------------------------------------------
  // Current slice
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] current_data;
  word_bytes_t       current_bytes;
  logic              current_last;
  slot_t             current_slot;
  logic              channel_lost;
  word_bytes_t       remain;
  logic              word_end;
  logic [3:0]        slice_bytes;
  logic [63:0]       word_slice;

  always_comb begin
    current_data  = word_data_q;
    current_bytes = word_bytes_q;
    current_last  = word_last_q;
    current_slot  = slot_q;
    channel_lost  = 1'b0;
    unique case (source_q)
      SRC_EXPRESS: begin
        channel_lost = !joint_active_q[0];
      end
      SRC_PMAC: begin
        current_data  = queue_head_word.data;
        current_bytes = queue_head_word.bytes;
        current_last  = queue_head_word.last;
        current_slot  = pm_slot_q;
        channel_lost  = !joint_active_q[1] || !queue_head_valid;
      end
      default: begin
      end
    endcase
  end

  assign remain      = current_bytes - word_bytes_t'({current_slot, 3'b000});
  assign word_end    = remain <= word_bytes_t'(8);
  assign slice_bytes = word_end ? remain[3:0] : 4'd8;
  assign word_slice  = (source_q == SRC_CONTROL) ? '0 : current_data[64*current_slot[1:0] +: 64];

  arn_crc32_64 u_crc (
    .crc_in  (crc_q),
    .data    (word_slice),
    .bytes   (slice_bytes),
    .crc_out (crc_next)
  );

  // ---------------------------------------------------------------------------
  // Cut rule
  // ---------------------------------------------------------------------------
  // The fragment may end after this slice when it and the rest of the frame
  // each hold at least the minimum fragment. Without the last word in the
  // queue the rest is at least one byte more than the queued words.
  frame_len_t        min_fragment;
  frame_len_t        fragment_after;
  logic [REMAIN_W-1:0] rest_after;
  logic              fragment_ok;
  logic              rest_ok;
  logic              cut_request;
  logic              cut;

  assign min_fragment   = frame_len_t'({cfg_add_frag_size, 6'd0}) + frame_len_t'(60);
  assign fragment_after = pm_frag_bytes_q + frame_len_t'(8);
  assign rest_after     = REMAIN_W'(remain) - REMAIN_W'(8) + REMAIN_W'(queue_tail_bytes) +
                          REMAIN_W'(!queue_last_present);
  assign fragment_ok    = fragment_after >= min_fragment;
  assign rest_ok        = rest_after >= REMAIN_W'(min_fragment);
  assign cut_request    = (cfg_tx_enable && eligible[0]) || hold_tx_hold || stop_tx_stop;
  assign cut            = (state_q == TX_DATA) && (source_q == SRC_PMAC) && !channel_lost &&
                          !abort_next_q && pm_smds_q && cut_request && !current_last &&
                          fragment_ok && rest_ok;

  // ---------------------------------------------------------------------------
  // mPacket choice
  // ---------------------------------------------------------------------------
  logic express_go;
  logic respond_go;
  logic verify_go;
  logic resume_go;
  logic start_go;
  logic pm_abandon;
  logic pm_lost_q;

  assign express_go = cfg_tx_enable && eligible[0] && !stop_tx_stop;
  assign respond_go = cfg_tx_enable && verify_tx_respond_pending && !pm_open_q;
  assign verify_go  = cfg_tx_enable && verify_tx_verify_pending && !pm_open_q;
  assign resume_go  = pm_open_q && !pm_lost_q && !hold_tx_hold && !stop_tx_stop &&
                      joint_active_q[1] && queue_head_valid && resume_ready;
  assign start_go   = cfg_tx_enable && !pm_open_q && !hold_tx_hold && !stop_tx_stop &&
                      eligible[1];

  // slice decision
  slice_kind_t kind;
  source_t     next_source;
  logic [15:0] delimiter;
  logic        frame_end;
  logic        end_mcrc;
  logic [2:0]  end_lane;
  logic        end_spill;
  logic        load_next;
  logic        underrun;
  logic        pm_start;
  logic        pm_resume;
  logic        pm_final;

  always_comb begin
    kind        = SLICE_IDLE;
    next_source = source_q;
    delimiter   = {SMD_E, BYTE_PREAMBLE};
    frame_end   = 1'b0;
    end_mcrc    = 1'b0;
    end_lane    = 3'd1;
    end_spill   = 1'b0;
    load_next   = 1'b0;
    underrun    = 1'b0;
    pop_start   = 1'b0;
    pop_next    = 1'b0;
    queue_pop   = pm_stray;
    pm_start    = 1'b0;
    pm_resume   = 1'b0;
    pm_final    = 1'b0;
    pm_abandon  = 1'b0;

    if (state_q == TX_IDLE) begin
      pm_abandon = pm_open_q && (!joint_active_q[1] || pm_lost_q);
      if ((wait_q == '0) && !pm_abandon) begin
        if (express_go) begin
          kind        = SLICE_PREAMBLE;
          next_source = SRC_EXPRESS;
          pop_start   = 1'b1;
        end else if (respond_go) begin
          kind        = SLICE_PREAMBLE;
          next_source = SRC_CONTROL;
          delimiter   = {SMD_R, BYTE_PREAMBLE};
        end else if (verify_go) begin
          kind        = SLICE_PREAMBLE;
          next_source = SRC_CONTROL;
          delimiter   = {SMD_V, BYTE_PREAMBLE};
        end else if (resume_go) begin
          kind        = SLICE_PREAMBLE;
          next_source = SRC_PMAC;
          delimiter   = {FRAG_COUNT[pm_frag_count_q], SMD_C[pm_open_count_q]};
          pm_resume   = 1'b1;
        end else if (start_go) begin
          kind        = SLICE_PREAMBLE;
          next_source = SRC_PMAC;
          delimiter   = verify_tx_preempt_active ? {SMD_S[pm_frame_count_q], BYTE_PREAMBLE} :
                                                   {SMD_E, BYTE_PREAMBLE};
          pm_start    = 1'b1;
        end
      end
    end else if (channel_lost || abort_next_q) begin
      kind       = SLICE_ABORT;
      frame_end  = 1'b1;
      pm_abandon = source_q == SRC_PMAC;
    end else begin
      kind = SLICE_DATA;
      if (word_end && current_last) begin
        frame_end = 1'b1;
        end_mcrc  = source_q == SRC_CONTROL;
        end_spill = slice_bytes >= 4'(FCS_BYTES);
        end_lane  = 3'(slice_bytes + 4'(FCS_BYTES));
        if (source_q == SRC_PMAC) begin
          queue_pop = 1'b1;
          pm_final  = 1'b1;
        end
      end else if (cut) begin
        // a cut slice always holds eight bytes, so the mCRC spills
        frame_end = 1'b1;
        end_mcrc  = 1'b1;
        end_spill = 1'b1;
        end_lane  = 3'd4;
        queue_pop = word_end;
      end else if (word_end) begin
        if (source_q == SRC_PMAC) begin
          queue_pop = 1'b1;
          underrun  = !queue_next_valid || queue_next_start;
        end else if (fifo_rd_valid[0] && !fifo_rd_data[0].start) begin
          load_next = 1'b1;
          pop_next  = 1'b1;
        end else begin
          underrun = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deficit idle count
  // ---------------------------------------------------------------------------
  // Starts are allowed in lanes 0 and 4 only. The gap is shortened by up to
  // three bytes while the deficit stays within three, and lengthened
  // otherwise, so the average gap is twelve bytes and the shortest nine.
  logic [3:0] end_position;
  logic [1:0] end_remainder;
  // The lane within a half word is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [4:0] next_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] deficit_after;
  logic [2:0] deficit_sum;

  assign end_position  = 4'(end_lane) + (swap_q ? 4'd4 : 4'd0);
  assign end_remainder = end_lane[1:0];
  assign deficit_sum   = 3'(deficit_q) + 3'(end_remainder);

  always_comb begin
    if (end_remainder == '0) begin
      next_start    = 5'(end_position) + 5'(GAP_BYTES);
      deficit_after = deficit_q;
    end else if (deficit_sum <= 3'd3) begin
      next_start    = 5'(end_position) + 5'(GAP_BYTES) - 5'(end_remainder);
      deficit_after = deficit_sum[1:0];
    end else begin
      next_start    = 5'(end_position) + 5'(GAP_BYTES + 4) - 5'(end_remainder);
      deficit_after = 2'(deficit_sum - 3'd4);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer registers
  // ---------------------------------------------------------------------------
  logic start_swap;

  assign start_swap = next_exact_q && next_swap_q;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      state_q        <= TX_IDLE;
      source_q       <= SRC_EXPRESS;
      word_bytes_q   <= '0;
      word_last_q    <= 1'b0;
      slot_q         <= '0;
      abort_next_q   <= 1'b0;
      crc_q          <= CRC_INIT;
      respond_q      <= 1'b0;
      swap_q         <= 1'b0;
      deficit_q      <= '0;
      wait_q         <= '0;
      next_swap_q    <= 1'b0;
      next_exact_q   <= 1'b0;
      next_deficit_q <= '0;
    end else begin
      if (kind == SLICE_PREAMBLE) begin
        state_q   <= TX_DATA;
        source_q  <= next_source;
        slot_q    <= '0;
        crc_q     <= pm_resume ? pm_crc_q : CRC_INIT;
        respond_q <= respond_go && !express_go;
        swap_q    <= start_swap;
        deficit_q <= next_exact_q ? next_deficit_q : '0;
        if (pop_start) begin
          word_bytes_q <= fifo_rd_data[0].bytes;
          word_last_q  <= fifo_rd_data[0].last;
        end else begin
          word_bytes_q <= word_bytes_t'(CONTROL_BYTES);
          word_last_q  <= 1'b1;
        end
      end else if (kind == SLICE_DATA) begin
        crc_q <= crc_next;
        if (load_next) begin
          word_bytes_q <= fifo_rd_data[0].bytes;
          word_last_q  <= fifo_rd_data[0].last;
          slot_q       <= '0;
        end else if (!word_end) begin
          slot_q <= slot_q + 1'b1;
        end
      end

      if (frame_end) begin
        state_q <= TX_IDLE;
      end

      if (underrun) begin
        abort_next_q <= 1'b1;
      end else if (kind == SLICE_ABORT) begin
        abort_next_q <= 1'b0;
      end

      if (frame_end) begin
        wait_q         <= 2'(next_start[4:3] - 2'd1) + 2'(end_spill);
        next_swap_q    <= next_start[2];
        next_exact_q   <= 1'b1;
        next_deficit_q <= deficit_after;
      end else if (state_q == TX_IDLE) begin
        if (wait_q != '0) begin
          wait_q <= wait_q - 1'b1;
        end else begin
          next_exact_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge xgmii_clk) begin
    if (pop_start) begin
      word_data_q <= fifo_rd_data[0].data;
    end else if (load_next) begin
      word_data_q <= fifo_rd_data[0].data;
    end
  end

  // ---------------------------------------------------------------------------
  // Underrun count
  // ---------------------------------------------------------------------------
  logic [15:0] underrun_count_q;
  logic [15:0] underrun_count_next;

  assign underrun_count_next = underrun_count_q + 1'b1;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      underrun_count_q      <= '0;
      tx_core_underrun_gray <= '0;
    end else if (underrun) begin
      underrun_count_q      <= underrun_count_next;
      tx_core_underrun_gray <= underrun_count_next ^ (underrun_count_next >> 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Preemptable frame context
  // ---------------------------------------------------------------------------
  // A joint reset of the preemptable FIFO while another mPacket is on the
  // line is remembered, because the flushed queue no longer holds the rest of
  // the suspended frame when the line is free again.
  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      pm_lost_q <= 1'b0;
    end else if (pm_abandon || !pm_open_q) begin
      pm_lost_q <= 1'b0;
    end else if (!joint_active_q[1]) begin
      pm_lost_q <= 1'b1;
    end
  end

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      pm_open_q        <= 1'b0;
      pm_smds_q        <= 1'b0;
      pm_slot_q        <= '0;
      pm_crc_q         <= CRC_INIT;
      pm_frag_bytes_q  <= '0;
      pm_frame_count_q <= '0;
      pm_open_count_q  <= '0;
      pm_frag_count_q  <= '0;
    end else begin
      if (pm_start) begin
        pm_open_q       <= 1'b1;
        pm_smds_q       <= verify_tx_preempt_active;
        pm_slot_q       <= '0;
        pm_frag_bytes_q <= '0;
        pm_frag_count_q <= '0;
        pm_open_count_q <= pm_frame_count_q;
        if (verify_tx_preempt_active) begin
          pm_frame_count_q <= pm_frame_count_q + 1'b1;
        end
      end

      if (pm_resume) begin
        pm_frag_count_q <= pm_frag_count_q + 1'b1;
      end

      if ((kind == SLICE_DATA) && (source_q == SRC_PMAC)) begin
        pm_slot_q       <= word_end ? '0 : pm_slot_q + 1'b1;
        pm_frag_bytes_q <= cut ? '0 : fragment_after;
        if (cut) begin
          pm_crc_q <= crc_next;
        end
      end

      if (pm_final || pm_abandon) begin
        pm_open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stop report
  // ---------------------------------------------------------------------------
  logic stopped_q;

  // The terminate of an mPacket reaches the pins one cycle after the
  // sequencer ends it, one more when it spills into the next word, and one
  // more in a lane-4 start when it lies in the upper half. The report waits
  // out that tail, so it holds at the pins.
  logic       fifo_on_line;
  logic [1:0] line_tail_q;

  assign fifo_on_line = (state_q == TX_DATA) && (source_q != SRC_CONTROL);

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      line_tail_q <= '0;
      stopped_q   <= 1'b0;
    end else begin
      if (frame_end && fifo_on_line) begin
        line_tail_q <= 2'd1 + 2'(end_spill) + 2'(swap_q && end_lane[2]);
      end else if (line_tail_q != '0) begin
        line_tail_q <= line_tail_q - 1'b1;
      end
      stopped_q <= stop_tx_stop && !fifo_on_line && (line_tail_q == '0);
    end
  end

  assign tx_core_stopped = stopped_q;

  // ---------------------------------------------------------------------------
  // Line
  // ---------------------------------------------------------------------------
  logic [31:0] end_check;

  assign end_check = ~crc_next ^ (end_mcrc ? MCRC_MASK : '0);

  arn_mac_tx_line u_line (
    .xgmii_clk          (xgmii_clk),
    .port_rst_n         (port_rst_n),
    .seq_line_kind      (kind),
    .seq_line_delimiter (delimiter),
    .seq_line_data      (word_slice),
    .seq_line_bytes     (slice_bytes),
    .seq_line_end       (frame_end),
    .seq_line_swap      ((kind == SLICE_PREAMBLE) ? start_swap : swap_q),
    .seq_line_check     (end_check),
    .xgmii_txd          (xgmii_txd),
    .xgmii_txc          (xgmii_txc)
  );

  // ---------------------------------------------------------------------------
  // Merge events
  // ---------------------------------------------------------------------------
  logic control_end;

  assign control_end              = (kind == SLICE_DATA) && frame_end && (source_q == SRC_CONTROL);
  assign tx_verify_verify_taken   = verify_go && (kind == SLICE_PREAMBLE) && !express_go && !respond_go;
  assign tx_verify_respond_taken  = respond_go && (kind == SLICE_PREAMBLE) && !express_go;
  assign tx_verify_verify_sent    = control_end && !respond_q;
  assign tx_report_pmac_start     = pm_start;
  assign tx_report_pmac_bytes     = ((kind == SLICE_DATA) && (source_q == SRC_PMAC)) ? slice_bytes : '0;
  assign tx_report_pmac_done      = pm_final || pm_abandon;
  assign tx_report_frag_sent      = pm_resume;

  // ---------------------------------------------------------------------------
  // Stamp toggles
  // ---------------------------------------------------------------------------
  // A toggle changes when its start word is taken for the line, a fixed
  // number of cycles before the SFD reaches the pins, so the time base adds a
  // positive transmit delay. It is cleared only while both sides of its FIFO
  // hold in the joint reset (rd_in_reset here and the synchronized
  // wr_in_reset), so a port reset never moves it while the core side still
  // samples it.
  // The first byte after the SFD of a lane-4 start leaves half a word later
  // than that of a lane-0 start taken at the same edge, so lane-4 starts
  // toggle their own bit, copied on the falling edge.
  logic [1:0] stamp_clear_q;
  logic [1:0] stamp_event;
  logic [1:0] stamp_toggle_q;
  logic [1:0] stamp_lane4_q;

  assign stamp_event[0] = pop_start && fifo_rd_data[0].ts_request;
  assign stamp_event[1] = pm_start && queue_head_word.ts_request;

  for (genvar ch = 0; ch < 2; ch++) begin : g_stamp
    logic core_hold_sync;
    logic clear_n;
    logic toggle_q;
    logic lane4_toggle_q;
    logic lane4_late_q;

    arn_sync #(
      .WIDTH       (1),
      .STAGES      (2),
      .RESET_VALUE (1'b0)
    ) u_core_hold_sync (
      .clk   (xgmii_clk),
      .rst_n (port_rst_n),
      .d     (fifo_wr_in_reset[ch]),
      .q     (core_hold_sync)
    );

    always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
      if (!port_rst_n) begin
        stamp_clear_q[ch] <= 1'b0;
      end else begin
        stamp_clear_q[ch] <= fifo_rd_in_reset[ch] && core_hold_sync;
      end
    end

    assign clear_n = !stamp_clear_q[ch];

    always_ff @(posedge xgmii_clk or negedge clear_n) begin
      if (!clear_n) begin
        toggle_q       <= 1'b0;
        lane4_toggle_q <= 1'b0;
      end else if (stamp_event[ch]) begin
        if (start_swap) begin
          lane4_toggle_q <= !lane4_toggle_q;
        end else begin
          toggle_q <= !toggle_q;
        end
      end
    end

    always_ff @(negedge xgmii_clk or negedge clear_n) begin
      if (!clear_n) begin
        lane4_late_q <= 1'b0;
      end else begin
        lane4_late_q <= lane4_toggle_q;
      end
    end

    assign stamp_toggle_q[ch] = toggle_q;
    assign stamp_lane4_q[ch]  = lane4_late_q;
  end

  assign tx_core_stamp_toggle = stamp_toggle_q;
  assign tx_core_lane4_toggle = stamp_lane4_q;

endmodule
