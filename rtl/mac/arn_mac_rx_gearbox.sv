// =============================================================================
// arn_mac_rx_gearbox.sv : receive 64-to-256-bit gearbox and FIFO writer
// =============================================================================

module arn_mac_rx_gearbox
  import arn_pkg::*;
#(
  parameter  int FIFO_DEPTH = 16,
  parameter  int START_ROOM = 4,
  localparam int CW         = $clog2(FIFO_DEPTH) + 1
) (
  input  logic        xgmii_clk,
  input  logic        joint_rst_n,

  input  logic        decode_gearbox_valid,
  input  logic [63:0] decode_gearbox_data,
  input  logic [ 3:0] decode_gearbox_bytes,
  input  logic        decode_gearbox_first,
  input  logic        decode_gearbox_last,
  input  rx_error_t   decode_gearbox_error,

  output logic        writer_room,

  output logic        fifo_wr_valid,
  input  logic        fifo_wr_ready,
  output chan_word_t  fifo_wr_data,
  input  logic [CW-1:0] fifo_wr_free
);

  localparam int SLOTS = WORD_BYTES / 8;

  typedef logic [$clog2(SLOTS)-1:0] slot_t;

  // ---------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------
  // The word register is also the FIFO write register. The next slice may land
  // in slot 0 on the same edge as the write, which samples the old contents.
  logic       slice_take;
  logic       word_done;
  slot_t      slot_q;
  chan_word_t word_q;
  logic       word_start_q;
  logic       word_last_q;
  word_bytes_t word_bytes_q;
  rx_error_t  word_error_q;
  word_data_t word_data_q;
  logic       word_valid_q;
  logic       drop_rest_q;
  logic       cut_pending_q;
  logic       write_failed;
  logic       cut_now;
  chan_word_t cut_word;

  assign write_failed = word_valid_q && !fifo_wr_ready;
  assign cut_now      = write_failed && !word_q.last;
  assign slice_take   = decode_gearbox_valid && !drop_rest_q && !cut_now;
  assign word_done    = slice_take && ((slot_q == slot_t'(SLOTS - 1)) || decode_gearbox_last);

  always_ff @(posedge xgmii_clk or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      slot_q       <= '0;
      word_valid_q <= 1'b0;
      word_start_q <= 1'b0;
      word_last_q  <= 1'b0;
      word_bytes_q <= '0;
      word_error_q <= RX_OK;
    end else begin
      word_valid_q <= word_done;
      if (slice_take) begin
        slot_q <= word_done ? '0 : slot_q + 1'b1;
        if (slot_q == '0) begin
          word_start_q <= decode_gearbox_first;
        end
        if (word_done) begin
          word_last_q  <= decode_gearbox_last;
          word_bytes_q <= word_bytes_t'({slot_q, 3'b000}) + word_bytes_t'(decode_gearbox_bytes);
          word_error_q <= decode_gearbox_last ? decode_gearbox_error : RX_OK;
        end
      end
    end
  end

  always_ff @(posedge xgmii_clk) begin
    if (slice_take) begin
      word_data_q[64*slot_q +: 64] <= decode_gearbox_data;
    end
  end

  assign word_q.start = word_start_q;
  assign word_q.last  = word_last_q;
  assign word_q.bytes = word_bytes_q;
  assign word_q.error = word_error_q;
  assign word_q.data  = word_data_q;

  // ---------------------------------------------------------------------------
  // Cut frames
  // ---------------------------------------------------------------------------
  // A word that finds the FIFO full is lost, so the frame is closed with an
  // RX_OVERFLOW word as soon as there is room and the rest of it is dropped.
  // The core counts such a frame by its error code, so it gives no pulse.
  always_ff @(posedge xgmii_clk or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      drop_rest_q   <= 1'b0;
      cut_pending_q <= 1'b0;
    end else begin
      if (decode_gearbox_valid && decode_gearbox_last) begin
        drop_rest_q <= 1'b0;
      end else if (cut_now) begin
        drop_rest_q <= 1'b1;
      end

      if (write_failed) begin
        cut_pending_q <= 1'b1;
      end else if (fifo_wr_ready) begin
        cut_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    cut_word       = '0;
    cut_word.last  = 1'b1;
    cut_word.bytes = word_bytes_t'(1);
    cut_word.error = RX_OVERFLOW;
  end

  assign fifo_wr_valid = word_valid_q || cut_pending_q;
  assign fifo_wr_data  = word_valid_q ? word_q : cut_word;

  // ---------------------------------------------------------------------------
  // Room for a new frame
  // ---------------------------------------------------------------------------
  // Up to two words of the previous frame can still be on their way into the
  // FIFO when the next SFD is seen, and the start word needs one more.
  assign writer_room = !drop_rest_q && !cut_pending_q && (fifo_wr_free >= CW'(START_ROOM));

endmodule
