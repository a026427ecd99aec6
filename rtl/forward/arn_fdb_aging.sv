// =============================================================================
// arn_fdb_aging.sv : paced aging sweep over the FDB buckets
// =============================================================================

// One bucket is due every AGE_PERIOD x 32 cycles, so a sweep of 2,048 buckets
// spans one period. A pad of SWEEP_PAD cycles follows every sweep. It covers
// the wait of a due bucket behind other table work, so two visits of one
// bucket are never closer than one period.
module arn_fdb_aging
  import arn_pkg::*;
  import arn_fwd_pkg::*;
#(
  parameter int SWEEP_PAD = 128
) (
  input  logic        core_clk,
  input  logic        core_rst_n,
  input  logic        fdb_init_done,
  input  logic [23:0] regs_age_period,

  output logic        age_eng_due,
  output fdb_bucket_t age_eng_bucket,
  input  logic        eng_age_taken
);

  localparam int TIMER_W   = 24 + 5 + 1;
  localparam int PENDING_W = 4;

  logic [TIMER_W-1:0]   timer_q;
  logic [TIMER_W-1:0]   timer_limit;
  logic                 pad_q;
  logic                 tick;
  fdb_bucket_t          tick_bucket_q;
  fdb_bucket_t          visit_bucket_q;
  logic [PENDING_W-1:0] pending_q;
  logic                 enabled;

  assign enabled     = fdb_init_done && regs_age_period != '0;
  assign timer_limit = pad_q ? TIMER_W'(SWEEP_PAD - 1)
                             : {regs_age_period, 5'b0} - TIMER_W'(1);
  assign tick        = enabled && !pad_q && timer_q >= timer_limit;

  // ---------------------------------------------------------------------------
  // Bucket pacing
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      timer_q       <= '0;
      pad_q         <= 1'b0;
      tick_bucket_q <= '0;
    end else if (!enabled) begin
      timer_q <= '0;
      pad_q   <= 1'b0;
    end else if (timer_q >= timer_limit) begin
      timer_q <= '0;
      if (pad_q) begin
        pad_q <= 1'b0;
      end else begin
        tick_bucket_q <= tick_bucket_q + 1'b1;
        pad_q         <= tick_bucket_q == fdb_bucket_t'(FDB_BUCKETS - 1);
      end
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Due buckets
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pending_q      <= '0;
      visit_bucket_q <= '0;
    end else begin
      if (tick && !eng_age_taken) begin
        pending_q <= pending_q + 1'b1;
      end else if (!tick && eng_age_taken) begin
        pending_q <= pending_q - 1'b1;
      end
      if (eng_age_taken) begin
        visit_bucket_q <= visit_bucket_q + 1'b1;
      end
    end
  end

  assign age_eng_due    = pending_q != '0;
  assign age_eng_bucket = visit_bucket_q;

endmodule
