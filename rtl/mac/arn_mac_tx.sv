// =============================================================================
// arn_mac_tx.sv : XGMII transmit, FCS and inter-packet gap
// =============================================================================

module arn_mac_tx
  import arn_pkg::*;
#(
  parameter  int FIFO_DEPTH  = TX_FIFO_DEPTH,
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

  output logic [63:0]                    xgmii_txd,
  output logic [ 7:0]                    xgmii_txc,

  output logic [1:0]                     tx_core_stamp_toggle
);

  // ---------------------------------------------------------------------------
  // XGMII characters
  // ---------------------------------------------------------------------------
  localparam logic [7:0]  CHAR_IDLE      = 8'h07;
  localparam logic [7:0]  CHAR_TERMINATE = 8'hFD;
  localparam logic [7:0]  CHAR_ERROR     = 8'hFE;
  localparam logic [63:0] PREAMBLE_WORD  = 64'hD555_5555_5555_55FB;
  localparam logic [31:0] CRC_INIT       = 32'hFFFF_FFFF;
  localparam int          FCS_BYTES      = 4;
  localparam int          GAP_BYTES      = 12;
  localparam int          SLOTS          = WORD_BYTES / 8;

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

  typedef logic [$clog2(SLOTS)-1:0] slot_t;

  // ---------------------------------------------------------------------------
  // Channel readiness
  // ---------------------------------------------------------------------------
  // A frame may start once the threshold is reached or its last word is in the
  // FIFO. The complete-frame count from the core is compared with the last
  // words already read.
  tx_state_t          state_q;
  logic               chan_q;
  logic [1:0]         joint_active_q;
  logic [1:0]         eligible;
  logic [1:0]         stray;
  logic [1:0]         pop_start;
  logic [1:0]         pop_next;
  logic [1:0][FRAME_W-1:0] frames_gray_sync;
  logic [1:0][FRAME_W-1:0] frames_written;
  logic [1:0][FRAME_W-1:0] lasts_read_q;
  logic [1:0]         frame_complete;
  logic [1:0]         threshold_met;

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
    assign frame_complete[ch] = frames_written[ch] != lasts_read_q[ch];
    assign threshold_met[ch]  = fifo_rd_level[ch] >= CW'(cfg_tx_threshold);
    assign eligible[ch]       = joint_active_q[ch] && fifo_rd_valid[ch] && fifo_rd_data[ch].start &&
                                (threshold_met[ch] || frame_complete[ch]);
    assign stray[ch]          = joint_active_q[ch] && fifo_rd_valid[ch] && !fifo_rd_data[ch].start &&
                                !((state_q == TX_DATA) && (chan_q == 1'(ch)));
    assign fifo_rd_ready[ch]  = pop_start[ch] || pop_next[ch] || stray[ch];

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

  // ---------------------------------------------------------------------------
  // Frame sequencer
  // ---------------------------------------------------------------------------
  logic        start_ok;
  logic        start_chan;
  // Only the frame fields of the head words are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  tx_word_t    start_word;
  tx_word_t    next_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        channel_lost;
  word_bytes_t remain;
  logic [3:0]  slice_bytes;
  logic        word_end;
  logic [63:0] word_slice;

  logic [WORD_W-1:0] word_data_q;
  word_bytes_t       word_bytes_q;
  logic              word_last_q;
  slot_t             slot_q;
  logic              abort_next_q;
  logic [31:0]       crc_q;
  logic [31:0]       crc_next;

  logic        swap_q;
  logic [1:0]  deficit_q;
  logic [1:0]  wait_q;
  logic        next_swap_q;
  logic        next_exact_q;
  logic [1:0]  next_deficit_q;

  assign start_chan   = !eligible[0];
  assign start_ok     = (state_q == TX_IDLE) && (wait_q == '0) && cfg_tx_enable && (|eligible);
  assign start_word   = fifo_rd_data[start_chan];
  assign next_word    = fifo_rd_data[chan_q];
  assign channel_lost = !joint_active_q[chan_q];
  assign remain       = word_bytes_q - word_bytes_t'({slot_q, 3'b000});
  assign word_end     = remain <= word_bytes_t'(8);
  assign slice_bytes  = word_end ? remain[3:0] : 4'd8;
  assign word_slice   = word_data_q[64*slot_q +: 64];

  arn_crc32_64 u_crc (
    .crc_in  (crc_q),
    .data    (word_slice),
    .bytes   (slice_bytes),
    .crc_out (crc_next)
  );

  // slice decision
  slice_kind_t kind;
  logic        frame_end;
  logic [2:0]  end_lane;
  logic        end_spill;
  logic        load_next;
  logic        underrun;

  always_comb begin
    kind      = SLICE_IDLE;
    frame_end = 1'b0;
    end_lane  = 3'd1;
    end_spill = 1'b0;
    load_next = 1'b0;
    underrun  = 1'b0;
    pop_start = '0;
    pop_next  = '0;

    if (state_q == TX_IDLE) begin
      if (start_ok) begin
        kind                  = SLICE_PREAMBLE;
        pop_start[start_chan] = 1'b1;
      end
    end else if (channel_lost || abort_next_q) begin
      kind      = SLICE_ABORT;
      frame_end = 1'b1;
    end else begin
      kind = SLICE_DATA;
      if (word_end && word_last_q) begin
        frame_end = 1'b1;
        end_spill = slice_bytes >= 4'(FCS_BYTES);
        end_lane  = 3'(slice_bytes + 4'(FCS_BYTES));
      end else if (word_end) begin
        if (fifo_rd_valid[chan_q] && !next_word.start) begin
          load_next        = 1'b1;
          pop_next[chan_q] = 1'b1;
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
  // Sequencer state
  // ---------------------------------------------------------------------------
  logic start_swap;

  assign start_swap = next_exact_q && next_swap_q;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      state_q        <= TX_IDLE;
      chan_q         <= 1'b0;
      word_bytes_q   <= '0;
      word_last_q    <= 1'b0;
      slot_q         <= '0;
      abort_next_q   <= 1'b0;
      crc_q          <= CRC_INIT;
      swap_q         <= 1'b0;
      deficit_q      <= '0;
      wait_q         <= '0;
      next_swap_q    <= 1'b0;
      next_exact_q   <= 1'b0;
      next_deficit_q <= '0;
    end else begin
      if (kind == SLICE_PREAMBLE) begin
        state_q      <= TX_DATA;
        chan_q       <= start_chan;
        word_bytes_q <= start_word.bytes;
        word_last_q  <= start_word.last;
        slot_q       <= '0;
        crc_q        <= CRC_INIT;
        swap_q       <= start_swap;
        deficit_q    <= next_exact_q ? next_deficit_q : '0;
      end else if (kind == SLICE_DATA) begin
        crc_q <= crc_next;
        if (load_next) begin
          word_bytes_q <= next_word.bytes;
          word_last_q  <= next_word.last;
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
    if (kind == SLICE_PREAMBLE) begin
      word_data_q <= start_word.data;
    end else if (load_next) begin
      word_data_q <= next_word.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice register
  // ---------------------------------------------------------------------------
  slice_kind_t slice_kind_q;
  logic [63:0] slice_data_q;
  logic [ 3:0] slice_bytes_q;
  logic        slice_last_q;
  logic        slice_swap_q;
  logic        spill_q;
  logic [ 3:0] spill_bytes_q;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      slice_kind_q  <= SLICE_IDLE;
      slice_bytes_q <= '0;
      slice_last_q  <= 1'b0;
      slice_swap_q  <= 1'b0;
      spill_q       <= 1'b0;
      spill_bytes_q <= '0;
    end else begin
      slice_kind_q  <= kind;
      slice_bytes_q <= slice_bytes;
      slice_last_q  <= frame_end;
      slice_swap_q  <= (kind == SLICE_PREAMBLE) ? start_swap : swap_q;
      spill_q       <= (slice_kind_q == SLICE_DATA) && slice_last_q &&
                       (slice_bytes_q >= 4'(FCS_BYTES));
      if (slice_kind_q == SLICE_DATA) begin
        spill_bytes_q <= slice_bytes_q;
      end
    end
  end

  always_ff @(posedge xgmii_clk) begin
    if (kind == SLICE_DATA) begin
      slice_data_q <= word_slice;
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------
  // Byte j of the frame end, counted from the first byte after the data:
  // FCS, terminate, then idle.
  logic [31:0] fcs;
  logic [63:0] aligned_data;
  logic [ 7:0] aligned_ctrl;

  assign fcs = ~crc_q;

  function automatic logic [8:0] end_char(int position, logic [3:0] data_bytes, logic [31:0] fcs_value);
    int offset;
    offset = position - int'(data_bytes);
    if (offset < FCS_BYTES) begin
      return {1'b0, fcs_value[8*offset +: 8]};
    end else if (offset == FCS_BYTES) begin
      return {1'b1, CHAR_TERMINATE};
    end
    return {1'b1, CHAR_IDLE};
  endfunction

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      {aligned_ctrl[lane], aligned_data[8*lane +: 8]} = {1'b1, CHAR_IDLE};
      unique case (slice_kind_q)
        SLICE_IDLE: begin
          if (spill_q) begin
            {aligned_ctrl[lane], aligned_data[8*lane +: 8]} = end_char(lane + 8, spill_bytes_q, fcs);
          end
        end
        SLICE_PREAMBLE: begin
          aligned_ctrl[lane]          = (lane == 0);
          aligned_data[8*lane +: 8] = PREAMBLE_WORD[8*lane +: 8];
        end
        SLICE_DATA: begin
          if (!slice_last_q || (lane < int'(slice_bytes_q))) begin
            {aligned_ctrl[lane], aligned_data[8*lane +: 8]} = {1'b0, slice_data_q[8*lane +: 8]};
          end else begin
            {aligned_ctrl[lane], aligned_data[8*lane +: 8]} = end_char(lane, slice_bytes_q, fcs);
          end
        end
        SLICE_ABORT: begin
          if (lane == 0) begin
            aligned_data[8*lane +: 8] = CHAR_ERROR;
          end else if (lane == 1) begin
            aligned_data[8*lane +: 8] = CHAR_TERMINATE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Lane 4 starts and output register
  // ---------------------------------------------------------------------------
  logic [31:0] upper_data_q;
  logic [ 3:0] upper_ctrl_q;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      upper_data_q <= {4{CHAR_IDLE}};
      upper_ctrl_q <= '1;
      xgmii_txd    <= {8{CHAR_IDLE}};
      xgmii_txc    <= '1;
    end else begin
      upper_data_q <= aligned_data[63:32];
      upper_ctrl_q <= aligned_ctrl[7:4];
      if (slice_swap_q) begin
        xgmii_txd <= {aligned_data[31:0], upper_data_q};
        xgmii_txc <= {aligned_ctrl[3:0], upper_ctrl_q};
      end else begin
        xgmii_txd <= aligned_data;
        xgmii_txc <= aligned_ctrl;
      end
    end
  end

  logic [1:0] stamp_toggle_q;

  // ---------------------------------------------------------------------------
  // Stamp toggles
  // ---------------------------------------------------------------------------
  // A toggle changes when its start word leaves the FIFO, a fixed number of
  // cycles before the SFD reaches the pins, so the time base adds a positive
  // transmit delay. It is cleared only while both sides of its FIFO hold in
  // the joint reset (rd_in_reset here and the synchronized wr_in_reset), so a
  // port reset never moves it while the core side still samples it.
  logic [1:0] stamp_clear_q;

  for (genvar ch = 0; ch < 2; ch++) begin : g_stamp
    logic core_hold_sync;
    logic clear_n;
    logic toggle_q;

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
        toggle_q <= 1'b0;
      end else if (pop_start[ch] && start_word.ts_request) begin
        toggle_q <= !toggle_q;
      end
    end

    assign stamp_toggle_q[ch] = toggle_q;
  end

  assign tx_core_stamp_toggle = stamp_toggle_q;

endmodule
