// =============================================================================
// arn_fwd_regs.sv : forwarding registers and table windows
// =============================================================================

module arn_fwd_regs
  import arn_pkg::*;
  import arn_fwd_pkg::*;
  import arn_stream_pkg::*;
(
  input  logic                       core_clk,
  input  logic                       core_rst_n,
  input  logic                       fwd_init_done,

  input  reg_req_t                   mgmt_fwd_req,
  output reg_rsp_t                   fwd_mgmt_rsp,

  // settings
  output port_cfg_t   [NUM_DEST-1:0] regs_port_cfg,
  output trap_cfg_t                  regs_trap_cfg,
  output logic        [23:0]         regs_age_period,

  // VLAN window
  output logic                       regs_vlan_cmd_valid,
  output logic                       regs_vlan_cmd_write,
  output vid_t                       regs_vlan_index,
  output vlan_entry_t                regs_vlan_wdata,
  input  logic                       vlan_regs_busy,
  input  logic                       vlan_regs_done,
  input  vlan_entry_t                vlan_regs_rdata,

  // FDB window
  output logic                       regs_fdb_cmd_valid,
  output fdb_cmd_t                   regs_fdb_cmd,
  output fdb_key_t                   regs_fdb_key,
  output port_t                      regs_fdb_port,
  output logic                       regs_fdb_static,
  output fdb_index_t                 regs_fdb_index,
  input  logic                       fdb_regs_busy,
  input  logic                       fdb_regs_done,
  input  logic                       fdb_regs_found,
  input  logic                       fdb_regs_full,
  input  fdb_entry_t                 fdb_regs_entry,
  input  fdb_index_t                 fdb_regs_index,

  // stream identification
  output logic                       regs_sid_cmd_valid,
  output sid_cmd_t                   regs_sid_cmd,
  output fdb_key_t                   regs_sid_key,
  output stream_handle_t             regs_sid_handle,
  input  logic                       sid_regs_busy,
  input  logic                       sid_regs_done,
  input  logic                       sid_regs_found,
  input  logic                       sid_regs_full,
  input  stream_handle_t             sid_regs_handle,
  input  sid_index_t                 sid_regs_index,
  input  logic                       sid_refused,

  // banks
  output logic                       regs_stream_commit,
  input  logic                       sid_bank,
  input  logic                       stream_copy_busy,

  // stream filter window
  output logic                       regs_sf_cmd_valid,
  output logic                       regs_sf_cmd_write,
  output stream_handle_t             regs_sf_index,
  output stream_filter_t             regs_sf_wdata,
  input  logic                       sf_regs_busy,
  input  logic                       sf_regs_done,
  input  stream_filter_t             sf_regs_rdata,

  // counter events
  input  logic                       fdb_learn_full,
  input  logic                       fdb_learn_overflow,
  input  logic                       cmp_vlan_drop
);

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [15:0] ADDR_STATUS         = 16'h0000;
  localparam logic [15:0] ADDR_AGE_PERIOD     = 16'h0004;
  localparam logic [15:0] ADDR_TRAP_MASK      = 16'h0008;
  localparam logic [15:0] ADDR_TRAP_CTRL      = 16'h000C;
  localparam logic [15:0] ADDR_LEARN_FULL     = 16'h0010;
  localparam logic [15:0] ADDR_VLAN_DROP      = 16'h0014;
  localparam logic [15:0] ADDR_LEARN_OVERFLOW = 16'h0018;
  localparam logic [15:0] ADDR_PORT_BASE      = 16'h0100;
  localparam logic [15:0] ADDR_VLAN_INDEX     = 16'h0200;
  localparam logic [15:0] ADDR_VLAN_MEMBER    = 16'h0204;
  localparam logic [15:0] ADDR_VLAN_UNTAGGED  = 16'h0208;
  localparam logic [15:0] ADDR_VLAN_LEARN     = 16'h020C;
  localparam logic [15:0] ADDR_VLAN_CMD       = 16'h0210;
  localparam logic [15:0] ADDR_FDB_MAC_LO     = 16'h0300;
  localparam logic [15:0] ADDR_FDB_MAC_HI     = 16'h0304;
  localparam logic [15:0] ADDR_FDB_ENTRY      = 16'h0308;
  localparam logic [15:0] ADDR_FDB_INDEX      = 16'h030C;
  localparam logic [15:0] ADDR_FDB_CMD        = 16'h0310;
  localparam logic [15:0] ADDR_SID_MAC_LO     = 16'h0400;
  localparam logic [15:0] ADDR_SID_MAC_HI     = 16'h0404;
  localparam logic [15:0] ADDR_SID_HANDLE     = 16'h0408;
  localparam logic [15:0] ADDR_SID_INDEX      = 16'h040C;
  localparam logic [15:0] ADDR_SID_CMD        = 16'h0410;
  localparam logic [15:0] ADDR_SID_REFUSED    = 16'h0414;
  localparam logic [15:0] ADDR_STREAM_COMMIT  = 16'h0418;
  localparam logic [15:0] ADDR_SF_INDEX       = 16'h0500;
  localparam logic [15:0] ADDR_SF_GATE        = 16'h0504;
  localparam logic [15:0] ADDR_SF_METER       = 16'h0508;
  localparam logic [15:0] ADDR_SF_SDU         = 16'h050C;
  localparam logic [15:0] ADDR_SF_FRER        = 16'h0510;
  localparam logic [15:0] ADDR_SF_SPLIT       = 16'h0514;
  localparam logic [15:0] ADDR_SF_RTAG        = 16'h0518;
  localparam logic [15:0] ADDR_SF_CMD         = 16'h051C;

  localparam logic [23:0] AGE_PERIOD_RESET = 24'd2059937;   // 300 s at 450 MHz
  localparam logic [23:0] CLASS_MAP_RESET  = 24'o76543210;

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  logic         accept;
  logic         wr;
  logic [15:0]  addr;
  logic [31:0]  wdata;
  logic         port_hit;
  logic [3:0]   port_index;
  logic         port_word;

  assign accept     = mgmt_fwd_req.valid && !fwd_mgmt_rsp.ready;
  assign wr         = accept && mgmt_fwd_req.write;
  assign addr       = mgmt_fwd_req.addr;
  assign wdata      = mgmt_fwd_req.wdata;
  assign port_index = addr[7:4];
  assign port_word  = addr[2];
  assign port_hit   = addr[15:8] == ADDR_PORT_BASE[15:8]
                      && 32'(port_index) < NUM_DEST
                      && addr[3] == 1'b0
                      && addr[1:0] == 2'b00;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  logic [15:0]  trap_mask_q;
  logic [2:0]   trap_ctrl_q;
  logic [23:0]  age_period_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      age_period_q <= AGE_PERIOD_RESET;
      trap_mask_q  <= '1;
      trap_ctrl_q  <= 3'b010;
    end else if (wr) begin
      if (addr == ADDR_AGE_PERIOD) begin
        age_period_q <= wdata[23:0];
      end
      if (addr == ADDR_TRAP_MASK) begin
        trap_mask_q <= wdata[15:0];
      end
      if (addr == ADDR_TRAP_CTRL) begin
        trap_ctrl_q <= wdata[2:0];
      end
    end
  end

  assign regs_age_period = age_period_q;
  assign regs_trap_cfg   = '{reserved_mask: trap_mask_q,
                             reserved_copy: trap_ctrl_q[0],
                             ptp_enable:    trap_ctrl_q[1],
                             ptp_copy:      trap_ctrl_q[2]};

  // per-port settings
  for (genvar p = 0; p < NUM_DEST; p++) begin : g_port
    logic port_wr;

    assign port_wr = wr && port_hit && port_index == 4'(p);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        regs_port_cfg[p].pvid        <= vid_t'(1);
        regs_port_cfg[p].default_pcp <= '0;
        regs_port_cfg[p].learn       <= 1'b1;
        regs_port_cfg[p].class_map   <= CLASS_MAP_RESET;
      end else if (port_wr) begin
        if (!port_word) begin
          regs_port_cfg[p].pvid        <= wdata[11:0];
          regs_port_cfg[p].default_pcp <= wdata[14:12];
          regs_port_cfg[p].learn       <= wdata[16];
        end else begin
          for (int c = 0; c < 8; c++) begin
            regs_port_cfg[p].class_map[c] <= wdata[4*c+:CLASS_W];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters, saturating, cleared by a write
  // ---------------------------------------------------------------------------
  logic [31:0] learn_full_count_q;
  logic [31:0] vlan_drop_count_q;
  logic [31:0] learn_overflow_count_q;
  logic [31:0] sid_refused_count_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      learn_full_count_q     <= '0;
      vlan_drop_count_q      <= '0;
      learn_overflow_count_q <= '0;
      sid_refused_count_q    <= '0;
    end else begin
      if (wr && addr == ADDR_LEARN_FULL) begin
        learn_full_count_q <= '0;
      end else if (fdb_learn_full && !(&learn_full_count_q)) begin
        learn_full_count_q <= learn_full_count_q + 1'b1;
      end
      if (wr && addr == ADDR_VLAN_DROP) begin
        vlan_drop_count_q <= '0;
      end else if (cmp_vlan_drop && !(&vlan_drop_count_q)) begin
        vlan_drop_count_q <= vlan_drop_count_q + 1'b1;
      end
      if (wr && addr == ADDR_LEARN_OVERFLOW) begin
        learn_overflow_count_q <= '0;
      end else if (fdb_learn_overflow && !(&learn_overflow_count_q)) begin
        learn_overflow_count_q <= learn_overflow_count_q + 1'b1;
      end
      if (wr && addr == ADDR_SID_REFUSED) begin
        sid_refused_count_q <= '0;
      end else if (sid_refused && !(&sid_refused_count_q)) begin
        sid_refused_count_q <= sid_refused_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // VLAN window
  // ---------------------------------------------------------------------------
  vid_t        vlan_index_q;
  vlan_entry_t vlan_data_q;
  logic        vlan_done_q;
  logic        vlan_cmd_ok;
  logic        vlan_cmd_write_q;

  assign vlan_cmd_ok = !vlan_regs_busy && (wdata == 32'd1 || wdata == 32'd2);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      vlan_index_q <= '0;
      vlan_data_q  <= '0;
      vlan_done_q  <= 1'b0;
    end else begin
      if (wr && addr == ADDR_VLAN_INDEX) begin
        vlan_index_q <= wdata[VID_W-1:0];
      end
      if (vlan_regs_done && !vlan_cmd_write_q) begin
        vlan_data_q <= vlan_regs_rdata;
      end else if (wr && !vlan_regs_busy) begin
        if (addr == ADDR_VLAN_MEMBER) begin
          vlan_data_q.member <= wdata[NUM_DEST-1:0];
        end
        if (addr == ADDR_VLAN_UNTAGGED) begin
          vlan_data_q.untagged <= wdata[NUM_DEST-1:0];
        end
        if (addr == ADDR_VLAN_LEARN) begin
          vlan_data_q.learn <= wdata[0];
        end
      end
      if (regs_vlan_cmd_valid) begin
        vlan_done_q <= 1'b0;
      end else if (vlan_regs_done) begin
        vlan_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      vlan_cmd_write_q <= 1'b0;
    end else if (regs_vlan_cmd_valid) begin
      vlan_cmd_write_q <= regs_vlan_cmd_write;
    end
  end

  assign regs_vlan_cmd_valid = wr && addr == ADDR_VLAN_CMD && vlan_cmd_ok;
  assign regs_vlan_cmd_write = wdata[1];
  assign regs_vlan_index     = vlan_index_q;
  assign regs_vlan_wdata     = vlan_data_q;

  // ---------------------------------------------------------------------------
  // FDB window
  // ---------------------------------------------------------------------------
  fdb_key_t   fdb_key_q;
  port_t      fdb_port_q;
  logic       fdb_static_q;
  logic       fdb_age_q;
  logic       fdb_valid_q;
  fdb_index_t fdb_index_q;
  fdb_cmd_t   fdb_cmd_q;
  logic       fdb_done_q;
  logic       fdb_found_q;
  logic       fdb_full_q;
  logic       fdb_cmd_ok;

  assign fdb_cmd_ok = !fdb_regs_busy && wdata != '0 && wdata <= 32'd4;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fdb_key_q    <= '0;
      fdb_port_q   <= '0;
      fdb_static_q <= 1'b0;
      fdb_age_q    <= 1'b0;
      fdb_valid_q  <= 1'b0;
      fdb_index_q  <= '0;
      fdb_cmd_q    <= FDB_CMD_NONE;
      fdb_done_q   <= 1'b0;
      fdb_found_q  <= 1'b0;
      fdb_full_q   <= 1'b0;
    end else begin
      if (fdb_regs_done) begin
        fdb_done_q   <= 1'b1;
        fdb_found_q  <= fdb_regs_found;
        fdb_full_q   <= fdb_regs_full;
        fdb_index_q  <= fdb_regs_index;
        fdb_port_q   <= fdb_regs_entry.port;
        fdb_static_q <= fdb_regs_entry.static_entry;
        fdb_age_q    <= fdb_regs_entry.age;
        fdb_valid_q  <= fdb_regs_entry.valid;
        if (fdb_cmd_q == FDB_CMD_READ) begin
          fdb_key_q <= '{vid: fdb_regs_entry.vid, mac: fdb_regs_entry.mac};
        end
      end else if (wr && !fdb_regs_busy) begin
        if (addr == ADDR_FDB_MAC_LO) begin
          fdb_key_q.mac[31:0] <= wdata;
        end
        if (addr == ADDR_FDB_MAC_HI) begin
          fdb_key_q.mac[47:32] <= wdata[15:0];
          fdb_key_q.vid        <= wdata[27:16];
        end
        if (addr == ADDR_FDB_ENTRY) begin
          fdb_port_q   <= wdata[PORT_W-1:0];
          fdb_static_q <= wdata[8];
        end
        if (addr == ADDR_FDB_INDEX) begin
          fdb_index_q <= wdata[$bits(fdb_index_t)-1:0];
        end
        if (addr == ADDR_FDB_CMD && fdb_cmd_ok) begin
          fdb_cmd_q  <= fdb_cmd_t'(wdata[2:0]);
          fdb_done_q <= 1'b0;
        end
      end
    end
  end

  assign regs_fdb_cmd_valid = wr && addr == ADDR_FDB_CMD && fdb_cmd_ok;
  assign regs_fdb_cmd       = fdb_cmd_t'(wdata[2:0]);
  assign regs_fdb_key       = fdb_key_q;
  assign regs_fdb_port      = fdb_port_q;
  assign regs_fdb_static    = fdb_static_q;
  assign regs_fdb_index     = fdb_index_q;

  // ---------------------------------------------------------------------------
  // Stream identification window and commit
  // ---------------------------------------------------------------------------
  fdb_key_t       sid_key_q;
  stream_handle_t sid_handle_q;
  sid_index_t     sid_index_q;
  logic           sid_done_q;
  logic           sid_found_q;
  logic           sid_full_q;
  logic           sid_cmd_ok;
  logic           commit_ok;

  assign sid_cmd_ok = !sid_regs_busy && wdata[1:0] != 2'd0 && wdata[31:2] == '0;
  assign commit_ok  = !sid_regs_busy && !sf_regs_busy && wdata == 32'd1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sid_key_q    <= '0;
      sid_handle_q <= '0;
      sid_index_q  <= '0;
      sid_done_q   <= 1'b0;
      sid_found_q  <= 1'b0;
      sid_full_q   <= 1'b0;
    end else begin
      if (sid_regs_done) begin
        sid_done_q   <= 1'b1;
        sid_found_q  <= sid_regs_found;
        sid_full_q   <= sid_regs_full;
        sid_index_q  <= sid_regs_index;
        sid_handle_q <= sid_regs_handle;
      end else if (wr && !sid_regs_busy) begin
        if (addr == ADDR_SID_MAC_LO) begin
          sid_key_q.mac[31:0] <= wdata;
        end
        if (addr == ADDR_SID_MAC_HI) begin
          sid_key_q.mac[47:32] <= wdata[15:0];
          sid_key_q.vid        <= wdata[27:16];
        end
        if (addr == ADDR_SID_HANDLE) begin
          sid_handle_q <= wdata[STREAM_W-1:0];
        end
        if (addr == ADDR_SID_CMD && sid_cmd_ok) begin
          sid_done_q <= 1'b0;
        end
      end
    end
  end

  assign regs_sid_cmd_valid = wr && addr == ADDR_SID_CMD && sid_cmd_ok;
  assign regs_sid_cmd       = sid_cmd_t'(wdata[1:0]);
  assign regs_sid_key       = sid_key_q;
  assign regs_sid_handle    = sid_handle_q;
  assign regs_stream_commit = wr && addr == ADDR_STREAM_COMMIT && commit_ok;

  // ---------------------------------------------------------------------------
  // Stream filter window
  // ---------------------------------------------------------------------------
  stream_handle_t sf_index_q;
  stream_filter_t sf_data_q;
  logic           sf_done_q;
  logic           sf_cmd_ok;
  logic           regs_sf_cmd_write_q;

  assign sf_cmd_ok = !sf_regs_busy && (wdata == 32'd1 || wdata == 32'd2);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sf_index_q <= '0;
      sf_data_q  <= '0;
      sf_done_q  <= 1'b0;
    end else begin
      if (sf_regs_done && !regs_sf_cmd_write_q) begin
        sf_data_q <= sf_regs_rdata;
      end else if (wr && !sf_regs_busy) begin
        if (addr == ADDR_SF_INDEX) begin
          sf_index_q <= wdata[STREAM_W-1:0];
        end
        if (addr == ADDR_SF_GATE) begin
          sf_data_q.gate       <= wdata[GATE_ID_W-1:0];
          sf_data_q.gate_valid <= wdata[31];
        end
        if (addr == ADDR_SF_METER) begin
          sf_data_q.meter       <= wdata[METER_ID_W-1:0];
          sf_data_q.meter_valid <= wdata[31];
        end
        if (addr == ADDR_SF_SDU) begin
          sf_data_q.max_sdu        <= wdata[LEN_W-1:0];
          sf_data_q.block_oversize <= wdata[31];
        end
        if (addr == ADDR_SF_FRER) begin
          sf_data_q.recovery_id    <= wdata[RECOVERY_W-1:0];
          sf_data_q.seqgen_valid   <= wdata[30];
          sf_data_q.recovery_valid <= wdata[31];
        end
        if (addr == ADDR_SF_SPLIT) begin
          sf_data_q.split_mask <= wdata[NUM_DEST-1:0];
        end
        if (addr == ADDR_SF_RTAG) begin
          sf_data_q.rtag_mask <= wdata[NUM_DEST-1:0];
        end
      end
      if (regs_sf_cmd_valid) begin
        sf_done_q <= 1'b0;
      end else if (sf_regs_done) begin
        sf_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      regs_sf_cmd_write_q <= 1'b0;
    end else if (regs_sf_cmd_valid) begin
      regs_sf_cmd_write_q <= regs_sf_cmd_write;
    end
  end

  assign regs_sf_cmd_valid = wr && addr == ADDR_SF_CMD && sf_cmd_ok;
  assign regs_sf_cmd_write = wdata[1];
  assign regs_sf_index     = sf_index_q;
  assign regs_sf_wdata     = sf_data_q;

  // ---------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------
  logic [31:0] rdata;
  logic        known;
  logic        bad_write;

  always_comb begin
    rdata = '0;
    known = 1'b1;
    if (port_hit) begin
      if (!port_word) begin
        rdata[11:0]  = regs_port_cfg[port_index].pvid;
        rdata[14:12] = regs_port_cfg[port_index].default_pcp;
        rdata[16]    = regs_port_cfg[port_index].learn;
      end else begin
        for (int c = 0; c < 8; c++) begin
          rdata[4*c+:CLASS_W] = regs_port_cfg[port_index].class_map[c];
        end
      end
    end else begin
      case (addr)
        ADDR_STATUS:         rdata[0] = fwd_init_done;
        ADDR_AGE_PERIOD:     rdata[23:0] = age_period_q;
        ADDR_TRAP_MASK:      rdata[15:0] = trap_mask_q;
        ADDR_TRAP_CTRL:      rdata[2:0] = trap_ctrl_q;
        ADDR_LEARN_FULL:     rdata = learn_full_count_q;
        ADDR_VLAN_DROP:      rdata = vlan_drop_count_q;
        ADDR_LEARN_OVERFLOW: rdata = learn_overflow_count_q;
        ADDR_VLAN_INDEX:     rdata[VID_W-1:0] = vlan_index_q;
        ADDR_VLAN_MEMBER:    rdata[NUM_DEST-1:0] = vlan_data_q.member;
        ADDR_VLAN_UNTAGGED:  rdata[NUM_DEST-1:0] = vlan_data_q.untagged;
        ADDR_VLAN_LEARN:     rdata[0] = vlan_data_q.learn;
        ADDR_VLAN_CMD:       rdata[1:0] = {vlan_done_q, vlan_regs_busy};
        ADDR_FDB_MAC_LO:     rdata = fdb_key_q.mac[31:0];
        ADDR_FDB_MAC_HI:     rdata[27:0] = {fdb_key_q.vid, fdb_key_q.mac[47:32]};
        ADDR_FDB_ENTRY: begin
          rdata[PORT_W-1:0] = fdb_port_q;
          rdata[10:8]       = {fdb_valid_q, fdb_age_q, fdb_static_q};
        end
        ADDR_FDB_INDEX:      rdata[$bits(fdb_index_t)-1:0] = fdb_index_q;
        ADDR_FDB_CMD:        rdata[3:0] = {fdb_full_q, fdb_found_q, fdb_done_q, fdb_regs_busy};
        ADDR_SID_MAC_LO:     rdata = sid_key_q.mac[31:0];
        ADDR_SID_MAC_HI:     rdata[27:0] = {sid_key_q.vid, sid_key_q.mac[47:32]};
        ADDR_SID_HANDLE:     rdata[STREAM_W-1:0] = sid_handle_q;
        ADDR_SID_INDEX:      rdata[$bits(sid_index_t)-1:0] = sid_index_q;
        ADDR_SID_CMD:        rdata[3:0] = {sid_full_q, sid_found_q, sid_done_q, sid_regs_busy};
        ADDR_SID_REFUSED:    rdata = sid_refused_count_q;
        ADDR_STREAM_COMMIT:  rdata[1:0] = {sid_bank, stream_copy_busy};
        ADDR_SF_INDEX:       rdata[STREAM_W-1:0] = sf_index_q;
        ADDR_SF_GATE:        rdata = {sf_data_q.gate_valid, 23'h0, 8'(sf_data_q.gate)};
        ADDR_SF_METER:       rdata = {sf_data_q.meter_valid, 22'h0, 9'(sf_data_q.meter)};
        ADDR_SF_SDU:         rdata = {sf_data_q.block_oversize, 17'h0, sf_data_q.max_sdu};
        ADDR_SF_FRER: begin
          rdata[RECOVERY_W-1:0] = sf_data_q.recovery_id;
          rdata[31:30]          = {sf_data_q.recovery_valid, sf_data_q.seqgen_valid};
        end
        ADDR_SF_SPLIT:       rdata[NUM_DEST-1:0] = sf_data_q.split_mask;
        ADDR_SF_RTAG:        rdata[NUM_DEST-1:0] = sf_data_q.rtag_mask;
        ADDR_SF_CMD:         rdata[1:0] = {sf_done_q, sf_regs_busy};
        default:             known = 1'b0;
      endcase
    end
  end

  // A command written while its table is busy, or an unknown command code, is
  // refused with an error and has no effect.
  always_comb begin
    bad_write = 1'b0;
    if (addr == ADDR_VLAN_CMD && !vlan_cmd_ok) begin
      bad_write = 1'b1;
    end
    if (addr == ADDR_FDB_CMD && !fdb_cmd_ok) begin
      bad_write = 1'b1;
    end
    if (addr == ADDR_SID_CMD && !sid_cmd_ok) begin
      bad_write = 1'b1;
    end
    if (addr == ADDR_STREAM_COMMIT && !commit_ok) begin
      bad_write = 1'b1;
    end
    if (addr == ADDR_SF_CMD && !sf_cmd_ok) begin
      bad_write = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fwd_mgmt_rsp <= '0;
    end else begin
      fwd_mgmt_rsp.ready <= accept;
      if (accept) begin
        fwd_mgmt_rsp.error <= !known || (mgmt_fwd_req.write && bad_write);
        fwd_mgmt_rsp.rdata <= mgmt_fwd_req.write ? 32'h0 : rdata;
      end
    end
  end

endmodule
