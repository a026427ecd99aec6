// =============================================================================
// arn_port_mac.sv : port MAC
// =============================================================================

module arn_port_mac
  import arn_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                 xgmii_clk,
  input  logic                 xgmii_rst_n,
  input  logic                 core_clk,
  input  logic                 core_rst_n,
  input  logic                 init_done,

  input  logic [63:0]          xgmii_rxd,
  input  logic [ 7:0]          xgmii_rxc,
  output logic [63:0]          xgmii_txd,
  output logic [ 7:0]          xgmii_txc,

  output logic       [1:0]     mac_fwd_valid,
  output chan_word_t [1:0]     mac_fwd_word,
  output timestamp_t [1:0]     mac_fwd_ts,
  input  logic       [1:0]     fwd_mac_ready,

  input  logic       [1:0]     edit_mac_valid,
  input  tx_word_t             edit_mac_word,
  output logic       [1:0][5:0] mac_bm_tx_free,

  input  timestamp_t           tb_mac_rx_time,
  input  timestamp_t           tb_mac_tx_time,
  output tx_ts_t               mac_mgmt_tx_ts,
  input  logic                 mgmt_mac_tx_ts_ready,
  output logic                 mac_mgmt_rx_overflow,

  // MAC merge sublayer and the port scheduler, core clock
  input  logic                 sch_mac_hold,
  output logic                 mac_sch_preempt_active,
  output logic                 mac_sch_pmac_busy,
  output frame_len_t           mac_sch_pmac_sent,
  output pmac_ended_t          mac_sch_pmac_ended,
  output logic [1:0]           mac_sch_add_frag_size,
  output logic                 mac_sch_pmac_flush,
  output logic                 mac_bm_pmac_reserve,

  // transmit stop and enable for the buffer manager's reader, core clock
  input  logic                 bm_mac_stop,
  output logic                 mac_bm_stopped,
  output logic                 mac_bm_tx_enable,

  input  reg_req_t             mgmt_mac_req,
  output reg_rsp_t             mac_mgmt_rsp
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // The reader keeps at least three words in a draining transmit FIFO of 16
  // (Buffer Manager, section 5.1), so 16 words hold line rate. The
  // preemptable channel adds the nine words of its queue, and its tag FIFO
  // covers the frames of both.
  localparam int TX_DEPTH      = PORT_TX_FIFO_DEPTH;
  localparam int TX_QUEUE      = 9;
  localparam int TX_CW         = $clog2(TX_DEPTH) + 1;
  localparam int TX_TAG_DEPTH  = (TX_DEPTH + TX_QUEUE) / 2 + 4;
  localparam int TX_STAMPS     = 4;
  localparam int FRAME_W       = 6;
  localparam int THRESHOLD_W   = 5;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // Each FIFO's joint reset also resets the toggles, counters and timestamp
  // FIFOs that must stay in step with it, on both sides of the crossing.
  logic       xgmii_rst_sync_n;
  logic [1:0] tx_wr_in_reset;
  logic [1:0] tx_rd_in_reset;
  logic [1:0] tx_port_joint_rst_n;
  logic [1:0] tx_core_joint_rst_n;

  arn_reset_sync u_xgmii_reset_sync (
    .clk       (xgmii_clk),
    .rst_in_n  (xgmii_rst_n),
    .rst_out_n (xgmii_rst_sync_n)
  );

  for (genvar ch = 0; ch < 2; ch++) begin : g_tx_reset
    arn_reset_sync u_tx_port_joint_reset (
      .clk       (xgmii_clk),
      .rst_in_n  (xgmii_rst_sync_n && !tx_rd_in_reset[ch]),
      .rst_out_n (tx_port_joint_rst_n[ch])
    );

    arn_reset_sync u_tx_core_joint_reset (
      .clk       (core_clk),
      .rst_in_n  (core_rst_n && !tx_wr_in_reset[ch]),
      .rst_out_n (tx_core_joint_rst_n[ch])
    );
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic                   core_rx_enable;
  logic                   core_tx_enable;
  frame_len_t             core_max_len;
  logic [THRESHOLD_W-1:0] core_tx_threshold;
  logic                   cfg_rx_enable;
  logic                   cfg_tx_enable;
  frame_len_t             cfg_max_len;
  logic [THRESHOLD_W-1:0] cfg_tx_threshold;
  logic                   rx_joint_active;
  logic [1:0]             tx_joint_active;
  logic [15:0]            decode_core_port_drops_gray;
  logic [15:0]            stamp_lost;
  logic [15:0]            tx_core_underrun_gray;
  logic                   core_preempt_enable;
  logic                   core_disable_verify;
  logic [1:0]             core_add_frag_size;
  logic [7:0]             core_verify_time;
  logic [3:0]             core_verify_limit;
  logic                   cfg_preempt_enable;
  logic                   cfg_disable_verify;
  logic [1:0]             cfg_add_frag_size;
  logic [7:0]             cfg_verify_time;
  logic [3:0]             cfg_verify_limit;
  logic [2:0]             verify_core_status;
  logic [31:0]            report_core_frag_gray;
  logic                   rx_tx_verify_seen;
  logic                   rx_tx_respond_seen;
  logic [31:0]            mm_rx_ass_error_gray;
  logic [31:0]            mm_rx_smd_error_gray;
  logic [31:0]            mm_rx_ass_ok_gray;
  logic [31:0]            mm_rx_frag_gray;

  arn_mac_regs #(
    .THRESHOLD_W (THRESHOLD_W)
  ) u_regs (
    .core_clk                    (core_clk),
    .core_rst_n                  (core_rst_n),
    .mgmt_mac_req                (mgmt_mac_req),
    .mac_mgmt_rsp                (mac_mgmt_rsp),
    .core_rx_enable              (core_rx_enable),
    .core_tx_enable              (core_tx_enable),
    .core_max_len                (core_max_len),
    .core_tx_threshold           (core_tx_threshold),
    .core_preempt_enable         (core_preempt_enable),
    .core_disable_verify         (core_disable_verify),
    .core_add_frag_size          (core_add_frag_size),
    .core_verify_time            (core_verify_time),
    .core_verify_limit           (core_verify_limit),
    .rx_joint_active             (rx_joint_active),
    .tx_joint_active             (tx_joint_active),
    .decode_core_port_drops_gray (decode_core_port_drops_gray),
    .stamp_lost                  (stamp_lost),
    .tx_core_underrun_gray       (tx_core_underrun_gray),
    .verify_core_status          (verify_core_status),
    .mac_sch_preempt_active      (mac_sch_preempt_active),
    .mac_sch_pmac_busy           (mac_sch_pmac_busy),
    .sch_mac_hold                (sch_mac_hold),
    .report_core_frag_gray       (report_core_frag_gray),
    .mm_rx_ass_error_gray        (mm_rx_ass_error_gray),
    .mm_rx_smd_error_gray        (mm_rx_smd_error_gray),
    .mm_rx_ass_ok_gray           (mm_rx_ass_ok_gray),
    .mm_rx_frag_gray             (mm_rx_frag_gray)
  );

  // The port copies of the configuration are reset by the port reset and by
  // the joint reset of the transmit FIFOs, which every core reset causes.
  // Receive refuses frames at their start until the port sees the core's
  // initialisation sweep done, so no frame waits in a FIFO through it.
  logic cfg_rst_n;
  logic core_init_done_q;
  logic cfg_init_done;
  logic cfg_rx_start_enable;

  arn_reset_sync u_cfg_reset_sync (
    .clk       (xgmii_clk),
    .rst_in_n  (xgmii_rst_sync_n && !(|tx_rd_in_reset)),
    .rst_out_n (cfg_rst_n)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_init_done_q <= 1'b0;
    end else begin
      core_init_done_q <= init_done;
    end
  end

  arn_mac_cfg_sync #(
    .THRESHOLD_W (THRESHOLD_W)
  ) u_cfg_sync (
    .xgmii_clk           (xgmii_clk),
    .cfg_rst_n           (cfg_rst_n),
    .core_rx_enable      (core_rx_enable),
    .core_tx_enable      (core_tx_enable),
    .core_max_len        (core_max_len),
    .core_tx_threshold   (core_tx_threshold),
    .core_preempt_enable (core_preempt_enable),
    .core_disable_verify (core_disable_verify),
    .core_add_frag_size  (core_add_frag_size),
    .core_verify_time    (core_verify_time),
    .core_verify_limit   (core_verify_limit),
    .core_init_done      (core_init_done_q),
    .cfg_rx_enable       (cfg_rx_enable),
    .cfg_tx_enable       (cfg_tx_enable),
    .cfg_max_len         (cfg_max_len),
    .cfg_tx_threshold    (cfg_tx_threshold),
    .cfg_preempt_enable  (cfg_preempt_enable),
    .cfg_disable_verify  (cfg_disable_verify),
    .cfg_add_frag_size   (cfg_add_frag_size),
    .cfg_verify_time     (cfg_verify_time),
    .cfg_verify_limit    (cfg_verify_limit),
    .cfg_init_done       (cfg_init_done)
  );

  assign cfg_rx_start_enable = cfg_rx_enable && cfg_init_done;

  // ---------------------------------------------------------------------------
  // Receive, both channels
  // ---------------------------------------------------------------------------
  arn_mac_rx u_rx (
    .xgmii_clk                   (xgmii_clk),
    .port_rst_n                  (xgmii_rst_sync_n),
    .core_clk                    (core_clk),
    .core_rst_n                  (core_rst_n),
    .xgmii_rxd                   (xgmii_rxd),
    .xgmii_rxc                   (xgmii_rxc),
    .cfg_rx_enable               (cfg_rx_start_enable),
    .cfg_max_len                 (cfg_max_len),
    .mac_fwd_valid               (mac_fwd_valid),
    .mac_fwd_word                (mac_fwd_word),
    .mac_fwd_ts                  (mac_fwd_ts),
    .fwd_mac_ready               (fwd_mac_ready),
    .tb_mac_rx_time              (tb_mac_rx_time),
    .mac_mgmt_rx_overflow        (mac_mgmt_rx_overflow),
    .rx_joint_active             (rx_joint_active),
    .decode_core_port_drops_gray (decode_core_port_drops_gray),
    .rx_tx_verify_seen           (rx_tx_verify_seen),
    .rx_tx_respond_seen          (rx_tx_respond_seen),
    .mm_rx_ass_error_gray        (mm_rx_ass_error_gray),
    .mm_rx_smd_error_gray        (mm_rx_smd_error_gray),
    .mm_rx_ass_ok_gray           (mm_rx_ass_ok_gray),
    .mm_rx_frag_gray             (mm_rx_frag_gray)
  );

  // ---------------------------------------------------------------------------
  // Transmit FIFOs and core side, index 0 express
  // ---------------------------------------------------------------------------
  logic     [1:0]              tx_fifo_wr_valid;
  logic     [1:0]              tx_fifo_wr_ready;
  logic     [1:0][TX_CW-1:0]   tx_fifo_wr_free;
  logic     [1:0][TX_CW-1:0]   tx_core_free;
  logic     [1:0]              tx_fifo_rd_valid;
  logic     [1:0]              tx_fifo_rd_ready;
  tx_word_t [1:0]              tx_fifo_rd_data;
  logic     [1:0][TX_CW-1:0]   tx_fifo_rd_level;
  logic     [1:0][FRAME_W-1:0] core_tx_frames_gray;
  logic     [1:0]              tx_core_stamp_toggle;
  logic     [1:0]              tx_core_lane4_toggle;
  logic     [1:0]              stamp_valid;
  logic     [1:0][7:0]         stamp_tag;
  timestamp_t [1:0]            stamp_time;

  for (genvar ch = 0; ch < 2; ch++) begin : g_tx_chan

    arn_async_fifo #(
      .WIDTH ($bits(tx_word_t)),
      .DEPTH (TX_DEPTH)
    ) u_tx_fifo (
      .wr_clk      (core_clk),
      .wr_rst_n    (core_rst_n),
      .wr_valid    (tx_fifo_wr_valid[ch]),
      .wr_ready    (tx_fifo_wr_ready[ch]),
      .wr_data     (edit_mac_word),
      .wr_free     (tx_fifo_wr_free[ch]),
      .wr_in_reset (tx_wr_in_reset[ch]),
      .rd_clk      (xgmii_clk),
      .rd_rst_n    (xgmii_rst_sync_n),
      .rd_valid    (tx_fifo_rd_valid[ch]),
      .rd_ready    (tx_fifo_rd_ready[ch]),
      .rd_data     (tx_fifo_rd_data[ch]),
      .rd_level    (tx_fifo_rd_level[ch]),
      .rd_in_reset (tx_rd_in_reset[ch])
    );

    arn_mac_tx_core #(
      .FIFO_DEPTH (TX_DEPTH),
      .TAG_DEPTH  (TX_TAG_DEPTH),
      .FRAME_W    (FRAME_W)
    ) u_tx_core (
      .core_clk             (core_clk),
      .joint_rst_n          (tx_core_joint_rst_n[ch]),
      .edit_mac_valid       (edit_mac_valid[ch]),
      .edit_mac_word        (edit_mac_word),
      .mac_bm_tx_free       (tx_core_free[ch]),
      .fifo_wr_valid        (tx_fifo_wr_valid[ch]),
      .fifo_wr_ready        (tx_fifo_wr_ready[ch]),
      .fifo_wr_free         (tx_fifo_wr_free[ch]),
      .fifo_wr_in_reset     (tx_wr_in_reset[ch]),
      .core_tx_frames_gray  (core_tx_frames_gray[ch]),
      .tx_core_stamp_toggle (tx_core_stamp_toggle[ch]),
      .tx_core_lane4_toggle (tx_core_lane4_toggle[ch]),
      .tb_mac_tx_time       (tb_mac_tx_time),
      .stamp_valid          (stamp_valid[ch]),
      .stamp_tag            (stamp_tag[ch]),
      .stamp_time           (stamp_time[ch]),
      .tx_joint_active      (tx_joint_active[ch])
    );

  end

  assign mac_bm_tx_free = {6'(tx_core_free[1]), 6'(tx_core_free[0])};

  arn_mac_tx_stamp #(
    .PORT  (PORT),
    .DEPTH (TX_STAMPS)
  ) u_tx_stamp (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_n),
    .stamp_valid          (stamp_valid),
    .stamp_tag            (stamp_tag),
    .stamp_time           (stamp_time),
    .mac_mgmt_tx_ts       (mac_mgmt_tx_ts),
    .mgmt_mac_tx_ts_ready (mgmt_mac_tx_ts_ready),
    .stamp_lost           (stamp_lost)
  );

  // ---------------------------------------------------------------------------
  // MAC merge control, port domain
  // ---------------------------------------------------------------------------
  logic hold_tx_hold;
  logic verify_tx_preempt_active;
  logic verify_tx_verify_pending;
  logic verify_tx_respond_pending;
  logic tx_verify_verify_taken;
  logic tx_verify_verify_sent;
  logic tx_verify_respond_taken;
  logic [2:0] verify_status;

  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_hold_sync (
    .clk   (xgmii_clk),
    .rst_n (xgmii_rst_sync_n),
    .d     (sch_mac_hold),
    .q     (hold_tx_hold)
  );

  arn_mm_tx_verify u_verify (
    .xgmii_clk                 (xgmii_clk),
    .port_rst_n                (xgmii_rst_sync_n),
    .cfg_preempt_enable        (cfg_preempt_enable),
    .cfg_disable_verify        (cfg_disable_verify),
    .cfg_verify_time           (cfg_verify_time),
    .cfg_verify_limit          (cfg_verify_limit),
    .rx_tx_verify_seen         (rx_tx_verify_seen),
    .rx_tx_respond_seen        (rx_tx_respond_seen),
    .tx_verify_verify_taken    (tx_verify_verify_taken),
    .tx_verify_verify_sent     (tx_verify_verify_sent),
    .tx_verify_respond_taken   (tx_verify_respond_taken),
    .verify_tx_verify_pending  (verify_tx_verify_pending),
    .verify_tx_respond_pending (verify_tx_respond_pending),
    .verify_tx_preempt_active  (verify_tx_preempt_active),
    .verify_status             (verify_status)
  );

  assign verify_core_status = verify_status;

  logic stop_tx_stop;

  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_stop_sync (
    .clk   (xgmii_clk),
    .rst_n (xgmii_rst_sync_n),
    .d     (bm_mac_stop),
    .q     (stop_tx_stop)
  );

  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_active_sync (
    .clk   (core_clk),
    .rst_n (core_rst_n),
    .d     (verify_tx_preempt_active),
    .q     (mac_sch_preempt_active)
  );

  // ---------------------------------------------------------------------------
  // Transmit, port domain
  // ---------------------------------------------------------------------------
  logic       tx_report_pmac_start;
  logic [3:0] tx_report_pmac_bytes;
  logic       tx_report_pmac_done;
  logic       tx_report_frag_sent;
  logic       tx_core_pmac_reserve;
  logic       tx_core_stopped;

  arn_mac_tx #(
    .FIFO_DEPTH  (TX_DEPTH),
    .FRAME_W     (FRAME_W),
    .THRESHOLD_W (THRESHOLD_W)
  ) u_tx (
    .xgmii_clk                 (xgmii_clk),
    .port_rst_n                (xgmii_rst_sync_n),
    .joint_rst_n               (tx_port_joint_rst_n),
    .fifo_rd_valid             (tx_fifo_rd_valid),
    .fifo_rd_ready             (tx_fifo_rd_ready),
    .fifo_rd_data              (tx_fifo_rd_data),
    .fifo_rd_level             (tx_fifo_rd_level),
    .core_tx_frames_gray       (core_tx_frames_gray),
    .fifo_rd_in_reset          (tx_rd_in_reset),
    .fifo_wr_in_reset          (tx_wr_in_reset),
    .cfg_tx_enable             (cfg_tx_enable),
    .cfg_tx_threshold          (cfg_tx_threshold),
    .cfg_add_frag_size         (cfg_add_frag_size),
    .verify_tx_preempt_active  (verify_tx_preempt_active),
    .verify_tx_verify_pending  (verify_tx_verify_pending),
    .verify_tx_respond_pending (verify_tx_respond_pending),
    .hold_tx_hold              (hold_tx_hold),
    .stop_tx_stop              (stop_tx_stop),
    .tx_verify_verify_taken    (tx_verify_verify_taken),
    .tx_verify_verify_sent     (tx_verify_verify_sent),
    .tx_verify_respond_taken   (tx_verify_respond_taken),
    .tx_report_pmac_start      (tx_report_pmac_start),
    .tx_report_pmac_bytes      (tx_report_pmac_bytes),
    .tx_report_pmac_done       (tx_report_pmac_done),
    .tx_report_frag_sent       (tx_report_frag_sent),
    .xgmii_txd                 (xgmii_txd),
    .xgmii_txc                 (xgmii_txc),
    .tx_core_stamp_toggle      (tx_core_stamp_toggle),
    .tx_core_lane4_toggle      (tx_core_lane4_toggle),
    .tx_core_underrun_gray     (tx_core_underrun_gray),
    .tx_core_pmac_reserve      (tx_core_pmac_reserve),
    .tx_core_stopped           (tx_core_stopped)
  );

  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b1)
  ) u_reserve_sync (
    .clk   (core_clk),
    .rst_n (core_rst_n),
    .d     (tx_core_pmac_reserve),
    .q     (mac_bm_pmac_reserve)
  );

  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_stopped_sync (
    .clk   (core_clk),
    .rst_n (core_rst_n),
    .d     (tx_core_stopped),
    .q     (mac_bm_stopped)
  );

  assign mac_bm_tx_enable = core_tx_enable;

  arn_mm_tx_report u_report (
    .xgmii_clk             (xgmii_clk),
    .port_rst_n            (xgmii_rst_sync_n),
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .joint_port_rst_n      (tx_port_joint_rst_n[1]),
    .joint_core_rst_n      (tx_core_joint_rst_n[1]),
    .fifo_wr_in_reset      (tx_wr_in_reset[1]),
    .cfg_add_frag_size     (cfg_add_frag_size),
    .tx_report_pmac_start  (tx_report_pmac_start),
    .tx_report_pmac_bytes  (tx_report_pmac_bytes),
    .tx_report_pmac_done   (tx_report_pmac_done),
    .tx_report_frag_sent   (tx_report_frag_sent),
    .mac_sch_pmac_busy     (mac_sch_pmac_busy),
    .mac_sch_pmac_sent     (mac_sch_pmac_sent),
    .mac_sch_pmac_ended    (mac_sch_pmac_ended),
    .mac_sch_add_frag_size (mac_sch_add_frag_size),
    .mac_sch_pmac_flush    (mac_sch_pmac_flush),
    .report_core_frag_gray (report_core_frag_gray)
  );

endmodule
