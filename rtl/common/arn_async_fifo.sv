// =============================================================================
// arn_async_fifo.sv : dual-clock show-ahead FIFO with joint reset
// =============================================================================

// A reset of either side starts one joint reset of both. A side clears a
// nonzero crossing pointer only while the other side is held, so a side that
// is running never samples a pointer jump.
module arn_async_fifo #(
  parameter  int WIDTH = 32,
  parameter  int DEPTH = 16,
  localparam int CW    = $clog2(DEPTH) + 1
) (
  input  logic             wr_clk,
  input  logic             wr_rst_n,
  input  logic             wr_valid,
  output logic             wr_ready,
  input  logic [WIDTH-1:0] wr_data,
  output logic [CW-1:0]    wr_free,
  output logic             wr_in_reset,
  input  logic             rd_clk,
  input  logic             rd_rst_n,
  output logic             rd_valid,
  input  logic             rd_ready,
  output logic [WIDTH-1:0] rd_data,
  output logic [CW-1:0]    rd_level,
  output logic             rd_in_reset
);

  localparam int AW = CW - 1;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  typedef logic [CW-1:0] ptr_t;
  typedef logic [AW-1:0] addr_t;

  localparam ptr_t FULL = ptr_t'(DEPTH);

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[CW-1] = gray[CW-1];
    for (int i = CW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // write side
  logic       wr_hold_q;
  logic       wr_request_q;
  logic       wr_clear_q;
  logic       wr_clear_n;
  logic       wr_rd_request;
  logic       wr_rd_ack;
  logic       wr_push;
  ptr_t       wr_ptr_q;
  ptr_t       wr_ptr_gray_q;
  ptr_t       wr_rd_ptr_gray;
  ptr_t       wr_rd_ptr;
  ptr_t       wr_used;

  // read side
  logic [1:0] rd_armed_q;
  logic       rd_armed;
  logic       rd_idle_seen_q;
  logic       rd_request_q;
  logic       rd_ack_q;
  logic       rd_clear_q;
  logic       rd_clear_n;
  logic       rd_hold;
  logic       rd_wr_request;
  logic       rd_pop;
  ptr_t       rd_ptr_q;
  ptr_t       rd_ptr_next;
  addr_t      rd_fetch_addr;
  ptr_t       rd_ptr_gray_q;
  ptr_t       rd_wr_ptr_gray;
  ptr_t       rd_wr_ptr;
  ptr_t       rd_used;

  // ---------------------------------------------------------------------------
  // Reset handshake, write side
  // ---------------------------------------------------------------------------
  // The write side leads every joint reset, whichever side asked for it:
  //
  //   hold     wr_request_q high, wait for the read acknowledge
  //   clear    clear the write pointers for one cycle
  //   release  wr_request_q low, wait for the acknowledge to drop
  //
  // Each decision rests on one crossing bit, because two bits that change
  // together may be seen from different moments. A write reset never
  // withdraws a request: it returns to hold and raises wr_request_q at once.
  // An acknowledge left over from the last joint reset can then be taken,
  // but only before anything has been written, when both pointers are zero.
  arn_sync #(
    .WIDTH       (2),
    .STAGES      (2),
    .RESET_VALUE (2'b00)
  ) u_wr_handshake_sync (
    .clk   (wr_clk),
    .rst_n (wr_rst_n),
    .d     ({rd_request_q, rd_ack_q}),
    .q     ({wr_rd_request, wr_rd_ack})
  );

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_hold_q    <= 1'b1;
      wr_request_q <= 1'b1;
      wr_clear_q   <= 1'b0;
    end else begin
      if (!wr_hold_q) begin
        wr_hold_q <= wr_rd_request;
      end else if (!wr_request_q && !wr_rd_ack && !wr_rd_request) begin
        wr_hold_q <= 1'b0;
      end

      if (!wr_hold_q) begin
        wr_request_q <= wr_rd_request;
      end else if (!wr_request_q && !wr_rd_ack) begin
        wr_request_q <= wr_rd_request;
      end else if (wr_clear_q) begin
        wr_request_q <= 1'b0;
      end

      wr_clear_q <= wr_request_q && !wr_clear_q && wr_rd_ack;
    end
  end

  // The clear flop doubles as the reset of the write pointers and of their
  // synchronizer.
  assign wr_clear_n  = !wr_clear_q;
  assign wr_in_reset = wr_hold_q;

  // ---------------------------------------------------------------------------
  // Reset handshake, read side
  // ---------------------------------------------------------------------------
  // The read side mirrors the write request into rd_ack_q and rd_clear_q,
  // which clears the read pointers. rd_request_q asks for a joint reset
  // from the read reset until the write request has been seen. It is held
  // while the request or the acknowledge is high.
  //
  // The read reset sets rd_ack_q, so that it never drops an acknowledge and
  // then raises it again for the same request, and the mirror waits two
  // edges until the synchronizer holds sampled values again. Even then the
  // first request seen may belong to a joint reset that began before the
  // read reset, so the read request counts as served only by a write request
  // that rises after the read reset, and the read pointers wait for it too.
  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_rd_handshake_sync (
    .clk   (rd_clk),
    .rst_n (rd_rst_n),
    .d     (wr_request_q),
    .q     (rd_wr_request)
  );

  assign rd_armed = rd_armed_q[1];

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_armed_q     <= '0;
      rd_idle_seen_q <= 1'b0;
      rd_request_q   <= 1'b1;
      rd_ack_q       <= 1'b1;
      rd_clear_q     <= 1'b0;
    end else begin
      rd_armed_q <= {rd_armed_q[0], 1'b1};
      if (rd_armed) begin
        rd_ack_q   <= rd_wr_request;
        rd_clear_q <= rd_wr_request && (rd_idle_seen_q || !rd_request_q);
        if (!rd_wr_request) begin
          rd_idle_seen_q <= 1'b1;
        end
        if (rd_wr_request && rd_idle_seen_q) begin
          rd_request_q <= 1'b0;
        end
      end
    end
  end

  assign rd_hold     = rd_request_q || rd_ack_q;
  assign rd_clear_n  = !rd_clear_q;
  assign rd_in_reset = rd_hold;

  // ---------------------------------------------------------------------------
  // Write pointer and storage
  // ---------------------------------------------------------------------------
  assign wr_push = wr_valid && wr_ready;

  always_ff @(posedge wr_clk or negedge wr_clear_n) begin
    if (!wr_clear_n) begin
      wr_ptr_q      <= '0;
      wr_ptr_gray_q <= '0;
    end else if (wr_push) begin
      wr_ptr_q      <= wr_ptr_q + 1'b1;
      wr_ptr_gray_q <= bin_to_gray(wr_ptr_q + 1'b1);
    end
  end

  arn_ram_2clk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .AW    (AW)
  ) u_storage (
    .wr_clk  (wr_clk),
    .wr_en   (wr_push),
    .wr_addr (wr_ptr_q[AW-1:0]),
    .wr_data (wr_data),
    .rd_clk  (rd_clk),
    .rd_en   (1'b1),
    .rd_addr (rd_fetch_addr),
    .rd_data (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Write side fill state
  // ---------------------------------------------------------------------------
  arn_sync #(
    .WIDTH       (CW),
    .STAGES      (2),
    .RESET_VALUE ('0)
  ) u_wr_ptr_sync (
    .clk   (wr_clk),
    .rst_n (wr_clear_n),
    .d     (rd_ptr_gray_q),
    .q     (wr_rd_ptr_gray)
  );

  assign wr_rd_ptr = gray_to_bin(wr_rd_ptr_gray);
  assign wr_used   = wr_ptr_q - wr_rd_ptr;
  assign wr_free   = wr_hold_q ? '0 : FULL - wr_used;
  assign wr_ready  = !wr_hold_q && (wr_used != FULL);

  // ---------------------------------------------------------------------------
  // Read pointer
  // ---------------------------------------------------------------------------
  assign rd_pop = rd_valid && rd_ready;

  always_ff @(posedge rd_clk or negedge rd_clear_n) begin
    if (!rd_clear_n) begin
      rd_ptr_q      <= '0;
      rd_ptr_gray_q <= '0;
    end else if (rd_pop) begin
      rd_ptr_q      <= rd_ptr_next;
      rd_ptr_gray_q <= bin_to_gray(rd_ptr_next);
    end
  end

  // The storage is read at every edge at the address the pointer will hold
  // after it, so rd_data shows the word at rd_ptr_q one edge after a pop. A
  // word becomes visible through the pointer synchronizer at least two read
  // edges after its write, so the read that shows it always follows the write.
  assign rd_ptr_next   = rd_ptr_q + 1'b1;
  assign rd_fetch_addr = rd_pop ? rd_ptr_next[AW-1:0] : rd_ptr_q[AW-1:0];

  // ---------------------------------------------------------------------------
  // Read side fill state
  // ---------------------------------------------------------------------------
  arn_sync #(
    .WIDTH       (CW),
    .STAGES      (2),
    .RESET_VALUE ('0)
  ) u_rd_ptr_sync (
    .clk   (rd_clk),
    .rst_n (rd_clear_n),
    .d     (wr_ptr_gray_q),
    .q     (rd_wr_ptr_gray)
  );

  assign rd_wr_ptr = gray_to_bin(rd_wr_ptr_gray);
  assign rd_used   = rd_wr_ptr - rd_ptr_q;
  assign rd_level  = rd_hold ? '0 : rd_used;
  assign rd_valid  = !rd_hold && (rd_used != '0);

endmodule
