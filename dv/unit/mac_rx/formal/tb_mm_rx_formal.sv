// =============================================================================
// tb_mm_rx_formal.sv : proof harness for the reassembly order and queue
// =============================================================================

// Headers and slices are free within the decode's contract: a taken mPacket
// delivers its slices after its header and ends with one last slice, and the
// next header comes no earlier than that last slice. Every slice stands for a
// word on the line after the start word, so headers are at least one cycle
// more apart than the slices between them. The only exception is a start in
// the word after a start, which leaves one slice of one byte coded RX_CODING
// in the cycle of the next header. Check values and data are free, so every
// outcome of every check is reachable, and the CRC is held at its start value
// (arn_crc32_64.sv of the transmit proof) to keep the proof small.
module tb_mm_rx_formal
  import arn_pkg::*;
  import arn_mm_rx_pkg::*;
(
  input logic           clk,
  input mpacket_head_t  head,
  input mpacket_slice_t slice,
  input frame_len_t     max_len
);

  localparam int QUEUE_DEPTH = 4;

  logic         rst_n = 1'b0;
  logic         reasm_gearbox_valid;
  logic [63:0]  reasm_gearbox_data;
  logic [ 3:0]  reasm_gearbox_bytes;
  logic         reasm_gearbox_first;
  logic         reasm_gearbox_last;
  rx_error_t    reasm_gearbox_error;
  merge_events_t reasm_count_events;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  arn_mm_rx_reasm u_dut (
    .xgmii_clk           (clk),
    .joint_rst_n         (rst_n),
    .cfg_max_len         (max_len),
    .decode_reasm_head   (head),
    .decode_reasm_slice  (slice),
    .reasm_gearbox_valid (reasm_gearbox_valid),
    .reasm_gearbox_data  (reasm_gearbox_data),
    .reasm_gearbox_bytes (reasm_gearbox_bytes),
    .reasm_gearbox_first (reasm_gearbox_first),
    .reasm_gearbox_last  (reasm_gearbox_last),
    .reasm_gearbox_error (reasm_gearbox_error),
    .reasm_count_events  (reasm_count_events)
  );

  // ---------------------------------------------------------------------------
  // Decode contract
  // ---------------------------------------------------------------------------
  // The header word of every mPacket carries no slice, so between two headers
  // there is a cycle without one. The contract is kept as flags rather than
  // counts of cycles and slices, so it holds for mPackets of any length.
  logic pending_q   = 1'b0;
  logic head_seen_q = 1'b0;
  logic head_last_q = 1'b0;
  logic free_q      = 1'b0;
  logic taken_head;

  assign taken_head = head.valid &&
                      (((head.kind == MPACKET_START) && head.accept) || (head.kind == MPACKET_CONT));

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= 1'b0;
      head_seen_q <= 1'b0;
      head_last_q <= 1'b0;
      free_q      <= 1'b0;
    end else begin
      if (taken_head) begin
        pending_q <= 1'b1;
      end else if (slice.valid && slice.last) begin
        pending_q <= 1'b0;
      end
      head_last_q <= head.valid;
      if (head.valid) begin
        head_seen_q <= 1'b1;
        free_q      <= 1'b0;
      end else if (!slice.valid) begin
        free_q <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!head.valid && !slice.valid);
    end
    assume ((max_len >= frame_len_t'(MIN_FRAME_BYTES)) &&
            (max_len <= frame_len_t'(MAX_FRAME_BYTES)));
    if (slice.valid) begin
      assume (pending_q);
      assume ((slice.bytes != '0) && (slice.bytes <= 4'd8));
      assume (slice.last || (slice.bytes == 4'd8));
    end
    if (head.valid) begin
      assume (!pending_q || (slice.valid && slice.last));
      // a start in the word after a start leaves one coding byte
      if (head_seen_q) begin
        assume (free_q || !slice.valid ||
                (head_last_q && (slice.error == RX_CODING) && (slice.bytes == 4'd1)));
      end
      assume ((head.kind == MPACKET_START) || (head.kind == MPACKET_CONT) ||
              (head.kind == MPACKET_UNKNOWN));
    end
  end

  frame_len_t max_len_q;

  always @(posedge clk) begin
    max_len_q <= max_len;
  end

  always @(*) begin
    if (rst_n) begin
      assume (max_len == max_len_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the fragment order
  // ---------------------------------------------------------------------------
  logic         shadow_open_q   = 1'b0;
  merge_count_t shadow_count_q  = '0;
  merge_count_t shadow_expect_q = '0;
  logic         cont_taken;

  assign cont_taken = head.valid && (head.kind == MPACKET_CONT) && u_dut.open_after &&
                      !u_dut.head_close;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_open_q   <= 1'b0;
      shadow_expect_q <= '0;
    end else begin
      if (u_dut.head_open) begin
        shadow_open_q   <= 1'b1;
        shadow_count_q  <= head.frame_count;
        shadow_expect_q <= '0;
      end else if (cont_taken) begin
        shadow_expect_q <= shadow_expect_q + 1'b1;
      end else if (u_dut.head_close || u_dut.slice_close) begin
        shadow_open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (rst_n) begin
      // a continuation is appended only to an open frame, in order
      if (cont_taken) begin
        assert (shadow_open_q);
        assert (head.frag_count == shadow_expect_q);
        assert (head.frame_count == shadow_count_q);
      end
      // a frame is never opened over an open one without closing it
      if (u_dut.head_open && u_dut.open_q) begin
        assert (u_dut.head_close || u_dut.slice_close);
      end
      // the output queue never overflows
      assert (32'(u_dut.count_q) + 32'(u_dut.push_count) - 32'(u_dut.pop) <= QUEUE_DEPTH);
      assert (u_dut.open_q == shadow_open_q);
      // queue bookkeeping, which the induction needs
      assert (u_dut.count_q <= 3'(QUEUE_DEPTH));
      assert (2'(u_dut.write_ptr_q - u_dut.read_ptr_q) == 2'(u_dut.count_q));
      if (shadow_open_q) begin
        assert (u_dut.expect_q == shadow_expect_q);
        assert (u_dut.frame_count_q == shadow_count_q);
      end
    end
  end

  always @(posedge clk) begin
    cover (rst_n && cont_taken && shadow_expect_q == 2'd3);
    cover (rst_n && u_dut.count_q == 3'd2);
  end

endmodule
