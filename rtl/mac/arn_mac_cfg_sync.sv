// =============================================================================
// arn_mac_cfg_sync.sv : configuration crossing into the port domain
// =============================================================================

module arn_mac_cfg_sync
  import arn_pkg::*;
#(
  parameter int THRESHOLD_W = 5
) (
  input  logic                   xgmii_clk,
  input  logic                   cfg_rst_n,

  input  logic                   core_rx_enable,
  input  logic                   core_tx_enable,
  input  frame_len_t             core_max_len,
  input  logic [THRESHOLD_W-1:0] core_tx_threshold,
  input  logic                   core_preempt_enable,
  input  logic                   core_disable_verify,
  input  logic [1:0]             core_add_frag_size,
  input  logic [7:0]             core_verify_time,
  input  logic [3:0]             core_verify_limit,
  input  logic                   core_init_done,

  output logic                   cfg_rx_enable,
  output logic                   cfg_tx_enable,
  output frame_len_t             cfg_max_len,
  output logic [THRESHOLD_W-1:0] cfg_tx_threshold,
  output logic                   cfg_preempt_enable,
  output logic                   cfg_disable_verify,
  output logic [1:0]             cfg_add_frag_size,
  output logic [7:0]             cfg_verify_time,
  output logic [3:0]             cfg_verify_limit,
  output logic                   cfg_init_done
);

  localparam int ENABLE_STAGES      = 4;
  localparam int VERIFY_TIME_RESET  = 10;
  localparam int VERIFY_LIMIT_RESET = 3;
  localparam int MERGE_W            = 2 + 8 + 4;

  // The values are quasi-static and are taken into the port domain only while
  // their enable is off. The enables cross with two more stages than the
  // values, so a value written just before its enable has settled first.
  // cfg_rst_n also covers the joint reset that a core reset causes, so the
  // copies start again from the core's reset values.
  logic                   rx_enable_sync;
  logic                   tx_enable_sync;
  logic                   preempt_enable_sync;
  logic                   disable_verify_sync;
  frame_len_t             max_len_sync;
  logic [THRESHOLD_W-1:0] threshold_sync;
  logic [MERGE_W-1:0]     merge_sync;
  logic                   init_done_sync;

  arn_sync #(
    .WIDTH       (4),
    .STAGES      (ENABLE_STAGES),
    .RESET_VALUE (4'b0000)
  ) u_enable_sync (
    .clk   (xgmii_clk),
    .rst_n (cfg_rst_n),
    .d     ({core_rx_enable, core_tx_enable, core_preempt_enable, core_disable_verify}),
    .q     ({rx_enable_sync, tx_enable_sync, preempt_enable_sync, disable_verify_sync})
  );

  arn_sync #(
    .WIDTH       (LEN_W + THRESHOLD_W + MERGE_W),
    .STAGES      (2),
    .RESET_VALUE ('0)
  ) u_value_sync (
    .clk   (xgmii_clk),
    .rst_n (cfg_rst_n),
    .d     ({core_max_len, core_tx_threshold, core_add_frag_size, core_verify_time,
             core_verify_limit}),
    .q     ({max_len_sync, threshold_sync, merge_sync})
  );

  // initialisation sweep done
  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_init_done_sync (
    .clk   (xgmii_clk),
    .rst_n (cfg_rst_n),
    .d     (core_init_done),
    .q     (init_done_sync)
  );

  always_ff @(posedge xgmii_clk or negedge cfg_rst_n) begin
    if (!cfg_rst_n) begin
      cfg_rx_enable      <= 1'b0;
      cfg_tx_enable      <= 1'b0;
      cfg_preempt_enable <= 1'b0;
      cfg_disable_verify <= 1'b0;
      cfg_max_len        <= frame_len_t'(MAX_FRAME_BYTES);
      cfg_tx_threshold   <= THRESHOLD_W'(4);
      cfg_add_frag_size  <= '0;
      cfg_verify_time    <= 8'(VERIFY_TIME_RESET);
      cfg_verify_limit   <= 4'(VERIFY_LIMIT_RESET);
      cfg_init_done      <= 1'b0;
    end else begin
      cfg_init_done      <= init_done_sync;
      cfg_rx_enable      <= rx_enable_sync;
      cfg_tx_enable      <= tx_enable_sync;
      cfg_preempt_enable <= preempt_enable_sync;
      cfg_disable_verify <= disable_verify_sync;
      if (!cfg_rx_enable) begin
        cfg_max_len <= max_len_sync;
      end
      if (!cfg_tx_enable) begin
        cfg_tx_threshold <= threshold_sync;
      end
      if (!cfg_preempt_enable) begin
        {cfg_add_frag_size, cfg_verify_time, cfg_verify_limit} <= merge_sync;
      end
    end
  end

endmodule
