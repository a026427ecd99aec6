// =============================================================================
// arn_cpu_rx.sv : CPU stream to core word gearbox
// =============================================================================

module arn_cpu_rx
  import arn_pkg::*;
(
  input  logic         core_clk,
  input  logic         core_rst_n,
  input  logic         init_done,
  input  logic  [63:0] s_axis_cpu_tdata,
  input  logic  [ 7:0] s_axis_cpu_tkeep,
  input  logic         s_axis_cpu_tlast,
  input  cpu_in_user_t s_axis_cpu_tuser,
  input  logic         s_axis_cpu_tvalid,
  output logic         s_axis_cpu_tready,
  output logic         mgmt_fwd_cpu_valid,
  output chan_word_t   mgmt_fwd_cpu_word,
  output cpu_in_user_t mgmt_fwd_cpu_user,
  input  logic         fwd_mgmt_cpu_ready,
  output logic         rx_regs_drop
);

  localparam int BEAT_BYTES     = 8;
  localparam int BEATS          = WORD_BYTES / BEAT_BYTES;
  localparam int BEAT_W         = $clog2(BEATS);
  localparam int MIN_CPU_BYTES  = MIN_FRAME_BYTES - 4;
  localparam int MAX_CPU_BYTES  = MAX_FRAME_BYTES - 4;
  localparam int OUT_W          = $bits(chan_word_t) + $bits(cpu_in_user_t);

  typedef enum logic [2:0] {
    RX_IDLE    = 3'd0,
    RX_HEAD    = 3'd1,                                    // first word held until the frame is long enough
    RX_RELEASE = 3'd2,                                    // head word pushed ahead of the held word
    RX_STREAM  = 3'd3,
    RX_DISCARD = 3'd4                                     // oversize tail skipped up to tlast
  } rx_state_t;

  // ---------------------------------------------------------------------------
  // Beat assembly
  // ---------------------------------------------------------------------------
  rx_state_t              state_q;
  logic [BEATS-1:0][63:0] assembly_q;
  logic [BEAT_W-1:0]      beat_q;
  logic [LEN_W:0]         length_q;
  logic                   frame_open_q;
  cpu_in_user_t           user_q;
  chan_word_t             head_q;
  chan_word_t             word_q;
  logic                   word_valid_q;
  logic                   push;
  chan_word_t             push_word;
  logic                   out_ready;
  logic [3:0]             keep_bytes;
  logic                   beat_take;
  logic [LEN_W:0]         length_next;
  logic                   word_complete;
  logic                   oversize;
  logic                   short_frame;
  chan_word_t             word_next;

  always_comb begin
    keep_bytes = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      keep_bytes = keep_bytes + 4'(s_axis_cpu_tkeep[i]);
    end
  end

  // no beat is taken while a finished word waits for the output queue
  assign s_axis_cpu_tready = init_done && !word_valid_q;
  assign beat_take         = s_axis_cpu_tvalid && s_axis_cpu_tready;
  assign length_next       = length_q + (LEN_W + 1)'(keep_bytes);
  assign oversize          = length_next > (LEN_W + 1)'(MAX_CPU_BYTES);
  assign short_frame       = length_next < (LEN_W + 1)'(MIN_CPU_BYTES);
  assign word_complete     = beat_take && (state_q != RX_DISCARD)
                             && (s_axis_cpu_tlast || beat_q == BEAT_W'(BEATS - 1) || oversize);

  always_comb begin
    word_next       = '0;
    word_next.start = (state_q == RX_IDLE);
    word_next.last  = s_axis_cpu_tlast || oversize;
    word_next.error = oversize ? RX_OVERSIZE : RX_OK;
    word_next.bytes = word_bytes_t'(BEAT_BYTES * int'(beat_q)) + word_bytes_t'(keep_bytes);
    for (int b = 0; b < BEATS; b++) begin
      if (BEAT_W'(b) < beat_q) begin
        word_next.data[64*b+:64] = assembly_q[b];
      end else if (BEAT_W'(b) == beat_q) begin
        for (int i = 0; i < BEAT_BYTES; i++) begin
          word_next.data[64*b+8*i+:8] = s_axis_cpu_tkeep[i] ? s_axis_cpu_tdata[8*i+:8] : 8'h00;
        end
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (beat_take && state_q != RX_DISCARD) begin
      assembly_q[beat_q] <= s_axis_cpu_tdata;
    end
    if (beat_take && !frame_open_q) begin
      user_q <= s_axis_cpu_tuser;
    end
    if (word_complete && state_q == RX_IDLE) begin
      head_q <= word_next;
    end
    if (word_complete && state_q != RX_IDLE) begin
      word_q <= word_next;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_q       <= '0;
      length_q     <= '0;
      frame_open_q <= 1'b0;
    end else if (beat_take) begin
      frame_open_q <= !s_axis_cpu_tlast;
      length_q     <= s_axis_cpu_tlast ? '0 : length_next;
      beat_q       <= (s_axis_cpu_tlast || word_complete) ? '0 : beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q      <= RX_IDLE;
      word_valid_q <= 1'b0;
      rx_regs_drop <= 1'b0;
    end else begin
      rx_regs_drop <= 1'b0;
      if (word_valid_q && out_ready && state_q != RX_RELEASE) begin
        word_valid_q <= 1'b0;
      end

      unique case (state_q)
        RX_IDLE: begin
          if (word_complete) begin
            if (word_next.last) begin
              rx_regs_drop <= 1'b1;
            end else begin
              state_q <= RX_HEAD;
            end
          end
        end
        RX_HEAD: begin
          if (word_complete) begin
            if (word_next.last && short_frame) begin
              rx_regs_drop <= 1'b1;
              state_q      <= RX_IDLE;
            end else begin
              word_valid_q <= 1'b1;
              state_q      <= RX_RELEASE;
            end
          end
        end
        RX_RELEASE: begin
          if (out_ready) begin
            state_q <= word_q.last ? RX_IDLE : RX_STREAM;
          end
        end
        RX_STREAM: begin
          if (word_complete) begin
            word_valid_q <= 1'b1;
            if (oversize) begin
              rx_regs_drop <= 1'b1;
              state_q      <= s_axis_cpu_tlast ? RX_IDLE : RX_DISCARD;
            end else if (s_axis_cpu_tlast) begin
              state_q <= RX_IDLE;
            end
          end
        end
        default: begin
          if (beat_take && s_axis_cpu_tlast) begin
            state_q <= RX_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  logic [OUT_W-1:0] out_data;

  assign push      = (state_q == RX_RELEASE) || (word_valid_q && state_q != RX_RELEASE);
  assign push_word = (state_q == RX_RELEASE) ? head_q : word_q;

  // the queue level is not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  arn_fifo #(
    .WIDTH (OUT_W),
    .DEPTH (2)
  ) u_out_fifo (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .wr_valid (push),
    .wr_ready (out_ready),
    .wr_data  ({push_word, user_q}),
    .rd_valid (mgmt_fwd_cpu_valid),
    .rd_ready (fwd_mgmt_cpu_ready),
    .rd_data  (out_data),
    .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {mgmt_fwd_cpu_word, mgmt_fwd_cpu_user} = out_data;

endmodule
