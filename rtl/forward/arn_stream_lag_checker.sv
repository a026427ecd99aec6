// =============================================================================
// arn_stream_lag_checker.sv : lag from frame timestamp to lookup
// =============================================================================

module arn_stream_lag_checker
  import arn_pkg::*;
#(
  // Derived in the Stream Filtering and Policing document, section 2.4.
  parameter int LAG_BOUND_NS = 1199
) (
  // Only whole nanoseconds of the PTP time are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic       core_clk,
  input logic       core_rst_n,
  input logic       lookup_valid,
  input timestamp_t lookup_stamp,
  input ptp_time_t  tb_ptp_time
  /* verilator lint_on UNUSEDSIGNAL */
);

  // A step of the PTP time makes the lag of frames stamped before it
  // meaningless, so lookups are not checked for a while after one.
  localparam longint NS_PER_SEC    = 1_000_000_000;
  localparam longint STEP_NS       = 100;
  localparam int     QUIET_CYCLES  = 4096;

  function automatic longint span_ns(logic [47:0] late_sec, logic [29:0] late_ns,
                                     logic [47:0] early_sec, logic [29:0] early_ns);
    return (longint'(late_sec) - longint'(early_sec)) * NS_PER_SEC
           + (longint'(late_ns) - longint'(early_ns));
  endfunction

  // ---------------------------------------------------------------------------
  // Step detection
  // ---------------------------------------------------------------------------
  timestamp_t last_time_q;
  int         quiet_q;
  logic       started_q;
  longint     tick_ns;
  longint     lag_ns;
  logic       checked;

  assign tick_ns = span_ns(tb_ptp_time.sec, tb_ptp_time.ns, last_time_q.sec, last_time_q.ns);
  assign lag_ns  = span_ns(tb_ptp_time.sec, tb_ptp_time.ns, lookup_stamp.sec, lookup_stamp.ns);
  assign checked = lookup_valid && started_q && quiet_q == 0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_time_q <= '0;
      quiet_q     <= QUIET_CYCLES;
      started_q   <= 1'b0;
    end else begin
      last_time_q <= '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};
      started_q   <= 1'b1;
      if (tick_ns < 0 || tick_ns > STEP_NS) begin
        quiet_q <= QUIET_CYCLES;
      end else if (quiet_q != 0) begin
        quiet_q <= quiet_q - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lag bound
  // ---------------------------------------------------------------------------
  a_lookup_lag: assert property (@(posedge core_clk) disable iff (!core_rst_n)
    checked |-> lag_ns <= longint'(LAG_BOUND_NS))
  else $error("frame stamped %0d ns before its lookup, bound %0d ns", lag_ns, LAG_BOUND_NS);

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  longint worst_lag;
  longint least_lag;
  longint lookups;

  initial begin
    worst_lag = 0;
    least_lag = 0;
    lookups   = 0;
  end

  always @(posedge core_clk) begin
    if (core_rst_n && checked) begin
      if (lookups == 0 || lag_ns > worst_lag) begin
        worst_lag <= lag_ns;
      end
      if (lookups == 0 || lag_ns < least_lag) begin
        least_lag <= lag_ns;
      end
      lookups <= lookups + 1;
    end
  end

  final begin
    $display("stream lookup lag: %0d lookups, worst %0d ns, least %0d ns, bound %0d ns", lookups,
             worst_lag, least_lag, LAG_BOUND_NS);
  end

endmodule
