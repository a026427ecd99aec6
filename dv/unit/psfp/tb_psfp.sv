// =============================================================================
// tb_psfp.sv : stream filtering and policing testbench
// =============================================================================

module tb_psfp;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Figures from the register specification
  // ---------------------------------------------------------------------------
  localparam int ADDR_MIN_INTERVAL       = 'h000;
  localparam int ADDR_POOL_SIZE          = 'h004;
  localparam int ADDR_GATE_INDEX         = 'h100;
  localparam int ADDR_GATE_CTRL          = 'h104;
  localparam int ADDR_GATE_LIST          = 'h108;
  localparam int ADDR_GATE_CYCLE_TIME    = 'h10C;
  localparam int ADDR_GATE_CYCLE_EXT     = 'h110;
  localparam int ADDR_GATE_BASE_NS       = 'h114;
  localparam int ADDR_GATE_BASE_SEC_LOW  = 'h118;
  localparam int ADDR_GATE_BASE_SEC_HIGH = 'h11C;
  localparam int ADDR_GATE_CMD           = 'h120;
  localparam int ADDR_GATE_OPER          = 'h124;
  localparam int ADDR_POOL_INDEX         = 'h200;
  localparam int ADDR_POOL_STATE         = 'h204;
  localparam int ADDR_POOL_INTERVAL      = 'h208;
  localparam int ADDR_POOL_CMD           = 'h20C;
  localparam int ADDR_METER_INDEX        = 'h300;
  localparam int ADDR_METER_CIR          = 'h304;
  localparam int ADDR_METER_CBS          = 'h308;
  localparam int ADDR_METER_EIR          = 'h30C;
  localparam int ADDR_METER_EBS          = 'h310;
  localparam int ADDR_METER_CTRL         = 'h314;
  localparam int ADDR_METER_CMD          = 'h318;
  localparam int ADDR_METER_MARK_RED     = 'h400;
  localparam int ADDR_INVALID_RX_ENABLE  = 'h600;
  localparam int ADDR_CLOSED_INVALID_RX  = 'h680;
  localparam int ADDR_STREAM_BLOCKED     = 'h800;

  localparam int     LATENCY      = 6;
  localparam int     MIN_INTERVAL = 1000;
  localparam longint SEC          = 64'd1_000_000_000;
  localparam longint TIME_SEC     = 5;
  localparam longint LAG_MAX      = 2000;
  localparam longint WATCHDOG     = 4_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and time
  // ---------------------------------------------------------------------------
  // The PTP time runs at 2 ns a cycle from second 5, moved by the steps.
  logic         core_clk = 1'b0;
  logic         core_rst_n = 1'b0;
  longint       cycle = 0;
  longint       offset_ns = 0;
  longint       step_ns = 0;
  bit           step_request = 0;
  ptp_time_t    tb_ptp_time;
  logic         tb_discontinuity = 1'b0;
  cycle_count_t tb_cycle_count;

  always #1 core_clk = ~core_clk;

  function automatic longint now_ns();
    return TIME_SEC * SEC + 2 * cycle + offset_ns;
  endfunction

  always @(posedge core_clk) begin
    longint t;
    if (step_request) begin
      offset_ns    = offset_ns + step_ns;
      step_request = 0;
      tb_discontinuity <= 1'b1;
    end else begin
      tb_discontinuity <= 1'b0;
    end
    t               = TIME_SEC * SEC + 2 * cycle + offset_ns;
    cycle          <= cycle + 1;
    tb_cycle_count <= cycle_count_t'(cycle);
    tb_ptp_time    <= '{sec: 48'(t / SEC), ns: 30'(t % SEC), frac: 32'($urandom)};
    if (cycle > WATCHDOG) begin
      $fatal(1, "cycle watchdog expired");
    end
  end

  // Class tables of the ingress ports, a random permutation each
  tclass_t [NUM_DEST-1:0][7:0] class_map;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  gate_query_t   fwd_psfp_gate_query;
  gate_verdict_t psfp_fwd_gate_verdict;
  logic          fwd_psfp_rec_valid;
  frame_record_t fwd_psfp_rec;
  logic          psfp_bm_rec_valid;
  frame_record_t psfp_bm_rec;
  stream_stat_t  psfp_mgmt_stream_stat;
  reg_req_t      mgmt_psfp_req;
  reg_rsp_t      psfp_mgmt_rsp;

  arn_psfp u_dut (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .tb_ptp_time           (tb_ptp_time),
    .tb_discontinuity      (tb_discontinuity),
    .tb_cycle_count        (tb_cycle_count),
    .fwd_psfp_gate_query   (fwd_psfp_gate_query),
    .psfp_fwd_gate_verdict (psfp_fwd_gate_verdict),
    .fwd_psfp_class_map    (class_map),
    .fwd_psfp_rec_valid    (fwd_psfp_rec_valid),
    .fwd_psfp_rec          (fwd_psfp_rec),
    .psfp_bm_rec_valid     (psfp_bm_rec_valid),
    .psfp_bm_rec           (psfp_bm_rec),
    .fwd_psfp_rx_stat      ('0),
    .psfp_mgmt_rx_stat     (),
    .psfp_mgmt_stream_stat (psfp_mgmt_stream_stat),
    .mgmt_psfp_req         (mgmt_psfp_req),
    .psfp_mgmt_rsp         (psfp_mgmt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    mgmt_psfp_req <= '{valid: 1'b1, write: write, addr: 16'(addr), wdata: wdata};
    @(posedge core_clk);
    while (!psfp_mgmt_rsp.ready) begin
      @(posedge core_clk);
    end
    rdata = psfp_mgmt_rsp.rdata;
    error = psfp_mgmt_rsp.error;
    mgmt_psfp_req <= '0;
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

  // Waits for a window command and returns its status.
  task automatic command(input int addr, input int value, output logic [31:0] status);
    reg_write(addr, value);
    for (int i = 0; i < 4000; i++) begin
      reg_read(addr, status);
      if (!status[0]) begin
        return;
      end
    end
    $fatal(1, "command %0d at %h not done", value, addr);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: meters, written from the specification
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cir;
    longint cbs;
    longint eir;
    longint ebs;
    bit     coupling;
    bit     color_aware;
    bit     drop_yellow;
    bit     mark_enable;
    longint committed;
    longint excess;
    longint last;
    bit     mark_red;
  } model_meter_t;

  model_meter_t model_meter [NUM_METERS];

  function automatic color_t model_metering(int m, longint t, longint length, bit dei);
    longint elapsed;
    longint c1;
    longint overflow;
    longint e1;
    longint bytes;
    color_t color;
    elapsed = (t - model_meter[m].last) & ((64'd1 << 40) - 1);
    if (elapsed > (64'd1 << 26) - 1) begin
      elapsed = (64'd1 << 26) - 1;
    end
    model_meter[m].last = t;
    c1       = model_meter[m].committed + ((elapsed * model_meter[m].cir) >> 8);
    overflow = 0;
    if (c1 > (model_meter[m].cbs << 16)) begin
      overflow = c1 - (model_meter[m].cbs << 16);
      c1       = model_meter[m].cbs << 16;
    end
    e1 = model_meter[m].excess + ((elapsed * model_meter[m].eir) >> 8)
         + (model_meter[m].coupling ? overflow : 0);
    if (e1 > (model_meter[m].ebs << 16)) begin
      e1 = model_meter[m].ebs << 16;
    end
    bytes = length << 16;
    if (model_meter[m].mark_red) begin
      color = COLOR_RED;
    end else if ((!model_meter[m].color_aware || !dei) && bytes <= c1) begin
      color = COLOR_GREEN;
      c1    = c1 - bytes;
    end else if (bytes <= e1) begin
      color = COLOR_YELLOW;
      e1    = e1 - bytes;
    end else begin
      color = COLOR_RED;
      if (model_meter[m].mark_enable) begin
        model_meter[m].mark_red = 1;
      end
    end
    model_meter[m].committed = c1;
    model_meter[m].excess    = e1;
    return color;
  endfunction

  task automatic write_meter(int m, longint cir, longint cbs, longint eir, longint ebs,
                             bit coupling, bit color_aware, bit drop_yellow, bit mark_enable);
    logic [31:0] status;
    reg_write(ADDR_METER_INDEX, m);
    reg_write(ADDR_METER_CIR, 32'(cir));
    reg_write(ADDR_METER_CBS, 32'(cbs));
    reg_write(ADDR_METER_EIR, 32'(eir));
    reg_write(ADDR_METER_EBS, 32'(ebs));
    reg_write(ADDR_METER_CTRL, {28'h0, mark_enable, drop_yellow, color_aware, coupling});
    command(ADDR_METER_CMD, 2, status);
    // the buckets are filled through the pipeline within a few cycles
    repeat (8) @(posedge core_clk);
    model_meter[m] = '{cir: cir, cbs: cbs, eir: eir, ebs: ebs, coupling: coupling,
                       color_aware: color_aware, drop_yellow: drop_yellow,
                       mark_enable: mark_enable, committed: cbs << 16, excess: ebs << 16,
                       last: 0, mark_red: 0};
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: per-stream state and the record outcome
  // ---------------------------------------------------------------------------
  bit model_blocked [NUM_STREAMS];
  bit model_closed  [NUM_STREAM_GATES];
  bit model_enable  [NUM_STREAM_GATES];

  typedef struct packed {
    frame_record_t record;
    stream_stat_t  stat;
  } expect_t;

  int unsigned count_green;
  int unsigned count_yellow;
  int unsigned count_red;

  function automatic expect_t model_policing(frame_record_t rec, longint t);
    expect_t    result;
    psfp_info_t info;
    bit         checked;
    bit         fail_sdu;
    bit         fail_gate;
    bit         sdu_fail;
    bit         red;
    color_t     color;
    info            = rec.lookup.psfp;
    result.record   = rec;
    result.stat     = '0;
    checked = info.stream_valid && !rec.drop && rec.rx_error == RX_OK;
    if (!checked) begin
      return result;
    end
    sdu_fail  = info.max_sdu != 0 && rec.length > info.max_sdu;
    fail_sdu  = model_blocked[info.stream_handle] || sdu_fail;
    if (!model_blocked[info.stream_handle] && sdu_fail && info.block_oversize) begin
      model_blocked[info.stream_handle] = 1;
    end
    fail_gate = !fail_sdu && info.gate_valid && !info.gate_open;
    if (fail_gate && model_enable[info.gate]) begin
      model_closed[info.gate] = 1;
    end
    color = COLOR_GREEN;
    red   = 0;
    if (!fail_sdu && !fail_gate && info.meter_valid) begin
      color = model_metering(int'(info.meter), t, longint'(rec.length) + 4, rec.lookup.dei);
      red   = color == COLOR_RED || (color == COLOR_YELLOW && model_meter[info.meter].drop_yellow);
      case (color)
        COLOR_GREEN:  count_green++;
        COLOR_YELLOW: count_yellow++;
        default:      count_red++;
      endcase
    end
    result.record.lookup.psfp.sdu_fail = fail_sdu;
    result.record.lookup.psfp.color    = color;
    if (fail_sdu || fail_gate || red) begin
      result.record.drop               = 1;
      result.record.lookup.dest_mask   = '0;
      result.record.lookup.drop_reason = fail_sdu ? DROP_SDU : DROP_FILTER;
    end else begin
      if (info.ipv_valid) begin
        result.record.lookup.tclass = class_map[rec.ingress_port][info.ipv];
      end
      if (color == COLOR_YELLOW) begin
        result.record.lookup.dei = 1;
      end
    end
    result.stat.valid           = 1;
    result.stat.handle          = info.stream_handle;
    result.stat.matching        = 1;
    result.stat.passing_sdu     = !fail_sdu;
    result.stat.not_passing_sdu = fail_sdu;
    result.stat.passing         = !fail_sdu && !fail_gate;
    result.stat.not_passing     = fail_gate;
    result.stat.red             = red;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Record driver and checker
  // ---------------------------------------------------------------------------
  // Every record must leave exactly LATENCY cycles after it enters.
  frame_record_t record_queue [$];
  expect_t       expect_pipe  [LATENCY+1];
  bit            expect_valid [LATENCY+1];
  int unsigned   records_out;
  int unsigned   stats_out;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      fwd_psfp_rec_valid <= 1'b0;
      for (int i = 0; i <= LATENCY; i++) begin
        expect_valid[i] = 0;
      end
    end else begin
      // outputs of the cycle that ends now
      if (psfp_bm_rec_valid !== expect_valid[LATENCY]) begin
        $fatal(1, "record valid %b, expected %b", psfp_bm_rec_valid, expect_valid[LATENCY]);
      end
      if (expect_valid[LATENCY]) begin
        if (psfp_bm_rec !== expect_pipe[LATENCY].record) begin
          $display("expected %p", expect_pipe[LATENCY].record);
          $display("actual   %p", psfp_bm_rec);
          $fatal(1, "record mismatch");
        end
        records_out++;
      end
      if (psfp_mgmt_stream_stat.valid !== (expect_valid[LATENCY] && expect_pipe[LATENCY].stat.valid)) begin
        $fatal(1, "stream counter event valid %b, expected %b", psfp_mgmt_stream_stat.valid,
               expect_valid[LATENCY] && expect_pipe[LATENCY].stat.valid);
      end
      if (psfp_mgmt_stream_stat.valid) begin
        if (psfp_mgmt_stream_stat !== expect_pipe[LATENCY].stat) begin
          $fatal(1, "stream counter event %p, expected %p", psfp_mgmt_stream_stat,
                 expect_pipe[LATENCY].stat);
        end
        stats_out++;
      end

      for (int i = LATENCY; i > 0; i--) begin
        expect_pipe[i]  = expect_pipe[i-1];
        expect_valid[i] = expect_valid[i-1];
      end
      expect_valid[0] = 0;
      if (record_queue.size() > 0) begin
        frame_record_t rec;
        rec                = record_queue.pop_front();
        fwd_psfp_rec_valid <= 1'b1;
        fwd_psfp_rec       <= rec;
        // the bucket update is five cycles after the record enters
        expect_pipe[0]     = model_policing(rec, cycle + 5);
        expect_valid[0]    = 1;
      end else begin
        fwd_psfp_rec_valid <= 1'b0;
        fwd_psfp_rec       <= frame_record_t'({$urandom, $urandom, $urandom, $urandom});
      end
    end
  end

  task automatic drain();
    while (record_queue.size() > 0) begin
      @(posedge core_clk);
    end
    repeat (LATENCY + 2) @(posedge core_clk);
  endtask

  function automatic frame_record_t base_record(int handle, int length);
    frame_record_t rec;
    rec                            = frame_record_t'({$urandom, $urandom, $urandom, $urandom,
                                                      $urandom, $urandom, $urandom, $urandom,
                                                      $urandom, $urandom, $urandom, $urandom});
    rec.length                     = frame_len_t'(length);
    rec.ingress_port               = port_t'($urandom_range(NUM_DEST - 1));
    rec.rx_error                   = RX_OK;
    rec.drop                       = 0;
    rec.lookup.drop_reason         = DROP_NONE;
    rec.lookup.dest_mask           = port_mask_t'($urandom_range(1, (1 << NUM_DEST) - 1));
    rec.lookup.psfp                = '0;
    rec.lookup.psfp.stream_valid   = 1;
    rec.lookup.psfp.stream_handle  = stream_handle_t'(handle);
    rec.lookup.psfp.gate_open      = 1;
    rec.lookup.psfp.color          = COLOR_GREEN;
    return rec;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model: gate schedules, written from the specification
  // ---------------------------------------------------------------------------
  typedef struct {
    longint change;
    longint cycle_time;
    longint extension;
    int     length;
    int     state    [16];
    longint interval [16];
    int     hold_state;
  } epoch_t;

  epoch_t model_epochs [NUM_STREAM_GATES][$];
  int     model_pool_state    [1024];
  longint model_pool_interval [1024];

  // state of one list at a time within its epoch
  function automatic int list_state(epoch_t epoch, longint ts);
    longint offset;
    longint start;
    if (epoch.length == 0) begin
      return epoch.hold_state;
    end
    offset = (ts - epoch.change) % epoch.cycle_time;
    start  = 0;
    for (int i = 0; i < epoch.length; i++) begin
      if (offset < start + epoch.interval[i] || i == epoch.length - 1) begin
        return epoch.state[i];
      end
      start += epoch.interval[i];
    end
    return epoch.state[epoch.length - 1];
  endfunction

  // The gate state for a timestamp, open without IPV before any list. A cycle
  // that would start within the running list's extension before the next
  // change is not started, and the entry before it holds.
  function automatic int model_gate(int g, longint ts);
    int     index;
    longint last_start;
    index = -1;
    for (int e = 0; e < model_epochs[g].size(); e++) begin
      if (ts >= model_epochs[g][e].change) begin
        index = e;
      end
    end
    if (index < 0) begin
      return 5'b10000;
    end
    if (index + 1 < model_epochs[g].size() && model_epochs[g][index].length > 0) begin
      epoch_t here;
      epoch_t next;
      here       = model_epochs[g][index];
      next       = model_epochs[g][index + 1];
      last_start = here.change
                   + ((next.change - here.change - 1) / here.cycle_time) * here.cycle_time;
      if (last_start > here.change && next.change - last_start <= here.extension
          && ts >= last_start) begin
        return list_state(here, last_start - 1);
      end
    end
    return list_state(model_epochs[g][index], ts);
  endfunction

  function automatic gate_verdict_t verdict_of(int state, bit closed);
    gate_verdict_t verdict;
    verdict.open      = state[4];
    verdict.ipv_valid = state[3];
    verdict.ipv       = 3'(state[2:0]);
    if (closed) begin
      verdict = '0;
    end
    return verdict;
  endfunction

  // state coding of the register windows: open in bit 0, IPV valid in 1, IPV
  // in 4:2, and of the model: open in 4, IPV valid in 3, IPV in 2:0
  function automatic int model_code(logic [4:0] field);
    return {field[0], field[1], field[4:2]};
  endfunction

  task automatic write_pool(int index, logic [4:0] state, longint interval);
    logic [31:0] status;
    reg_write(ADDR_POOL_INDEX, index);
    reg_write(ADDR_POOL_STATE, state);
    reg_write(ADDR_POOL_INTERVAL, 32'(interval));
    command(ADDR_POOL_CMD, 2, status);
    model_pool_state[index]    = model_code(state);
    model_pool_interval[index] = interval;
  endtask

  // Writes and commits a list, and returns the refused bit.
  task automatic commit_gate(int g, logic [4:0] admin_state, int base, int length,
                             longint cycle_time, longint extension, longint change,
                             output bit refused);
    logic [31:0] status;
    longint      sec;
    longint      ns;
    sec = change / SEC;
    ns  = change % SEC;
    reg_write(ADDR_GATE_INDEX, g);
    reg_write(ADDR_GATE_CTRL, admin_state);
    reg_write(ADDR_GATE_LIST, {5'h0, 11'(length), 6'h0, 10'(base)});
    reg_write(ADDR_GATE_CYCLE_TIME, 32'(cycle_time));
    reg_write(ADDR_GATE_CYCLE_EXT, 32'(extension));
    reg_write(ADDR_GATE_BASE_NS, 32'(ns));
    reg_write(ADDR_GATE_BASE_SEC_LOW, 32'(sec));
    reg_write(ADDR_GATE_BASE_SEC_HIGH, 32'(sec >> 32));
    command(ADDR_GATE_CMD, 2, status);
    command(ADDR_GATE_CMD, 3, status);
    refused = status[2];
    if (!status[1]) begin
      $fatal(1, "gate commit not done, status %h", status);
    end
    if (!refused) begin
      epoch_t epoch;
      epoch.change     = change;
      epoch.cycle_time = cycle_time;
      epoch.extension  = extension;
      epoch.length     = length;
      epoch.hold_state = model_code(admin_state);
      for (int i = 0; i < length; i++) begin
        epoch.state[i]    = model_pool_state[base + i];
        epoch.interval[i] = model_pool_interval[base + i];
      end
      model_epochs[g].push_back(epoch);
    end
  endtask

  // Gate queries: each answer is checked exactly two cycles after its query.
  // Before loose_until of its gate a verdict may also be closed without IPV.
  gate_query_t query_pipe  [STREAM_GATE_LATENCY+1];
  int          query_state [STREAM_GATE_LATENCY+1];
  bit          query_closed[STREAM_GATE_LATENCY+1];
  bit          query_loose [STREAM_GATE_LATENCY+1];
  longint      loose_until [NUM_STREAM_GATES];
  int unsigned queries_checked;
  int unsigned queries_loose_closed;

  always @(posedge core_clk) begin
    for (int i = STREAM_GATE_LATENCY; i > 0; i--) begin
      query_pipe[i]   = query_pipe[i-1];
      query_state[i]  = query_state[i-1];
      query_closed[i] = query_closed[i-1];
      query_loose[i]  = query_loose[i-1];
    end
    query_pipe[0] = fwd_psfp_gate_query;
    if (fwd_psfp_gate_query.valid) begin
      query_state[0]  = model_gate(int'(fwd_psfp_gate_query.gate),
                                   longint'(fwd_psfp_gate_query.timestamp.sec) * SEC
                                   + longint'(fwd_psfp_gate_query.timestamp.ns));
      query_closed[0] = model_closed[fwd_psfp_gate_query.gate];
      query_loose[0]  = longint'(fwd_psfp_gate_query.timestamp.sec) * SEC
                        + longint'(fwd_psfp_gate_query.timestamp.ns)
                        < loose_until[fwd_psfp_gate_query.gate];
      // The query left one cycle ago, so its lag is at most LAG_MAX + 4.
      if (now_ns() - (longint'(fwd_psfp_gate_query.timestamp.sec) * SEC
                      + longint'(fwd_psfp_gate_query.timestamp.ns)) > LAG_MAX + 4) begin
        query_loose[0] = 1;
      end
    end
    if (core_rst_n && query_pipe[STREAM_GATE_LATENCY].valid) begin
      gate_verdict_t expect_verdict;
      expect_verdict = verdict_of(query_state[STREAM_GATE_LATENCY],
                                  query_closed[STREAM_GATE_LATENCY]);
      if (query_loose[STREAM_GATE_LATENCY] && psfp_fwd_gate_verdict === '0
          && expect_verdict !== '0) begin
        queries_loose_closed++;
      end else if (psfp_fwd_gate_verdict !== expect_verdict) begin
        $fatal(1, "gate %0d at %0d: verdict %p, expected %p", query_pipe[STREAM_GATE_LATENCY].gate,
               query_pipe[STREAM_GATE_LATENCY].timestamp.ns, psfp_fwd_gate_verdict, expect_verdict);
      end
      queries_checked++;
    end
  end

  // A query is sent once the PTP time has passed the timestamp by a random
  // lag within the bound of the specification.
  task automatic query(int g, longint ts);
    query_late(g, ts, $urandom_range(0, LAG_MAX));
  endtask

  // A query beyond the lag bound may also be answered closed.
  task automatic query_late(int g, longint ts, longint lag);
    while (now_ns() < ts + lag) begin
      @(posedge core_clk);
    end
    fwd_psfp_gate_query <= '{valid: 1'b1, gate: gate_id_t'(g),
                             timestamp: '{sec: 48'(ts / SEC), ns: 30'(ts % SEC)}};
    @(posedge core_clk);
    fwd_psfp_gate_query <= '{valid: 1'b0, gate: gate_id_t'($urandom), timestamp: '0};
    if ($urandom_range(1)) begin
      @(posedge core_clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_reset_values();
    expect_reg(ADDR_MIN_INTERVAL, MIN_INTERVAL, "minimum interval");
    expect_reg(ADDR_POOL_SIZE, 1024, "pool size");
    expect_reg(ADDR_GATE_CTRL, 1, "gate control reset");
    expect_reg(ADDR_GATE_CMD, 0, "gate command reset");
    expect_reg(ADDR_METER_CMD, 0, "meter command reset");
    expect_reg(ADDR_STREAM_BLOCKED, 0, "blocked reset");
    $display("case reset_values: done");
  endtask

  // Random rates and sizes, back-to-back frames of one meter, both colour
  // modes and coupling, against the model.
  task automatic case_meters(int frames);
    int meters [6];
    for (int i = 0; i < 6; i++) begin
      meters[i] = $urandom_range(NUM_METERS - 1);
      for (int j = 0; j < i; j++) begin
        if (meters[j] == meters[i]) begin
          meters[i] = (meters[i] + 1) % NUM_METERS;
        end
      end
      // rates from 0.05 to 3 bytes a cycle, bursts of 2 to 40 frames
      write_meter(meters[i], $urandom_range(32'h000C_0000, 32'h0300_0000),
                  $urandom_range(1500, 60000), $urandom_range(0, 32'h0200_0000),
                  $urandom_range(0, 40000), i[0], i[1], 0, 0);
    end
    for (int n = 0; n < frames; n++) begin
      frame_record_t rec;
      int            m;
      m   = meters[($urandom_range(3) == 0) ? $urandom_range(5) : n % 2];
      rec = base_record($urandom_range(NUM_STREAMS - 1), $urandom_range(60, 1600));
      rec.lookup.psfp.meter_valid = 1;
      rec.lookup.psfp.meter       = meter_id_t'(m);
      rec.lookup.dei              = $urandom_range(1);
      record_queue.push_back(rec);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(1, 40)) @(posedge core_clk);
      end
      while (record_queue.size() > 4) begin
        @(posedge core_clk);
      end
    end
    drain();
    if (count_green == 0 || count_yellow == 0 || count_red == 0) begin
      $fatal(1, "meters: colours green %0d yellow %0d red %0d, every colour expected",
             count_green, count_yellow, count_red);
    end
    $display("case meters: done, green %0d yellow %0d red %0d", count_green, count_yellow, count_red);
  endtask

  // MarkAllFramesRed and DropOnYellow
  task automatic case_mark_red();
    int          m;
    logic [31:0] rdata;
    m = 77;
    write_meter(m, 32'h0001_0000, 3000, 32'h0001_0000, 3000, 0, 0, 1, 1);
    for (int n = 0; n < 12; n++) begin
      frame_record_t rec;
      rec = base_record(5, 1000);
      rec.lookup.psfp.meter_valid = 1;
      rec.lookup.psfp.meter       = meter_id_t'(m);
      record_queue.push_back(rec);
    end
    drain();
    if (!model_meter[m].mark_red) begin
      $fatal(1, "mark red: the model never marked the meter");
    end
    reg_read(ADDR_METER_MARK_RED + 4 * (m / 32), rdata);
    if (rdata[m % 32] !== 1'b1) begin
      $fatal(1, "mark red: flag not set, word %h", rdata);
    end
    // cleared by a write of 1, then frames are metered again
    reg_write(ADDR_METER_MARK_RED + 4 * (m / 32), 32'(1) << (m % 32));
    model_meter[m].mark_red = 0;
    reg_read(ADDR_METER_MARK_RED + 4 * (m / 32), rdata);
    if (rdata[m % 32] !== 1'b0) begin
      $fatal(1, "mark red: flag not cleared");
    end
    repeat (20000) @(posedge core_clk);
    for (int n = 0; n < 4; n++) begin
      frame_record_t rec;
      rec = base_record(5, 200);
      rec.lookup.psfp.meter_valid = 1;
      rec.lookup.psfp.meter       = meter_id_t'(m);
      record_queue.push_back(rec);
    end
    drain();
    $display("case mark_red: done");
  endtask

  // Maximum SDU with and without blocking
  task automatic case_sdu();
    logic [31:0] rdata;
    int          h;
    h = NUM_STREAMS - 3;
    for (int n = 0; n < 40; n++) begin
      frame_record_t rec;
      rec = base_record((n % 2) ? h : 1, $urandom_range(60, 400));
      rec.lookup.psfp.max_sdu        = 200;
      rec.lookup.psfp.block_oversize = n % 2;
      record_queue.push_back(rec);
      if ($urandom_range(1)) begin
        @(posedge core_clk);
      end
    end
    drain();
    if (!model_blocked[h] || model_blocked[1]) begin
      $fatal(1, "sdu: blocking not reached as planned");
    end
    reg_read(ADDR_STREAM_BLOCKED + 4 * (h / 32), rdata);
    if (rdata[h % 32] !== 1'b1) begin
      $fatal(1, "sdu: blocked flag of %0d not set, word %h", h, rdata);
    end
    reg_write(ADDR_STREAM_BLOCKED + 4 * (h / 32), 32'(1) << (h % 32));
    model_blocked[h] = 0;
    expect_reg(ADDR_STREAM_BLOCKED + 4 * (h / 32), 0, "sdu: blocked flag cleared");
    record_queue.push_back(base_record(h, 100));
    drain();
    $display("case sdu: done");
  endtask

  // Pass-through of frames without a stream, already dropped or in error,
  // and gate drops with IPV in records
  task automatic case_pass();
    for (int n = 0; n < 200; n++) begin
      frame_record_t rec;
      rec = base_record($urandom_range(NUM_STREAMS - 1), $urandom_range(60, 1500));
      case ($urandom_range(4))
        0: rec.lookup.psfp.stream_valid = 0;
        1: begin
          rec.drop               = 1;
          rec.lookup.drop_reason = DROP_VLAN;
          rec.lookup.dest_mask   = '0;
        end
        2: rec.rx_error = RX_FCS;
        default: begin
        end
      endcase
      rec.lookup.psfp.gate_valid = 1;
      rec.lookup.psfp.gate       = gate_id_t'($urandom_range(8, NUM_STREAM_GATES - 1));
      rec.lookup.psfp.gate_open  = $urandom_range(1);
      rec.lookup.psfp.ipv_valid  = $urandom_range(1);
      rec.lookup.psfp.ipv        = 3'($urandom);
      record_queue.push_back(rec);
    end
    drain();
    $display("case pass: done");
  endtask

  // Gates: timestamps either side of every change, across a list swap with
  // a cycle time extension, and GateClosedDueToInvalidRx.
  task automatic case_gates();
    bit          refused;
    longint      start;
    longint      change2;
    longint      cycle1;
    longint      cycle2;
    logic [31:0] rdata;
    int          g;
    g = 3;
    // pool: first list at 10, second list at 20, a short entry at 30
    write_pool(10, 5'b10101, 2000);                         // open, IPV 5
    write_pool(11, 5'b00000, 1500);                         // closed
    write_pool(12, 5'b00001, 1000);                         // open
    write_pool(20, 5'b00000, 1200);                         // closed
    write_pool(21, 5'b01011, 2500);                         // open, IPV 2
    write_pool(30, 5'b00001, 999);
    write_pool(31, 5'b00000, 2000);
    cycle1 = 4800;                                          // last entry extended by 300 ns
    cycle2 = 3300;                                          // last entry cut to 2100 ns

    // refusals
    commit_gate(g, 5'b00001, 30, 2, 5000, 0, now_ns() + 50_000, refused);
    if (!refused) $fatal(1, "gates: 999 ns entry accepted");
    commit_gate(g, 5'b00001, 10, 3, 999, 0, now_ns() + 50_000, refused);
    if (!refused) $fatal(1, "gates: 999 ns cycle accepted");
    commit_gate(g, 5'b00001, 10, 3, 4000, 0, now_ns() + 50_000, refused);
    if (!refused) $fatal(1, "gates: 500 ns cut of the last entry accepted");

    start = now_ns() + 20_000;
    commit_gate(g, 5'b00001, 10, 3, cycle1, 800, start, refused);
    if (refused) $fatal(1, "gates: first list refused");
    // a second commit while the first is pending is refused
    commit_gate(g, 5'b00001, 20, 2, cycle2, 0, start + 100_000, refused);
    if (!refused) $fatal(1, "gates: commit while pending accepted");
    expect_reg(ADDR_GATE_CMD, 32'h6, "gates: refused status");

    // either side of every change of the first cycles
    for (int k = 0; k < 4; k++) begin
      longint cs;
      cs = start + k * cycle1;
      query(g, cs - 1);
      query(g, cs);
      query(g, cs + 2000 - 1);
      query(g, cs + 2000);
      query(g, cs + 3500 - 1);
      query(g, cs + 3500);
      query(g, cs + 4500);
    end

    // the swap: the old cycle that would start 700 ns before the change is
    // not started, because the running list's extension is 800 ns, so its
    // last entry holds until the change. The new list's extension of 0 does
    // not apply to this change.
    change2 = start + 10 * cycle1 + 700;
    while (now_ns() < start + 5 * cycle1) begin
      @(posedge core_clk);
    end
    commit_gate(g, 5'b00001, 20, 2, cycle2, 0, change2, refused);
    if (refused) $fatal(1, "gates: second list refused");
    for (int k = 8; k < 10; k++) begin
      longint cs;
      cs = start + k * cycle1;
      query(g, cs - 1);
      query(g, cs);
      query(g, cs + 2000);
      query(g, cs + 3500);
    end
    query(g, change2 - 701);
    query(g, change2 - 700);
    query(g, change2 - 1);
    query(g, change2);
    for (int k = 0; k < 3; k++) begin
      longint cs;
      cs = change2 + k * cycle2;
      query(g, cs + 1200 - 1);
      query(g, cs + 1200);
      query(g, cs + cycle2 - 1);
      query(g, cs + cycle2);
    end
    reg_write(ADDR_GATE_INDEX, g);
    command(ADDR_GATE_CMD, 1, rdata);
    expect_reg(ADDR_GATE_LIST, {5'h0, 11'd2, 6'h0, 10'd20}, "gates: list read back");
    reg_read(ADDR_GATE_OPER, rdata);
    if (rdata[8] !== 1'b0) begin
      $fatal(1, "gates: change still pending after its time, %h", rdata);
    end

    // GateClosedDueToInvalidRx: a frame dropped by the closed gate latches it
    reg_write(ADDR_INVALID_RX_ENABLE, 32'(1) << g);
    model_enable[g] = 1;
    begin
      frame_record_t rec;
      rec = base_record(9, 300);
      rec.lookup.psfp.gate_valid = 1;
      rec.lookup.psfp.gate       = gate_id_t'(g);
      rec.lookup.psfp.gate_open  = 1;
      record_queue.push_back(rec);
      rec = base_record(9, 300);
      rec.lookup.psfp.gate_valid = 1;
      rec.lookup.psfp.gate       = gate_id_t'(g);
      rec.lookup.psfp.gate_open  = 0;
      record_queue.push_back(rec);
      drain();
    end
    if (!model_closed[g]) $fatal(1, "gates: model did not latch");
    expect_reg(ADDR_CLOSED_INVALID_RX, 32'(1) << g, "gates: closed latch");
    for (int k = 0; k < 4; k++) begin
      query(g, now_ns() - 10);
    end
    reg_write(ADDR_CLOSED_INVALID_RX, 32'(1) << g);
    model_closed[g] = 0;
    for (int k = 0; k < 4; k++) begin
      query(g, now_ns() - 10);
    end
    // another gate has no list and stays open
    query(200, now_ns());
    $display("case gates: done, %0d verdicts checked", queries_checked);
  endtask

  // A base time in the past moves on by whole cycles to the first cycle start
  // after the engine takes the change up. Window read-back of pool and meter.
  task automatic case_gate_past();
    bit          refused;
    longint      boundary;
    longint      cycle1;
    logic [31:0] rdata;
    logic [31:0] status;
    int          g;
    g        = 5;
    cycle1   = 4800;
    boundary = now_ns() + 2500;
    commit_gate(g, 5'b00001, 10, 3, cycle1, 0, boundary - 3 * cycle1, refused);
    if (refused) $fatal(1, "gate past: list refused");
    // the model takes the change at the first cycle start in the future
    model_epochs[g][model_epochs[g].size() - 1].change = boundary;
    reg_write(ADDR_GATE_INDEX, g);
    command(ADDR_GATE_CMD, 1, status);
    reg_read(ADDR_GATE_OPER, rdata);
    if (rdata[8] !== 1'b1 && now_ns() < boundary - 600) begin
      $fatal(1, "gate past: change not pending before its time, %h", rdata);
    end
    for (int k = 0; k < 3; k++) begin
      longint cs;
      cs = boundary + k * cycle1;
      query(g, cs - 1);
      query(g, cs);
      query(g, cs + 2000);
      query(g, cs + 3500);
    end
    command(ADDR_GATE_CMD, 1, status);
    reg_read(ADDR_GATE_OPER, rdata);
    if (rdata[8] !== 1'b0) begin
      $fatal(1, "gate past: change still pending after its time, %h", rdata);
    end

    reg_write(ADDR_POOL_INDEX, 11);
    command(ADDR_POOL_CMD, 1, status);
    expect_reg(ADDR_POOL_STATE, 0, "pool read-back state");
    expect_reg(ADDR_POOL_INTERVAL, 1500, "pool read-back interval");
    reg_write(ADDR_POOL_INDEX, 10);
    command(ADDR_POOL_CMD, 1, status);
    expect_reg(ADDR_POOL_STATE, 5'b10101, "pool read-back state and IPV");

    reg_write(ADDR_METER_INDEX, 77);
    command(ADDR_METER_CMD, 1, status);
    expect_reg(ADDR_METER_CIR, 32'h0001_0000, "meter read-back CIR");
    expect_reg(ADDR_METER_CBS, 3000, "meter read-back CBS");
    expect_reg(ADDR_METER_CTRL, 4'b1100, "meter read-back flags");
    $display("case gate_past: done");
  endtask

  // Reads the operational state of a gate through the window.
  task automatic read_oper(int g, output logic [31:0] oper);
    logic [31:0] status;
    reg_write(ADDR_GATE_INDEX, g);
    command(ADDR_GATE_CMD, 1, status);
    reg_read(ADDR_GATE_OPER, oper);
  endtask

  // PENDING stays set from the commit until the change time, on gates at
  // both ends of the table and over whole engine rotations, and a second
  // commit is refused until then.
  task automatic case_pending();
    int          gates  [5];
    logic [4:0]  states [5];
    longint      change [5];
    bit          refused;
    logic [31:0] oper;
    gates = '{NUM_STREAM_GATES - 1, NUM_STREAM_GATES - 2, 0, 128, 77};
    for (int i = 0; i < 5; i++) begin
      states[i] = 5'((32'($urandom_range(7)) << 2) | 32'h2 | 32'(i % 2));
      change[i] = now_ns() + 40_000 + i * 1_500;
    end
    for (int i = 0; i < 5; i++) begin
      commit_gate(gates[i], states[i], 0, 0, 100_000, 0, change[i], refused);
      if (refused) $fatal(1, "pending: commit of gate %0d refused", gates[i]);
      read_oper(gates[i], oper);
      if (oper[8:0] !== 9'h101) begin
        $fatal(1, "pending: gate %0d reads %03h right after its commit, expected 101",
               gates[i], oper[8:0]);
      end
      repeat ($urandom_range(520, 800)) @(posedge core_clk);
      read_oper(gates[i], oper);
      if (oper[8:0] !== 9'h101) begin
        $fatal(1, "pending: gate %0d reads %03h two rotations after its commit, expected 101",
               gates[i], oper[8:0]);
      end
      commit_gate(gates[i], 5'b00001, 0, 0, 100_000, 0, change[i] + 50_000, refused);
      if (!refused) $fatal(1, "pending: second commit of gate %0d accepted", gates[i]);
    end
    if (now_ns() > change[0] - 2 * LAG_MAX) begin
      $fatal(1, "pending: checks ran past the first change time");
    end
    for (int i = 0; i < 5; i++) begin
      query(gates[i], change[i] - 1);
      query(gates[i], change[i]);
    end
    while (now_ns() < change[4] + 1_000) begin
      @(posedge core_clk);
    end
    for (int i = 0; i < 5; i++) begin
      read_oper(gates[i], oper);
      if (oper[8:0] !== {4'h0, states[i]}) begin
        $fatal(1, "pending: gate %0d reads %03h after its change, expected %03h", gates[i],
               oper[8:0], {4'h0, states[i]});
      end
    end
    $display("case pending: done");
  endtask

  // Steps the PTP time and returns the new time.
  task automatic step_time(longint delta, output longint stepped);
    step_ns      = delta;
    step_request = 1;
    @(posedge core_clk);
    stepped = now_ns();
    @(posedge core_clk);
  endtask

  // Number of gates with a list or a change ahead, which all need a search
  function automatic int searched_gates(longint t);
    int count;
    count = 0;
    for (int g = 0; g < NUM_STREAM_GATES; g++) begin
      int last;
      last = model_epochs[g].size() - 1;
      if (last >= 0 && (model_epochs[g][last].length > 0 || model_epochs[g][last].change > t)) begin
        count++;
      end
    end
    return count;
  endfunction

  // After a step a gate with a list is closed until a cycle start of its
  // grid at least SEARCH_MARGIN after the step, and follows its list from
  // the first such start within the bound of the specification.
  localparam longint SEARCH_MARGIN = 1024;

  function automatic void model_restart(int g, int epoch, longint stepped, longint bound);
    epoch_t closed;
    epoch_t list;
    longint anchor;
    closed            = model_epochs[g][epoch];
    closed.change     = stepped;
    closed.length     = 0;
    closed.hold_state = 0;
    list              = model_epochs[g][epoch];
    anchor            = list.change;
    if (anchor < stepped + SEARCH_MARGIN) begin
      anchor += ((stepped + SEARCH_MARGIN - anchor + list.cycle_time - 1) / list.cycle_time)
                * list.cycle_time;
    end else begin
      anchor -= ((anchor - stepped - SEARCH_MARGIN) / list.cycle_time) * list.cycle_time;
    end
    list.change = anchor;
    model_epochs[g].push_back(closed);
    model_epochs[g].push_back(list);
    loose_until[g] = stepped + bound + list.cycle_time;
  endfunction

  // Forward and backward steps of the PTP time with running lists, a change
  // pending across each step and a gate without a list.
  task automatic case_time_step();
    bit          refused;
    longint      start;
    longint      change;
    longint      stepped;
    longint      bound;
    longint      finish;
    logic [31:0] oper;
    int          gates [4];
    int unsigned closed_before;
    gates = '{7, 8, 200, 9};
    closed_before = queries_loose_closed;

    start = now_ns() + 20_000;
    commit_gate(7, 5'b00001, 10, 3, 4800, 0, start, refused);
    if (refused) $fatal(1, "time step: list of gate 7 refused");
    commit_gate(8, 5'b00001, 20, 2, 3300, 0, start + 1_000, refused);
    if (refused) $fatal(1, "time step: list of gate 8 refused");
    while (now_ns() < start + 5_000) begin
      @(posedge core_clk);
    end
    change = now_ns() + 2_000_000;
    commit_gate(8, 5'b00001, 10, 3, 4800, 0, change, refused);
    if (refused) $fatal(1, "time step: change of gate 8 refused");
    for (int k = 0; k < 6; k++) begin
      query(gates[k % 3], now_ns() - 100);
    end

    // forward, beyond the pending change of gate 8
    bound = 2 * ((longint'(searched_gates(now_ns())) + 2) * 256 + 16) + SEARCH_MARGIN;
    step_time(123_456_789, stepped);
    model_restart(7, model_epochs[7].size() - 1, stepped, bound);
    model_restart(8, model_epochs[8].size() - 1, stepped, bound);
    finish = stepped + bound + 3 * 4800;
    query(7, stepped + 2);
    query(8, stepped + 4);
    for (longint t = stepped + 6; t < finish; t += $urandom_range(150, 600)) begin
      query(gates[$urandom_range(2)], t);
    end

    // backward, with a change of gate 8 still ahead after the step and
    // gate 9 holding a state taken up just before it
    change = now_ns() + 10_000;
    commit_gate(9, 5'b01111, 0, 0, 100_000, 0, change, refused);
    if (refused) $fatal(1, "time step: state of gate 9 refused");
    while (now_ns() < change + 1_000) begin
      @(posedge core_clk);
    end
    change = now_ns() + 40_000;
    commit_gate(8, 5'b00001, 20, 2, 3300, 0, change, refused);
    if (refused) $fatal(1, "time step: second change of gate 8 refused");
    bound = 2 * ((longint'(searched_gates(now_ns())) + 2) * 256 + 16) + SEARCH_MARGIN;
    step_time(-15_000, stepped);
    model_restart(7, model_epochs[7].size() - 1, stepped, bound);
    begin
      epoch_t closed;
      closed            = model_epochs[8][model_epochs[8].size() - 1];
      closed.change     = stepped;
      closed.length     = 0;
      closed.hold_state = 0;
      model_epochs[8].insert(model_epochs[8].size() - 1, closed);
      closed        = model_epochs[9][model_epochs[9].size() - 1];
      closed.change = stepped;
      model_epochs[9].push_back(closed);
    end
    read_oper(8, oper);
    if (oper[8] !== 1'b1) $fatal(1, "time step: change of gate 8 not pending, %03h", oper[8:0]);
    finish = change + 3 * 3300;
    for (longint t = stepped + 2; t < finish; t += $urandom_range(150, 900)) begin
      query(gates[$urandom_range(3)], t);
    end
    read_oper(8, oper);
    if (oper[8] !== 1'b0) $fatal(1, "time step: change of gate 8 still pending, %03h", oper[8:0]);
    $display("case time_step: done, %0d verdicts closed within the search bound",
             queries_loose_closed - closed_before);
  endtask

  // A list whose cycle time lies above 2^29 ns, stepped to just after one of
  // its cycle starts. The elapsed time then leaves a small remainder against
  // that cycle time, and the gate stays closed until the next start of its
  // grid, one cycle time later.
  task automatic case_step_long_cycle();
    bit     refused;
    longint cycle;
    longint start;
    longint stepped;
    longint bound;
    longint finish;
    int     g;
    g     = 60;
    cycle = 536_920_912;                                    // 2^29 + 50,000 ns
    write_pool(50, 5'b00001, 100_000);                      // open
    write_pool(51, 5'b00000, 1_000);                        // closed
    start = now_ns() + 20_000;
    commit_gate(g, 5'b00001, 50, 2, cycle, 0, start, refused);
    if (refused) $fatal(1, "long cycle: list refused");
    while (now_ns() < start + 1_000) begin
      @(posedge core_clk);
    end
    bound = 2 * ((longint'(searched_gates(now_ns())) + 2) * 256 + 16) + SEARCH_MARGIN;
    step_time(start + cycle + 2_000 - now_ns(), stepped);
    model_restart(g, model_epochs[g].size() - 1, stepped, bound);
    finish = start + cycle + 130_000;
    for (longint t = stepped + 2; t < finish; t += $urandom_range(300, 900)) begin
      query(g, t);
    end
    $display("case step_long_cycle: done");
  endtask

  // Stamps up to two minimum intervals old are judged exactly, older ones
  // exactly or closed, and a stamp before the states kept is closed.
  task automatic case_stale();
    bit          refused;
    longint      start;
    int unsigned closed_before;
    write_pool(40, 5'b00001, 1000);
    write_pool(41, 5'b01011, 1000);
    write_pool(42, 5'b00001, 1000);
    write_pool(43, 5'b00000, 1000);
    start = now_ns() + 20_000;
    commit_gate(10, 5'b00001, 40, 4, 4000, 0, start, refused);
    if (refused) $fatal(1, "stale: list refused");
    closed_before = queries_loose_closed;
    while (now_ns() < start + 4000) begin
      @(posedge core_clk);
    end
    for (int n = 0; n < 120; n++) begin
      longint t;
      t = now_ns() + $urandom_range(0, 2000);
      case ($urandom_range(2))
        0: query_late(10, t, $urandom_range(LAG_MAX + 10, 4000));
        1: query_late(10, t, $urandom_range(LAG_MAX - 600, LAG_MAX));
        default: query(10, t);
      endcase
    end
    if (queries_loose_closed == closed_before) begin
      $fatal(1, "stale: no late stamp judged closed");
    end
    $display("case stale: done, %0d late stamps closed", queries_loose_closed - closed_before);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    mgmt_psfp_req       = '0;
    fwd_psfp_gate_query = '0;
    fwd_psfp_rec_valid  = 1'b0;
    for (int g = 0; g < NUM_STREAM_GATES; g++) begin
      model_closed[g] = 0;
      model_enable[g] = 0;
    end
    for (int h = 0; h < NUM_STREAMS; h++) begin
      model_blocked[h] = 0;
    end
    for (int g = 0; g < NUM_STREAM_GATES; g++) begin
      loose_until[g] = 0;
    end
    for (int p = 0; p < NUM_DEST; p++) begin
      int order [8];
      for (int c = 0; c < 8; c++) begin
        order[c] = c;
      end
      order.shuffle();
      for (int c = 0; c < 8; c++) begin
        class_map[p][c] = tclass_t'(order[c]);
      end
    end
    repeat (5) @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (600) @(posedge core_clk);
    case_reset_values();
    case_pass();
    case_sdu();
    case_meters(6000);
    case_mark_red();
    case_gates();
    case_gate_past();
    case_pending();
    case_stale();
    case_time_step();
    case_step_long_cycle();
    if (records_out == 0 || stats_out == 0) begin
      $fatal(1, "no record checked");
    end
    $display("records checked %0d, counter events %0d, verdicts %0d",
             records_out, stats_out, queries_checked);
    $display("PASS");
    $finish;
  end

endmodule
