// =============================================================================
// arn_fdb_checker.sv : assertions bound into arn_fdb
// =============================================================================

module arn_fdb_checker #(
  parameter int HOLD_AFTER = 4,
  parameter int MGMT_BOUND = 128
) (
  input logic       core_clk,
  input logic       core_rst_n,
  input logic [4:0] wait_q,
  input logic       slot_free,
  input logic       lkp_valid_s3,
  input logic       lkp_valid_s4,
  input logic       fdb_regs_busy,
  input logic       fdb_learn_overflow,
  input logic [3:0] age_pending,
  input logic       age_due,
  input logic       age_taken
);

  localparam int AGE_WAIT_BOUND = 64;

  logic [7:0] mgmt_wait_q;
  logic [7:0] age_wait_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      age_wait_q <= '0;
    end else if (!age_due || age_taken) begin
      age_wait_q <= '0;
    end else if (!(&age_wait_q)) begin
      age_wait_q <= age_wait_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mgmt_wait_q <= '0;
    end else if (!fdb_regs_busy) begin
      mgmt_wait_q <= '0;
    end else if (!(&mgmt_wait_q)) begin
      mgmt_wait_q <= mgmt_wait_q + 1'b1;
    end
  end

  // Every check is disabled by the asynchronous reset, taken as a level.
  // Lint reports that as a reset flopped both ways, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  a_slot_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    wait_q <= 5'(HOLD_AFTER + 4))
  else $error("table engine waited past its bound for a slot");

  a_lookup_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !(lkp_valid_s3 && lkp_valid_s4))
  else $error("two lookups one cycle apart");

  a_slot_exclusive :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    slot_free |-> !lkp_valid_s3 && !lkp_valid_s4);

  a_mgmt_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    mgmt_wait_q < 8'(MGMT_BOUND))
  else $error("management command took longer than its bound");

  a_aging_backlog :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    age_pending < 4'd8)
  else $error("aging sweep fell behind");

  a_aging_wait :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    age_wait_q < 8'(AGE_WAIT_BOUND))
  else $error("aging visit waited past its bound");

  c_learn_overflow :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) fdb_learn_overflow);
  /* verilator lint_on SYNCASYNCNET */

endmodule
