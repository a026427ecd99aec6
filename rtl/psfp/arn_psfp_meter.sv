// =============================================================================
// arn_psfp_meter.sv : two-rate three-colour flow meters
// =============================================================================

module arn_psfp_meter
  import arn_pkg::*;
  import arn_psfp_pkg::*;
(
  input  logic                          core_clk,
  input  logic                          core_rst_n,
  // 40 bits of the cycle count give the elapsed time.
  /* verilator lint_off UNUSEDSIGNAL */
  input  cycle_count_t                  tb_cycle_count,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          meter_init_done,

  // frames, P0 in and P5 out
  input  logic                          cmp_mtr_valid,
  input  meter_id_t                     cmp_mtr_meter,
  input  logic [LEN_W:0]                cmp_mtr_length,
  input  logic                          cmp_mtr_yellow,
  output color_t                        mtr_cmp_color_p5,
  output logic                          mtr_cmp_drop_yellow_p5,

  // MarkAllFramesRed
  input  logic                          regs_mtr_clear_valid,
  input  logic [$clog2(METER_WORDS)-1:0] regs_mtr_clear_word,
  input  logic [31:0]                   regs_mtr_clear_mask,
  output logic [NUM_METERS-1:0]         mtr_mark_red,

  // meter window
  input  logic                          regs_meter_cmd_valid,
  input  logic                          regs_meter_write,
  input  meter_id_t                     regs_meter_index,
  input  meter_cfg_t                    regs_meter_cfg,
  output logic                          meter_regs_busy,
  output logic                          meter_regs_done,
  output meter_cfg_t                    meter_regs_cfg
);

  localparam int ACC_W     = TOKEN_W + 4;                    // signed bucket arithmetic
  localparam int UPDATE    = 5;                              // read to bucket update, in cycles
  localparam int DEPTH     = UPDATE + 1;                     // read to write, in cycles
  localparam int HIST      = DEPTH - 1;
  localparam int PRODUCT_W = ELAPSED_W + RATE_W;
  localparam int HIGH_W    = MTIME_W - ELAPSED_W;
  localparam int SLICES    = RATE_W / 8;
  localparam int SLICE_W   = ELAPSED_W + 8;
  localparam int HALF_W    = ACC_W / 2;

  localparam int          AHEAD_CYCLES = UPDATE - 1;
  localparam meter_time_t AHEAD        = meter_time_t'(AHEAD_CYCLES);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [SLICE_W-1:0]      slice_t;

  typedef struct packed {
    logic      valid;
    meter_id_t meter;
    token_t    committed;
    token_t    excess;
  } update_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic           init_active_q;
  meter_id_t      init_index_q;

  logic           cfg_rd_en;
  meter_id_t      cfg_rd_addr;
  meter_cfg_t     cfg_rd_data;
  logic           cfg_wr_en;
  meter_id_t      cfg_wr_addr;
  meter_cfg_t     cfg_wr_data;
  meter_state_t   state_rd_data;
  logic           state_wr_en;
  meter_state_t   state_wr_data;

  logic           reset_pending_q;
  meter_id_t      reset_meter_q;
  logic           read_pending_q;
  logic           read_data_q;
  logic           inject;
  logic           mgmt_read;
  logic           op_valid;
  meter_id_t      op_meter;

  meter_time_t       now;
  meter_time_t       now_ahead;
  logic [HIGH_W-1:0] now_ahead_back;
  // Only the upper bits of the count less 2^26 are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  meter_time_t       ahead_back;
  /* verilator lint_on UNUSEDSIGNAL */
  meter_time_t       now_p6;

  update_t [HIST-1:0] hist_q;

  // The cycle count is taken a cycle late, which changes no elapsed time.
  // The count AHEAD cycles on, and that less 2^26, are registered as well, to
  // keep the additions off the path from the state RAM.
  assign ahead_back = tb_cycle_count[MTIME_W-1:0] + (AHEAD - (meter_time_t'(1) << ELAPSED_W));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      now            <= '0;
      now_ahead      <= AHEAD;
      now_ahead_back <= '1;
      now_p6         <= '0;
    end else begin
      now            <= tb_cycle_count[MTIME_W-1:0];
      now_ahead      <= tb_cycle_count[MTIME_W-1:0] + AHEAD;
      now_ahead_back <= ahead_back[MTIME_W-1:ELAPSED_W];
      now_p6         <= now;
    end
  end
  assign meter_init_done = !init_active_q;

  // ---------------------------------------------------------------------------
  // Configuration and state RAMs
  // ---------------------------------------------------------------------------
  arn_ram_1r1w #(
    .WIDTH ($bits(meter_cfg_t)),
    .DEPTH (NUM_METERS)
  ) u_cfg_ram (
    .clk     (core_clk),
    .rd_en   (cfg_rd_en),
    .rd_addr (cfg_rd_addr),
    .rd_data (cfg_rd_data),
    .wr_en   (cfg_wr_en),
    .wr_addr (cfg_wr_addr),
    .wr_data (cfg_wr_data)
  );

  arn_ram_1r1w #(
    .WIDTH ($bits(meter_state_t)),
    .DEPTH (NUM_METERS)
  ) u_state_ram (
    .clk     (core_clk),
    .rd_en   (op_valid),
    .rd_addr (op_meter),
    .rd_data (state_rd_data),
    .wr_en   (state_wr_en || init_active_q),
    .wr_addr (init_active_q ? init_index_q : hist_q[0].meter),
    .wr_data (init_active_q ? meter_state_t'('0) : state_wr_data)
  );

  // A window write resets the buckets through the pipeline, in a cycle
  // without a frame, so that frames of the meter in flight stay in order.
  assign inject    = reset_pending_q && !cmp_mtr_valid;
  assign mgmt_read = read_pending_q && !cmp_mtr_valid && !inject;
  assign op_valid  = cmp_mtr_valid || inject;
  assign op_meter  = cmp_mtr_valid ? cmp_mtr_meter : reset_meter_q;

  assign cfg_rd_en   = op_valid || mgmt_read;
  assign cfg_rd_addr = mgmt_read ? regs_meter_index : op_meter;
  assign cfg_wr_en   = init_active_q || (regs_meter_cmd_valid && regs_meter_write);
  assign cfg_wr_addr = init_active_q ? init_index_q : regs_meter_index;
  assign cfg_wr_data = init_active_q ? meter_cfg_t'('0) : regs_meter_cfg;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      init_active_q   <= 1'b1;
      init_index_q    <= '0;
      reset_pending_q <= 1'b0;
      reset_meter_q   <= '0;
      read_pending_q  <= 1'b0;
      read_data_q     <= 1'b0;
      meter_regs_done <= 1'b0;
    end else begin
      if (init_active_q) begin
        init_index_q <= init_index_q + 1'b1;
        if (&init_index_q) begin
          init_active_q <= 1'b0;
        end
      end
      if (regs_meter_cmd_valid && regs_meter_write) begin
        reset_pending_q <= 1'b1;
        reset_meter_q   <= regs_meter_index;
      end else if (inject) begin
        reset_pending_q <= 1'b0;
      end
      if (regs_meter_cmd_valid && !regs_meter_write) begin
        read_pending_q <= 1'b1;
      end else if (mgmt_read) begin
        read_pending_q <= 1'b0;
      end
      read_data_q     <= mgmt_read;
      meter_regs_done <= read_data_q || inject;
    end
  end

  always_ff @(posedge core_clk) begin
    if (read_data_q) begin
      meter_regs_cfg <= cfg_rd_data;
    end
  end

  assign meter_regs_busy = reset_pending_q || read_pending_q || read_data_q || meter_regs_done;

  // ---------------------------------------------------------------------------
  // P1: elapsed time
  // ---------------------------------------------------------------------------
  logic               valid_p1;
  logic               reset_p1;
  meter_id_t          meter_p1;
  logic [LEN_W:0]     length_p1;
  logic               yellow_p1;
  logic [ELAPSED_W:0] elapsed_low;
  logic               elapsed_over;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= op_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (op_valid) begin
      reset_p1  <= !cmp_mtr_valid;
      meter_p1  <= op_meter;
      length_p1 <= cmp_mtr_length;
      yellow_p1 <= cmp_mtr_yellow;
    end
  end

  // The bucket update of this frame comes AHEAD_CYCLES cycles after P1. The
  // upper bits of the difference are zero when those of the stored time equal
  // those of now_ahead, or of now_ahead_back after a borrow, so only the lower
  // 26 bits are subtracted after the RAM.
  assign elapsed_low  = {1'b0, now_ahead[ELAPSED_W-1:0]}
                        - {1'b0, state_rd_data.last[ELAPSED_W-1:0]};
  assign elapsed_over = elapsed_low[ELAPSED_W]
                        ? state_rd_data.last[MTIME_W-1:ELAPSED_W] != now_ahead_back
                        : state_rd_data.last[MTIME_W-1:ELAPSED_W] != now_ahead[MTIME_W-1:ELAPSED_W];

  logic                 valid_p2;
  logic                 reset_p2;
  meter_id_t            meter_p2;
  logic [LEN_W:0]       length_p2;
  logic                 yellow_p2;
  meter_cfg_t           cfg_p2;
  meter_state_t         state_p2;
  logic [ELAPSED_W-1:0] elapsed_p2;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (valid_p1) begin
      reset_p2   <= reset_p1;
      meter_p2   <= meter_p1;
      length_p2  <= length_p1;
      yellow_p2  <= yellow_p1;
      cfg_p2     <= cfg_rd_data;
      state_p2   <= state_rd_data;
      elapsed_p2 <= elapsed_over ? '1 : elapsed_low[ELAPSED_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // P2: refill products, each rate split in bytes
  // ---------------------------------------------------------------------------
  logic                 valid_p3;
  logic                 reset_p3;
  meter_id_t            meter_p3;
  logic [LEN_W:0]       length_p3;
  logic                 yellow_p3;
  meter_cfg_t           cfg_p3;
  meter_state_t         state_p3;
  slice_t [SLICES-1:0]  cir_slice_p3;
  slice_t [SLICES-1:0]  eir_slice_p3;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_p3 <= 1'b0;
    end else begin
      valid_p3 <= valid_p2;
    end
  end

  always_ff @(posedge core_clk) begin
    if (valid_p2) begin
      reset_p3    <= reset_p2;
      meter_p3    <= meter_p2;
      length_p3   <= length_p2;
      yellow_p3   <= yellow_p2;
      cfg_p3      <= cfg_p2;
      state_p3    <= state_p2;
      for (int k = 0; k < SLICES; k++) begin
        cir_slice_p3[k] <= elapsed_p2 * cfg_p2.cir[8*k+:8];
        eir_slice_p3[k] <= elapsed_p2 * cfg_p2.eir[8*k+:8];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // P3: refill sums, bypass distance and configuration terms
  // ---------------------------------------------------------------------------
  // A refill is floor(elapsed x rate / 2^8) in 2^-16 byte, saturated at 2^40,
  // beyond every burst size.
  function automatic acc_t refill_of(slice_t [SLICES-1:0] slices);
    // the fraction below 2^-16 byte is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PRODUCT_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PRODUCT_W-9:0] tokens;
    product = PRODUCT_W'(slices[0]) + (PRODUCT_W'(slices[1]) << 8)
              + (PRODUCT_W'(slices[2]) << 16) + (PRODUCT_W'(slices[3]) << 24);
    tokens  = product[PRODUCT_W-1:8];
    if (tokens[PRODUCT_W-9:TOKEN_W] != '0) begin
      return acc_t'(1) <<< TOKEN_W;
    end
    return acc_t'(tokens);
  endfunction

  // The refill over d cycles, d from 1 to DEPTH
  function automatic acc_t refill_near(rate_t rate, logic [2:0] distance);
    logic [RATE_W+2:0] one_term;
    logic [RATE_W+2:0] two_term;
    logic [RATE_W+2:0] four_term;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RATE_W+2:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    one_term  = distance[0] ? (RATE_W + 3)'(rate) : '0;
    two_term  = distance[1] ? (RATE_W + 3)'(rate) << 1 : '0;
    four_term = distance[2] ? (RATE_W + 3)'(rate) << 2 : '0;
    sum       = one_term + two_term + four_term;
    return acc_t'(sum[RATE_W+2:8]);
  endfunction

  logic [2:0]     distance;
  logic           valid_p4;
  logic           reset_p4;
  meter_id_t      meter_p4;
  logic           yellow_p4;
  // Only the flags and the buckets go on from P4.
  /* verilator lint_off UNUSEDSIGNAL */
  meter_cfg_t     cfg_p4;
  meter_state_t   state_p4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0]     distance_p4;
  acc_t           refill_c_p4;
  acc_t           refill_e_p4;
  acc_t           near_c_p4;
  acc_t           near_e_p4;
  acc_t           length_p4;
  acc_t           cbs_p4;
  acc_t           ebs_p4;
  acc_t           cbs_length_p4;
  acc_t           cbs_ebs_p4;
  logic           cbs_ge_l_p4;
  logic           ebs_ge_l_p4;
  acc_t           cbs_minus_l_p4;
  acc_t           ebs_minus_l_p4;
  logic           valid_p5;
  meter_id_t      meter_p5;
  acc_t           length_shifted;
  acc_t           cbs_shifted;
  acc_t           ebs_shifted;

  // The youngest earlier update of the same meter that the RAM read missed,
  // counted in cycles between the two bucket updates
  always_comb begin
    distance = '0;
    for (int i = DEPTH - 3; i >= 0; i--) begin
      if (hist_q[i].valid && hist_q[i].meter == meter_p3) begin
        distance = 3'(i + 3);
      end
    end
    if (valid_p5 && meter_p5 == meter_p3) begin
      distance = 3'd2;
    end
    if (valid_p4 && meter_p4 == meter_p3) begin
      distance = 3'd1;
    end
  end

  assign length_shifted = acc_t'(length_p3) <<< TOKEN_FRAC;
  assign cbs_shifted    = acc_t'(cfg_p3.cbs) <<< TOKEN_FRAC;
  assign ebs_shifted    = acc_t'(cfg_p3.ebs) <<< TOKEN_FRAC;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_p4 <= 1'b0;
    end else begin
      valid_p4 <= valid_p3;
    end
  end

  always_ff @(posedge core_clk) begin
    if (valid_p3) begin
      reset_p4       <= reset_p3;
      meter_p4       <= meter_p3;
      yellow_p4      <= yellow_p3;
      cfg_p4         <= cfg_p3;
      state_p4       <= state_p3;
      distance_p4    <= distance;
      refill_c_p4    <= refill_of(cir_slice_p3);
      refill_e_p4    <= refill_of(eir_slice_p3);
      near_c_p4      <= refill_near(cfg_p3.cir, distance);
      near_e_p4      <= refill_near(cfg_p3.eir, distance);
      length_p4      <= length_shifted;
      cbs_p4         <= cbs_shifted;
      ebs_p4         <= ebs_shifted;
      cbs_length_p4  <= cbs_shifted + length_shifted;
      cbs_ebs_p4     <= cbs_shifted + ebs_shifted;
      cbs_ge_l_p4    <= cbs_shifted >= length_shifted;
      ebs_ge_l_p4    <= ebs_shifted >= length_shifted;
      cbs_minus_l_p4 <= cbs_shifted - length_shifted;
      ebs_minus_l_p4 <= ebs_shifted - length_shifted;
    end
  end

  // ---------------------------------------------------------------------------
  // P4: refill choice, bucket pick and the constant terms of the update
  // ---------------------------------------------------------------------------
  acc_t   rc;
  acc_t   re;
  token_t far_c;
  token_t far_e;
  logic   mark_red_p4;
  logic   mark_set;
  logic   mark_p6;
  logic   clear_p6;

  logic   reset_p5;
  logic   yellow_p5;
  logic   color_aware_p5;
  logic   coupling_p5;
  logic   drop_yellow_p5;
  logic   mark_enable_p5;
  logic   near_p5;
  token_t far_c_p5;
  token_t far_e_p5;
  logic   mark_red_p5;
  logic   cbs_ge_l_p5;
  logic   ebs_ge_l_p5;
  acc_t   cbs_p5;
  acc_t   ebs_p5;
  acc_t   cbs_minus_l_p5;
  acc_t   ebs_minus_l_p5;
  acc_t   kc_add_p5;
  acc_t   kc_over_p5;
  acc_t   kc_green_p5;
  acc_t   ke_add_p5;
  acc_t   ke_over_p5;
  acc_t   ke_yellow_p5;
  acc_t   kce_add_p5;
  acc_t   kce_over_p5;
  acc_t   kce_yellow_p5;

  assign rc = (distance_p4 == '0) ? refill_c_p4 : near_c_p4;
  assign re = (distance_p4 == '0) ? refill_e_p4 : near_e_p4;

  // The buckets of an update two or more cycles back are taken here, from
  // one place up the history, so that P5 only chooses between them and the
  // update of the cycle before.
  always_comb begin
    far_c = state_p4.committed;
    far_e = state_p4.excess;
    for (int d = 2; d <= DEPTH; d++) begin
      if (distance_p4 == 3'(d)) begin
        far_c = hist_q[d-2].committed;
        far_e = hist_q[d-2].excess;
      end
    end
  end

  // The flag array takes an update two cycles after P5, so the updates now
  // at P5 and P6 are applied over it, the younger last.
  always_comb begin
    mark_red_p4 = mtr_mark_red[meter_p4];
    if (hist_q[0].valid && hist_q[0].meter == meter_p4) begin
      if (mark_p6) begin
        mark_red_p4 = 1'b1;
      end else if (clear_p6) begin
        mark_red_p4 = 1'b0;
      end
    end
    if (valid_p5 && meter_p5 == meter_p4) begin
      if (mark_set) begin
        mark_red_p4 = 1'b1;
      end else if (reset_p5) begin
        mark_red_p4 = 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_p5 <= 1'b0;
    end else begin
      valid_p5 <= valid_p4;
    end
  end

  always_ff @(posedge core_clk) begin
    if (valid_p4) begin
      reset_p5       <= reset_p4;
      meter_p5       <= meter_p4;
      yellow_p5      <= yellow_p4;
      color_aware_p5 <= cfg_p4.color_aware;
      coupling_p5    <= cfg_p4.coupling;
      drop_yellow_p5 <= cfg_p4.drop_yellow;
      mark_enable_p5 <= cfg_p4.mark_red_enable;
      near_p5        <= distance_p4 == 3'd1;
      far_c_p5       <= far_c;
      far_e_p5       <= far_e;
      mark_red_p5    <= mark_red_p4;
      cbs_ge_l_p5    <= cbs_ge_l_p4;
      ebs_ge_l_p5    <= ebs_ge_l_p4;
      cbs_p5         <= cbs_p4;
      ebs_p5         <= ebs_p4;
      cbs_minus_l_p5 <= cbs_minus_l_p4;
      ebs_minus_l_p5 <= ebs_minus_l_p4;
      kc_add_p5      <= rc;
      kc_over_p5     <= rc - cbs_p4;
      kc_green_p5    <= rc - length_p4;
      ke_add_p5      <= re;
      ke_over_p5     <= re - ebs_p4;
      ke_yellow_p5   <= re - length_p4;
      kce_add_p5     <= rc + re - cbs_p4;
      kce_over_p5    <= rc + re - cbs_ebs_p4;
      kce_yellow_p5  <= rc + re - cbs_length_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // P5: bucket update, one cycle from state to state
  // ---------------------------------------------------------------------------
  acc_t   bucket_c;
  acc_t   bucket_e;
  acc_t   c_add;
  acc_t   c_over;
  acc_t   c_green;
  acc_t   e_add;
  acc_t   e_over;
  acc_t   e_yellow;
  acc_t   ce_add;
  acc_t   ce_over;
  acc_t   ce_yellow;
  logic   c_full;
  logic   green_ok;
  logic   couple;
  logic   alone_full;
  logic   alone_yellow_ok;
  logic   coupled_full;
  logic   coupled_yellow_ok;
  logic   yellow_ok;
  // A bucket stays within its burst size, so the upper bits are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  acc_t   c_refilled;
  acc_t   c_after_green;
  acc_t   alone_next;
  acc_t   coupled_next;
  /* verilator lint_on UNUSEDSIGNAL */
  token_t c_next;
  token_t e_next;
  color_t color;

  assign bucket_c = near_p5 ? acc_t'(hist_q[0].committed) : acc_t'(far_c_p5);
  assign bucket_e = near_p5 ? acc_t'(hist_q[0].excess) : acc_t'(far_e_p5);

  // The sums of the update are carry-select adders, the upper half formed
  // for both carries of the lower half. The mapping of the single-pass
  // script turns a wide adder with slack into a ripple chain, which at 44
  // bits alone takes about the whole cycle. Half the width fits even then.
  function automatic acc_t add_select(acc_t a, acc_t b);
    logic [HALF_W:0]         low;
    logic [ACC_W-HALF_W-1:0] high_zero;
    logic [ACC_W-HALF_W-1:0] high_one;
    low       = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
    high_zero = a[ACC_W-1:HALF_W] + b[ACC_W-1:HALF_W];
    high_one  = a[ACC_W-1:HALF_W] + b[ACC_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_one : high_zero, low[HALF_W-1:0]};
  endfunction

  // three operands through one carry-save row
  function automatic acc_t add3_select(acc_t a, acc_t b, acc_t c);
    acc_t save_sum;
    acc_t save_carry;
    save_sum   = a ^ b ^ c;
    save_carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return add_select(save_sum, save_carry);
  endfunction

  always_comb begin
    c_add     = add_select(bucket_c, kc_add_p5);
    c_over    = add_select(bucket_c, kc_over_p5);
    c_green   = add_select(bucket_c, kc_green_p5);
    e_add     = add_select(bucket_e, ke_add_p5);
    e_over    = add_select(bucket_e, ke_over_p5);
    e_yellow  = add_select(bucket_e, ke_yellow_p5);
    ce_add    = add3_select(bucket_e, bucket_c, kce_add_p5);
    ce_over   = add3_select(bucket_e, bucket_c, kce_over_p5);
    ce_yellow = add3_select(bucket_e, bucket_c, kce_yellow_p5);
  end

  // committed bucket
  assign c_full        = c_over >= 0;
  assign c_refilled    = c_full ? cbs_p5 : c_add;
  assign c_after_green = c_full ? cbs_minus_l_p5 : c_green;
  assign green_ok      = (!color_aware_p5 || !yellow_p5) && (c_full ? cbs_ge_l_p5 : c_green >= 0);

  // Excess bucket. Its next value is formed both alone and coupled, and
  // c_full picks one late, to keep the committed compare off the longer
  // three-operand path.
  assign alone_full        = e_over >= 0;
  assign alone_yellow_ok   = alone_full ? ebs_ge_l_p5 : e_yellow >= 0;
  assign coupled_full      = ce_over >= 0;
  assign coupled_yellow_ok = coupled_full ? ebs_ge_l_p5 : ce_yellow >= 0;
  assign couple            = coupling_p5 && c_full;
  assign yellow_ok         = couple ? coupled_yellow_ok : alone_yellow_ok;

  always_comb begin
    if (!mark_red_p5 && !green_ok && alone_yellow_ok) begin
      alone_next = alone_full ? ebs_minus_l_p5 : e_yellow;
    end else begin
      alone_next = alone_full ? ebs_p5 : e_add;
    end
    if (!mark_red_p5 && !green_ok && coupled_yellow_ok) begin
      coupled_next = coupled_full ? ebs_minus_l_p5 : ce_yellow;
    end else begin
      coupled_next = coupled_full ? ebs_p5 : ce_add;
    end
  end

  // colour and next buckets
  always_comb begin
    c_next = token_t'(c_refilled);
    e_next = token_t'(couple ? coupled_next : alone_next);
    if (reset_p5) begin
      color  = COLOR_GREEN;
      c_next = token_t'(cbs_p5);
      e_next = token_t'(ebs_p5);
    end else if (mark_red_p5) begin
      color = COLOR_RED;
    end else if (green_ok) begin
      color  = COLOR_GREEN;
      c_next = token_t'(c_after_green);
    end else if (yellow_ok) begin
      color = COLOR_YELLOW;
    end else begin
      color = COLOR_RED;
    end
  end

  assign mark_set               = valid_p5 && !reset_p5 && color == COLOR_RED
                                  && mark_enable_p5;
  assign mtr_cmp_color_p5       = color;
  assign mtr_cmp_drop_yellow_p5 = drop_yellow_p5;

  // ---------------------------------------------------------------------------
  // P6: history and state write
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hist_q   <= '0;
      mark_p6  <= 1'b0;
      clear_p6 <= 1'b0;
    end else begin
      hist_q[0] <= '{valid:     valid_p5,
                     meter:     meter_p5,
                     committed: c_next,
                     excess:    e_next};
      for (int i = 1; i < HIST; i++) begin
        hist_q[i] <= hist_q[i-1];
      end
      mark_p6  <= mark_set;
      clear_p6 <= valid_p5 && reset_p5;
    end
  end

  assign state_wr_en   = hist_q[0].valid;
  assign state_wr_data = '{committed: hist_q[0].committed,
                           excess:    hist_q[0].excess,
                           last:      now_p6};

  // ---------------------------------------------------------------------------
  // MarkAllFramesRed
  // ---------------------------------------------------------------------------
  // A clear from the registers wins over an update at P6, which is older.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mtr_mark_red <= '0;
    end else begin
      for (int m = 0; m < NUM_METERS; m++) begin
        if (regs_mtr_clear_valid && regs_mtr_clear_word == ($clog2(METER_WORDS))'(m / 32)
            && regs_mtr_clear_mask[m % 32]) begin
          mtr_mark_red[m] <= 1'b0;
        end else if (mark_p6 && hist_q[0].meter == meter_id_t'(m)) begin
          mtr_mark_red[m] <= 1'b1;
        end else if (clear_p6 && hist_q[0].meter == meter_id_t'(m)) begin
          mtr_mark_red[m] <= 1'b0;
        end
      end
    end
  end

endmodule
