// =============================================================================
// arn_switch.sv : switch top level
// =============================================================================

module arn_switch
  import arn_pkg::*;
(
  input  logic                               core_clk,
  input  logic                               core_rst_n,

  // XGMII, one interface per port
  input  logic         [NUM_PORTS-1:0]       xgmii_clk,
  input  logic         [NUM_PORTS-1:0]       xgmii_rst_n,
  input  logic         [NUM_PORTS-1:0][63:0] xgmii_rxd,
  input  logic         [NUM_PORTS-1:0][ 7:0] xgmii_rxc,
  output logic         [NUM_PORTS-1:0][63:0] xgmii_txd,
  output logic         [NUM_PORTS-1:0][ 7:0] xgmii_txc,

  // AXI4-Lite configuration slave
  input  logic                        [23:0] s_axil_awaddr,
  input  logic                        [ 2:0] s_axil_awprot,
  input  logic                               s_axil_awvalid,
  output logic                               s_axil_awready,
  input  logic                        [31:0] s_axil_wdata,
  input  logic                        [ 3:0] s_axil_wstrb,
  input  logic                               s_axil_wvalid,
  output logic                               s_axil_wready,
  output logic                        [ 1:0] s_axil_bresp,
  output logic                               s_axil_bvalid,
  input  logic                               s_axil_bready,
  input  logic                        [23:0] s_axil_araddr,
  input  logic                        [ 2:0] s_axil_arprot,
  input  logic                               s_axil_arvalid,
  output logic                               s_axil_arready,
  output logic                        [31:0] s_axil_rdata,
  output logic                        [ 1:0] s_axil_rresp,
  output logic                               s_axil_rvalid,
  input  logic                               s_axil_rready,

  // CPU port, to the switch
  input  logic                        [63:0] s_axis_cpu_tdata,
  input  logic                        [ 7:0] s_axis_cpu_tkeep,
  input  logic                               s_axis_cpu_tlast,
  input  cpu_in_user_t                       s_axis_cpu_tuser,
  input  logic                               s_axis_cpu_tvalid,
  output logic                               s_axis_cpu_tready,

  // CPU port, from the switch
  output logic                        [63:0] m_axis_cpu_tdata,
  output logic                        [ 7:0] m_axis_cpu_tkeep,
  output logic                               m_axis_cpu_tlast,
  output cpu_out_user_t                      m_axis_cpu_tuser,
  output logic                               m_axis_cpu_tvalid,
  input  logic                               m_axis_cpu_tready,

  output logic                               irq
);

  // ---------------------------------------------------------------------------
  // Core reset
  // ---------------------------------------------------------------------------
  logic core_rst_sync_n;

  arn_reset_sync u_core_reset_sync (
    .clk       (core_clk),
    .rst_in_n  (core_rst_n),
    .rst_out_n (core_rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Inter-unit signals
  // ---------------------------------------------------------------------------
  // register bus
  reg_req_t                                  mgmt_tb_req;
  reg_rsp_t                                  tb_mgmt_rsp;
  reg_req_t                                  mgmt_fwd_req;
  reg_rsp_t                                  fwd_mgmt_rsp;
  reg_req_t                                  mgmt_bm_req;
  reg_rsp_t                                  bm_mgmt_rsp;
  reg_req_t                                  mgmt_qm_req;
  reg_rsp_t                                  qm_mgmt_rsp;
  reg_req_t                                  mgmt_edit_req;
  reg_rsp_t                                  edit_mgmt_rsp;
  reg_req_t                                  mgmt_psfp_req;
  reg_rsp_t                                  psfp_mgmt_rsp;
  reg_req_t                                  mgmt_frer_req;
  reg_rsp_t                                  frer_mgmt_rsp;
  reg_req_t    [NUM_PORTS-1:0]               mgmt_mac_req;
  reg_rsp_t    [NUM_PORTS-1:0]               mac_mgmt_rsp;
  reg_req_t    [NUM_PORTS-1:0]               mgmt_sch_req;
  reg_rsp_t    [NUM_PORTS-1:0]               sch_mgmt_rsp;

  // time
  ptp_time_t                                 tb_ptp_time;
  logic                                      tb_discontinuity;
  cycle_count_t                              tb_cycle_count;
  timestamp_t  [NUM_PORTS-1:0]               tb_mac_rx_time;
  timestamp_t  [NUM_PORTS-1:0]               tb_mac_tx_time;

  // receive channels
  logic        [NUM_PORTS-1:0][1:0]          mac_fwd_valid;
  chan_word_t  [NUM_PORTS-1:0][1:0]          mac_fwd_word;
  timestamp_t  [NUM_PORTS-1:0][1:0]          mac_fwd_ts;
  logic        [NUM_PORTS-1:0][1:0]          fwd_mac_ready;
  logic                                      mgmt_fwd_cpu_valid;
  chan_word_t                                mgmt_fwd_cpu_word;
  cpu_in_user_t                              mgmt_fwd_cpu_user;
  logic                                      fwd_mgmt_cpu_ready;

  // buffer writes and completion
  logic                                      fwd_bm_wr_valid;
  chan_t                                     fwd_bm_wr_chan;
  chan_word_t                                fwd_bm_wr_word;
  cell_addr_t                                bm_fwd_wr_cell;
  logic                                      bm_fwd_wr_cut;
  class_mask_t [NUM_DEST-1:0]                qm_bm_reserved_map;
  class_mask_t [NUM_DEST-1:0]                qm_bm_express_map;
  logic        [NUM_COPY_FIFOS-1:0]          qm_bm_fifo_room;

  // completion pipeline
  gate_query_t                               fwd_psfp_gate_query;
  gate_verdict_t                             psfp_fwd_gate_verdict;
  tclass_t     [NUM_DEST-1:0][7:0]           fwd_psfp_class_map;
  logic                                      fwd_psfp_rec_valid;
  frame_record_t                             fwd_psfp_rec;
  logic                                      psfp_bm_rec_valid;
  frame_record_t                             psfp_bm_rec;
  logic                                      bm_frer_frame_valid;
  frame_record_t                             bm_frer_frame;
  logic                                      frer_bm_refund_valid;
  frame_record_t                             frer_bm_refund;
  logic                                      frer_qm_frame_valid;
  frame_record_t                             frer_qm_frame;

  // MAC merge sublayer and port schedulers
  logic        [NUM_PORTS-1:0]               sch_mac_hold;
  logic        [NUM_PORTS-1:0]               mac_sch_preempt_active;
  logic        [NUM_PORTS-1:0]               mac_sch_pmac_busy;
  logic        [NUM_PORTS-1:0]               mac_bm_pmac_reserve;
  logic        [NUM_PORTS-1:0]               bm_mac_stop;
  logic        [NUM_PORTS-1:0]               mac_bm_stopped;
  logic        [NUM_PORTS-1:0]               mac_bm_tx_enable;
  frame_len_t  [NUM_PORTS-1:0]               mac_sch_pmac_sent;
  pmac_ended_t [NUM_PORTS-1:0]               mac_sch_pmac_ended;
  logic        [NUM_PORTS-1:0][1:0]          mac_sch_add_frag_size;
  logic        [NUM_PORTS-1:0]               mac_sch_pmac_flush;

  // queues and egress
  logic        [NUM_DEST-1:0][NUM_CLASSES-1:0] qm_sch_head_valid;
  // The CPU port's row is unused, because its dequeue is strict priority on
  // head_valid alone.
  /* verilator lint_off UNUSEDSIGNAL */
  frame_len_t  [NUM_DEST-1:0][NUM_CLASSES-1:0] qm_sch_head_len;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NUM_DEST-1:0]                  sch_qm_deq_valid;
  tclass_t     [NUM_DEST-1:0]                  sch_qm_deq_class;
  logic        [NUM_DEST-1:0]                  sch_qm_deq_pmac;
  logic        [NUM_DEST-1:0]                  sch_qm_deq_discard;
  logic        [NUM_DEST-1:0]                  qm_sch_deq_ready;
  class_mask_t [NUM_DEST-1:0]                  sch_qm_pmac_mask;
  logic                                        qm_bm_job_valid;
  egress_job_t                                 qm_bm_job;
  logic        [NUM_CHANNELS-1:0]              bm_sch_job_done;
  logic                                        qm_mgmt_cpu_meta_valid;
  cpu_meta_t                                   qm_mgmt_cpu_meta;

  logic                                        bm_edit_valid;
  egress_word_t                                bm_edit_word;
  logic        [NUM_CHANNELS-1:0][5:0]         tx_free;
  logic        [NUM_CHANNELS-1:0]              edit_bm_tx_write;
  logic        [NUM_PORTS-1:0][1:0]            edit_mac_valid;
  logic                                        edit_mgmt_cpu_valid;
  tx_word_t                                    edit_tx_word;

  // status and statistics
  logic                                        bm_init_done;
  logic                                        qm_init_done;
  logic                                        fwd_init_done;
  logic                                        frer_init_done;
  logic                                        core_init_done;
  tx_ts_t      [NUM_PORTS-1:0]                 mac_mgmt_tx_ts;
  logic        [NUM_PORTS-1:0]                 mgmt_mac_tx_ts_ready;
  logic        [NUM_PORTS-1:0]                 mac_mgmt_rx_overflow;
  class_mask_t [NUM_PORTS-1:0]                 sch_mgmt_sdu_drop;
  stream_stat_t                                psfp_mgmt_stream_stat;
  frer_stat_t                                  frer_mgmt_stat;
  rx_stat_t                                    fwd_psfp_rx_stat;
  rx_stat_t                                    psfp_mgmt_rx_stat;
  queue_drop_stat_t                            bm_mgmt_drop_stat;
  tx_stat_t                                    edit_mgmt_tx_stat;

  assign core_init_done = bm_init_done && qm_init_done && fwd_init_done && frer_init_done;

  // ---------------------------------------------------------------------------
  // Port MACs and their schedulers
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    arn_port_mac #(
      .PORT (p)
    ) u_port_mac (
      .xgmii_clk              (xgmii_clk[p]),
      .xgmii_rst_n            (xgmii_rst_n[p]),
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_sync_n),
      .init_done              (core_init_done),
      .xgmii_rxd              (xgmii_rxd[p]),
      .xgmii_rxc              (xgmii_rxc[p]),
      .xgmii_txd              (xgmii_txd[p]),
      .xgmii_txc              (xgmii_txc[p]),
      .mac_fwd_valid          (mac_fwd_valid[p]),
      .mac_fwd_word           (mac_fwd_word[p]),
      .mac_fwd_ts             (mac_fwd_ts[p]),
      .fwd_mac_ready          (fwd_mac_ready[p]),
      .edit_mac_valid         (edit_mac_valid[p]),
      .edit_mac_word          (edit_tx_word),
      .mac_bm_tx_free         (tx_free[2*p+1 -: 2]),
      .tb_mac_rx_time         (tb_mac_rx_time[p]),
      .tb_mac_tx_time         (tb_mac_tx_time[p]),
      .mac_mgmt_tx_ts         (mac_mgmt_tx_ts[p]),
      .mgmt_mac_tx_ts_ready   (mgmt_mac_tx_ts_ready[p]),
      .mac_mgmt_rx_overflow   (mac_mgmt_rx_overflow[p]),
      .sch_mac_hold           (sch_mac_hold[p]),
      .mac_sch_preempt_active (mac_sch_preempt_active[p]),
      .mac_sch_pmac_busy      (mac_sch_pmac_busy[p]),
      .mac_sch_pmac_sent      (mac_sch_pmac_sent[p]),
      .mac_sch_pmac_ended     (mac_sch_pmac_ended[p]),
      .mac_sch_add_frag_size  (mac_sch_add_frag_size[p]),
      .mac_sch_pmac_flush     (mac_sch_pmac_flush[p]),
      .mac_bm_pmac_reserve    (mac_bm_pmac_reserve[p]),
      .bm_mac_stop            (bm_mac_stop[p]),
      .mac_bm_stopped         (mac_bm_stopped[p]),
      .mac_bm_tx_enable       (mac_bm_tx_enable[p]),
      .mgmt_mac_req           (mgmt_mac_req[p]),
      .mac_mgmt_rsp           (mac_mgmt_rsp[p])
    );

    arn_egress_scheduler #(
      .PORT (p)
    ) u_egress_scheduler (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_sync_n),
      .qm_sch_head_valid      (qm_sch_head_valid[p]),
      .qm_sch_head_len        (qm_sch_head_len[p]),
      .sch_qm_deq_valid       (sch_qm_deq_valid[p]),
      .sch_qm_deq_class       (sch_qm_deq_class[p]),
      .sch_qm_deq_pmac        (sch_qm_deq_pmac[p]),
      .sch_qm_deq_discard     (sch_qm_deq_discard[p]),
      .qm_sch_deq_ready       (qm_sch_deq_ready[p]),
      .sch_qm_pmac_mask       (sch_qm_pmac_mask[p]),
      .bm_sch_job_done        (bm_sch_job_done[2*p+1 -: 2]),
      .tb_ptp_time            (tb_ptp_time),
      .tb_discontinuity       (tb_discontinuity),
      .tb_cycle_count         (tb_cycle_count),
      .mac_sch_preempt_active (mac_sch_preempt_active[p]),
      .mac_sch_pmac_busy      (mac_sch_pmac_busy[p]),
      .mac_sch_pmac_sent      (mac_sch_pmac_sent[p]),
      .mac_sch_pmac_ended     (mac_sch_pmac_ended[p]),
      .mac_sch_add_frag_size  (mac_sch_add_frag_size[p]),
      .mac_sch_pmac_flush     (mac_sch_pmac_flush[p]),
      .sch_mac_hold           (sch_mac_hold[p]),
      .sch_mgmt_sdu_drop      (sch_mgmt_sdu_drop[p]),
      .mgmt_sch_req           (mgmt_sch_req[p]),
      .sch_mgmt_rsp           (sch_mgmt_rsp[p])
    );

  end

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  arn_time_base u_time_base (
    .core_clk         (core_clk),
    .core_rst_n       (core_rst_sync_n),
    .tb_ptp_time      (tb_ptp_time),
    .tb_discontinuity (tb_discontinuity),
    .tb_cycle_count   (tb_cycle_count),
    .tb_mac_rx_time   (tb_mac_rx_time),
    .tb_mac_tx_time   (tb_mac_tx_time),
    .mgmt_tb_req      (mgmt_tb_req),
    .tb_mgmt_rsp      (tb_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  arn_forward u_forward (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_sync_n),
    .fwd_init_done         (fwd_init_done),
    .init_done             (core_init_done),
    .mac_fwd_valid         (mac_fwd_valid),
    .mac_fwd_word          (mac_fwd_word),
    .mac_fwd_ts            (mac_fwd_ts),
    .fwd_mac_ready         (fwd_mac_ready),
    .mgmt_fwd_cpu_valid    (mgmt_fwd_cpu_valid),
    .mgmt_fwd_cpu_word     (mgmt_fwd_cpu_word),
    .mgmt_fwd_cpu_user     (mgmt_fwd_cpu_user),
    .fwd_mgmt_cpu_ready    (fwd_mgmt_cpu_ready),
    .tb_ptp_time           (tb_ptp_time),
    .tb_cycle_count        (tb_cycle_count),
    .fwd_bm_wr_valid       (fwd_bm_wr_valid),
    .fwd_bm_wr_chan        (fwd_bm_wr_chan),
    .fwd_bm_wr_word        (fwd_bm_wr_word),
    .bm_fwd_wr_cell        (bm_fwd_wr_cell),
    .bm_fwd_wr_cut         (bm_fwd_wr_cut),
    .fwd_psfp_rec_valid    (fwd_psfp_rec_valid),
    .fwd_psfp_rec          (fwd_psfp_rec),
    .fwd_psfp_gate_query   (fwd_psfp_gate_query),
    .psfp_fwd_gate_verdict (psfp_fwd_gate_verdict),
    .fwd_psfp_class_map    (fwd_psfp_class_map),
    .fwd_psfp_rx_stat      (fwd_psfp_rx_stat),
    .mgmt_fwd_req          (mgmt_fwd_req),
    .fwd_mgmt_rsp          (fwd_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Stream filtering and policing
  // ---------------------------------------------------------------------------
  arn_psfp u_psfp (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_sync_n),
    .tb_ptp_time           (tb_ptp_time),
    .tb_discontinuity      (tb_discontinuity),
    .tb_cycle_count        (tb_cycle_count),
    .fwd_psfp_gate_query   (fwd_psfp_gate_query),
    .psfp_fwd_gate_verdict (psfp_fwd_gate_verdict),
    .fwd_psfp_class_map    (fwd_psfp_class_map),
    .fwd_psfp_rec_valid    (fwd_psfp_rec_valid),
    .fwd_psfp_rec          (fwd_psfp_rec),
    .psfp_bm_rec_valid     (psfp_bm_rec_valid),
    .psfp_bm_rec           (psfp_bm_rec),
    .fwd_psfp_rx_stat      (fwd_psfp_rx_stat),
    .psfp_mgmt_rx_stat     (psfp_mgmt_rx_stat),
    .psfp_mgmt_stream_stat (psfp_mgmt_stream_stat),
    .mgmt_psfp_req         (mgmt_psfp_req),
    .psfp_mgmt_rsp         (psfp_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Buffer manager
  // ---------------------------------------------------------------------------
  arn_buffer_manager u_buffer_manager (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_sync_n),
    .bm_init_done         (bm_init_done),
    .fwd_bm_wr_valid      (fwd_bm_wr_valid),
    .fwd_bm_wr_chan       (fwd_bm_wr_chan),
    .fwd_bm_wr_word       (fwd_bm_wr_word),
    .bm_fwd_wr_cell       (bm_fwd_wr_cell),
    .bm_fwd_wr_cut        (bm_fwd_wr_cut),
    .psfp_bm_rec_valid    (psfp_bm_rec_valid),
    .psfp_bm_rec          (psfp_bm_rec),
    .bm_frer_frame_valid  (bm_frer_frame_valid),
    .bm_frer_frame        (bm_frer_frame),
    .frer_bm_refund_valid (frer_bm_refund_valid),
    .frer_bm_refund       (frer_bm_refund),
    .qm_bm_reserved_map   (qm_bm_reserved_map),
    .qm_bm_express_map    (qm_bm_express_map),
    .qm_bm_fifo_room      (qm_bm_fifo_room),
    .bm_mgmt_drop_stat    (bm_mgmt_drop_stat),
    .qm_bm_job_valid      (qm_bm_job_valid),
    .qm_bm_job            (qm_bm_job),
    .bm_sch_job_done      (bm_sch_job_done),
    .tx_free              (tx_free),
    .mac_bm_pmac_busy     (mac_sch_pmac_busy),
    .mac_bm_pmac_reserve  (mac_bm_pmac_reserve),
    .sch_bm_hold          (sch_mac_hold),
    .mac_bm_tx_enable     (mac_bm_tx_enable),
    .mac_bm_preempt_active (mac_sch_preempt_active),
    .mac_bm_stopped       (mac_bm_stopped),
    .bm_mac_stop          (bm_mac_stop),
    .edit_bm_tx_write     (edit_bm_tx_write),
    .bm_edit_valid        (bm_edit_valid),
    .bm_edit_word         (bm_edit_word),
    .mgmt_bm_req          (mgmt_bm_req),
    .bm_mgmt_rsp          (bm_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // FRER
  // ---------------------------------------------------------------------------
  arn_frer u_frer (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_sync_n),
    .frer_init_done       (frer_init_done),
    .tb_cycle_count       (tb_cycle_count),
    .psfp_bm_rec_valid    (psfp_bm_rec_valid),
    .psfp_bm_rec          (psfp_bm_rec),
    .bm_frer_frame_valid  (bm_frer_frame_valid),
    .bm_frer_frame        (bm_frer_frame),
    .frer_qm_frame_valid  (frer_qm_frame_valid),
    .frer_qm_frame        (frer_qm_frame),
    .frer_bm_refund_valid (frer_bm_refund_valid),
    .frer_bm_refund       (frer_bm_refund),
    .frer_mgmt_stat       (frer_mgmt_stat),
    .mgmt_frer_req        (mgmt_frer_req),
    .frer_mgmt_rsp        (frer_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Queue manager
  // ---------------------------------------------------------------------------
  arn_queue_manager u_queue_manager (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_sync_n),
    .qm_init_done           (qm_init_done),
    .frer_qm_frame_valid    (frer_qm_frame_valid),
    .frer_qm_frame          (frer_qm_frame),
    .qm_bm_reserved_map     (qm_bm_reserved_map),
    .qm_bm_express_map      (qm_bm_express_map),
    .qm_bm_fifo_room        (qm_bm_fifo_room),
    .qm_sch_head_valid      (qm_sch_head_valid),
    .qm_sch_head_len        (qm_sch_head_len),
    .sch_qm_deq_valid       (sch_qm_deq_valid),
    .sch_qm_deq_class       (sch_qm_deq_class),
    .sch_qm_deq_pmac        (sch_qm_deq_pmac),
    .sch_qm_deq_discard     (sch_qm_deq_discard),
    .qm_sch_deq_ready       (qm_sch_deq_ready),
    .sch_qm_pmac_mask       (sch_qm_pmac_mask),
    .qm_bm_job_valid        (qm_bm_job_valid),
    .qm_bm_job              (qm_bm_job),
    .qm_mgmt_cpu_meta_valid (qm_mgmt_cpu_meta_valid),
    .qm_mgmt_cpu_meta       (qm_mgmt_cpu_meta),
    .mgmt_qm_req            (mgmt_qm_req),
    .qm_mgmt_rsp            (qm_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Egress editor
  // ---------------------------------------------------------------------------
  arn_egress_editor u_egress_editor (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_sync_n),
    .bm_edit_valid       (bm_edit_valid),
    .bm_edit_word        (bm_edit_word),
    .edit_mac_valid      (edit_mac_valid),
    .edit_mgmt_cpu_valid (edit_mgmt_cpu_valid),
    .edit_tx_word        (edit_tx_word),
    .edit_bm_tx_write    (edit_bm_tx_write),
    .edit_mgmt_tx_stat   (edit_mgmt_tx_stat),
    .mgmt_edit_req       (mgmt_edit_req),
    .edit_mgmt_rsp       (edit_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Management, statistics and CPU port
  // ---------------------------------------------------------------------------
  arn_mgmt u_mgmt (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_sync_n),
    .init_done              (core_init_done),
    .s_axil_awaddr          (s_axil_awaddr),
    .s_axil_awprot          (s_axil_awprot),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_wdata           (s_axil_wdata),
    .s_axil_wstrb           (s_axil_wstrb),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_araddr          (s_axil_araddr),
    .s_axil_arprot          (s_axil_arprot),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axis_cpu_tdata       (s_axis_cpu_tdata),
    .s_axis_cpu_tkeep       (s_axis_cpu_tkeep),
    .s_axis_cpu_tlast       (s_axis_cpu_tlast),
    .s_axis_cpu_tuser       (s_axis_cpu_tuser),
    .s_axis_cpu_tvalid      (s_axis_cpu_tvalid),
    .s_axis_cpu_tready      (s_axis_cpu_tready),
    .m_axis_cpu_tdata       (m_axis_cpu_tdata),
    .m_axis_cpu_tkeep       (m_axis_cpu_tkeep),
    .m_axis_cpu_tlast       (m_axis_cpu_tlast),
    .m_axis_cpu_tuser       (m_axis_cpu_tuser),
    .m_axis_cpu_tvalid      (m_axis_cpu_tvalid),
    .m_axis_cpu_tready      (m_axis_cpu_tready),
    .irq                    (irq),
    .mgmt_tb_req            (mgmt_tb_req),
    .tb_mgmt_rsp            (tb_mgmt_rsp),
    .mgmt_fwd_req           (mgmt_fwd_req),
    .fwd_mgmt_rsp           (fwd_mgmt_rsp),
    .mgmt_bm_req            (mgmt_bm_req),
    .bm_mgmt_rsp            (bm_mgmt_rsp),
    .mgmt_qm_req            (mgmt_qm_req),
    .qm_mgmt_rsp            (qm_mgmt_rsp),
    .mgmt_edit_req          (mgmt_edit_req),
    .edit_mgmt_rsp          (edit_mgmt_rsp),
    .mgmt_psfp_req          (mgmt_psfp_req),
    .psfp_mgmt_rsp          (psfp_mgmt_rsp),
    .mgmt_frer_req          (mgmt_frer_req),
    .frer_mgmt_rsp          (frer_mgmt_rsp),
    .mgmt_mac_req           (mgmt_mac_req),
    .mac_mgmt_rsp           (mac_mgmt_rsp),
    .mgmt_sch_req           (mgmt_sch_req),
    .sch_mgmt_rsp           (sch_mgmt_rsp),
    .mgmt_fwd_cpu_valid     (mgmt_fwd_cpu_valid),
    .mgmt_fwd_cpu_word      (mgmt_fwd_cpu_word),
    .mgmt_fwd_cpu_user      (mgmt_fwd_cpu_user),
    .fwd_mgmt_cpu_ready     (fwd_mgmt_cpu_ready),
    .edit_mgmt_cpu_valid    (edit_mgmt_cpu_valid),
    .edit_tx_word           (edit_tx_word),
    .mgmt_bm_cpu_free       (tx_free[CPU_CHANNEL]),
    .qm_cpu_head_valid      (qm_sch_head_valid[CPU_PORT]),
    .mgmt_qm_deq_valid      (sch_qm_deq_valid[CPU_PORT]),
    .mgmt_qm_deq_class      (sch_qm_deq_class[CPU_PORT]),
    .qm_mgmt_deq_ready      (qm_sch_deq_ready[CPU_PORT]),
    .bm_mgmt_job_done       (bm_sch_job_done[CPU_CHANNEL]),
    .qm_mgmt_cpu_meta_valid (qm_mgmt_cpu_meta_valid),
    .qm_mgmt_cpu_meta       (qm_mgmt_cpu_meta),
    .mac_mgmt_tx_ts         (mac_mgmt_tx_ts),
    .mgmt_mac_tx_ts_ready   (mgmt_mac_tx_ts_ready),
    .mac_mgmt_rx_overflow   (mac_mgmt_rx_overflow),
    .sch_mgmt_sdu_drop      (sch_mgmt_sdu_drop),
    .psfp_mgmt_stream_stat  (psfp_mgmt_stream_stat),
    .frer_mgmt_stat         (frer_mgmt_stat),
    .psfp_mgmt_rx_stat      (psfp_mgmt_rx_stat),
    .bm_mgmt_drop_stat      (bm_mgmt_drop_stat),
    .edit_mgmt_tx_stat      (edit_mgmt_tx_stat)
  );

  // CPU queues are dequeued whole, on the CPU channel only
  assign sch_qm_deq_pmac[CPU_PORT]    = 1'b0;
  assign sch_qm_deq_discard[CPU_PORT] = 1'b0;
  assign sch_qm_pmac_mask[CPU_PORT]   = '0;

endmodule
