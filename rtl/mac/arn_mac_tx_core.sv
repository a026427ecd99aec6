// =============================================================================
// arn_mac_tx_core.sv : transmit channel, core side
// =============================================================================

module arn_mac_tx_core
  import arn_pkg::*;
#(
  parameter  int FIFO_DEPTH = PORT_TX_FIFO_DEPTH,
  parameter  int TAG_DEPTH  = 20,
  parameter  int FRAME_W    = 6,
  localparam int CW         = $clog2(FIFO_DEPTH) + 1
) (
  input  logic               core_clk,
  input  logic               joint_rst_n,

  // editor writes
  input  logic               edit_mac_valid,
  // The data fields go straight to the FIFO.
  /* verilator lint_off UNUSEDSIGNAL */
  input  tx_word_t           edit_mac_word,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [CW-1:0]      mac_bm_tx_free,

  // FIFO write side
  output logic               fifo_wr_valid,
  input  logic               fifo_wr_ready,
  input  logic [CW-1:0]      fifo_wr_free,
  input  logic               fifo_wr_in_reset,

  // complete frames, Gray coded, to the port domain
  output logic [FRAME_W-1:0] core_tx_frames_gray,

  // timestamp toggle from the port domain
  input  logic               tx_core_stamp_toggle,
  input  logic               tx_core_lane4_toggle,
  input  timestamp_t         tb_mac_tx_time,
  output logic               stamp_valid,
  output logic [7:0]         stamp_tag,
  output timestamp_t         stamp_time,

  output logic               tx_joint_active
);

  localparam int TAG_LW = $clog2(TAG_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Write filter
  // ---------------------------------------------------------------------------
  // Writes are taken and dropped while the FIFO is in the joint reset, and
  // afterwards until the next start word, so the buffer manager's count stays
  // exact and no frame tail reaches the line.
  logic joint_active_q;
  logic discard_q;
  logic accept_path;
  logic write;

  assign accept_path     = joint_active_q && !fifo_wr_in_reset;
  assign write           = edit_mac_valid && accept_path && (!discard_q || edit_mac_word.start);
  assign fifo_wr_valid   = write;
  assign mac_bm_tx_free  = accept_path ? fifo_wr_free : CW'(FIFO_DEPTH);
  assign tx_joint_active = joint_active_q;

  always_ff @(posedge core_clk or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      joint_active_q <= 1'b0;
      discard_q      <= 1'b1;
    end else begin
      joint_active_q <= 1'b1;
      if (write && edit_mac_word.start) begin
        discard_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complete frame count
  // ---------------------------------------------------------------------------
  // The count moves one cycle after the last word is written and crosses with
  // one more stage than the FIFO pointer, so the port side never sees a frame
  // complete before its words.
  logic               last_written_q;
  logic [FRAME_W-1:0] frames_q;
  logic [FRAME_W-1:0] frames_next;

  assign frames_next = frames_q + 1'b1;

  always_ff @(posedge core_clk or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      last_written_q      <= 1'b0;
      frames_q            <= '0;
      core_tx_frames_gray <= '0;
    end else begin
      last_written_q <= write && fifo_wr_ready && edit_mac_word.last;
      if (last_written_q) begin
        frames_q            <= frames_next;
        core_tx_frames_gray <= frames_next ^ (frames_next >> 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Timestamp tags
  // ---------------------------------------------------------------------------
  logic              tag_push;
  logic              stamp_edge;
  logic [7:0]        tag_head;
  // Observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              tag_push_ready;
  logic              tag_valid;
  logic [TAG_LW-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0]        stamp_sync;
  logic [1:0]        stamp_seen_q;

  assign tag_push = write && fifo_wr_ready && edit_mac_word.start && edit_mac_word.ts_request;

  arn_fifo #(
    .WIDTH (8),
    .DEPTH (TAG_DEPTH)
  ) u_tag_fifo (
    .clk      (core_clk),
    .rst_n    (joint_rst_n),
    .wr_valid (tag_push),
    .wr_ready (tag_push_ready),
    .wr_data  (edit_mac_word.ts_tag),
    .rd_valid (tag_valid),
    .rd_ready (stamp_edge),
    .rd_data  (tag_head),
    .level    (tag_level)
  );

  // The lane-0 and lane-4 toggles change at least one word apart, so their
  // edges never meet in one cycle.
  arn_sync #(
    .WIDTH       (2),
    .STAGES      (2),
    .RESET_VALUE (2'b00)
  ) u_stamp_sync (
    .clk   (core_clk),
    .rst_n (joint_rst_n),
    .d     ({tx_core_lane4_toggle, tx_core_stamp_toggle}),
    .q     (stamp_sync)
  );

  always_ff @(posedge core_clk or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      stamp_seen_q <= '0;
    end else begin
      stamp_seen_q <= stamp_sync;
    end
  end

  assign stamp_edge = |(stamp_sync ^ stamp_seen_q);

  // ---------------------------------------------------------------------------
  // Stamp capture
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      stamp_valid <= 1'b0;
    end else begin
      stamp_valid <= stamp_edge;
    end
  end

  always_ff @(posedge core_clk) begin
    if (stamp_edge) begin
      stamp_tag  <= tag_head;
      stamp_time <= tb_mac_tx_time;
    end
  end

endmodule
