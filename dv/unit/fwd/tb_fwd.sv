// =============================================================================
// tb_fwd.sv : forwarding unit testbench
// =============================================================================

// FDB_ONLY runs the FDB learning and command cases alone, for the unit-fdb
// test.
// WATCHDOG is about twice the cycles of the longest passing run: make
// unit-fwd ends at cycle 317,000. The fdb and stream table wrappers keep
// the bound of 3,000,000 cycles, which their runs were not measured against.
module tb_fwd #(
  parameter bit     FDB_ONLY = 1'b0,
  parameter longint WATCHDOG        = 640_000
);

  import arn_pkg::*;
  import tb_fwd_pkg::*;
  import arn_stream_pkg::*;

  // ---------------------------------------------------------------------------
  // Figures from the register specification
  // ---------------------------------------------------------------------------
  localparam int ADDR_STATUS         = 'h000;
  localparam int ADDR_AGE_PERIOD     = 'h004;
  localparam int ADDR_TRAP_MASK      = 'h008;
  localparam int ADDR_TRAP_CTRL      = 'h00C;
  localparam int ADDR_LEARN_FULL     = 'h010;
  localparam int ADDR_VLAN_DROP      = 'h014;
  localparam int ADDR_LEARN_OVERFLOW = 'h018;
  localparam int ADDR_PORT_VLAN      = 'h100;
  localparam int ADDR_PORT_CLASS     = 'h104;
  localparam int ADDR_VLAN_INDEX     = 'h200;
  localparam int ADDR_VLAN_MEMBER    = 'h204;
  localparam int ADDR_VLAN_UNTAGGED  = 'h208;
  localparam int ADDR_VLAN_LEARN     = 'h20C;
  localparam int ADDR_VLAN_CMD       = 'h210;
  localparam int ADDR_FDB_MAC_LO     = 'h300;
  localparam int ADDR_FDB_MAC_HI     = 'h304;
  localparam int ADDR_FDB_ENTRY      = 'h308;
  localparam int ADDR_FDB_INDEX      = 'h30C;
  localparam int ADDR_FDB_CMD        = 'h310;

  localparam int ADDR_SID_MAC_LO     = 'h400;
  localparam int ADDR_SID_MAC_HI     = 'h404;
  localparam int ADDR_SID_HANDLE     = 'h408;
  localparam int ADDR_SID_INDEX      = 'h40C;
  localparam int ADDR_SID_CMD        = 'h410;
  localparam int ADDR_SID_REFUSED    = 'h414;
  localparam int ADDR_STREAM_COMMIT  = 'h418;
  localparam int ADDR_SF_INDEX       = 'h500;
  localparam int ADDR_SF_GATE        = 'h504;
  localparam int ADDR_SF_METER       = 'h508;
  localparam int ADDR_SF_SDU         = 'h50C;
  localparam int ADDR_SF_FRER        = 'h510;
  localparam int ADDR_SF_SPLIT       = 'h514;
  localparam int ADDR_SF_RTAG        = 'h518;
  localparam int ADDR_SF_CMD         = 'h51C;

  localparam int CMD_INSERT = 1;
  localparam int CMD_DELETE = 2;
  localparam int CMD_LOOKUP = 3;
  localparam int CMD_READ   = 4;

  localparam longint AGE_UNIT       = 65536;
  localparam longint SWEEP_PAD      = 128;
  localparam longint MGMT_BOUND     = 128;
  localparam longint CPU_GUARANTEE  = 32;
  localparam int NUM_PORT_CHANS = 2 * NUM_PORTS;

  // ---------------------------------------------------------------------------
  // Clock, reset and time
  // ---------------------------------------------------------------------------
  logic         core_clk = 1'b0;
  logic         core_rst_n = 1'b1;
  longint       cycle = 0;
  ptp_time_t    tb_ptp_time;
  cycle_count_t tb_cycle_count;

  always #1 core_clk = ~core_clk;

  always @(posedge core_clk) begin
    cycle          <= cycle + 1;
    tb_cycle_count <= cycle_count_t'(cycle);
    tb_ptp_time    <= '{sec: 48'd7, ns: 30'(cycle * 2), frac: 32'($urandom)};
    if (cycle > WATCHDOG) begin
      $fatal(1, "cycle watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                               fwd_init_done;
  logic                               init_done;
  logic          [NUM_PORTS-1:0][1:0] mac_fwd_valid;
  chan_word_t    [NUM_PORTS-1:0][1:0] mac_fwd_word;
  timestamp_t    [NUM_PORTS-1:0][1:0] mac_fwd_ts;
  logic          [NUM_PORTS-1:0][1:0] fwd_mac_ready;
  logic                               mgmt_fwd_cpu_valid;
  chan_word_t                         mgmt_fwd_cpu_word;
  cpu_in_user_t                       mgmt_fwd_cpu_user;
  logic                               fwd_mgmt_cpu_ready;
  logic                               fwd_bm_wr_valid;
  chan_t                              fwd_bm_wr_chan;
  chan_word_t                         fwd_bm_wr_word;
  cell_addr_t                         bm_fwd_wr_cell;
  logic                               fwd_psfp_rec_valid;
  frame_record_t                      fwd_psfp_rec;
  rx_stat_t                           fwd_psfp_rx_stat;
  reg_req_t                           mgmt_fwd_req;
  reg_rsp_t                           fwd_mgmt_rsp;
  gate_query_t                        fwd_psfp_gate_query;
  gate_verdict_t                      psfp_fwd_gate_verdict;

  arn_forward u_dut (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .fwd_init_done      (fwd_init_done),
    .init_done          (init_done),
    .mac_fwd_valid      (mac_fwd_valid),
    .mac_fwd_word       (mac_fwd_word),
    .mac_fwd_ts         (mac_fwd_ts),
    .fwd_mac_ready      (fwd_mac_ready),
    .mgmt_fwd_cpu_valid (mgmt_fwd_cpu_valid),
    .mgmt_fwd_cpu_word  (mgmt_fwd_cpu_word),
    .mgmt_fwd_cpu_user  (mgmt_fwd_cpu_user),
    .fwd_mgmt_cpu_ready (fwd_mgmt_cpu_ready),
    .tb_ptp_time        (tb_ptp_time),
    .tb_cycle_count     (tb_cycle_count),
    .fwd_bm_wr_valid    (fwd_bm_wr_valid),
    .fwd_bm_wr_chan     (fwd_bm_wr_chan),
    .fwd_bm_wr_word     (fwd_bm_wr_word),
    .bm_fwd_wr_cell     (bm_fwd_wr_cell),
    .bm_fwd_wr_cut      (1'b0),
    .fwd_psfp_rec_valid   (fwd_psfp_rec_valid),
    .fwd_psfp_rec         (fwd_psfp_rec),
    .fwd_psfp_gate_query  (fwd_psfp_gate_query),
    .psfp_fwd_gate_verdict (psfp_fwd_gate_verdict),
    .fwd_psfp_rx_stat   (fwd_psfp_rx_stat),
    .mgmt_fwd_req       (mgmt_fwd_req),
    .fwd_mgmt_rsp       (fwd_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Stream gate stand-in
  // ---------------------------------------------------------------------------
  // Every query is answered exactly STREAM_GATE_LATENCY cycles later from a
  // fixed function of gate and timestamp. Other cycles carry noise, so a
  // verdict taken in the wrong cycle shows.
  gate_query_t   gate_query_pipe [STREAM_GATE_LATENCY];
  gate_verdict_t gate_noise;

  function automatic gate_verdict_t gate_model(gate_id_t gate, timestamp_t ts);
    gate_verdict_t verdict;
    verdict.open      = ts.ns[3] ^ gate[0];
    verdict.ipv_valid = ts.ns[4];
    verdict.ipv       = ts.ns[7:5] ^ gate[3:1];
    return verdict;
  endfunction

  always @(posedge core_clk) begin
    gate_query_pipe[0] <= fwd_psfp_gate_query;
    for (int i = 1; i < STREAM_GATE_LATENCY; i++) begin
      gate_query_pipe[i] <= gate_query_pipe[i-1];
    end
    gate_noise <= gate_verdict_t'($urandom);
  end

  assign psfp_fwd_gate_verdict = gate_query_pipe[STREAM_GATE_LATENCY-1].valid
                                 ? gate_model(gate_query_pipe[STREAM_GATE_LATENCY-1].gate,
                                              gate_query_pipe[STREAM_GATE_LATENCY-1].timestamp)
                                 : gate_noise;

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    logic        static_entry;
    logic        age;
    logic [11:0] vid;
    mac_t        mac;
    int          port;
  } model_entry_t;

  int                  model_pvid      [NUM_DEST];
  int                  model_pcp       [NUM_DEST];
  int                  model_class_map [NUM_DEST][8];
  bit                  model_port_learn[NUM_DEST];
  logic [NUM_DEST-1:0] model_member    [4096];
  logic [NUM_DEST-1:0] model_untagged  [4096];
  bit                  model_vlan_learn[4096];
  logic [15:0]         model_trap_mask;
  bit                  model_reserved_copy;
  bit                  model_ptp_enable;
  bit                  model_ptp_copy;
  model_entry_t        model_fdb [2][2048][4];
  int                  model_learn_full;
  int                  model_vlan_drop;

  function automatic void model_reset();
    for (int p = 0; p < NUM_DEST; p++) begin
      model_pvid[p]       = 1;
      model_pcp[p]        = 0;
      model_port_learn[p] = 1;
      for (int c = 0; c < 8; c++) begin
        model_class_map[p][c] = c;
      end
    end
    for (int v = 0; v < 4096; v++) begin
      model_member[v]     = (v == 1) ? '1 : '0;
      model_untagged[v]   = (v == 1) ? '1 : '0;
      model_vlan_learn[v] = v == 1;
    end
    model_trap_mask     = 16'hFFFF;
    model_reserved_copy = 0;
    model_ptp_enable    = 1;
    model_ptp_copy      = 0;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < 2048; b++) begin
        for (int s = 0; s < 4; s++) begin
          model_fdb[w][b][s] = '0;
        end
      end
    end
    model_learn_full = 0;
    model_vlan_drop  = 0;
    model_sid_reset();
  endfunction

  // FDB search, way 0 first and the lowest slot first
  function automatic bit model_find(logic [11:0] vid, mac_t mac, output int way, output int slot);
    for (int w = 0; w < 2; w++) begin
      int b;
      b = bucket_of(w, vid, mac);
      for (int s = 0; s < 4; s++) begin
        if (model_fdb[w][b][s].valid && model_fdb[w][b][s].vid == vid
            && model_fdb[w][b][s].mac == mac) begin
          way  = w;
          slot = s;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Less loaded way, ties to way 0, lowest free slot
  function automatic bit model_place(logic [11:0] vid, mac_t mac, output int way, output int slot);
    int count [2];
    for (int w = 0; w < 2; w++) begin
      count[w] = 0;
      for (int s = 0; s < 4; s++) begin
        count[w] += model_fdb[w][bucket_of(w, vid, mac)][s].valid;
      end
    end
    way = (count[1] < count[0]) ? 1 : 0;
    if (count[way] == 4) begin
      return 0;
    end
    for (int s = 3; s >= 0; s--) begin
      if (!model_fdb[way][bucket_of(way, vid, mac)][s].valid) begin
        slot = s;
      end
    end
    return 1;
  endfunction

  function automatic void model_learn(logic [11:0] vid, mac_t mac, int port);
    int way;
    int slot;
    if (model_find(vid, mac, way, slot)) begin
      if (!model_fdb[way][bucket_of(way, vid, mac)][slot].static_entry) begin
        model_fdb[way][bucket_of(way, vid, mac)][slot].port = port;
        model_fdb[way][bucket_of(way, vid, mac)][slot].age  = 1;
      end
    end else if (model_place(vid, mac, way, slot)) begin
      model_fdb[way][bucket_of(way, vid, mac)][slot] = '{1, 0, 1, vid, mac, port};
    end else begin
      model_learn_full++;
    end
  endfunction

  function automatic bit model_lookup(logic [11:0] vid, mac_t mac, output model_entry_t entry);
    int way;
    int slot;
    if (model_find(vid, mac, way, slot)) begin
      entry = model_fdb[way][bucket_of(way, vid, mac)][slot];
      return 1;
    end
    entry = '0;
    return 0;
  endfunction

  function automatic port_mask_t onehot(int port);
    port_mask_t mask;
    mask = '0;
    if (port >= 0 && port < NUM_DEST) begin
      mask[port] = 1'b1;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream tables, written from the forwarding specification
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    logic [59:0] key;
    int          handle;
  } sid_slot_t;

  typedef struct {
    sid_slot_t way   [2][SID_BUCKETS][4];
    sid_slot_t stash [8];
  } sid_table_t;

  sid_table_t     sid_shadow;
  sid_table_t     sid_active;
  stream_filter_t sf_shadow [NUM_STREAMS];
  stream_filter_t sf_active [NUM_STREAMS];
  int             model_sid_refused;

  function automatic int sid_bucket(int way, logic [59:0] key);
    /*verilator no_inline_task*/
    logic [31:0] remainder;
    remainder = key_crc(key[59:48], key[47:0]);
    return way == 0 ? int'(remainder[SID_BKT_W-1:0]) : int'(remainder[16+:SID_BKT_W]);
  endfunction

  // Way 0, way 1, then the stash, lower slots first. The stash is way 2.
  // Kept out of line for compile time, like the hash it calls.
  function automatic bit sid_find(sid_table_t tbl, logic [59:0] key, output int way,
                                  output int slot);
    /*verilator no_inline_task*/
    for (int w = 0; w < 2; w++) begin
      for (int s2 = 0; s2 < 4; s2++) begin
        if (tbl.way[w][sid_bucket(w, key)][s2].valid
            && tbl.way[w][sid_bucket(w, key)][s2].key == key) begin
          way  = w;
          slot = s2;
          return 1;
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (tbl.stash[i].valid && tbl.stash[i].key == key) begin
        way  = 2;
        slot = i;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void model_sid_reset();
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < SID_BUCKETS; b++) begin
        for (int s2 = 0; s2 < 4; s2++) begin
          sid_shadow.way[w][b][s2] = '{valid: 0, key: '0, handle: 0};
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      sid_shadow.stash[i] = '{valid: 0, key: '0, handle: 0};
    end
    sid_active = sid_shadow;
    for (int h = 0; h < NUM_STREAMS; h++) begin
      sf_shadow[h] = '0;
      sf_active[h] = '0;
    end
    model_sid_refused = 0;
  endfunction

  // SID_INDEX of a location, the stash taken as way 2
  function automatic int sid_index(int way, int slot, logic [59:0] key);
    if (way == 2) begin
      return 'h2000 | slot;
    end
    return (way << 12) | (sid_bucket(way, key) << 2) | slot;
  endfunction

  // Applies a command to the shadow model and returns found, full and the
  // SID_INDEX of the entry found or inserted, -1 for none.
  function automatic void model_sid_command(int cmd, logic [59:0] key, int handle,
                                            output bit found, output bit full,
                                            output int handle_out, output int index);
    int way;
    int slot;
    found      = sid_find(sid_shadow, key, way, slot);
    full       = 0;
    handle_out = handle;
    index      = found ? sid_index(way, slot, key) : -1;
    if (found) begin
      if (way == 2) begin
        handle_out = sid_shadow.stash[slot].handle;
        if (cmd == 1) sid_shadow.stash[slot].handle = handle;
        if (cmd == 2) sid_shadow.stash[slot].valid = 0;
      end else begin
        handle_out = sid_shadow.way[way][sid_bucket(way, key)][slot].handle;
        if (cmd == 1) sid_shadow.way[way][sid_bucket(way, key)][slot].handle = handle;
        if (cmd == 2) sid_shadow.way[way][sid_bucket(way, key)][slot].valid = 0;
      end
      if (cmd != 3) begin
        handle_out = handle;
      end
    end else if (cmd == 1) begin
      int count [2];
      for (int w = 0; w < 2; w++) begin
        count[w] = 0;
        for (int s2 = 0; s2 < 4; s2++) begin
          count[w] += sid_shadow.way[w][sid_bucket(w, key)][s2].valid;
        end
      end
      way = (count[1] < count[0]) ? 1 : 0;
      if (count[way] < 4) begin
        for (int s2 = 3; s2 >= 0; s2--) begin
          if (!sid_shadow.way[way][sid_bucket(way, key)][s2].valid) begin
            slot = s2;
          end
        end
        sid_shadow.way[way][sid_bucket(way, key)][slot] = '{valid: 1, key: key, handle: handle};
        index = sid_index(way, slot, key);
      end else begin
        slot = -1;
        for (int i = 7; i >= 0; i--) begin
          if (!sid_shadow.stash[i].valid) begin
            slot = i;
          end
        end
        if (slot >= 0) begin
          sid_shadow.stash[slot] = '{valid: 1, key: key, handle: handle};
          index = sid_index(2, slot, key);
        end else begin
          full = 1;
          model_sid_refused++;
        end
      end
    end
  endfunction

  function automatic port_mask_t model_split(logic [11:0] vid, mac_t da);
    int way;
    int slot;
    int handle;
    if (!sid_find(sid_active, {vid, da}, way, slot)) begin
      return '0;
    end
    handle = (way == 2) ? sid_active.stash[slot].handle
                        : sid_active.way[way][sid_bucket(way, {vid, da})][slot].handle;
    return sf_active[handle].split_mask;
  endfunction

  function automatic void model_stream(inout frame_record_t rec, input logic [11:0] vid,
                                       input mac_t da, input timestamp_t ts);
    int             way;
    int             slot;
    int             handle;
    stream_filter_t f;
    gate_verdict_t  verdict;
    if (!sid_find(sid_active, {vid, da}, way, slot)) begin
      return;
    end
    handle = (way == 2) ? sid_active.stash[slot].handle
                        : sid_active.way[way][sid_bucket(way, {vid, da})][slot].handle;
    f = sf_active[handle];
    rec.lookup.psfp.stream_valid    = 1;
    rec.lookup.psfp.stream_handle   = stream_handle_t'(handle);
    rec.lookup.psfp.gate_valid      = f.gate_valid;
    rec.lookup.psfp.gate            = f.gate;
    rec.lookup.psfp.meter_valid     = f.meter_valid;
    rec.lookup.psfp.meter           = f.meter;
    rec.lookup.psfp.max_sdu         = f.max_sdu;
    rec.lookup.psfp.block_oversize  = f.block_oversize;
    if (f.gate_valid) begin
      verdict                    = gate_model(f.gate, ts);
      rec.lookup.psfp.gate_open  = verdict.open;
      rec.lookup.psfp.ipv_valid  = verdict.ipv_valid;
      rec.lookup.psfp.ipv        = verdict.ipv;
    end
    rec.lookup.frer.recovery_valid   = f.recovery_valid;
    rec.lookup.frer.recovery_id      = f.recovery_id;
    rec.lookup.frer.seqgen_valid     = f.seqgen_valid;
    rec.lookup.frer.seqgen_id        = stream_handle_t'(handle);
    rec.lookup.frer.rtag_insert_mask = f.rtag_mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected record, written from the forwarding specification
  // ---------------------------------------------------------------------------
  function automatic void model_classify(tb_frame frame);
    frame_record_t rec;
    mac_t          da;
    mac_t          sa;
    logic [15:0]   ethertype;
    logic [15:0]   tci;
    bit            vlan_tagged;
    bit            rtag;
    int            rtag_offset;
    int            port;
    bit            from_cpu;
    bit            directed;
    bit            trapped;
    bit            trap_copy;
    bit            member;
    model_entry_t  entry;
    port_mask_t    fwd;
    logic [11:0]   vid;

    for (int i = 0; i < 6; i++) begin
      da[47-8*i-:8] = frame.at(i);
      sa[47-8*i-:8] = frame.at(6 + i);
    end
    ethertype   = {frame.at(12), frame.at(13)};
    vlan_tagged = ethertype == 16'h8100;
    tci         = {frame.at(14), frame.at(15)};
    rtag_offset = vlan_tagged ? 16 : 12;
    if (vlan_tagged) begin
      ethertype = {frame.at(16), frame.at(17)};
    end
    rtag = ethertype == 16'hF1C1;
    if (rtag) begin
      ethertype = {frame.at(rtag_offset + 6), frame.at(rtag_offset + 7)};
    end
    from_cpu = frame.channel == CPU_CHANNEL;
    port     = from_cpu ? CPU_PORT : frame.channel / 2;
    directed = from_cpu && frame.user.directed;

    rec              = '0;
    rec.channel      = chan_t'(frame.channel);
    rec.ingress_port = port_t'(port);
    rec.timestamp    = frame.timestamp;
    vid              = (vlan_tagged && tci[11:0] != 0) ? tci[11:0] : 12'(model_pvid[port]);
    rec.lookup.vid       = vid;
    rec.lookup.pcp       = vlan_tagged ? tci[15:13] : 3'(model_pcp[port]);
    rec.lookup.dei       = vlan_tagged ? tci[12] : 1'b0;
    rec.lookup.tagged_in = vlan_tagged;
    rec.lookup.tclass    = directed ? frame.user.tclass
                                    : tclass_t'(model_class_map[port][rec.lookup.pcp]);
    rec.lookup.psfp.gate_open    = 1'b1;
    rec.lookup.frer.rtag_present = rtag;
    rec.lookup.frer.rtag_seq     = rtag ? {frame.at(rtag_offset + 4), frame.at(rtag_offset + 5)} : 16'h0;

    trapped   = 0;
    trap_copy = 0;
    if (!from_cpu) begin
      if (da[47:4] == 44'h0180_C200_000 && model_trap_mask[da[3:0]]) begin
        trapped                = 1;
        trap_copy              = model_reserved_copy;
        rec.lookup.trap_reason = TRAP_RESERVED;
      end else if (ethertype == 16'h88F7 && model_ptp_enable) begin
        trapped                = 1;
        trap_copy              = model_ptp_copy;
        rec.lookup.trap_reason = TRAP_PTP;
      end
    end

    member = model_member[vid][port];
    if (model_lookup(vid, da, entry) && !da[40]) begin
      fwd = onehot(entry.port);
    end else begin
      fwd = model_member[vid];
    end
    fwd = fwd & model_member[vid] & ~onehot(port);

    // A source entry that is static, or fresh on this port at lookup, is not
    // updated again at completion.
    frame.source_current = model_lookup(vid, sa, entry)
                           && (entry.static_entry || (entry.port == port && entry.age));

    rec.lookup.untagged_mask = model_untagged[vid];
    rec.lookup.drop_reason   = DROP_NONE;
    if (directed) begin
      rec.directed             = 1;
      rec.ts_request           = frame.user.ts_request;
      rec.ts_tag               = frame.user.tag;
      rec.lookup.dest_mask     = onehot(int'(frame.user.port));
      rec.lookup.untagged_mask = '0;
    end else if (trapped && !trap_copy) begin
      rec.lookup.dest_mask = onehot(CPU_PORT);
    end else if (!member) begin
      rec.lookup.dest_mask = trapped ? onehot(CPU_PORT) : '0;
      if (!trapped) begin
        rec.lookup.drop_reason = DROP_VLAN;
      end
    end else begin
      rec.lookup.dest_mask = fwd | (trapped ? onehot(CPU_PORT) : '0);
      if (!directed) begin
        rec.lookup.dest_mask |= model_split(vid, da) & ~onehot(port);
      end
    end
    if (!directed) begin
      model_stream(rec, vid, da, frame.timestamp);
    end
    if (rec.lookup.drop_reason == DROP_NONE && rec.lookup.dest_mask == '0) begin
      rec.lookup.drop_reason = DROP_NO_DEST;
    end
    frame.expect_record = rec;
  endfunction

  // Completion: length, error, drop, statistics and learning
  function automatic rx_stat_t model_complete(tb_frame frame);
    frame_record_t rec;
    rx_stat_t      stat;
    mac_t          sa;
    int            port;
    bit            learn;
    rec          = frame.expect_record;
    rec.head     = frame.head;
    rec.length   = frame_len_t'(frame.data.size());
    rec.cells    = cell_count_t'(frame.words());
    rec.rx_error = frame.error;
    if (frame.error != RX_OK) begin
      rec.lookup.drop_reason = DROP_RX_ERROR;
    end
    rec.drop = rec.lookup.drop_reason != DROP_NONE;
    if (rec.drop) begin
      rec.lookup.dest_mask = '0;
    end
    if (rec.lookup.drop_reason == DROP_VLAN) begin
      model_vlan_drop++;
    end
    frame.expect_record = rec;

    port = int'(rec.ingress_port);
    for (int i = 0; i < 6; i++) begin
      sa[47-8*i-:8] = frame.at(6 + i);
    end
    learn = frame.error == RX_OK
            && port != CPU_PORT
            && rec.lookup.trap_reason == TRAP_NONE
            && model_member[rec.lookup.vid][port]
            && !sa[40]
            && model_vlan_learn[rec.lookup.vid]
            && model_port_learn[port]
            && !frame.source_current;
    if (learn) begin
      model_learn(rec.lookup.vid, sa, port);
    end

    stat             = '0;
    stat.valid       = 1;
    stat.port        = rec.ingress_port;
    stat.bytes       = frame_len_t'(frame.data.size() + 4);
    stat.drop_reason = rec.lookup.drop_reason;
    stat.rx_error    = frame.error;
    return stat;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel drivers
  // ---------------------------------------------------------------------------
  tb_frame send_queue [NUM_CHANNELS][$];
  tb_frame in_flight  [NUM_CHANNELS][$];
  int      send_word  [NUM_CHANNELS];
  int      idle_percent = 0;
  longint  grants [NUM_CHANNELS];
  int      frame_id = 0;

  function automatic bit channel_valid(int c);
    return c == CPU_CHANNEL ? mgmt_fwd_cpu_valid : mac_fwd_valid[c/2][c%2];
  endfunction

  function automatic bit channel_ready(int c);
    return c == CPU_CHANNEL ? fwd_mgmt_cpu_ready : fwd_mac_ready[c/2][c%2];
  endfunction

  always @(posedge core_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit hold;
      hold = 0;
      if (channel_valid(c) && channel_ready(c)) begin
        tb_frame frame;
        frame = send_queue[c][0];
        grants[c]++;
        if (send_word[c] == 0) begin
          if (c == CPU_CHANNEL) begin
            frame.timestamp = '{sec: tb_ptp_time.sec, ns: tb_ptp_time.ns};
          end
          in_flight[c].push_back(frame);
        end
        if (send_word[c] == frame.words() - 1) begin
          void'(send_queue[c].pop_front());
          send_word[c] = 0;
        end else begin
          send_word[c]++;
        end
      end else if (channel_valid(c)) begin
        hold = 1;
      end
      if (!hold) begin
        bit         present;
        chan_word_t word;
        present = send_queue[c].size() > 0 && $urandom_range(99) >= idle_percent;
        word    = present ? send_queue[c][0].word(send_word[c]) : chan_word_t'('0);
        if (c == CPU_CHANNEL) begin
          mgmt_fwd_cpu_valid <= present;
          mgmt_fwd_cpu_word  <= word;
          mgmt_fwd_cpu_user  <= present ? send_queue[c][0].user : cpu_in_user_t'('0);
        end else begin
          mac_fwd_valid[c/2][c%2] <= present;
          mac_fwd_word[c/2][c%2]  <= word;
          mac_fwd_ts[c/2][c%2]    <= present ? send_queue[c][0].timestamp : timestamp_t'('0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer manager stand-in and issued word monitor
  // ---------------------------------------------------------------------------
  int      monitor_word [NUM_CHANNELS];
  int      write_count = 0;
  bit      last_was_start = 0;
  tb_frame expect_queue [$];
  int      records = 0;

  function automatic cell_addr_t cell_of(int n);
    return cell_addr_t'(n * 5 + 3);
  endfunction

  always @(posedge core_clk) begin
    bm_fwd_wr_cell <= cell_addr_t'($urandom);
    // A start word issued in the cycle of the commit reads the new bank.
    if (core_rst_n && u_dut.regs_stream_commit) begin
      sid_active = sid_shadow;
      sf_active  = sf_shadow;
    end
    if (core_rst_n && fwd_bm_wr_valid) begin
      int      c;
      tb_frame frame;
      c = int'(fwd_bm_wr_chan);
      if (in_flight[c].size() == 0) begin
        $fatal(1, "word issued on channel %0d with no frame sent", c);
      end
      frame = in_flight[c][0];
      if (fwd_bm_wr_word !== frame.word(monitor_word[c])) begin
        $fatal(1, "channel %0d frame %0d word %0d issued corrupted", c, frame.id, monitor_word[c]);
      end
      if (fwd_bm_wr_word.start && last_was_start) begin
        $fatal(1, "start words issued in consecutive cycles");
      end
      bm_fwd_wr_cell <= cell_of(write_count);
      if (monitor_word[c] == 0) begin
        frame.head = cell_of(write_count);
        model_classify(frame);
      end
      write_count++;
      if (fwd_bm_wr_word.last) begin
        void'(in_flight[c].pop_front());
        monitor_word[c] = 0;
        expect_queue.push_back(frame);
      end else begin
        monitor_word[c]++;
      end
    end
    last_was_start <= core_rst_n && fwd_bm_wr_valid && fwd_bm_wr_word.start;
  end

  // ---------------------------------------------------------------------------
  // Record checker
  // ---------------------------------------------------------------------------
  function automatic void show_record(string name, frame_record_t rec);
    $display("  %s: chan %0d port %0d head %h len %0d cells %0d ts %0d.%0d err %0d drop %0d",
             name, rec.channel, rec.ingress_port, rec.head, rec.length, rec.cells,
             rec.timestamp.sec, rec.timestamp.ns, rec.rx_error, rec.drop);
    $display("    dest %b class %0d pcp %0d dei %0d vid %0d tagged %0d untagged %b trap %0d reason %0d",
             rec.lookup.dest_mask, rec.lookup.tclass, rec.lookup.pcp, rec.lookup.dei,
             rec.lookup.vid, rec.lookup.tagged_in, rec.lookup.untagged_mask,
             rec.lookup.trap_reason, rec.lookup.drop_reason);
    $display("    rtag %0d seq %h directed %0d ts_request %0d tag %h admit %b",
             rec.lookup.frer.rtag_present, rec.lookup.frer.rtag_seq, rec.directed,
             rec.ts_request, rec.ts_tag, rec.admit_mask);
  endfunction

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
    end else if (fwd_psfp_rec_valid) begin
      tb_frame  frame;
      rx_stat_t stat;
      if (expect_queue.size() == 0) begin
        $fatal(1, "frame record with no frame completed");
      end
      frame = expect_queue.pop_front();
      stat  = model_complete(frame);
      if (fwd_psfp_rec !== frame.expect_record) begin
        $display("record mismatch, frame %0d", frame.id);
        show_record("expected", frame.expect_record);
        show_record("actual  ", fwd_psfp_rec);
        $fatal(1, "frame record mismatch");
      end
      if (fwd_psfp_rx_stat !== stat) begin
        $fatal(1, "frame %0d receive statistic mismatch: expected %h actual %h",
               frame.id, stat, fwd_psfp_rx_stat);
      end
      records++;
    end else if (fwd_psfp_rx_stat.valid) begin
      $fatal(1, "receive statistic without a record");
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    mgmt_fwd_req <= '{valid: 1'b1, write: write, addr: 16'(addr), wdata: wdata};
    @(posedge core_clk);
    while (!fwd_mgmt_rsp.ready) begin
      @(posedge core_clk);
    end
    rdata = fwd_mgmt_rsp.rdata;
    error = fwd_mgmt_rsp.error;
    mgmt_fwd_req <= '0;
    @(posedge core_clk);
  endtask

  task automatic reg_write(input int addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit          error;
    reg_access(1, addr, wdata, rdata, error);
    if (error) begin
      $fatal(1, "write to %h refused", addr);
    end
  endtask

  task automatic reg_read(input int addr, output logic [31:0] rdata);
    bit error;
    reg_access(0, addr, 0, rdata, error);
    if (error) begin
      $fatal(1, "read of %h refused", addr);
    end
  endtask

  task automatic expect_reg(input int addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== value) begin
      $fatal(1, "%s: register %h reads %h, expected %h", what, addr, rdata, value);
    end
  endtask

  task automatic set_port(int port, int pvid, int pcp, bit learn);
    reg_write(ADDR_PORT_VLAN + 16 * port, {15'h0, learn, 1'b0, 3'(pcp), 12'(pvid)});
    model_pvid[port]       = pvid;
    model_pcp[port]        = pcp;
    model_port_learn[port] = learn;
  endtask

  task automatic set_class_map(int port, int map [8]);
    logic [31:0] value;
    value = '0;
    for (int c = 0; c < 8; c++) begin
      value[4*c+:3] = 3'(map[c]);
      model_class_map[port][c] = map[c];
    end
    reg_write(ADDR_PORT_CLASS + 16 * port, value);
  endtask

  // Status of a table window read until DONE. Every read before DONE must
  // show BUSY, or software could take the last command's result for this one.
  task automatic await_done(input int addr, input longint start, input longint bound,
                            input string what, output logic [31:0] status);
    forever begin
      reg_read(addr, status);
      if (status[1:0] == 2'b10) begin
        break;
      end
      if (status[1:0] != 2'b01) begin
        $fatal(1, "%s: status %h %0d cycles after the command, neither BUSY nor DONE", what,
               status, cycle - start);
      end
      if (cycle - start > bound) begin
        $fatal(1, "%s: command not done in %0d cycles", what, bound);
      end
    end
  endtask

  task automatic vlan_command(int command);
    logic [31:0] status;
    longint      start;
    start = cycle;
    reg_write(ADDR_VLAN_CMD, command);
    await_done(ADDR_VLAN_CMD, start, MGMT_BOUND, "VLAN command", status);
  endtask

  task automatic set_vlan(int vid, port_mask_t member, port_mask_t untagged, bit learn);
    reg_write(ADDR_VLAN_INDEX, vid);
    reg_write(ADDR_VLAN_MEMBER, 32'(member));
    reg_write(ADDR_VLAN_UNTAGGED, 32'(untagged));
    reg_write(ADDR_VLAN_LEARN, 32'(learn));
    vlan_command(2);
    model_member[vid]     = member;
    model_untagged[vid]   = untagged;
    model_vlan_learn[vid] = learn;
  endtask

  task automatic check_vlan(int vid);
    reg_write(ADDR_VLAN_MEMBER, 0);
    reg_write(ADDR_VLAN_INDEX, vid);
    vlan_command(1);
    expect_reg(ADDR_VLAN_MEMBER, 32'(model_member[vid]), "VLAN member read back");
    expect_reg(ADDR_VLAN_UNTAGGED, 32'(model_untagged[vid]), "VLAN untagged read back");
    expect_reg(ADDR_VLAN_LEARN, 32'(model_vlan_learn[vid]), "VLAN learning read back");
  endtask

  task automatic set_traps(logic [15:0] mask, bit reserved_copy, bit ptp_enable, bit ptp_copy);
    reg_write(ADDR_TRAP_MASK, 32'(mask));
    reg_write(ADDR_TRAP_CTRL, {29'h0, ptp_copy, ptp_enable, reserved_copy});
    model_trap_mask     = mask;
    model_reserved_copy = reserved_copy;
    model_ptp_enable    = ptp_enable;
    model_ptp_copy      = ptp_copy;
  endtask

  // FDB command window, status returned as {full, found, done, busy}
  task automatic fdb_command(int command, logic [11:0] vid, mac_t mac, int port, bit static_entry,
                             int index, output logic [31:0] status, output logic [31:0] entry);
    longint start;
    reg_write(ADDR_FDB_MAC_LO, mac[31:0]);
    reg_write(ADDR_FDB_MAC_HI, {4'h0, vid, mac[47:32]});
    reg_write(ADDR_FDB_ENTRY, {23'h0, static_entry, 4'h0, 4'(port)});
    reg_write(ADDR_FDB_INDEX, index);
    start = cycle;
    reg_write(ADDR_FDB_CMD, command);
    await_done(ADDR_FDB_CMD, start, MGMT_BOUND + 64, "FDB command", status);
    reg_read(ADDR_FDB_ENTRY, entry);
  endtask

  // Compare one key between the table and the model
  task automatic check_fdb(logic [11:0] vid, mac_t mac, string what);
    logic [31:0]  status;
    logic [31:0]  entry;
    model_entry_t expect_entry;
    bit           expect_found;
    expect_found = model_lookup(vid, mac, expect_entry);
    fdb_command(CMD_LOOKUP, vid, mac, 0, 0, 0, status, entry);
    if (status[2] != expect_found) begin
      $fatal(1, "%s: FDB lookup of %h found %0d, expected %0d", what, mac, status[2], expect_found);
    end
    if (expect_found && (entry[3:0] != 4'(expect_entry.port) || entry[8] != expect_entry.static_entry
                         || entry[10] != 1'b1)) begin
      $fatal(1, "%s: FDB entry of %h reads port %0d static %0d, expected port %0d static %0d",
             what, mac, entry[3:0], entry[8], expect_entry.port, expect_entry.static_entry);
    end
  endtask

  task automatic fdb_insert(logic [11:0] vid, mac_t mac, int port, bit static_entry);
    logic [31:0] status;
    logic [31:0] entry;
    int          way;
    int          slot;
    bit          found;
    bit          room;
    found = model_find(vid, mac, way, slot);
    room  = found || model_place(vid, mac, way, slot);
    fdb_command(CMD_INSERT, vid, mac, port, static_entry, 0, status, entry);
    if (status[2] != found || status[3] != !room) begin
      $fatal(1, "FDB insert of %h: status %b, expected found %0d full %0d", mac, status, found, !room);
    end
    if (room) begin
      model_fdb[way][bucket_of(way, vid, mac)][slot] = '{1, static_entry, 1, vid, mac, port};
    end
  endtask

  task automatic fdb_delete(logic [11:0] vid, mac_t mac);
    logic [31:0] status;
    logic [31:0] entry;
    int          way;
    int          slot;
    bit          found;
    found = model_find(vid, mac, way, slot);
    fdb_command(CMD_DELETE, vid, mac, 0, 0, 0, status, entry);
    if (status[2] != found) begin
      $fatal(1, "FDB delete of %h: found %0d, expected %0d", mac, status[2], found);
    end
    if (found) begin
      model_fdb[way][bucket_of(way, vid, mac)][slot].valid = 0;
    end
  endtask

  // Compare one bucket of one way, entry by entry
  task automatic check_bucket(int way, int bucket);
    logic [31:0] status;
    logic [31:0] entry;
    logic [31:0] mac_lo;
    logic [31:0] mac_hi;
    for (int s = 0; s < 4; s++) begin
      model_entry_t m;
      m = model_fdb[way][bucket][s];
      fdb_command(CMD_READ, 0, 0, 0, 0, (way << 13) | (bucket << 2) | s, status, entry);
      reg_read(ADDR_FDB_MAC_LO, mac_lo);
      reg_read(ADDR_FDB_MAC_HI, mac_hi);
      if (entry[10] != m.valid || status[2] != m.valid) begin
        $fatal(1, "bucket %0d/%0d slot %0d valid %0d, expected %0d", way, bucket, s, entry[10], m.valid);
      end
      if (m.valid && ({mac_hi[27:0], mac_lo} != {m.vid, m.mac} || entry[3:0] != 4'(m.port)
                      || entry[8] != m.static_entry)) begin
        $fatal(1, "bucket %0d/%0d slot %0d holds %h port %0d, expected %h port %0d",
               way, bucket, s, {mac_hi[27:0], mac_lo}, entry[3:0], {m.vid, m.mac}, m.port);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic helpers
  // ---------------------------------------------------------------------------
  function automatic tb_frame port_frame(int channel, mac_t da, mac_t sa, tag_mode_t mode,
                                         int vid, int pcp, int length);
    tb_frame frame;
    frame           = make_frame(da, sa, mode, vid, pcp, 0, 0, 0, 16'h0800, length);
    frame.channel   = channel;
    frame.timestamp = '{sec: 48'($urandom), ns: 30'($urandom)};
    frame.id        = frame_id++;
    return frame;
  endfunction

  task automatic send(tb_frame frame);
    send_queue[frame.channel].push_back(frame);
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 64) begin
      bit busy;
      @(posedge core_clk);
      busy = expect_queue.size() != 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        busy |= send_queue[c].size() != 0 || in_flight[c].size() != 0;
      end
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  task automatic send_one(tb_frame frame);
    send(frame);
    drain();
  endtask

  function automatic mac_t station(int n);
    return {16'h0200, 32'(n)};
  endfunction

  function automatic int port_channel(int port, int preemptable);
    return 2 * port + preemptable;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_init();
    tb_frame frame;
    // queued before the sweep ends, must wait
    frame = port_frame(port_channel(0, 0), MAC_BROADCAST, station(1), TAG_NONE, 0, 0, 64);
    send(frame);
    wait (fwd_init_done);
    repeat (50) @(posedge core_clk);
    if (records != 0 || grants[0] != 0) begin
      $fatal(1, "frame taken before the core initialisation ended");
    end
    init_done <= 1'b1;
    drain();
    expect_reg(ADDR_STATUS, 1, "status");
    expect_reg(ADDR_AGE_PERIOD, 2059937, "aging period reset");
    expect_reg(ADDR_TRAP_MASK, 32'hFFFF, "trap mask reset");
    expect_reg(ADDR_TRAP_CTRL, 2, "trap control reset");
    expect_reg(ADDR_PORT_VLAN, 32'h0001_0001, "port VLAN reset");
    expect_reg(ADDR_PORT_CLASS + 16 * CPU_PORT, 32'h7654_3210, "class map reset");
    check_vlan(1);
    check_vlan(0);
    check_vlan(4095);
    $display("case init: done");
  endtask

  task automatic case_basic();
    tb_frame frame;
    // learn station 10 on port 0, then unicast to it from port 1
    send_one(port_frame(port_channel(0, 0), MAC_BROADCAST, station(10), TAG_NONE, 0, 0, 64));
    check_fdb(1, station(10), "learned");
    send_one(port_frame(port_channel(1, 1), station(10), station(11), TAG_VLAN, 1, 5, 100));
    send_one(port_frame(port_channel(2, 0), station(10), station(12), TAG_PRIORITY, 0, 3, 61));
    send_one(port_frame(port_channel(0, 1), station(11), station(10), TAG_NONE, 0, 0, 1500));
    // unknown unicast floods, source removed
    send_one(port_frame(port_channel(3, 0), station(99), station(13), TAG_NONE, 0, 0, 64));
    // frame to its own port is dropped with no destination
    send_one(port_frame(port_channel(0, 0), station(11), station(14), TAG_NONE, 0, 0, 64));
    send_one(port_frame(port_channel(1, 0), station(14), station(11), TAG_NONE, 0, 0, 64));
    // R-tag, tagged and untagged
    frame = make_frame(station(10), station(15), TAG_VLAN, 1, 2, 1, 1, 16'hBEEF, 16'h0800, 90);
    frame.channel = port_channel(2, 1);
    frame.id      = frame_id++;
    send_one(frame);
    frame = make_frame(station(10), station(15), TAG_NONE, 0, 0, 0, 1, 16'h1234, 16'h88F8, 90);
    frame.channel = port_channel(2, 1);
    frame.id      = frame_id++;
    send_one(frame);
    // default priority and class map
    begin
      int map [8] = '{7, 6, 5, 4, 3, 2, 1, 0};
      set_port(4 % NUM_PORTS, 1, 6, 1);
      set_class_map(4 % NUM_PORTS, map);
      send_one(port_frame(port_channel(4 % NUM_PORTS, 0), station(10), station(16), TAG_NONE, 0, 0, 64));
      send_one(port_frame(port_channel(4 % NUM_PORTS, 1), station(10), station(16), TAG_VLAN, 1, 1, 64));
    end
    expect_reg(ADDR_PORT_VLAN + 16 * (4 % NUM_PORTS), 32'h0001_6001, "port VLAN read back");
    expect_reg(ADDR_PORT_CLASS + 16 * (4 % NUM_PORTS), 32'h0123_4567, "class map read back");
    $display("case basic: done, %0d records", records);
  endtask

  task automatic case_vlan();
    port_mask_t member;
    logic [31:0] count;
    member = onehot(1) | onehot(2) | onehot(CPU_PORT);
    set_vlan(10, member, onehot(2), 1);
    check_vlan(10);
    // non-member drop
    send_one(port_frame(port_channel(3, 0), MAC_BROADCAST, station(20), TAG_VLAN, 10, 0, 64));
    send_one(port_frame(port_channel(3, 1), station(21), station(20), TAG_VLAN, 10, 0, 64));
    check_fdb(10, station(20), "not learned from a non-member");
    // member flood, then unicast after learning
    send_one(port_frame(port_channel(1, 0), MAC_BROADCAST, station(21), TAG_VLAN, 10, 0, 64));
    send_one(port_frame(port_channel(2, 0), station(21), station(22), TAG_VLAN, 10, 0, 64));
    // PVID 10 on port 2, untagged frames join VLAN 10
    set_port(2, 10, 0, 1);
    send_one(port_frame(port_channel(2, 1), station(23), station(22), TAG_NONE, 0, 0, 64));
    send_one(port_frame(port_channel(2, 1), station(21), station(22), TAG_PRIORITY, 0, 4, 64));
    // VLAN learning off
    set_vlan(11, member, '0, 0);
    send_one(port_frame(port_channel(1, 0), MAC_BROADCAST, station(24), TAG_VLAN, 11, 0, 64));
    check_fdb(11, station(24), "VLAN learning off");
    // port learning off
    set_port(1, 1, 0, 0);
    send_one(port_frame(port_channel(1, 0), MAC_BROADCAST, station(25), TAG_NONE, 0, 0, 64));
    check_fdb(1, station(25), "port learning off");
    set_port(1, 1, 0, 1);
    set_port(2, 1, 0, 1);
    reg_read(ADDR_VLAN_DROP, count);
    if (count != 32'(model_vlan_drop) || count != 2) begin
      $fatal(1, "VLAN drop counter %0d, expected %0d", count, model_vlan_drop);
    end
    $display("case vlan: done");
  endtask

  // A command register takes only its listed values. Any other word, also
  // one whose low bits hold a command, is refused and has no effect.
  task automatic refuse_command(int addr, logic [31:0] value);
    logic [31:0] rdata;
    bit          error;
    reg_access(1, addr, value, rdata, error);
    if (!error) begin
      $fatal(1, "command value %h to %h accepted", value, addr);
    end
  endtask

  task automatic case_command_values();
    logic [31:0] vlan_values [5] = '{32'h8000_0001, 32'h8000_0002, 32'h5, 32'h6, 32'h102};
    logic [31:0] fdb_values  [4] = '{32'h9, 32'h8000_0001, 32'hB, 32'h4000_0003};
    logic [31:0] other_values [3] = '{32'h8000_0001, 32'h102, 32'h5};
    logic [31:0] status;
    logic [31:0] entry;
    port_mask_t  member;
    // VLAN 10 read, then data registers that differ from it
    reg_write(ADDR_VLAN_INDEX, 10);
    vlan_command(1);
    member = ~model_member[10];
    reg_write(ADDR_VLAN_MEMBER, 32'(member));
    foreach (vlan_values[i]) begin
      refuse_command(ADDR_VLAN_CMD, vlan_values[i]);
    end
    expect_reg(ADDR_VLAN_CMD, 2, "refused VLAN commands: status");
    expect_reg(ADDR_VLAN_MEMBER, 32'(member), "refused VLAN commands: data registers");
    check_vlan(10);
    // a new key in the FDB key registers after a lookup that found nothing
    fdb_command(CMD_LOOKUP, 1, station(90), 3, 0, 0, status, entry);
    if (status[3:0] != 4'b0010) begin
      $fatal(1, "refused FDB commands: lookup status %h", status);
    end
    foreach (fdb_values[i]) begin
      refuse_command(ADDR_FDB_CMD, fdb_values[i]);
    end
    expect_reg(ADDR_FDB_CMD, status, "refused FDB commands: status");
    check_fdb(1, station(90), "refused FDB commands");
    foreach (other_values[i]) begin
      refuse_command(ADDR_SID_CMD, other_values[i]);
      refuse_command(ADDR_SF_CMD, other_values[i]);
      refuse_command(ADDR_STREAM_COMMIT, other_values[i]);
    end
    expect_reg(ADDR_STREAM_COMMIT, 0, "refused commit");
    $display("case command values: done");
  endtask

  task automatic case_learning();
    tb_frame frame;
    // station move
    send_one(port_frame(port_channel(0, 0), MAC_BROADCAST, station(30), TAG_NONE, 0, 0, 64));
    check_fdb(1, station(30), "learned on port 0");
    send_one(port_frame(port_channel(2, 1), MAC_BROADCAST, station(30), TAG_NONE, 0, 0, 64));
    check_fdb(1, station(30), "moved to port 2");
    send_one(port_frame(port_channel(1, 0), station(30), station(31), TAG_NONE, 0, 0, 64));
    // a bad frame never moves a station
    send_one(port_frame(port_channel(1, 0), MAC_BROADCAST, station(32), TAG_NONE, 0, 0, 64));
    check_fdb(1, station(32), "learned on port 1");
    frame = port_frame(port_channel(2, 0), MAC_BROADCAST, station(32), TAG_NONE, 0, 0, 200);
    frame.error = RX_FCS;
    send_one(frame);
    check_fdb(1, station(32), "bad FCS leaves the entry on port 1");
    frame = port_frame(port_channel(3, 1), MAC_BROADCAST, station(33), TAG_NONE, 0, 0, 40);
    frame.error = RX_RUNT;
    send_one(frame);
    check_fdb(1, station(33), "runt not learned");
    send_one(port_frame(port_channel(3, 0), station(32), station(34), TAG_NONE, 0, 0, 64));
    // static entries never move
    fdb_insert(1, station(35), 3, 1);
    send_one(port_frame(port_channel(0, 0), MAC_BROADCAST, station(35), TAG_NONE, 0, 0, 64));
    check_fdb(1, station(35), "static entry not moved");
    send_one(port_frame(port_channel(1, 0), station(35), station(31), TAG_NONE, 0, 0, 64));
    // dynamic insert, delete, group source address
    fdb_insert(1, station(36), 2, 0);
    send_one(port_frame(port_channel(0, 0), station(36), station(31), TAG_NONE, 0, 0, 64));
    fdb_delete(1, station(36));
    fdb_delete(1, station(36));
    send_one(port_frame(port_channel(0, 0), station(36), station(31), TAG_NONE, 0, 0, 64));
    send_one(port_frame(port_channel(0, 0), station(36), 48'h0300_0000_0001, TAG_NONE, 0, 0, 64));
    check_fdb(1, 48'h0300_0000_0001, "group source not learned");
    // FDB entry on the CPU port
    fdb_insert(1, station(37), CPU_PORT, 1);
    send_one(port_frame(port_channel(0, 0), station(37), station(31), TAG_NONE, 0, 0, 64));
    $display("case learning: done");
  endtask

  task automatic case_traps();
    tb_frame frame;
    mac_t    bpdu;
    bpdu = 48'h0180_C200_000E;
    send_one(port_frame(port_channel(0, 0), bpdu, station(40), TAG_NONE, 0, 0, 64));
    check_fdb(1, station(40), "trapped frame not learned");
    set_traps(16'hFFFF, 1, 1, 0);
    send_one(port_frame(port_channel(0, 1), bpdu, station(40), TAG_NONE, 0, 0, 64));
    set_traps(16'hBFFF, 0, 1, 0);
    send_one(port_frame(port_channel(1, 0), bpdu, station(41), TAG_NONE, 0, 0, 64));
    send_one(port_frame(port_channel(1, 0), 48'h0180_C200_0003, station(41), TAG_NONE, 0, 0, 64));
    // PTP redirect, copy and disabled
    frame = make_frame(48'h011B_1900_0000, station(42), TAG_VLAN, 1, 7, 0, 0, 0, 16'h88F7, 64);
    frame.channel = port_channel(2, 0);
    frame.id      = frame_id++;
    send_one(frame);
    set_traps(16'hFFFF, 0, 1, 1);
    frame = make_frame(48'h011B_1900_0000, station(42), TAG_NONE, 1, 7, 0, 1, 77, 16'h88F7, 64);
    frame.channel = port_channel(2, 1);
    frame.id      = frame_id++;
    send_one(frame);
    set_traps(16'hFFFF, 0, 0, 0);
    frame = make_frame(48'h011B_1900_0000, station(42), TAG_NONE, 1, 7, 0, 0, 0, 16'h88F7, 64);
    frame.channel = port_channel(2, 1);
    frame.id      = frame_id++;
    send_one(frame);
    // copy from a non-member still reaches the CPU
    set_traps(16'hFFFF, 1, 1, 0);
    send_one(port_frame(port_channel(3, 0), bpdu, station(43), TAG_VLAN, 10, 0, 64));
    set_traps(16'hFFFF, 0, 1, 0);
    $display("case traps: done");
  endtask

  task automatic case_cpu();
    tb_frame frame;
    for (int p = 0; p < NUM_DEST + 1; p++) begin
      frame = port_frame(CPU_CHANNEL, station(50), station(51), TAG_NONE, 0, 0, 20 + 7 * p);
      frame.user = '{tag: 8'(p + 3), ts_request: p[0], tclass: 3'(p), port: 4'(p), directed: 1'b1};
      send_one(frame);
    end
    // not directed: flooded, CPU removed, never learned
    frame = port_frame(CPU_CHANNEL, MAC_BROADCAST, station(52), TAG_NONE, 0, 0, 64);
    send_one(frame);
    check_fdb(1, station(52), "CPU source not learned");
    frame = port_frame(CPU_CHANNEL, 48'h0180_C200_0000, station(52), TAG_VLAN, 10, 0, 64);
    send_one(frame);
    frame = port_frame(CPU_CHANNEL, station(30), station(52), TAG_NONE, 0, 0, 33);
    send_one(frame);
    frame = port_frame(CPU_CHANNEL, station(30), station(52), TAG_NONE, 0, 0, 12);
    send_one(frame);
    $display("case cpu: done");
  endtask

  // Keys that share both buckets differ by a vector the hash maps to zero.
  // The hash is linear, so such vectors come from elimination over the MAC bits.
  task automatic collision_keys(logic [11:0] vid, mac_t base, int count, output mac_t keys [$]);
    logic [21:0] pivot_v [22];
    mac_t        pivot_c [22];
    bit          used    [22];
    for (int i = 0; i < 22; i++) begin
      used[i] = 0;
    end
    keys = {};
    for (int i = 0; i < 48 && keys.size() < count; i++) begin
      logic [31:0] crc;
      logic [21:0] v;
      mac_t        c;
      // the group bit stays clear
      if (i == 40) begin
        continue;
      end
      crc = key_crc(12'h0, mac_t'(48'h1) << i);
      v   = {crc[26:16], crc[10:0]};
      c   = mac_t'(48'h1) << i;
      for (int b = 21; b >= 0; b--) begin
        if (v[b]) begin
          if (used[b]) begin
            v = v ^ pivot_v[b];
            c = c ^ pivot_c[b];
          end else begin
            used[b]    = 1;
            pivot_v[b] = v;
            pivot_c[b] = c;
            break;
          end
        end
      end
      if (v == '0) begin
        keys.push_back(base ^ c);
      end
    end
  endtask

  task automatic case_full_bucket();
    mac_t        keys [$];
    mac_t        base;
    logic [31:0] count;
    int          b0;
    int          b1;
    base = 48'h0200_00AB_CDEF;
    collision_keys(1, base, 10, keys);
    b0 = bucket_of(0, 1, base);
    b1 = bucket_of(1, 1, base);
    for (int i = 0; i < keys.size(); i++) begin
      if (bucket_of(0, 1, keys[i]) != b0 || bucket_of(1, 1, keys[i]) != b1 || keys[i][40]) begin
        $fatal(1, "collision key %h does not share the buckets", keys[i]);
      end
    end
    // eight fill both buckets, the ninth and tenth are counted
    for (int i = 0; i < 10; i++) begin
      send_one(port_frame(port_channel(i % NUM_PORTS, 0), MAC_BROADCAST, keys[i], TAG_NONE, 0, 0, 64));
    end
    reg_read(ADDR_LEARN_FULL, count);
    if (count != 32'(model_learn_full) || count != 2) begin
      $fatal(1, "learn full counter %0d, expected %0d", count, model_learn_full);
    end
    check_bucket(0, b0);
    check_bucket(1, b1);
    check_fdb(1, keys[9], "full bucket not learned");
    // management insert into the full pair reports full
    fdb_insert(1, keys[8], 5, 1);
    // free one, then the insert finds room
    fdb_delete(1, keys[3]);
    fdb_insert(1, keys[8], 5, 1);
    check_bucket(0, b0);
    check_bucket(1, b1);
    reg_write(ADDR_LEARN_FULL, 0);
    expect_reg(ADDR_LEARN_FULL, 0, "learn full counter cleared");
    model_learn_full = 0;
    $display("case full bucket: done");
  endtask

  // Management commands to one bucket pair while frames learn in it
  task automatic case_race();
    mac_t  keys [$];
    mac_t  base;
    int    b0;
    int    b1;
    base = 48'h0200_0012_3456;
    collision_keys(1, base, 8, keys);
    b0 = bucket_of(0, 1, base);
    b1 = bucket_of(1, 1, base);
    // Learners 0 to 2 keep sending to each other while management works on
    // keys 3 to 6 of the same buckets. Their lookups must see their own
    // entries whatever management writes around them.
    for (int k = 0; k < 3; k++) begin
      send_one(port_frame(port_channel(k, 0), MAC_BROADCAST, keys[k], TAG_NONE, 0, 0, 64));
    end
    fork
      begin
        for (int n = 0; n < 60; n++) begin
          send(port_frame(port_channel(n % 3, n % 2), keys[(n + 1) % 3], keys[n % 3], TAG_NONE,
                          0, 0, 64));
          repeat ($urandom_range(3, 12)) @(posedge core_clk);
        end
      end
      begin
        logic [31:0] status;
        logic [31:0] entry;
        for (int n = 0; n < 6; n++) begin
          fdb_command(CMD_INSERT, 1, keys[3 + n % 4], n % NUM_PORTS, n[0], 0, status, entry);
          fdb_command(CMD_LOOKUP, 1, keys[3 + n % 4], 0, 0, 0, status, entry);
          if (!status[2] || entry[3:0] != 4'(n % NUM_PORTS) || entry[8] != n[0]) begin
            $fatal(1, "race: lookup after insert of key %0d reads %h", 3 + n % 4, entry);
          end
          if (n % 3 == 2) begin
            fdb_command(CMD_DELETE, 1, keys[3 + n % 4], 0, 0, 0, status, entry);
          end
        end
      end
    join
    drain();
    repeat (100) @(posedge core_clk);
    // Placement depends on the order the commands met, so compare as a set.
    for (int k = 0; k < 7; k++) begin
      logic [31:0] status;
      logic [31:0] entry;
      int          expect_port;
      bit          expect_found;
      bit          expect_static;
      expect_found  = 1;
      expect_port   = k;
      expect_static = 0;
      if (k >= 3) begin
        int last;
        last = -1;
        for (int n = 0; n < 6; n++) begin
          if (3 + n % 4 == k) begin
            last = n;
          end
        end
        expect_found  = last >= 0 && last % 3 != 2;
        expect_port   = last % NUM_PORTS;
        expect_static = last[0];
      end
      fdb_command(CMD_LOOKUP, 1, keys[k], 0, 0, 0, status, entry);
      if (status[2] != expect_found
          || (expect_found && (entry[3:0] != 4'(expect_port) || entry[8] != expect_static))) begin
        $fatal(1, "race: key %0d found %0d entry %h, expected found %0d port %0d static %0d",
               k, status[2], entry, expect_found, expect_port, expect_static);
      end
    end
    // rebuild the model for these buckets from the table, checked above as a set
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < 4; s++) begin
        logic [31:0] status;
        logic [31:0] entry;
        logic [31:0] mac_lo;
        logic [31:0] mac_hi;
        int          bucket;
        bucket = (w == 0) ? b0 : b1;
        fdb_command(CMD_READ, 0, 0, 0, 0, (w << 13) | (bucket << 2) | s, status, entry);
        reg_read(ADDR_FDB_MAC_LO, mac_lo);
        reg_read(ADDR_FDB_MAC_HI, mac_hi);
        model_fdb[w][bucket][s] = '{entry[10], entry[8], entry[9], mac_hi[27:16],
                                    {mac_hi[15:0], mac_lo}, int'(entry[3:0])};
      end
    end
    for (int k = 0; k < 7; k++) begin
      check_fdb(1, keys[k], "race set");
    end
    $display("case race: done");
  endtask

  // Management changes a key between a frame's lookup and its completion
  task automatic case_static_race();
    tb_frame frame;
    // static insert after the lookup: the late learn must not move it
    idle_percent = 90;
    frame = port_frame(port_channel(1, 0), MAC_BROADCAST, station(80), TAG_NONE, 0, 0, 1500);
    send(frame);
    wait (in_flight[port_channel(1, 0)].size() != 0);
    fdb_insert(1, station(80), 3, 1);
    if (in_flight[port_channel(1, 0)].size() == 0) begin
      $fatal(1, "static race: frame ended before the insert");
    end
    drain();
    check_fdb(1, station(80), "static inserted during the frame");
    // delete after the lookup: the late learn creates the entry again
    send_one(port_frame(port_channel(2, 0), MAC_BROADCAST, station(81), TAG_NONE, 0, 0, 64));
    frame = port_frame(port_channel(2, 1), MAC_BROADCAST, station(81), TAG_NONE, 0, 0, 1500);
    send(frame);
    wait (in_flight[port_channel(2, 1)].size() != 0);
    fdb_delete(1, station(81));
    if (in_flight[port_channel(2, 1)].size() == 0) begin
      $fatal(1, "delete race: frame ended before the delete");
    end
    drain();
    idle_percent = 0;
    check_fdb(1, station(81), "deleted during the frame");
    $display("case static race: done");
  endtask

  // A lookup every other cycle, new stations learning, and management polling
  // Every port at the 64-byte line rate, a new station in every frame. A
  // 64-byte frame takes 84 byte times on the wire, 30.24 core cycles, and
  // the frames here come every 30 cycles.
  task automatic case_learn_rate();
    localparam int FRAMES = 40;
    localparam int PERIOD = 30;
    logic [31:0] overflow;
    logic [31:0] status;
    logic [31:0] entry;
    int          missing;
    reg_write(ADDR_LEARN_OVERFLOW, 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        begin
          repeat (port * 3) @(posedge core_clk);
          for (int n = 0; n < FRAMES; n++) begin
            send(port_frame(port_channel(port, 0), MAC_BROADCAST,
                            station(30000 + n * NUM_PORTS + port), TAG_NONE, 0, 0, 60));
            repeat (PERIOD) @(posedge core_clk);
          end
        end
      join_none
    end
    wait fork;
    drain();
    reg_read(ADDR_LEARN_OVERFLOW, overflow);
    if (overflow != 0) begin
      $fatal(1, "learn rate: %0d of %0d learn requests lost at the 64-byte line rate", overflow,
             FRAMES * NUM_PORTS);
    end
    missing = 0;
    for (int n = 0; n < FRAMES * NUM_PORTS; n++) begin
      fdb_command(CMD_LOOKUP, 1, station(30000 + n), 0, 0, 0, status, entry);
      if (!status[2] || entry[3:0] != 4'(n % NUM_PORTS)) missing++;
    end
    if (missing != 0) $fatal(1, "learn rate: %0d stations not learned", missing);
    $display("case learn rate: done, %0d stations from %0d ports at the 64-byte line rate",
             FRAMES * NUM_PORTS, NUM_PORTS);
    learn_rate_conflicts();
  endtask

  // Learns that meet in one bucket pair at the line rate: new keys that fill
  // both buckets, the same keys moved to other ports, and one new station
  // from every port. The slots must match the model's, in completion order.
  task automatic learn_rate_conflicts();
    localparam int PERIOD = 30;
    localparam int KEYS   = 8;
    mac_t keys [$];
    mac_t base;
    int   b0;
    int   b1;
    base = 48'h0200_0055_0F0F;
    collision_keys(1, base, KEYS, keys);
    if (keys.size() != KEYS) $fatal(1, "learn rate: %0d collision keys", keys.size());
    b0 = bucket_of(0, 1, base);
    b1 = bucket_of(1, 1, base);
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int   port = p;
        automatic mac_t sa;
        if (round == 2) begin
          sa = station(29000);
        end else begin
          sa = keys[(port + round) % keys.size()];
        end
        fork
          begin
            repeat (port * 3) @(posedge core_clk);
            send(port_frame(port_channel(port, 0), MAC_BROADCAST, sa, TAG_NONE, 0, 0, 60));
          end
        join_none
      end
      wait fork;
      repeat (PERIOD) @(posedge core_clk);
    end
    drain();
    check_bucket(0, b0);
    check_bucket(1, b1);
    check_bucket(0, bucket_of(0, 1, station(29000)));
    check_bucket(1, bucket_of(1, 1, station(29000)));
    $display("case learn rate: conflicts done, buckets %0d and %0d", b0, b1);
  endtask

  bit learn_stop;

  // New stations in VLAN 1, one frame every 250 ns (112 and 113 cycles in
  // turn) spread over the ports, each looked up 450 cycles (1 us) after the
  // last frame. The half cycle moves the frames across the phases of a
  // 32-cycle aging visit.
  task automatic learn_stations(int first, int count, string what);
    logic [31:0]  status;
    logic [31:0]  entry;
    logic [31:0]  overflow;
    logic [31:0]  full;
    model_entry_t expect_entry;
    int           missing;
    for (int n = 0; n < count; n++) begin
      send(port_frame(port_channel(n % NUM_PORTS, 0), MAC_BROADCAST, station(first + n), TAG_NONE,
                      0, 0, 60));
      repeat (112 + n % 2) @(posedge core_clk);
    end
    repeat (450) @(posedge core_clk);
    learn_stop = 1;
    drain();
    missing = 0;
    for (int n = 0; n < count; n++) begin
      if (!model_lookup(1, station(first + n), expect_entry)) begin
        $fatal(1, "%s: station %0d not learned by the model", what, n);
      end
      fdb_command(CMD_LOOKUP, 1, station(first + n), 0, 0, 0, status, entry);
      if (!status[2] || entry[3:0] != 4'(expect_entry.port)) begin
        missing++;
      end
    end
    reg_read(ADDR_LEARN_OVERFLOW, overflow);
    reg_read(ADDR_LEARN_FULL, full);
    if (missing != 0 || overflow != 0 || full != 32'(model_learn_full)) begin
      $fatal(1, "%s: %0d of %0d stations missing, LEARN_OVERFLOW %0d, LEARN_FULL %0d",
             what, missing, count, overflow, full);
    end
  endtask

  // Learns taken as a management lookup ends, the lookups written back to
  // back, each as soon as the last is accepted
  task automatic case_learn_commands();
    logic [31:0] rdata;
    bit          error;
    reg_write(ADDR_LEARN_OVERFLOW, 0);
    reg_write(ADDR_FDB_MAC_LO, 32'h0000_7777);
    reg_write(ADDR_FDB_MAC_HI, {4'h0, 12'd1, 16'h0200});
    learn_stop = 0;
    fork
      learn_stations(32000, 40, "learns with commands");
      while (!learn_stop) begin
        reg_access(1, ADDR_FDB_CMD, CMD_LOOKUP, rdata, error);
      end
    join
    $display("case learn commands: done");
  endtask

  // Learns taken as an aging visit ends, a visit every 32 cycles
  task automatic case_learn_aging();
    reg_write(ADDR_AGE_PERIOD, 1);
    learn_stations(32100, 80, "learns with aging");
    $display("case learn aging: done");
  endtask

  // Inserts and lookups of new keys, alternating, each after a random pause
  // so that the aging visits fall at every point of the command. The status
  // checks are in fdb_command.
  task automatic case_fdb_status();
    logic [31:0] status;
    logic [31:0] entry;
    for (int n = 0; n < 80; n++) begin
      repeat ($urandom_range(31)) @(posedge core_clk);
      fdb_insert(1, station(32200 + n), n % NUM_PORTS, 0);
      repeat ($urandom_range(31)) @(posedge core_clk);
      fdb_command(CMD_LOOKUP, 1, station(32200 + n), 0, 0, 0, status, entry);
      if (status[3:2] != 2'b01 || entry[3:0] != 4'(n % NUM_PORTS)) begin
        $fatal(1, "FDB status: lookup %0d status %h entry %h, expected found on port %0d", n,
               status, entry, n % NUM_PORTS);
      end
    end
    reg_write(ADDR_AGE_PERIOD, 0);
    $display("case fdb status: done");
  endtask

  task automatic case_saturate();
    logic [31:0] overflow;
    reg_write(ADDR_LEARN_OVERFLOW, 0);
    fork
      begin
        for (int n = 0; n < 40; n++) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            send(port_frame(c, MAC_BROADCAST, station(4000 + n * NUM_CHANNELS + c), TAG_NONE, 0, 0,
                            c == CPU_CHANNEL ? 64 : 60));
          end
        end
      end
      begin
        logic [31:0] status;
        logic [31:0] entry;
        repeat (50) @(posedge core_clk);
        for (int n = 0; n < 12; n++) begin
          fdb_command(CMD_LOOKUP, 1, station(10), 0, 0, 0, status, entry);
        end
      end
    join
    drain();
    reg_read(ADDR_LEARN_OVERFLOW, overflow);
    $display("case saturate: done, learn requests dropped %0d", overflow);
    reg_write(ADDR_LEARN_OVERFLOW, 0);
  endtask

  // All port channels and the CPU busy at once
  task automatic case_arbiter();
    longint start_grants [NUM_CHANNELS];
    longint start_cycle;
    longint low;
    longint high;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int n = 0; n < 40; n++) begin
        tb_frame frame;
        if (c == CPU_CHANNEL) begin
          frame = port_frame(c, MAC_BROADCAST, station(60), TAG_NONE, 0, 0, 320);
        end else begin
          frame = port_frame(c, station(150 + c), station(100 + c / 2), TAG_NONE, 0, 0, 320);
        end
        send(frame);
      end
    end
    // Every channel starts a frame at once, so measure after the first frames.
    repeat (400) @(posedge core_clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      start_grants[c] = grants[c];
    end
    start_cycle = cycle;
    repeat (1000) @(posedge core_clk);
    low  = 1 << 30;
    high = 0;
    for (int c = 0; c < NUM_PORT_CHANS; c++) begin
      longint n;
      n    = grants[c] - start_grants[c];
      low  = n < low ? n : low;
      high = n > high ? n : high;
    end
    if (high - low > 2) begin
      $fatal(1, "port channels unfairly served: %0d to %0d words", low, high);
    end
    if (grants[CPU_CHANNEL] - start_grants[CPU_CHANNEL] < (cycle - start_cycle) / CPU_GUARANTEE) begin
      $fatal(1, "CPU channel got %0d words in %0d cycles",
             grants[CPU_CHANNEL] - start_grants[CPU_CHANNEL], cycle - start_cycle);
    end
    drain();
    $display("case arbiter: done, port channels %0d to %0d words", low, high);
  endtask

  // Random traffic from every channel against the model
  task automatic case_random(int frames);
    int vids [3] = '{1, 10, 20};
    set_vlan(20, '1, onehot(0) | onehot(3), 1);
    set_vlan(10, onehot(1) | onehot(2) | onehot(CPU_PORT) | onehot(3), onehot(2), 1);
    // learn every station once, so that lookups do not race learning
    for (int s = 0; s < 24; s++) begin
      int port;
      port = s % NUM_PORTS;
      for (int v = 0; v < 3; v++) begin
        send(port_frame(port_channel(port, s % 2), MAC_BROADCAST, station(200 + s), TAG_VLAN,
                        vids[v], 0, 64));
      end
      drain();
    end
    repeat (200) @(posedge core_clk);
    idle_percent = 30;
    for (int n = 0; n < frames; n++) begin
      tb_frame   frame;
      int        c;
      int        s;
      mac_t      da;
      mac_t      sa;
      tag_mode_t mode;
      int        length;
      c = $urandom_range(NUM_CHANNELS - 1);
      if (c == CPU_CHANNEL) begin
        s = $urandom_range(23);
      end else begin
        s = c / 2 + NUM_PORTS * $urandom_range((23 - c / 2) / NUM_PORTS);
      end
      sa = station(200 + s);
      case ($urandom_range(7))
        0:       da = MAC_BROADCAST;
        1:       da = station(300 + $urandom_range(50));
        2:       da = 48'h0180_C200_0000 | 48'($urandom_range(15));
        3:       da = 48'h0100_5E00_0000 | 48'($urandom_range(255));
        default: da = station(200 + $urandom_range(23));
      endcase
      mode   = tag_mode_t'($urandom_range(2));
      length = (c == CPU_CHANNEL) ? $urandom_range(1, 400) : $urandom_range(60, 400);
      frame  = make_frame(da, sa, mode, vids[$urandom_range(2)], $urandom_range(7),
                          $urandom_range(1), $urandom_range(3) == 0, 16'($urandom),
                          ($urandom_range(5) == 0) ? 16'h88F7 : 16'h0800, length);
      frame.channel   = c;
      frame.timestamp = '{sec: 48'($urandom), ns: 30'($urandom)};
      frame.id        = frame_id++;
      if (c == CPU_CHANNEL) begin
        frame.user = cpu_in_user_t'(17'($urandom));
      end
      if ($urandom_range(9) == 0) begin
        frame.error = rx_error_t'($urandom_range(1, 6));
        // a bad frame may carry any source address
        frame.data[11] = 8'($urandom);
      end
      if (c != CPU_CHANNEL && $urandom_range(19) == 0) begin
        frame.data = new[$urandom_range(1, 59)](frame.data);
        frame.error = RX_RUNT;
      end
      send(frame);
      while (send_queue[c].size() > 4) begin
        @(posedge core_clk);
      end
    end
    drain();
    idle_percent = 0;
    $display("case random: done, %0d records", records);
  endtask

  // ---------------------------------------------------------------------------
  // Aging sweep pacing
  // ---------------------------------------------------------------------------
  // Visits are timed at the aging timer's due pulse, because the engine may
  // take a due visit up to 64 cycles later.
  localparam longint AGE_VISIT = 32;                         // cycles, AGE_PERIOD of 1

  bit     sweep_watch;
  longint sweep_last_due;
  int     sweep_visits;
  int     sweep_pads;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      sweep_pads <= 0;
    end
    if (!sweep_watch) begin
      sweep_last_due <= -1;
      sweep_visits   <= 0;
    end else if (u_dut.u_fdb.u_aging.tick) begin
      if (sweep_last_due >= 0) begin
        if (cycle - sweep_last_due == AGE_VISIT + SWEEP_PAD) begin
          if (sweep_pads > 0 && sweep_visits != arn_fwd_pkg::FDB_BUCKETS - 1) begin
            $fatal(1, "aging sweep of %0d visits between pauses, expected %0d",
                   sweep_visits + 1, arn_fwd_pkg::FDB_BUCKETS);
          end
          sweep_pads   <= sweep_pads + 1;
          sweep_visits <= 0;
        end else if (cycle - sweep_last_due == AGE_VISIT) begin
          sweep_visits <= sweep_visits + 1;
        end else begin
          $fatal(1, "aging visits %0d cycles apart, expected %0d or %0d after the last index",
                 cycle - sweep_last_due, AGE_VISIT, AGE_VISIT + SWEEP_PAD);
        end
      end
      sweep_last_due <= cycle;
    end
  end

  // Aging with the shortest period
  task automatic case_aging();
    longint period;
    longint learned;
    tb_frame frame;
    period = AGE_UNIT + SWEEP_PAD;
    fdb_insert(1, station(70), 4 % NUM_PORTS, 1);
    reg_write(ADDR_AGE_PERIOD, 1);
    sweep_watch = 1'b1;
    send_one(port_frame(port_channel(1, 0), MAC_BROADCAST, station(71), TAG_NONE, 0, 0, 64));
    send_one(port_frame(port_channel(2, 0), MAC_BROADCAST, station(72), TAG_NONE, 0, 0, 64));
    learned = cycle;
    // station 72 keeps sending every eighth of a period
    while (cycle - learned < AGE_UNIT - 300 - AGE_UNIT / 8) begin
      repeat (int'(AGE_UNIT / 8)) @(posedge core_clk);
      send_one(port_frame(port_channel(2, 0), MAC_BROADCAST, station(72), TAG_NONE, 0, 0, 64));
    end
    while (cycle - learned < AGE_UNIT - 300) begin
      @(posedge core_clk);
    end
    check_fdb(1, station(71), "not aged before one period");
    while (cycle - learned < 2 * period + 4 * SWEEP_PAD + 1000) begin
      repeat (int'(AGE_UNIT / 8)) @(posedge core_clk);
      check_fdb(1, station(72), "entry in use never ages");
      send_one(port_frame(port_channel(2, 0), MAC_BROADCAST, station(72), TAG_NONE, 0, 0, 64));
    end
    begin
      int way;
      int slot;
      if (model_find(1, station(71), way, slot)) begin
        model_fdb[way][bucket_of(way, 1, station(71))][slot].valid = 0;
      end
    end
    check_fdb(1, station(71), "aged after two periods");
    check_fdb(1, station(72), "refreshed entry kept");
    check_fdb(1, station(70), "static entry kept");
    sweep_watch = 1'b0;
    if (sweep_pads < 2) begin
      $fatal(1, "aging sweep paused %0d times in two periods", sweep_pads);
    end
    $display("case aging: %0d sweep pauses of %0d cycles, visits every %0d cycles",
             sweep_pads, SWEEP_PAD, AGE_VISIT);
    reg_write(ADDR_AGE_PERIOD, 0);
    $display("case aging: done");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Stream cases
  // ---------------------------------------------------------------------------
  task automatic sid_command(int cmd, logic [59:0] key, int handle, string what);
    logic [31:0] status;
    logic [31:0] rdata;
    bit          found;
    bit          full;
    int          handle_out;
    int          index;
    reg_write(ADDR_SID_MAC_LO, key[31:0]);
    reg_write(ADDR_SID_MAC_HI, {4'h0, key[59:48], key[47:32]});
    reg_write(ADDR_SID_HANDLE, handle);
    reg_write(ADDR_SID_CMD, cmd);
    for (int i = 0; i < 40; i++) begin
      reg_read(ADDR_SID_CMD, status);
      if (!status[0]) begin
        break;
      end
    end
    model_sid_command(cmd, key, handle, found, full, handle_out, index);
    if (status[3:0] !== {full, found, 2'b10}) begin
      $fatal(1, "%s: stream command %0d on %h status %b, expected found %0d full %0d",
             what, cmd, key, status[3:0], found, full);
    end
    if (cmd == 3 && found) begin
      reg_read(ADDR_SID_HANDLE, rdata);
      if (rdata != 32'(handle_out)) begin
        $fatal(1, "%s: lookup of %h gives handle %0d, expected %0d", what, key, rdata, handle_out);
      end
    end
    if (index >= 0) begin
      reg_read(ADDR_SID_INDEX, rdata);
      if (rdata != 32'(index)) begin
        $fatal(1, "%s: stream command %0d on %h gives SID_INDEX %h, expected %h", what, cmd, key,
               rdata, index);
      end
    end
  endtask

  function automatic stream_filter_t random_filter();
    stream_filter_t f;
    f                = stream_filter_t'({$urandom, $urandom, $urandom});
    f.max_sdu        = $urandom_range(1) ? '0 : frame_len_t'($urandom_range(60, 2000));
    f.split_mask     = ($urandom_range(3) == 0) ? port_mask_t'($urandom) : '0;
    f.rtag_mask      = port_mask_t'($urandom);
    return f;
  endfunction

  task automatic sf_write(int handle, stream_filter_t f);
    logic [31:0] status;
    reg_write(ADDR_SF_INDEX, handle);
    reg_write(ADDR_SF_GATE, {f.gate_valid, 23'h0, 8'(f.gate)});
    reg_write(ADDR_SF_METER, {f.meter_valid, 22'h0, 9'(f.meter)});
    reg_write(ADDR_SF_SDU, {f.block_oversize, 17'h0, f.max_sdu});
    reg_write(ADDR_SF_FRER, {f.recovery_valid, f.seqgen_valid, 22'h0, 8'(f.recovery_id)});
    reg_write(ADDR_SF_SPLIT, 32'(f.split_mask));
    reg_write(ADDR_SF_RTAG, 32'(f.rtag_mask));
    reg_write(ADDR_SF_CMD, 2);
    do begin
      reg_read(ADDR_SF_CMD, status);
    end while (status[0]);
    sf_shadow[handle] = f;
  endtask

  task automatic sf_check(int handle);
    logic [31:0] status;
    logic [31:0] rdata;
    stream_filter_t f;
    f = sf_shadow[handle];
    reg_write(ADDR_SF_INDEX, handle);
    reg_write(ADDR_SF_CMD, 1);
    do begin
      reg_read(ADDR_SF_CMD, status);
    end while (status[0]);
    reg_read(ADDR_SF_GATE, rdata);
    if (rdata !== {f.gate_valid, 23'h0, 8'(f.gate)}) $fatal(1, "filter %0d gate %h", handle, rdata);
    reg_read(ADDR_SF_SDU, rdata);
    if (rdata !== {f.block_oversize, 17'h0, f.max_sdu}) $fatal(1, "filter %0d sdu %h", handle, rdata);
    reg_read(ADDR_SF_SPLIT, rdata);
    if (rdata !== 32'(f.split_mask)) $fatal(1, "filter %0d split %h", handle, rdata);
  endtask

  task automatic stream_commit();
    logic [31:0] status;
    reg_write(ADDR_STREAM_COMMIT, 1);
    do begin
      reg_read(ADDR_STREAM_COMMIT, status);
    end while (status[0]);
  endtask

  // keys that share both buckets of base, by the linearity of the remainder
  task automatic stream_collision_keys(logic [59:0] base, int count, output logic [59:0] keys [$]);
    logic [2*SID_BKT_W-1:0] pivot_v [2*SID_BKT_W];
    logic [59:0]            pivot_c [2*SID_BKT_W];
    bit                     used    [2*SID_BKT_W];
    for (int i = 0; i < 2 * SID_BKT_W; i++) begin
      used[i] = 0;
    end
    keys = {};
    for (int i = 0; i < 48 && keys.size() < count; i++) begin
      logic [31:0]            crc;
      logic [2*SID_BKT_W-1:0] v;
      logic [59:0]            c;
      if (i == 40) begin
        continue;
      end
      crc = key_crc(12'h0, mac_t'(48'h1) << i);
      v   = {crc[16+:SID_BKT_W], crc[0+:SID_BKT_W]};
      c   = 60'(48'h1) << i;
      for (int b = 2 * SID_BKT_W - 1; b >= 0; b--) begin
        if (v[b]) begin
          if (used[b]) begin
            v = v ^ pivot_v[b];
            c = c ^ pivot_c[b];
          end else begin
            used[b]    = 1;
            pivot_v[b] = v;
            pivot_c[b] = c;
            break;
          end
        end
      end
      if (v == '0) begin
        keys.push_back(base ^ c);
      end
    end
  endtask

  task automatic case_stream_full();
    logic [59:0] keys [$];
    logic [59:0] base;
    logic [31:0] rdata;
    base = {12'd7, 48'h0200_0012_3456};
    stream_collision_keys(base, 17, keys);
    if (keys.size() != 17) begin
      $fatal(1, "stream full: only %0d collision keys", keys.size());
    end
    for (int i = 0; i < 17; i++) begin
      if (sid_bucket(0, keys[i]) != sid_bucket(0, base) || sid_bucket(1, keys[i]) != sid_bucket(1, base)) begin
        $fatal(1, "stream full: key %h does not share the buckets", keys[i]);
      end
      sid_command(1, keys[i], i, "stream full insert");
      if (i >= 8 && i < 16) begin
        reg_read(ADDR_SID_INDEX, rdata);
        if (!rdata[13] || rdata[2:0] != 3'(i - 8)) begin
          $fatal(1, "stream full: key %0d index %h, expected stash entry %0d", i, rdata, i - 8);
        end
      end
    end
    // lookups of the first two stash entries and of a way entry
    sid_command(3, keys[8], 0, "stream full stash lookup");
    sid_command(3, keys[9], 0, "stream full stash lookup");
    sid_command(3, keys[2], 0, "stream full way lookup");
    expect_reg(ADDR_SID_REFUSED, 1, "stream full: refused counter");
    sid_command(1, keys[16], 16, "stream full second refusal");
    expect_reg(ADDR_SID_REFUSED, 2, "stream full: refused counter");
    sid_command(3, keys[12], 0, "stream full stash lookup");
    // a delete in a way makes room for the refused key
    sid_command(2, keys[3], 0, "stream full delete");
    sid_command(1, keys[16], 16, "stream full insert after delete");
    reg_write(ADDR_SID_REFUSED, 0);
    model_sid_refused = 0;
    expect_reg(ADDR_SID_REFUSED, 0, "stream full: counter cleared");
    for (int i = 0; i < 17; i++) begin
      sid_command(2, keys[i], 0, "stream full clean up");
    end
    $display("case stream_full: done");
  endtask

  // Fill to NUM_STREAMS with random keys, commit, find every stream by
  // command and a sample by frames.
  logic [59:0] stream_keys [$];

  task automatic case_stream_fill();
    int handles [$];
    stream_keys = {};
    for (int i = 0; i < NUM_STREAMS; i++) begin
      logic [59:0] key;
      int          way;
      int          slot;
      do begin
        key = {($urandom_range(1) ? 12'd1 : 12'($urandom_range(1, 4095))),
               8'h02, 40'({$urandom, $urandom})};
      end while (sid_find(sid_shadow, key, way, slot));
      stream_keys.push_back(key);
      sid_command(1, key, i, "stream fill");
    end
    if (model_sid_refused != 0) begin
      $fatal(1, "stream fill: %0d of %0d inserts refused", model_sid_refused, NUM_STREAMS);
    end
    for (int h = 0; h < NUM_STREAMS; h++) begin
      sf_write(h, random_filter());
    end
    stream_commit();
    expect_reg(ADDR_STREAM_COMMIT, 2, "stream fill: bank after commit");
    // the shadow copy equals the committed bank
    for (int i = 0; i < NUM_STREAMS; i++) begin
      sid_command(3, stream_keys[i], 0, "stream fill lookup");
    end
    for (int i = 0; i < 16; i++) begin
      sf_check($urandom_range(NUM_STREAMS - 1));
    end
    for (int n = 0; n < 600; n++) begin
      logic [59:0] key;
      int          c;
      tb_frame     frame;
      key   = stream_keys[$urandom_range(NUM_STREAMS - 1)];
      c     = port_channel($urandom_range(NUM_PORTS - 1), $urandom_range(1));
      frame = port_frame(c, key[47:0], station(500 + c / 2), key[59:48] == 1 ? TAG_NONE : TAG_VLAN,
                         int'(key[59:48]), $urandom_range(7), $urandom_range(60, 300));
      send(frame);
      while (send_queue[c].size() > 3) begin
        @(posedge core_clk);
      end
    end
    drain();
    $display("case stream_fill: done, %0d streams", NUM_STREAMS);
  endtask

  // Table changes and a commit while frames of the streams flow
  task automatic case_stream_commit();
    for (int round = 0; round < 3; round++) begin
      fork
        begin
          idle_percent = 20;
          for (int n = 0; n < 500; n++) begin
            logic [59:0] key;
            int          c;
            key = stream_keys[$urandom_range(stream_keys.size() - 1)];
            c   = port_channel($urandom_range(NUM_PORTS - 1), $urandom_range(1));
            send(port_frame(c, key[47:0], station(500 + c / 2), key[59:48] == 1 ? TAG_NONE : TAG_VLAN,
                            int'(key[59:48]), $urandom_range(7), $urandom_range(60, 200)));
            while (send_queue[c].size() > 2) begin
              @(posedge core_clk);
            end
          end
        end
        begin
          for (int i = 0; i < 30; i++) begin
            int k;
            k = $urandom_range(stream_keys.size() - 1);
            case ($urandom_range(2))
              0: sid_command(1, stream_keys[k], $urandom_range(NUM_STREAMS - 1), "commit change");
              1: sid_command(2, stream_keys[k], 0, "commit delete");
              default: sf_write($urandom_range(NUM_STREAMS - 1), random_filter());
            endcase
          end
          stream_commit();
        end
      join
      drain();
      idle_percent = 0;
    end
    $display("case stream_commit: done");
  endtask

  initial begin
    logic [31:0] overflow;
    core_rst_n         = 1'b0;
    mac_fwd_valid      = '0;
    mac_fwd_word       = '0;
    mac_fwd_ts         = '0;
    mgmt_fwd_cpu_valid = 1'b0;
    mgmt_fwd_cpu_word  = '0;
    mgmt_fwd_cpu_user  = '0;
    mgmt_fwd_req       = '0;
    init_done          = 1'b0;
    sweep_watch        = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      send_word[c]    = 0;
      monitor_word[c] = 0;
      grants[c]       = 0;
    end
    model_reset();
    repeat (5) @(posedge core_clk);
    core_rst_n <= 1'b1;

    case_init();
    reg_write(ADDR_AGE_PERIOD, 0);
    if (FDB_ONLY) begin
      case_learn_rate();
      case_learn_commands();
      case_learn_aging();
      case_fdb_status();
      $display("PASS");
      $finish;
    end
    case_basic();
    case_vlan();
    case_command_values();
    case_learning();
    case_traps();
    case_cpu();
    case_full_bucket();
    case_race();
    case_arbiter();
    case_random(10000);
    case_static_race();
    case_saturate();
    case_aging();
    expect_reg(ADDR_STREAM_COMMIT, 0, "stream commit reset");
    case_stream_full();
    case_stream_fill();
    case_stream_commit();

    reg_read(ADDR_LEARN_OVERFLOW, overflow);
    $display("records checked %0d, learn requests dropped %0d", records, overflow);
    if (overflow != 0) begin
      $fatal(1, "learn requests dropped, the model learned them");
    end
    if (records != frame_id) begin
      $fatal(1, "%0d frames sent, %0d records", frame_id, records);
    end
    $display("PASS");
    $finish;
  end

endmodule
