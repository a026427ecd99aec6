// =============================================================================
// arn_sch_hold_checker.sv : assertions bound into arn_sch_hold
// =============================================================================

module arn_sch_hold_checker
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input logic                          core_clk,
  input logic                          core_rst_n,
  input logic [BYTE_TIME_W-1:0]        byte_time,
  input logic [15:0]                   hold_advance,
  input class_mask_t                   gate_open,
  input open_ns_t [NUM_CLASSES-1:0]    open_ns,
  input class_mask_t                   unlimited,
  input logic                          preempt_active,
  input logic                          pmac_busy,
  input frame_len_t                    pmac_sent,
  input logic [1:0]                    add_frag_size,
  input logic                          flush,
  input logic                          line_valid,
  input tclass_t                       line_class,
  input frame_len_t                    line_length,
  input logic [17:0]                   line_wire_bytes,
  input logic                          next_valid,
  input tclass_t                       next_class,
  input frame_len_t                    next_length,
  input logic [17:0]                   next_wire_bytes,
  input logic [4:0]                    level,
  input logic [4:0]                    retire,
  input logic                          push,
  input logic                          push_ready,
  input logic                          hold
);

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.

  localparam int PIPE = 4;

  // ---------------------------------------------------------------------------
  // Remainder line time, formed here on its own
  // ---------------------------------------------------------------------------
  // Overhead and guard band are taken as they stood at the pick.
  function automatic longint need_of(logic busy, frame_len_t length, logic [17:0] wire_bytes);
    longint bytes;
    if (!busy && !preempt_active) begin
      return (longint'(wire_bytes) * longint'(byte_time) + 65535) >>> 16;
    end
    bytes = busy ? longint'(length) - longint'(pmac_sent) : 0;
    if (bytes < 0) bytes = 0;
    bytes += longint'(wire_bytes) - longint'(length) + 128 * longint'(add_frag_size);
    return ((bytes * longint'(byte_time) + 65535) >>> 16) + longint'(hold_advance);
  endfunction

  longint line_unsent;
  longint need_ns   [2];
  logic   judged    [2];

  always_comb begin
    line_unsent = longint'(line_length) - longint'(pmac_sent);
    if (line_unsent < 0) line_unsent = 0;
    judged[0]  = line_valid && !flush;
    need_ns[0] = need_of(pmac_busy, line_length, line_wire_bytes);
    judged[1]  = next_valid && !flush && pmac_busy
                 && (line_unsent < 140 + 64 * longint'(add_frag_size));
    need_ns[1] = need_of(1'b0, next_length, next_wire_bytes);
  end

  // Judged frames three cycles back, then against the gates of the cycle
  // before the hold register.
  logic   [1:0]       judged_q [PIPE-1];
  longint             need_q   [2][PIPE-1];
  tclass_t            class_q  [2][PIPE-1];
  logic               expect_q;
  logic   [PIPE:0]    settled_q;
  logic               config_stable;
  logic [BYTE_TIME_W-1:0] byte_time_q;
  logic [15:0]        hold_advance_q;

  function automatic logic held(bit k);
    tclass_t c = class_q[k][PIPE-2];
    return judged_q[PIPE-2][k]
           && !(gate_open[c] && (unlimited[c] || (need_q[k][PIPE-2] <= longint'(open_ns[c]))));
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      expect_q       <= 1'b0;
      settled_q      <= '0;
      byte_time_q    <= '0;
      hold_advance_q <= '0;
      for (int i = 0; i < PIPE - 1; i++) begin
        judged_q[i] <= '0;
        for (int k = 0; k < 2; k++) begin
          need_q[k][i]  <= 0;
          class_q[k][i] <= '0;
        end
      end
    end else begin
      judged_q[0]   <= {judged[1], judged[0]};
      need_q[0][0]  <= need_ns[0];
      need_q[1][0]  <= need_ns[1];
      class_q[0][0] <= line_class;
      class_q[1][0] <= next_class;
      for (int i = 1; i < PIPE - 1; i++) begin
        judged_q[i] <= judged_q[i-1];
        for (int k = 0; k < 2; k++) begin
          need_q[k][i]  <= need_q[k][i-1];
          class_q[k][i] <= class_q[k][i-1];
        end
      end
      expect_q       <= held(0) || held(1);
      settled_q      <= {settled_q[PIPE-1:0], config_stable};
      byte_time_q    <= byte_time;
      hold_advance_q <= hold_advance;
    end
  end

  assign config_stable = (byte_time == byte_time_q) && (hold_advance == hold_advance_q);

  // The hold is exactly the remainder rule four cycles late, so it never
  // pulses on data of a frame that has ended.
  a_hold_follows_rule :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (settled_q == '1) |-> (hold == expect_q))
  else $error("guard hold %0b differs from the remainder rule %0b", hold, expect_q);

  a_push_has_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    push |-> push_ready)
  else $error("more preemptable frames picked than the guard hold tracks");

  a_level_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (level <= 5'd16) && (retire <= level))
  else $error("guard hold FIFO level %0d, retiring %0d", level, retire);

  c_guard_hold :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) $rose(hold));

  c_several_ended :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) retire > 5'd1);
  /* verilator lint_on SYNCASYNCNET */

endmodule
