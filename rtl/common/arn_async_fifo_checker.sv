// =============================================================================
// arn_async_fifo_checker.sv : assertions bound into arn_async_fifo
// =============================================================================

// Occupancy is taken from the true pointers of both sides, sampled across the
// crossing. A state change is seen one edge late, so the other side is checked
// as it was at the deciding edge. Pointers are unknown after power-on until
// the first joint reset clears them, so pointer checks wait until the side is
// out of reset.
module arn_async_fifo_checker #(
  parameter  int WIDTH = 32,
  parameter  int DEPTH = 16,
  localparam int CW    = $clog2(DEPTH) + 1
) (
  input logic             wr_clk,
  input logic             wr_rst_n,
  input logic             wr_valid,
  input logic             wr_ready,
  input logic [CW-1:0]    wr_free,
  input logic             wr_in_reset,
  input logic             wr_hold_q,
  input logic             wr_request_q,
  input logic             wr_clear_q,
  input logic [CW-1:0]    wr_ptr_q,
  input logic [CW-1:0]    wr_ptr_gray_q,
  input logic             rd_clk,
  input logic             rd_rst_n,
  input logic             rd_valid,
  input logic             rd_ready,
  input logic [WIDTH-1:0] rd_data,
  input logic [CW-1:0]    rd_level,
  input logic             rd_in_reset,
  input logic             rd_hold,
  input logic             rd_clear_q,
  input logic [CW-1:0]    rd_ptr_q,
  input logic [CW-1:0]    rd_ptr_gray_q
);

  localparam logic [CW-1:0] FULL = (CW)'(DEPTH);

  logic [CW-1:0] used;
  logic          rd_saw_wr_hold_q;
  logic          wr_saw_rd_hold_q;

  assign used = wr_ptr_q - rd_ptr_q;

  // Each side must have seen the other held since it last left reset. A side
  // that follows a joint reset late may enter after the other has left,
  // which is why the flags are cleared on leaving rather than on entering.
  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_saw_wr_hold_q <= 1'b0;
    end else if ($fell(rd_hold)) begin
      rd_saw_wr_hold_q <= wr_hold_q;
    end else if (wr_hold_q) begin
      rd_saw_wr_hold_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_saw_rd_hold_q <= 1'b0;
    end else if ($fell(wr_hold_q)) begin
      wr_saw_rd_hold_q <= rd_hold;
    end else if (rd_hold) begin
      wr_saw_rd_hold_q <= 1'b1;
    end
  end

  // Every check is disabled by the asynchronous reset, taken as a level.
  // Lint reports that as a reset flopped both ways, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  a_wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_valid && wr_ready |-> used < FULL)
  else $error("write accepted into a full FIFO");

  a_wr_used_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    !wr_hold_q |-> used <= FULL)
  else $error("FIFO holds more than DEPTH words");

  a_wr_free_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_free <= FULL && wr_ready == (wr_free != '0));

  a_wr_free_true :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    !wr_in_reset |-> ({1'b0, wr_free} + {1'b0, used}) <= {1'b0, FULL})
  else $error("write side sees more room than is free");

  a_wr_no_ready_in_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_in_reset |-> !wr_ready);

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_hold_q || $stable(wr_ptr_gray_q) || $onehot(wr_ptr_gray_q ^ $past(wr_ptr_gray_q)))
  else $error("write Gray pointer changed more than one bit");

  a_wr_gray_matches :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    !wr_hold_q |-> wr_ptr_gray_q == (wr_ptr_q ^ (wr_ptr_q >> 1)));

  a_wr_clear_after_read_held :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    $rose(wr_clear_q) |-> $past(rd_hold) || $past(wr_ptr_q) == '0)
  else $error("write pointers cleared while the read side runs");

  a_wr_leave_after_read_held :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    $fell(wr_hold_q) |-> $past(wr_saw_rd_hold_q))
  else $error("write side left reset before the read side entered it");

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  a_rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && rd_ready |-> used != '0 && used <= FULL)
  else $error("read of an empty FIFO");

  a_rd_level_bound :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_level <= FULL && rd_valid == (rd_level != '0));

  a_rd_level_true :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    !rd_in_reset |-> rd_level <= used)
  else $error("read side sees more words than are held");

  a_rd_no_valid_in_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_in_reset |-> !rd_valid);

  a_rd_follows_write_request :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    wr_request_q && $past(wr_request_q) && $past(wr_request_q, 2) && $past(wr_request_q, 3)
    |-> rd_in_reset)
  else $error("read side still running three edges after the write request");

  a_rd_hold_until_taken :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && !rd_ready |=> rd_in_reset || (rd_valid && $stable(rd_data)))
  else $error("read word changed before it was taken");

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_hold || $stable(rd_ptr_gray_q) || $onehot(rd_ptr_gray_q ^ $past(rd_ptr_gray_q)))
  else $error("read Gray pointer changed more than one bit");

  a_rd_gray_matches :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    !rd_hold |-> rd_ptr_gray_q == (rd_ptr_q ^ (rd_ptr_q >> 1)));

  a_rd_clear_after_write_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    $rose(rd_clear_q) |-> $past(wr_hold_q) || $past(rd_ptr_q) == '0)
  else $error("read pointers cleared while the write side runs");

  a_rd_leave_after_write_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    $fell(rd_hold) |-> $past(rd_saw_wr_hold_q))
  else $error("read side left reset before the write side entered it");

  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_wr_full :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n) !wr_hold_q && wr_free == '0);

  c_wr_leave :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n) $fell(wr_hold_q));

  c_rd_leave :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n) $fell(rd_hold));

endmodule
