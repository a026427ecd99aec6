// =============================================================================
// arn_forward.sv : ingress arbitration, lookup and frame completion
// =============================================================================

module arn_forward
  import arn_pkg::*;
  import arn_fwd_pkg::*;
  import arn_stream_pkg::*;
(
  input  logic                               core_clk,
  input  logic                               core_rst_n,
  output logic                               fwd_init_done,
  input  logic                               init_done,

  // receive channels
  input  logic         [NUM_PORTS-1:0][1:0]  mac_fwd_valid,
  input  chan_word_t   [NUM_PORTS-1:0][1:0]  mac_fwd_word,
  input  timestamp_t   [NUM_PORTS-1:0][1:0]  mac_fwd_ts,
  output logic         [NUM_PORTS-1:0][1:0]  fwd_mac_ready,
  input  logic                               mgmt_fwd_cpu_valid,
  input  chan_word_t                         mgmt_fwd_cpu_word,
  input  cpu_in_user_t                       mgmt_fwd_cpu_user,
  output logic                               fwd_mgmt_cpu_ready,

  // time
  input  ptp_time_t                          tb_ptp_time,
  // The aging sweep keeps its own pacing timer, so the cycle count is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input  cycle_count_t                       tb_cycle_count,
  /* verilator lint_on UNUSEDSIGNAL */

  // buffer writes and frame records
  output logic                               fwd_bm_wr_valid,
  output chan_t                              fwd_bm_wr_chan,
  output chan_word_t                         fwd_bm_wr_word,
  input  cell_addr_t                         bm_fwd_wr_cell,
  input  logic                               bm_fwd_wr_cut,
  output logic                               fwd_psfp_rec_valid,
  output frame_record_t                      fwd_psfp_rec,

  // stream gate verdict at lookup, class tables for the IPV
  output gate_query_t                        fwd_psfp_gate_query,
  input  gate_verdict_t                      psfp_fwd_gate_verdict,
  output tclass_t      [NUM_DEST-1:0][7:0]   fwd_psfp_class_map,

  // statistics and registers
  output rx_stat_t                           fwd_psfp_rx_stat,
  input  reg_req_t                           mgmt_fwd_req,
  output reg_rsp_t                           fwd_mgmt_rsp
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  port_cfg_t   [NUM_DEST-1:0] regs_port_cfg;
  trap_cfg_t                  regs_trap_cfg;
  logic        [23:0]         regs_age_period;

  logic                       vlan_init_done;
  logic                       fdb_init_done;
  logic                       fdb_arb_hold;

  logic                       arb_valid_s1;
  chan_t                      arb_chan_s1;
  chan_word_t                 arb_word_s1;
  timestamp_t                 arb_ts_s1;
  cpu_in_user_t               arb_user_s1;

  logic                       prs_valid_s2;
  pipe_word_t                 prs_word_s2;
  parse_t                     prs_parse_s2;
  logic                       prs_lookup_s2;

  logic                       lkp_valid_s3;
  logic                       lkp_valid_s4;
  logic                       lkp_valid_s5;
  logic                       lkp_valid_s6;
  logic                       lkp_valid_s7;
  pipe_word_t                 lkp_word_s3;
  pipe_word_t                 lkp_word_s4;
  pipe_word_t                 lkp_word_s5;
  pipe_word_t                 lkp_word_s6;
  pipe_word_t                 lkp_word_s7;
  parse_t                     lkp_parse_s3;
  parse_t                     lkp_parse_s4;
  parse_t                     lkp_parse_s5;
  cell_addr_t                 lkp_head_s3;
  cell_addr_t                 lkp_head_s4;
  cell_addr_t                 lkp_head_s5;
  cell_addr_t                 lkp_head_s6;
  cell_addr_t                 lkp_head_s7;
  logic                       lkp_cut_s3;
  logic                       lkp_cut_s4;
  logic                       lkp_cut_s5;
  logic                       lkp_cut_s6;
  logic                       lkp_cut_s7;
  vlan_entry_t                vlan_lkp_entry_s3;
  vlan_entry_t                lkp_vlan_s4;
  vlan_entry_t                lkp_vlan_s5;
  fwd_result_t                lkp_result_s5;
  fwd_result_t                lkp_result_s6;
  fwd_result_t                lkp_result_s7;

  logic                       sid_init_done;
  logic                       sf_init_done;
  logic                       prs_sid_valid_s2;
  logic                       sid_lkp_hit_s4;
  stream_handle_t             sid_lkp_handle_s4;
  logic                       sid_lkp_bank_s4;
  logic                       lkp_sf_read_s4;
  logic                       lkp_sid_hit_s5;
  stream_handle_t             lkp_sid_handle_s5;
  stream_filter_t             sf_lkp_filter_s5;
  stream_result_t             lkp_stream_s5;
  stream_result_t             lkp_stream_s6;
  stream_result_t             lkp_stream_s7;
  stream_result_t             lkp_stream_merged_s7;

  logic                       regs_stream_commit;
  logic                       sid_bank;
  logic                       sid_copy_busy;
  logic                       sf_copy_busy;
  logic                       regs_sid_cmd_valid;
  sid_cmd_t                   regs_sid_cmd;
  fdb_key_t                   regs_sid_key;
  stream_handle_t             regs_sid_handle;
  logic                       sid_regs_busy;
  logic                       sid_regs_done;
  logic                       sid_regs_found;
  logic                       sid_regs_full;
  stream_handle_t             sid_regs_handle;
  sid_index_t                 sid_regs_index;
  logic                       sid_refused;
  logic                       regs_sf_cmd_valid;
  logic                       regs_sf_cmd_write;
  stream_handle_t             regs_sf_index;
  stream_filter_t             regs_sf_wdata;
  logic                       sf_regs_busy;
  logic                       sf_regs_done;
  stream_filter_t             sf_regs_rdata;

  logic                       fdb_lkp_da_hit_s5;
  port_t                      fdb_lkp_da_port_s5;
  logic                       fdb_lkp_sa_hit_s5;
  logic                       fdb_lkp_sa_static_s5;
  logic                       fdb_lkp_sa_age_s5;
  port_t                      fdb_lkp_sa_port_s5;

  logic                       cmp_fdb_learn_valid;
  learn_req_t                 cmp_fdb_learn;
  logic                       cmp_vlan_drop;

  logic                       regs_vlan_cmd_valid;
  logic                       regs_vlan_cmd_write;
  vid_t                       regs_vlan_index;
  vlan_entry_t                regs_vlan_wdata;
  logic                       vlan_regs_busy;
  logic                       vlan_regs_done;
  vlan_entry_t                vlan_regs_rdata;

  logic                       regs_fdb_cmd_valid;
  fdb_cmd_t                   regs_fdb_cmd;
  fdb_key_t                   regs_fdb_key;
  port_t                      regs_fdb_port;
  logic                       regs_fdb_static;
  fdb_index_t                 regs_fdb_index;
  logic                       fdb_regs_busy;
  logic                       fdb_regs_done;
  logic                       fdb_regs_found;
  logic                       fdb_regs_full;
  fdb_entry_t                 fdb_regs_entry;
  fdb_index_t                 fdb_regs_index;
  logic                       fdb_learn_full;
  logic                       fdb_learn_overflow;

  assign fwd_init_done = vlan_init_done && fdb_init_done && sid_init_done && sf_init_done;

  // The core-wide done flag crosses the die, so it is registered before it
  // gates the channel ready signals.
  logic init_done_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress arbiter, S0 to S1
  // ---------------------------------------------------------------------------
  arn_ingress_arbiter u_ingress_arbiter (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .init_done          (init_done_q),
    .fdb_arb_hold       (fdb_arb_hold),
    .mac_fwd_valid      (mac_fwd_valid),
    .mac_fwd_word       (mac_fwd_word),
    .mac_fwd_ts         (mac_fwd_ts),
    .fwd_mac_ready      (fwd_mac_ready),
    .mgmt_fwd_cpu_valid (mgmt_fwd_cpu_valid),
    .mgmt_fwd_cpu_word  (mgmt_fwd_cpu_word),
    .mgmt_fwd_cpu_user  (mgmt_fwd_cpu_user),
    .fwd_mgmt_cpu_ready (fwd_mgmt_cpu_ready),
    .tb_ptp_time        (tb_ptp_time),
    .arb_valid_s1       (arb_valid_s1),
    .arb_chan_s1        (arb_chan_s1),
    .arb_word_s1        (arb_word_s1),
    .arb_ts_s1          (arb_ts_s1),
    .arb_user_s1        (arb_user_s1)
  );

  assign fwd_bm_wr_valid = arb_valid_s1;
  assign fwd_bm_wr_chan  = arb_chan_s1;
  assign fwd_bm_wr_word  = arb_word_s1;

  // ---------------------------------------------------------------------------
  // Parser, S1 to S2
  // ---------------------------------------------------------------------------
  arn_parser u_parser (
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .arb_valid_s1  (arb_valid_s1),
    .arb_chan_s1   (arb_chan_s1),
    .arb_word_s1   (arb_word_s1),
    .arb_ts_s1     (arb_ts_s1),
    .arb_user_s1   (arb_user_s1),
    .regs_port_cfg (regs_port_cfg),
    .regs_trap_cfg (regs_trap_cfg),
    .prs_valid_s2  (prs_valid_s2),
    .prs_word_s2   (prs_word_s2),
    .prs_parse_s2  (prs_parse_s2)
  );

  assign prs_lookup_s2 = prs_valid_s2 && prs_word_s2.start;

  // ---------------------------------------------------------------------------
  // Tables, read from S2
  // ---------------------------------------------------------------------------
  arn_vlan_table u_vlan_table (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_n),
    .vlan_init_done      (vlan_init_done),
    .prs_vlan_read_s2    (prs_lookup_s2),
    .prs_vlan_vid_s2     (prs_parse_s2.vid),
    .vlan_lkp_entry_s3   (vlan_lkp_entry_s3),
    .regs_vlan_cmd_valid (regs_vlan_cmd_valid),
    .regs_vlan_cmd_write (regs_vlan_cmd_write),
    .regs_vlan_index     (regs_vlan_index),
    .regs_vlan_wdata     (regs_vlan_wdata),
    .vlan_regs_busy      (vlan_regs_busy),
    .vlan_regs_done      (vlan_regs_done),
    .vlan_regs_rdata     (vlan_regs_rdata)
  );

  arn_fdb u_fdb (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_n),
    .fdb_init_done        (fdb_init_done),
    .prs_fdb_valid_s2     (prs_lookup_s2),
    .prs_fdb_vid_s2       (prs_parse_s2.vid),
    .prs_fdb_da_s2        (prs_parse_s2.da),
    .prs_fdb_sa_s2        (prs_parse_s2.sa),
    .fdb_lkp_da_hit_s5    (fdb_lkp_da_hit_s5),
    .fdb_lkp_da_port_s5   (fdb_lkp_da_port_s5),
    .fdb_lkp_sa_hit_s5    (fdb_lkp_sa_hit_s5),
    .fdb_lkp_sa_static_s5 (fdb_lkp_sa_static_s5),
    .fdb_lkp_sa_age_s5    (fdb_lkp_sa_age_s5),
    .fdb_lkp_sa_port_s5   (fdb_lkp_sa_port_s5),
    .cmp_fdb_learn_valid  (cmp_fdb_learn_valid),
    .cmp_fdb_learn        (cmp_fdb_learn),
    .regs_age_period      (regs_age_period),
    .regs_fdb_cmd_valid   (regs_fdb_cmd_valid),
    .regs_fdb_cmd         (regs_fdb_cmd),
    .regs_fdb_key         (regs_fdb_key),
    .regs_fdb_port        (regs_fdb_port),
    .regs_fdb_static      (regs_fdb_static),
    .regs_fdb_index       (regs_fdb_index),
    .fdb_regs_busy        (fdb_regs_busy),
    .fdb_regs_done        (fdb_regs_done),
    .fdb_regs_found       (fdb_regs_found),
    .fdb_regs_full        (fdb_regs_full),
    .fdb_regs_entry       (fdb_regs_entry),
    .fdb_regs_index       (fdb_regs_index),
    .fdb_learn_full       (fdb_learn_full),
    .fdb_learn_overflow   (fdb_learn_overflow),
    .fdb_arb_hold         (fdb_arb_hold)
  );

  // Directed CPU sends bypass stream identification.
  assign prs_sid_valid_s2 = prs_lookup_s2 && !prs_parse_s2.directed;

  arn_stream_id u_stream_id (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .sid_init_done      (sid_init_done),
    .prs_sid_valid_s2   (prs_sid_valid_s2),
    .prs_sid_key_s2     ('{vid: prs_parse_s2.vid, mac: prs_parse_s2.da}),
    .sid_lkp_hit_s4     (sid_lkp_hit_s4),
    .sid_lkp_handle_s4  (sid_lkp_handle_s4),
    .sid_lkp_bank_s4    (sid_lkp_bank_s4),
    .regs_stream_commit (regs_stream_commit),
    .sid_bank           (sid_bank),
    .sid_copy_busy      (sid_copy_busy),
    .regs_sid_cmd_valid (regs_sid_cmd_valid),
    .regs_sid_cmd       (regs_sid_cmd),
    .regs_sid_key       (regs_sid_key),
    .regs_sid_handle    (regs_sid_handle),
    .sid_regs_busy      (sid_regs_busy),
    .sid_regs_done      (sid_regs_done),
    .sid_regs_found     (sid_regs_found),
    .sid_regs_full      (sid_regs_full),
    .sid_regs_handle    (sid_regs_handle),
    .sid_regs_index     (sid_regs_index),
    .sid_refused        (sid_refused)
  );

  assign lkp_sf_read_s4 = lkp_valid_s4 && lkp_word_s4.start && sid_lkp_hit_s4;

  arn_stream_filter u_stream_filter (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .sf_init_done       (sf_init_done),
    .lkp_sf_read_s4     (lkp_sf_read_s4),
    .lkp_sf_bank_s4     (sid_lkp_bank_s4),
    .lkp_sf_handle_s4   (sid_lkp_handle_s4),
    .sf_lkp_filter_s5   (sf_lkp_filter_s5),
    .regs_stream_commit (regs_stream_commit),
    .sid_bank           (sid_bank),
    .sf_copy_busy       (sf_copy_busy),
    .regs_sf_cmd_valid  (regs_sf_cmd_valid),
    .regs_sf_cmd_write  (regs_sf_cmd_write),
    .regs_sf_index      (regs_sf_index),
    .regs_sf_wdata      (regs_sf_wdata),
    .sf_regs_busy       (sf_regs_busy),
    .sf_regs_done       (sf_regs_done),
    .sf_regs_rdata      (sf_regs_rdata)
  );

  // ---------------------------------------------------------------------------
  // Word pipeline, S2 to S7
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lkp_valid_s3 <= 1'b0;
      lkp_valid_s4 <= 1'b0;
      lkp_valid_s5 <= 1'b0;
      lkp_valid_s6 <= 1'b0;
      lkp_valid_s7 <= 1'b0;
      lkp_sid_hit_s5 <= 1'b0;
    end else begin
      lkp_valid_s3 <= prs_valid_s2;
      lkp_valid_s4 <= lkp_valid_s3;
      lkp_valid_s5 <= lkp_valid_s4;
      lkp_valid_s6 <= lkp_valid_s5;
      lkp_valid_s7 <= lkp_valid_s6;
      if (lkp_valid_s4 && lkp_word_s4.start) begin
        lkp_sid_hit_s5 <= sid_lkp_hit_s4;
      end
    end
  end

  // The head cell of the write issued at S1 returns at S2.
  always_ff @(posedge core_clk) begin
    if (prs_valid_s2) begin
      lkp_word_s3 <= prs_word_s2;
      lkp_cut_s3  <= bm_fwd_wr_cut;
    end
    if (prs_lookup_s2) begin
      lkp_parse_s3 <= prs_parse_s2;
      lkp_head_s3  <= bm_fwd_wr_cell;
    end
    if (lkp_valid_s3) begin
      lkp_word_s4 <= lkp_word_s3;
      lkp_cut_s4  <= lkp_cut_s3;
    end
    if (lkp_valid_s3 && lkp_word_s3.start) begin
      lkp_parse_s4 <= lkp_parse_s3;
      lkp_head_s4  <= lkp_head_s3;
      lkp_vlan_s4  <= vlan_lkp_entry_s3;
    end
    if (lkp_valid_s4) begin
      lkp_word_s5 <= lkp_word_s4;
      lkp_cut_s5  <= lkp_cut_s4;
    end
    if (lkp_valid_s4 && lkp_word_s4.start) begin
      lkp_parse_s5 <= lkp_parse_s4;
      lkp_head_s5  <= lkp_head_s4;
      lkp_vlan_s5  <= lkp_vlan_s4;
    end
    if (lkp_valid_s5) begin
      lkp_word_s6 <= lkp_word_s5;
      lkp_cut_s6  <= lkp_cut_s5;
    end
    if (lkp_valid_s4 && lkp_word_s4.start) begin
      lkp_sid_handle_s5 <= sid_lkp_handle_s4;
    end
    if (lkp_valid_s5 && lkp_word_s5.start) begin
      lkp_result_s6 <= lkp_result_s5;
      lkp_stream_s6 <= lkp_stream_s5;
      lkp_head_s6   <= lkp_head_s5;
    end
    if (lkp_valid_s6) begin
      lkp_word_s7 <= lkp_word_s6;
      lkp_cut_s7  <= lkp_cut_s6;
    end
    if (lkp_valid_s6 && lkp_word_s6.start) begin
      lkp_result_s7 <= lkp_result_s6;
      lkp_stream_s7 <= lkp_stream_s6;
      lkp_head_s7   <= lkp_head_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // Destination decision, S5
  // ---------------------------------------------------------------------------
  port_mask_t ingress_mask;
  port_mask_t cpu_mask;
  port_mask_t forward_mask;
  port_mask_t split_mask;
  logic       in_member;
  logic       trapped;
  logic       sa_current;

  assign ingress_mask = port_onehot(4'(lkp_parse_s5.ingress_port));
  assign cpu_mask     = port_onehot(4'(CPU_PORT));
  assign in_member    = |(lkp_vlan_s5.member & ingress_mask);
  assign trapped      = lkp_parse_s5.trap_reason != TRAP_NONE;
  assign split_mask   = lkp_sid_hit_s5 ? sf_lkp_filter_s5.split_mask & ~ingress_mask : '0;

  // A unicast hit gives one port. A miss or a group address floods.
  always_comb begin
    if (fdb_lkp_da_hit_s5 && !lkp_parse_s5.da[40]) begin
      forward_mask = port_onehot(4'(fdb_lkp_da_port_s5));
    end else begin
      forward_mask = lkp_vlan_s5.member;
    end
    forward_mask = forward_mask & lkp_vlan_s5.member & ~ingress_mask;
  end

  // Learning is skipped when the entry already holds this port and is fresh.
  assign sa_current = fdb_lkp_sa_hit_s5
                      && (fdb_lkp_sa_static_s5
                          || (fdb_lkp_sa_port_s5 == lkp_parse_s5.ingress_port
                              && fdb_lkp_sa_age_s5));

  always_comb begin
    lkp_result_s5               = '0;
    lkp_result_s5.tclass        = lkp_parse_s5.tclass;
    lkp_result_s5.pcp           = lkp_parse_s5.pcp;
    lkp_result_s5.dei           = lkp_parse_s5.dei;
    lkp_result_s5.vid           = lkp_parse_s5.vid;
    lkp_result_s5.tagged_in     = lkp_parse_s5.tagged_in;
    lkp_result_s5.untagged_mask = lkp_vlan_s5.untagged;
    lkp_result_s5.trap_reason   = lkp_parse_s5.trap_reason;
    lkp_result_s5.rtag_present  = lkp_parse_s5.rtag_present;
    lkp_result_s5.rtag_seq      = lkp_parse_s5.rtag_seq;
    lkp_result_s5.ingress_port  = lkp_parse_s5.ingress_port;
    lkp_result_s5.timestamp     = lkp_parse_s5.timestamp;
    lkp_result_s5.sa            = lkp_parse_s5.sa;
    lkp_result_s5.learn         = !lkp_parse_s5.from_cpu
                                  && !trapped
                                  && in_member
                                  && !lkp_parse_s5.sa[40]
                                  && lkp_vlan_s5.learn
                                  && lkp_parse_s5.port_learn
                                  && !sa_current;
    if (lkp_parse_s5.directed) begin
      lkp_result_s5.dest_mask     = port_onehot(lkp_parse_s5.directed_port);
      lkp_result_s5.untagged_mask = '0;
      lkp_result_s5.directed      = 1'b1;
      lkp_result_s5.ts_request    = lkp_parse_s5.ts_request;
      lkp_result_s5.ts_tag        = lkp_parse_s5.ts_tag;
    end else if (trapped && !lkp_parse_s5.trap_copy) begin
      lkp_result_s5.dest_mask = cpu_mask;
    end else if (!in_member) begin
      lkp_result_s5.dest_mask = trapped ? cpu_mask : '0;
    end else begin
      lkp_result_s5.dest_mask = forward_mask | split_mask | (trapped ? cpu_mask : '0);
    end
    if (!lkp_parse_s5.directed && !trapped && !in_member) begin
      lkp_result_s5.drop_reason = DROP_VLAN;
    end else if (lkp_result_s5.dest_mask == '0) begin
      lkp_result_s5.drop_reason = DROP_NO_DEST;
    end else begin
      lkp_result_s5.drop_reason = DROP_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream filter fields and gate query, S5
  // ---------------------------------------------------------------------------
  always_comb begin
    lkp_stream_s5                    = '0;
    lkp_stream_s5.psfp.gate_open     = 1'b1;
    lkp_stream_s5.psfp.color         = COLOR_GREEN;
    if (lkp_sid_hit_s5) begin
      lkp_stream_s5.psfp.stream_valid   = 1'b1;
      lkp_stream_s5.psfp.stream_handle  = lkp_sid_handle_s5;
      lkp_stream_s5.psfp.gate_valid     = sf_lkp_filter_s5.gate_valid;
      lkp_stream_s5.psfp.gate           = sf_lkp_filter_s5.gate;
      lkp_stream_s5.psfp.meter_valid    = sf_lkp_filter_s5.meter_valid;
      lkp_stream_s5.psfp.meter          = sf_lkp_filter_s5.meter;
      lkp_stream_s5.psfp.max_sdu        = sf_lkp_filter_s5.max_sdu;
      lkp_stream_s5.psfp.block_oversize = sf_lkp_filter_s5.block_oversize;
      lkp_stream_s5.recovery_valid      = sf_lkp_filter_s5.recovery_valid;
      lkp_stream_s5.recovery_id         = sf_lkp_filter_s5.recovery_id;
      lkp_stream_s5.seqgen_valid        = sf_lkp_filter_s5.seqgen_valid;
      lkp_stream_s5.rtag_mask           = sf_lkp_filter_s5.rtag_mask;
    end
  end

  // The verdict returns STREAM_GATE_LATENCY cycles later, with the start word
  // in S7.
  always_comb begin
    fwd_psfp_gate_query           = '0;
    fwd_psfp_gate_query.valid     = lkp_valid_s5 && lkp_word_s5.start
                                    && lkp_stream_s5.psfp.gate_valid;
    fwd_psfp_gate_query.gate      = lkp_stream_s5.psfp.gate;
    fwd_psfp_gate_query.timestamp = lkp_parse_s5.timestamp;
  end

  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      fwd_psfp_class_map[p] = regs_port_cfg[p].class_map;
    end
  end

  always_comb begin
    lkp_stream_merged_s7 = lkp_stream_s7;
    if (lkp_stream_s7.psfp.gate_valid) begin
      lkp_stream_merged_s7.psfp.gate_open = psfp_fwd_gate_verdict.open;
      lkp_stream_merged_s7.psfp.ipv_valid = psfp_fwd_gate_verdict.ipv_valid;
      lkp_stream_merged_s7.psfp.ipv       = psfp_fwd_gate_verdict.ipv;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion, S7
  // ---------------------------------------------------------------------------
  arn_fwd_complete u_complete (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_n),
    .lkp_valid_s7        (lkp_valid_s7),
    .lkp_word_s7         (lkp_word_s7),
    .lkp_result_s7       (lkp_result_s7),
    .lkp_head_s7         (lkp_head_s7),
    .lkp_cut_s7          (lkp_cut_s7),
    .lkp_stream_s7       (lkp_stream_merged_s7),
    .fwd_psfp_rec_valid  (fwd_psfp_rec_valid),
    .fwd_psfp_rec        (fwd_psfp_rec),
    .fwd_psfp_rx_stat    (fwd_psfp_rx_stat),
    .cmp_fdb_learn_valid (cmp_fdb_learn_valid),
    .cmp_fdb_learn       (cmp_fdb_learn),
    .cmp_vlan_drop       (cmp_vlan_drop)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  arn_fwd_regs u_regs (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_n),
    .fwd_init_done       (fwd_init_done),
    .mgmt_fwd_req        (mgmt_fwd_req),
    .fwd_mgmt_rsp        (fwd_mgmt_rsp),
    .regs_port_cfg       (regs_port_cfg),
    .regs_trap_cfg       (regs_trap_cfg),
    .regs_age_period     (regs_age_period),
    .regs_vlan_cmd_valid (regs_vlan_cmd_valid),
    .regs_vlan_cmd_write (regs_vlan_cmd_write),
    .regs_vlan_index     (regs_vlan_index),
    .regs_vlan_wdata     (regs_vlan_wdata),
    .vlan_regs_busy      (vlan_regs_busy),
    .vlan_regs_done      (vlan_regs_done),
    .vlan_regs_rdata     (vlan_regs_rdata),
    .regs_fdb_cmd_valid  (regs_fdb_cmd_valid),
    .regs_fdb_cmd        (regs_fdb_cmd),
    .regs_fdb_key        (regs_fdb_key),
    .regs_fdb_port       (regs_fdb_port),
    .regs_fdb_static     (regs_fdb_static),
    .regs_fdb_index      (regs_fdb_index),
    .fdb_regs_busy       (fdb_regs_busy),
    .fdb_regs_done       (fdb_regs_done),
    .fdb_regs_found      (fdb_regs_found),
    .fdb_regs_full       (fdb_regs_full),
    .fdb_regs_entry      (fdb_regs_entry),
    .fdb_regs_index      (fdb_regs_index),
    .regs_sid_cmd_valid  (regs_sid_cmd_valid),
    .regs_sid_cmd        (regs_sid_cmd),
    .regs_sid_key        (regs_sid_key),
    .regs_sid_handle     (regs_sid_handle),
    .sid_regs_busy       (sid_regs_busy),
    .sid_regs_done       (sid_regs_done),
    .sid_regs_found      (sid_regs_found),
    .sid_regs_full       (sid_regs_full),
    .sid_regs_handle     (sid_regs_handle),
    .sid_regs_index      (sid_regs_index),
    .sid_refused         (sid_refused),
    .regs_stream_commit  (regs_stream_commit),
    .sid_bank            (sid_bank),
    .stream_copy_busy    (sid_copy_busy || sf_copy_busy),
    .regs_sf_cmd_valid   (regs_sf_cmd_valid),
    .regs_sf_cmd_write   (regs_sf_cmd_write),
    .regs_sf_index       (regs_sf_index),
    .regs_sf_wdata       (regs_sf_wdata),
    .sf_regs_busy        (sf_regs_busy),
    .sf_regs_done        (sf_regs_done),
    .sf_regs_rdata       (sf_regs_rdata),
    .fdb_learn_full      (fdb_learn_full),
    .fdb_learn_overflow  (fdb_learn_overflow),
    .cmp_vlan_drop       (cmp_vlan_drop)
  );

endmodule
