// =============================================================================
// arn_fifo_checker.sv : assertions bound into arn_fifo
// =============================================================================

module arn_fifo_checker #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 4,
  parameter int LW    = $clog2(DEPTH + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             wr_valid,
  input logic             wr_ready,
  input logic             rd_valid,
  input logic             rd_ready,
  input logic [WIDTH-1:0] rd_data,
  input logic [LW-1:0]    level
);

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // Every check is disabled by the asynchronous reset, taken as a level.
  // Lint reports that as a reset flopped both ways, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> level < LW'(DEPTH) || pop)
  else $error("write accepted into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> level != '0)
  else $error("read of an empty FIFO");

  // only where the level field can hold more than DEPTH
  if (DEPTH + 1 < 2 ** LW) begin : g_level_bound
    a_level_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      level <= LW'(DEPTH));
  end

  a_flags_match_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_ready == (level != LW'(DEPTH)) && rd_valid == (level != '0));

  a_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> level == $past(level) + LW'($past(push)) - LW'($past(pop)))
  else $error("FIFO level lost track of pushes and pops");

  a_hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(rd_data))
  else $error("read word changed before it was taken");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == LW'(DEPTH));

  /* verilator lint_on SYNCASYNCNET */

endmodule
