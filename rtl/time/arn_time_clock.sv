// =============================================================================
// arn_time_clock.sv : PTP hardware clock accumulator
// =============================================================================

module arn_time_clock
  import arn_pkg::ptp_time_t;
#(
  parameter int                  INC_NS_W       = 8,
  parameter logic [INC_NS_W-1:0] INC_NS_RESET   = 8'd2,
  parameter logic [31:0]         INC_FRAC_RESET = 32'h38E3_8E39
) (
  input  logic                core_clk,
  input  logic                core_rst_n,

  // commands from the register block, one cycle each
  input  logic                reg_clock_set_valid,
  input  logic [47:0]         reg_clock_set_sec,
  input  logic [29:0]         reg_clock_set_ns,
  input  logic                reg_clock_offset_valid,
  input  logic signed [31:0]  reg_clock_offset_sec,
  input  logic signed [31:0]  reg_clock_offset_ns,
  input  logic [INC_NS_W-1:0] reg_clock_increment_ns,
  input  logic [31:0]         reg_clock_increment_frac,

  output ptp_time_t           clock_ptp_time,
  output logic                clock_discontinuity
);

  localparam int          NS_W       = 30;
  localparam int          SUM_W      = NS_W + 2;            // signed, holds -1e9 to 2e9
  localparam int          NS_PER_SEC = 1_000_000_000;
  localparam logic [47:0] SEC_ZERO   = '0;

  typedef logic signed [SUM_W-1:0] sum_t;

  // Increment operand of the accumulator. ns_minus is ns less one second, so
  // the wrap test is the sign of a sum that runs beside the plain one.
  typedef struct packed {
    logic [47:0]     sec;
    logic [NS_W-1:0] ns;
    sum_t            ns_minus;
    logic [31:0]     frac;
  } operand_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                     set_valid_a_q;
  ptp_time_t                set_time_a_q;

  logic                     offset_valid_a_q;
  logic signed [31:0]       offset_sec_a_q;
  logic signed [32:0]       offset_ns_a_q;

  logic                     offset_valid_b_q;
  logic signed [31:0]       offset_sec_b_q;
  logic signed [3:0]        offset_carry_b_q;
  logic [NS_W-1:0]          offset_rem_b_q;
  logic signed [3:0]        offset_carry_b;
  logic [NS_W-1:0]          offset_rem_b;

  sum_t                     offset_sum_c;
  sum_t                     offset_sum_minus_c;
  sum_t                     offset_sum_minus2_c;
  logic [47:0]              offset_sec_c;
  logic [47:0]              offset_sec_plus_c;
  operand_t                 offset_operand_c;
  operand_t                 increment_operand_c;

  logic                     offset_valid_d_q;
  operand_t                 operand_d_q;

  ptp_time_t                time_q;
  logic                     discontinuity_q;
  logic [32:0]              frac_sum;
  sum_t                     ns_sum [2];
  sum_t                     ns_sum_minus [2];
  logic [1:0]               ns_wrap;
  logic [NS_W-1:0]          ns_next [2];
  logic                     frac_carry;
  logic                     wrap;
  logic [47:0]              sec_sum;
  logic [47:0]              sec_sum_plus;
  ptp_time_t                time_step;

  // ---------------------------------------------------------------------------
  // Stage A: capture commands
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      set_valid_a_q    <= 1'b0;
      offset_valid_a_q <= 1'b0;
    end else begin
      set_valid_a_q    <= reg_clock_set_valid;
      offset_valid_a_q <= reg_clock_offset_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (reg_clock_set_valid) begin
      set_time_a_q <= '{sec: reg_clock_set_sec, ns: reg_clock_set_ns, frac: '0};
    end
    if (reg_clock_offset_valid) begin
      offset_sec_a_q <= reg_clock_offset_sec;
      offset_ns_a_q  <= 33'(reg_clock_offset_ns);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: split the nanosecond offset into whole seconds and a remainder
  // ---------------------------------------------------------------------------
  // The offset lies between -2^31 and 2^31 ns, so the seconds part is -3 to 2.
  // Every candidate remainder is formed at once and the thresholds pick one.
  always_comb begin
    offset_carry_b = -4'sd3;
    offset_rem_b   = NS_W'(offset_ns_a_q + 33'sd3_000_000_000);
    for (int k = -2; k <= 2; k++) begin
      if (offset_ns_a_q >= 33'(k) * 33'(NS_PER_SEC)) begin
        offset_carry_b = 4'(k);
        offset_rem_b   = NS_W'(offset_ns_a_q - 33'(k) * 33'(NS_PER_SEC));
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      offset_valid_b_q <= 1'b0;
    end else begin
      offset_valid_b_q <= offset_valid_a_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (offset_valid_a_q) begin
      offset_sec_b_q   <= offset_sec_a_q;
      offset_carry_b_q <= offset_carry_b;
      offset_rem_b_q   <= offset_rem_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: operand for the next cycle
  // ---------------------------------------------------------------------------
  // An offset is added together with the increment of its cycle, normalised
  // so that its nanoseconds stay below one second.
  assign offset_sum_c        = sum_t'(offset_rem_b_q) + sum_t'(reg_clock_increment_ns);
  assign offset_sum_minus_c  = offset_sum_c - sum_t'(NS_PER_SEC);
  assign offset_sum_minus2_c = offset_sum_c - sum_t'(2 * NS_PER_SEC);
  assign offset_sec_c        = 48'(offset_sec_b_q) + 48'(offset_carry_b_q);
  assign offset_sec_plus_c   = 48'(offset_sec_b_q) + 48'(offset_carry_b_q) + 48'd1;

  always_comb begin
    offset_operand_c.frac = reg_clock_increment_frac;
    if (offset_sum_minus_c >= 0) begin
      offset_operand_c.sec      = offset_sec_plus_c;
      offset_operand_c.ns       = NS_W'(offset_sum_minus_c);
      offset_operand_c.ns_minus = offset_sum_minus2_c;
    end else begin
      offset_operand_c.sec      = offset_sec_c;
      offset_operand_c.ns       = NS_W'(offset_sum_c);
      offset_operand_c.ns_minus = offset_sum_minus_c;
    end
  end

  assign increment_operand_c = '{
    sec:      SEC_ZERO,
    ns:       NS_W'(reg_clock_increment_ns),
    ns_minus: sum_t'(reg_clock_increment_ns) - sum_t'(NS_PER_SEC),
    frac:     reg_clock_increment_frac
  };

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      offset_valid_d_q <= 1'b0;
      operand_d_q      <= '{
        sec:      SEC_ZERO,
        ns:       NS_W'(INC_NS_RESET),
        ns_minus: sum_t'(INC_NS_RESET) - sum_t'(NS_PER_SEC),
        frac:     INC_FRAC_RESET
      };
    end else begin
      offset_valid_d_q <= offset_valid_b_q;
      operand_d_q      <= offset_valid_b_q ? offset_operand_c : increment_operand_c;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  // Both fraction carries and both wrap outcomes are summed in parallel, so the
  // loop is one adder and two multiplexers deep.
  assign frac_sum   = {1'b0, time_q.frac} + {1'b0, operand_d_q.frac};
  assign frac_carry = frac_sum[32];

  for (genvar c = 0; c < 2; c++) begin : g_carry
    assign ns_sum[c]       = sum_t'(time_q.ns) + sum_t'(operand_d_q.ns) + sum_t'(c);
    assign ns_sum_minus[c] = sum_t'(time_q.ns) + operand_d_q.ns_minus + sum_t'(c);
    assign ns_wrap[c]      = (ns_sum_minus[c] >= 0);
    assign ns_next[c]      = ns_wrap[c] ? NS_W'(ns_sum_minus[c]) : NS_W'(ns_sum[c]);
  end

  assign wrap         = ns_wrap[frac_carry];
  assign sec_sum      = time_q.sec + operand_d_q.sec;
  assign sec_sum_plus = time_q.sec + operand_d_q.sec + 48'd1;

  assign time_step = '{
    sec:  wrap ? sec_sum_plus : sec_sum,
    ns:   ns_next[frac_carry],
    frac: frac_sum[31:0]
  };

  // A set overrides an offset that lands in the same cycle, because it was
  // written later.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      time_q          <= '0;
      discontinuity_q <= 1'b0;
    end else begin
      time_q          <= set_valid_a_q ? set_time_a_q : time_step;
      discontinuity_q <= set_valid_a_q || offset_valid_d_q;
    end
  end

  assign clock_ptp_time      = time_q;
  assign clock_discontinuity = discontinuity_q;

endmodule
