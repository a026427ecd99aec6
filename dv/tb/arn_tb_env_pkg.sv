// =============================================================================
// arn_tb_env_pkg.sv : scoreboard, register access and test environment
// =============================================================================

package arn_tb_env_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;

  // ---------------------------------------------------------------------------
  // Register blocks
  // ---------------------------------------------------------------------------
  localparam logic [23:0] MGMT_BASE    = 24'h00_0000;
  localparam logic [23:0] TIME_BASE    = 24'h01_0000;
  localparam logic [23:0] FWD_BASE     = 24'h02_0000;
  localparam logic [23:0] BM_BASE      = 24'h03_0000;
  localparam logic [23:0] QM_BASE      = 24'h04_0000;
  localparam logic [23:0] EDIT_BASE    = 24'h05_0000;
  localparam logic [23:0] STATS_BASE   = 24'h06_0000;

  // Buffer manager
  localparam logic [23:0] BM_STATUS                = BM_BASE + 24'h000;
  localparam logic [23:0] BM_THRESHOLD_SHIFT       = BM_BASE + 24'h004;
  localparam logic [23:0] BM_SHARED_POOL           = BM_BASE + 24'h008;
  localparam logic [23:0] BM_SHARED_USED           = BM_BASE + 24'h00C;
  localparam logic [23:0] BM_RELEASE_PENDING       = BM_BASE + 24'h010;
  localparam logic [23:0] BM_DESC_POOL             = BM_BASE + 24'h014;
  localparam logic [23:0] BM_DESC_SHARED_USED      = BM_BASE + 24'h018;
  localparam logic [23:0] BM_BANK_FREE             = BM_BASE + 24'h020;
  localparam logic [23:0] BM_QUEUE_INDEX           = BM_BASE + 24'h040;
  localparam logic [23:0] BM_QUEUE_CELL_RESERVE    = BM_BASE + 24'h044;
  localparam logic [23:0] BM_QUEUE_DESC_RESERVE    = BM_BASE + 24'h048;
  localparam logic [23:0] BM_QUEUE_CELL_RES_USED   = BM_BASE + 24'h04C;
  localparam logic [23:0] BM_QUEUE_CELL_SHR_USED   = BM_BASE + 24'h050;
  localparam logic [23:0] BM_QUEUE_DESC_RES_USED   = BM_BASE + 24'h054;
  localparam logic [23:0] BM_QUEUE_DESC_SHR_USED   = BM_BASE + 24'h058;
  localparam logic [23:0] BM_CHANNEL_ALLOWANCE     = BM_BASE + 24'h100;
  localparam logic [23:0] BM_CHANNEL_INFLIGHT      = BM_BASE + 24'h200;
  localparam int          BM_RESET_CELL_RESERVE    = 16;
  localparam int          BM_RESET_DESC_RESERVE    = 4;
  localparam int          BM_RESET_ALLOWANCE       = 288;

  // Queue manager
  localparam logic [23:0] QM_STATUS                = QM_BASE + 24'h0004;
  localparam logic [23:0] QM_ERRORS                = QM_BASE + 24'h0008;
  localparam logic [23:0] QM_FREE_DESC             = QM_BASE + 24'h000C;
  localparam logic [23:0] QM_FIFO_LEVEL            = QM_BASE + 24'h0010;
  localparam logic [23:0] QM_QUEUE_COUNT           = QM_BASE + 24'h1000;

  // Management
  localparam logic [23:0] MGMT_ID                  = MGMT_BASE + 24'h000;
  localparam logic [23:0] MGMT_SCRATCH             = MGMT_BASE + 24'h018;
  localparam logic [23:0] MGMT_IRQ_STATUS          = MGMT_BASE + 24'h020;
  localparam logic [23:0] MGMT_IRQ_MASK            = MGMT_BASE + 24'h024;
  localparam logic [23:0] MGMT_TS_COUNT            = MGMT_BASE + 24'h040;
  localparam logic [23:0] MGMT_TS_OVERFLOW         = MGMT_BASE + 24'h044;
  localparam logic [23:0] MGMT_TS_PORT_TAG         = MGMT_BASE + 24'h048;
  localparam logic [23:0] MGMT_TS_SEC_HIGH         = MGMT_BASE + 24'h04C;
  localparam logic [23:0] MGMT_TS_SEC_LOW          = MGMT_BASE + 24'h050;
  localparam logic [23:0] MGMT_TS_NS               = MGMT_BASE + 24'h054;
  localparam logic [23:0] MGMT_CPU_RX_DROPS        = MGMT_BASE + 24'h060;

  // Statistics
  localparam logic [23:0] STATS_INDEX              = STATS_BASE + 24'h000;
  localparam logic [23:0] STATS_VALUE_LOW          = STATS_BASE + 24'h004;
  localparam logic [23:0] STATS_VALUE_HIGH         = STATS_BASE + 24'h008;
  localparam logic [23:0] STATS_CONTROL            = STATS_BASE + 24'h00C;

  typedef enum int {
    STAT_RX_FRAMES       = 0,
    STAT_RX_BYTES        = 1,
    STAT_TX_FRAMES       = 2,
    STAT_TX_BYTES        = 3,
    STAT_RX_FCS          = 4,
    STAT_RX_RUNT         = 5,
    STAT_RX_OVERSIZE     = 6,
    STAT_RX_CODING       = 7,
    STAT_RX_ABORT        = 8,
    STAT_RX_OTHER_ERROR  = 9,
    STAT_RX_VLAN         = 10,
    STAT_RX_NO_DEST      = 11,
    STAT_RX_QUEUE_FULL   = 15,
    STAT_RX_OVERFLOW     = 16,
    STAT_TX_CLASS_FRAMES = 32,
    STAT_TX_CLASS_BYTES  = 40,
    STAT_QUEUE_DROP      = 48
  } stat_id_e;

  // Forwarding
  localparam logic [23:0] FWD_STATUS               = FWD_BASE + 24'h000;
  localparam logic [23:0] FWD_AGE_PERIOD           = FWD_BASE + 24'h004;
  localparam logic [23:0] FWD_TRAP_MASK            = FWD_BASE + 24'h008;
  localparam logic [23:0] FWD_TRAP_CTRL            = FWD_BASE + 24'h00C;
  localparam logic [23:0] FWD_LEARN_FULL           = FWD_BASE + 24'h010;
  localparam logic [23:0] FWD_VLAN_DROP            = FWD_BASE + 24'h014;
  localparam logic [23:0] FWD_LEARN_OVERFLOW       = FWD_BASE + 24'h018;
  localparam logic [23:0] FWD_PORT_VLAN            = FWD_BASE + 24'h100;
  localparam logic [23:0] FWD_PORT_CLASS           = FWD_BASE + 24'h104;
  localparam logic [23:0] FWD_VLAN_INDEX           = FWD_BASE + 24'h200;
  localparam logic [23:0] FWD_VLAN_MEMBER          = FWD_BASE + 24'h204;
  localparam logic [23:0] FWD_VLAN_UNTAGGED        = FWD_BASE + 24'h208;
  localparam logic [23:0] FWD_VLAN_LEARN           = FWD_BASE + 24'h20C;
  localparam logic [23:0] FWD_VLAN_CMD             = FWD_BASE + 24'h210;
  localparam logic [23:0] FWD_FDB_MAC_LO           = FWD_BASE + 24'h300;
  localparam logic [23:0] FWD_FDB_MAC_HI           = FWD_BASE + 24'h304;
  localparam logic [23:0] FWD_FDB_ENTRY            = FWD_BASE + 24'h308;
  localparam logic [23:0] FWD_FDB_INDEX            = FWD_BASE + 24'h30C;
  localparam logic [23:0] FWD_FDB_CMD              = FWD_BASE + 24'h310;
  localparam longint      AGE_UNIT_CYCLES          = 65536;

  // Egress editor
  localparam logic [23:0] EDIT_PCP_REMAP           = EDIT_BASE + 24'h000;

  // Time base
  localparam logic [23:0] TB_TIME_SEC_HIGH         = TIME_BASE + 24'h040;
  localparam logic [23:0] TB_TIME_SEC_LOW          = TIME_BASE + 24'h044;
  localparam logic [23:0] TB_TIME_NS               = TIME_BASE + 24'h048;
  localparam logic [23:0] TB_INC_NS                = TIME_BASE + 24'h030;
  localparam logic [23:0] TB_INC_FRAC              = TIME_BASE + 24'h034;
  localparam logic [23:0] TB_RX_DELAY              = TIME_BASE + 24'h100;
  localparam logic [23:0] TB_CONTROL               = TIME_BASE + 24'h000;
  localparam logic [23:0] TB_SET_SEC_HIGH          = TIME_BASE + 24'h010;
  localparam logic [23:0] TB_SET_SEC_LOW           = TIME_BASE + 24'h014;
  localparam logic [23:0] TB_SET_NS                = TIME_BASE + 24'h018;
  localparam logic [23:0] TB_OFFSET_SEC            = TIME_BASE + 24'h020;
  localparam logic [23:0] TB_OFFSET_NS             = TIME_BASE + 24'h024;
  localparam logic [23:0] TB_TIME_FRAC             = TIME_BASE + 24'h04C;
  localparam logic [23:0] TB_CYCLE_LOW             = TIME_BASE + 24'h050;
  localparam logic [23:0] TB_CYCLE_HIGH            = TIME_BASE + 24'h054;

  // Port MAC and egress scheduler blocks, one per port
  localparam logic [23:0] MAC_BASE                 = 24'h10_0000;
  localparam logic [23:0] SCH_BASE                 = 24'h20_0000;
  localparam logic [23:0] PORT_STRIDE              = 24'h01_0000;
  localparam logic [23:0] MAC_MM_CONTROL           = 24'h018;
  localparam logic [23:0] MAC_MM_VERIFY            = 24'h01C;
  localparam logic [23:0] MAC_MM_STATUS            = 24'h020;
  localparam logic [23:0] MAC_MM_FRAG_TX           = 24'h024;
  localparam logic [23:0] MAC_MM_HOLD              = 24'h028;
  localparam logic [23:0] MAC_MM_ASS_ERROR         = 24'h02C;
  localparam logic [23:0] MAC_MM_SMD_ERROR         = 24'h030;
  localparam logic [23:0] MAC_MM_ASS_OK            = 24'h034;
  localparam logic [23:0] MAC_MM_FRAG_RX           = 24'h038;
  localparam logic [23:0] SCH_PMAC_MASK            = 24'h004;

  typedef enum int {
    VERIFY_UNKNOWN   = 0,
    VERIFY_INITIAL   = 1,
    VERIFY_VERIFYING = 2,
    VERIFY_SUCCEEDED = 3,
    VERIFY_FAILED    = 4,
    VERIFY_DISABLED  = 5
  } verify_status_e;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Functional coverage of the copies that left
  // ---------------------------------------------------------------------------
  class arn_tb_coverage;
    int wire_bytes;
    int edit_kind;
    int egress_port;
    int tclass;
    int trap_reason;

    covergroup copy_cg;
      size_cp: coverpoint wire_bytes {
        bins minimum  = {64};
        bins short    = {[65:127]};
        bins middle   = {[128:1518]};
        bins long     = {[1519:9215]};
        bins maximum  = {9216};
      }
      edit_cp: coverpoint edit_kind {
        bins unchanged = {0};
        bins added     = {1};
        bins stripped  = {2};
        bins rewritten = {3};
        bins unedited  = {4};
      }
      port_cp: coverpoint egress_port {
        bins port[] = {[0:NUM_PORTS]};
      }
      class_cp: coverpoint tclass {
        bins tclass[] = {[0:7]};
      }
      trap_cp: coverpoint trap_reason {
        bins reason[] = {[0:2]};
      }
      size_edit_cx: cross size_cp, edit_cp;
    endgroup

    function new();
      copy_cg = new();
    endfunction

    function void sample(arn_copy copy);
      wire_bytes  = copy.data.size() + 4;
      edit_kind   = copy.edit_kind;
      egress_port = copy.egress_port;
      tclass      = copy.tclass;
      trap_reason = copy.trap_reason;
      copy_cg.sample();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class arn_scoreboard extends arn_listener;
    arn_ref_model model;
    arn_copy      expected[NUM_DEST][NUM_CLASSES][$];
    string        summary[NUM_DEST][$];
    int           errors;

    // Admission may refuse copies of port frames (overload tests)
    bit           lossy;
    bit           lossy_port[NUM_DEST];
    longint       refused;

    // Copies whose frames completed this close together may leave in either order
    localparam longint REORDER_DEFAULT_PS = 100_000;
    longint       reorder_ps = REORDER_DEFAULT_PS;

    // A port or core reset may cut one frame on the wire
    bit           cut_allowed[NUM_DEST];
    int           cut_frames;

    // Throughput and latency bookkeeping
    longint       ingress_frames[NUM_DEST];
    longint       egress_frames[NUM_DEST];
    longint       egress_bytes[NUM_DEST];
    longint       verdicts[verdict_e];
    arn_observed  last_seen[NUM_DEST];

    // Ingress frames that are not handed to the model
    bit           ignore_ingress[NUM_DEST];

    // Ingress frames overlapping a reset may be lost
    longint       forgive_from_ps[NUM_DEST];
    longint       forgive_until_ps[NUM_DEST];

    // Copies read into a transmit FIFO before or during a port reset may be
    // lost. The first copy of a class that starts after the release makes
    // the later copies of that class required again.
    longint       egress_forgive_until_ps[NUM_DEST];
    longint       rearm_after_ps[NUM_DEST];
    bit           rearm_pending[NUM_DEST][NUM_CLASSES];

    // Ingress timestamps of trapped frames keep one offset to wire time
    bit           check_timestamps;
    bit           timestamp_locked;
    longint       timestamp_offset;
    longint       timestamp_slack_ps = 20_000;

    // One frame whose copy the test wants to time, and a second one
    arn_frame     watch_frame;
    arn_copy      watch_copy;
    arn_observed  watch_item;
    arn_frame     watch_other;
    arn_observed  watch_other_item;

    arn_tb_coverage coverage;

    function new(arn_ref_model ref_model);
      model    = ref_model;
      coverage = new();
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR %0t scoreboard: %s", $time, text);
    endfunction

    virtual function void ingress_done(arn_frame item);
      arn_copy  copies[$];
      verdict_e verdict;
      if (ignore_ingress[item.ingress_port]) return;
      ingress_frames[item.ingress_port]++;
      verdict = model.forward(item, item.error, copies);
      verdicts[verdict]++;
      foreach (copies[i]) begin
        copies[i].may_drop = (lossy && item.ingress_port != CPU_PORT) ||
                             lossy_port[item.ingress_port] ||
                             (item.start_ps < forgive_until_ps[item.ingress_port] &&
                                       item.last_byte_ps > forgive_from_ps[item.ingress_port]);
        if (!copies[i].may_drop && $time < egress_forgive_until_ps[copies[i].egress_port] &&
            rearm_pending[copies[i].egress_port][copies[i].tclass]) begin
          copies[i].may_drop = 1;
          copies[i].rearm    = 1;
        end
        expected[copies[i].egress_port][copies[i].tclass].push_back(copies[i]);
      end
    endfunction

    function int outstanding();
      int total;
      foreach (expected[p, c]) total += expected[p][c].size();
      return total;
    endfunction

    function int outstanding_port(int port);
      int total;
      for (int c = 0; c < NUM_CLASSES; c++) total += expected[port][c].size();
      return total;
    endfunction

    function string dump_heads(int port);
      string text;
      text = "";
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (expected[port][c].size() > 0) begin
          text = {text, $sformatf("\n    class %0d: %0d waiting, head %s as %0d bytes", c,
                                  expected[port][c].size(),
                                  expected[port][c][0].source.describe(),
                                  expected[port][c][0].data.size())};
        end
      end
      return text;
    endfunction

    // Finds the copy that matches. A copy may be passed over only if it may
    // have been refused, or if its frame completed close to the matching one.
    function bit find_match(int port, const ref byte unsigned data[$], output int tclass,
                            output int index);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        longint oldest_required;
        oldest_required = -1;
        for (int i = 0; i < expected[port][c].size(); i++) begin
          arn_copy copy;
          copy = expected[port][c][i];
          if (oldest_required >= 0 && copy.complete_ps > oldest_required + reorder_ps) break;
          if (copy.data == data) begin
            tclass = c;
            index  = i;
            return 1;
          end
          if (!copy.may_drop && oldest_required < 0) oldest_required = copy.complete_ps;
        end
      end
      return 0;
    endfunction

    // A frame cut on the wire by a reset retires the copy it started
    function void retire_cut(int port, const ref byte unsigned data[$]);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < expected[port][c].size() && i < 4; i++) begin
          arn_copy copy;
          bit      same;
          copy = expected[port][c][i];
          same = data.size() >= 14 && copy.data.size() >= 14;
          for (int b = 0; b < 14 && same; b++) same = copy.data[b] == data[b];
          for (int b = 14; b < 20 && b < data.size() && b < copy.data.size() && same; b++) begin
            same = copy.data[b] == data[b];
          end
          if (same) begin
            expected[port][c].delete(i);
            return;
          end
        end
      end
    endfunction

    function void check_timestamp(arn_observed item, arn_copy copy);
      longint stamp_ps;
      longint offset_ps;
      stamp_ps  = longint'(item.user.sec) * 64'd1_000_000_000_000 + longint'(item.user.ns) * 1000;
      offset_ps = stamp_ps - copy.source.start_ps;
      if (!timestamp_locked) begin
        timestamp_locked = 1;
        timestamp_offset = offset_ps;
        return;
      end
      if (offset_ps - timestamp_offset > timestamp_slack_ps ||
          timestamp_offset - offset_ps > timestamp_slack_ps) begin
        error($sformatf("CPU frame %0d ingress timestamp %0d.%09d is %0d ps off the earlier frames",
                        copy.source.id, item.user.sec, item.user.ns, offset_ps - timestamp_offset));
      end
    endfunction

    virtual function void egress_frame(arn_observed item);
      byte unsigned data[$];
      int           tclass;
      int           index;
      arn_copy      copy;
      int           port;

      port = item.port;
      last_seen[port] = item;
      data = item.data;
      if (port != CPU_PORT) begin
        if (item.coding_error || !item.fcs_ok) begin
          if (cut_allowed[port]) begin
            cut_frames++;
            cut_allowed[port] = 0;
            retire_cut(port, data);
            summary[port].push_back($sformatf("%0d -1 bad", item.data.size()));
            return;
          end
          error($sformatf("port %0d sent a frame of %0d bytes with %s", port, data.size(),
                          item.coding_error ? "an error character" : "a bad FCS"));
          return;
        end
        data = data[0:data.size()-5];
      end

      if (!find_match(port, data, tclass, index)) begin
        error($sformatf("port %0d sent an unexpected frame of %0d bytes, da %02h%02h%02h%02h%02h%02h sa %02h%02h%02h%02h%02h%02h%s",
                        port, data.size(), data[0], data[1], data[2], data[3], data[4], data[5],
                        data[6], data[7], data[8], data[9], data[10], data[11], dump_heads(port)));
        return;
      end

      copy = expected[port][tclass][index];
      for (int i = index - 1; i >= 0; i--) begin
        if (expected[port][tclass][i].may_drop &&
            expected[port][tclass][i].complete_ps < copy.complete_ps - reorder_ps) begin
          expected[port][tclass].delete(i);
          refused++;
          index--;
        end
      end
      expected[port][tclass].delete(index);
      if (rearm_pending[port][tclass] && item.start_ps > rearm_after_ps[port]) begin
        rearm(port, tclass, copy);
      end
      copy.seen_ps                = item.start_ps;
      copy.source.egress_start_ps = item.start_ps;

      if (port == CPU_PORT) begin
        if (item.user.ingress_port != 4'(copy.source.ingress_port)) begin
          error($sformatf("CPU frame %0d tuser ingress port %0d, expected %0d", copy.source.id,
                          item.user.ingress_port, copy.source.ingress_port));
        end
        if (item.user.trap_reason != trap_reason_t'(copy.trap_reason)) begin
          error($sformatf("CPU frame %0d trap reason %0d, expected %0d", copy.source.id,
                          item.user.trap_reason, copy.trap_reason));
        end
        if (check_timestamps && copy.source.ingress_port != CPU_PORT) check_timestamp(item, copy);
      end else begin
        summary[port].push_back($sformatf("%0d %0d good", copy.data.size() + 4, copy.vlan_id()));
      end
      model.count_tx(copy);
      coverage.sample(copy);
      egress_frames[port]++;
      egress_bytes[port] += item.data.size();
      if (watch_frame != null && copy.source == watch_frame) begin
        watch_copy = copy;
        watch_item = item;
      end
      if (watch_other != null && copy.source == watch_other) watch_other_item = item;
    endfunction

    // Copies of frames that entered on a port and ended after from_ps may be
    // lost with its receive FIFO
    function void forgive_ingress(int port, longint from_ps);
      foreach (expected[p, c]) begin
        foreach (expected[p][c][i]) begin
          arn_copy copy;
          copy = expected[p][c][i];
          if (copy.source.ingress_port == port && copy.source.last_byte_ps > from_ps) begin
            copy.may_drop = 1;
            copy.rearm    = 0;
          end
        end
      end
    endfunction

    // Every copy waiting for a port, and every copy that completes before
    // until_ps, may be lost with its transmit FIFO
    function void forgive_egress(int port, longint until_ps, longint release_ps);
      egress_forgive_until_ps[port] = until_ps;
      rearm_after_ps[port]          = release_ps;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        rearm_pending[port][c] = 1;
        foreach (expected[port][c][i]) begin
          if (!expected[port][c][i].may_drop) begin
            expected[port][c][i].may_drop = 1;
            expected[port][c][i].rearm    = 1;
          end
        end
      end
    endfunction

    // A copy that left after the reset was read after the FIFO reset, so
    // the copies completed well after it are required again
    function void rearm(int port, int tclass, arn_copy first);
      rearm_pending[port][tclass] = 0;
      foreach (expected[port][tclass][i]) begin
        arn_copy copy;
        copy = expected[port][tclass][i];
        if (copy.rearm && copy.complete_ps > first.complete_ps + reorder_ps) begin
          copy.may_drop = 0;
          copy.rearm    = 0;
        end
      end
    endfunction

    // Marks every outstanding copy of a port (or all ports) as possibly lost
    function void forgive(int port = -1, int limit = 1 << 30);
      for (int p = 0; p < NUM_DEST; p++) begin
        if (port >= 0 && p != port) continue;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int i = 0; i < expected[p][c].size() && i < limit; i++) begin
            expected[p][c][i].may_drop = 1;
          end
        end
      end
    endfunction

    // Copies that may be lost and still wait after a drain are counted lost
    function void retire_droppable();
      foreach (expected[p, c]) begin
        for (int i = expected[p][c].size() - 1; i >= 0; i--) begin
          if (expected[p][c][i].may_drop) begin
            expected[p][c].delete(i);
            refused++;
          end
        end
      end
    endfunction

    // Everything still expected after the drain is missing or refused
    function void final_check();
      for (int p = 0; p < NUM_DEST; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          while (expected[p][c].size() > 0) begin
            arn_copy copy;
            copy = expected[p][c].pop_front();
            if (copy.may_drop) refused++;
            else error($sformatf("port %0d class %0d never sent %s", p, c, copy.source.describe()));
          end
        end
      end
      if (model.races > 0) begin
        error($sformatf("%0d lookups raced a table change, last: %s", model.races,
                        model.race_note));
      end
    endfunction

    function void write_summary(string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      for (int p = 0; p < NUM_PORTS; p++) begin
        $fwrite(fd, "port %0d %0d\n", p, summary[p].size());
        foreach (summary[p][i]) $fwrite(fd, "%s\n", summary[p][i]);
      end
      $fclose(fd);
    endfunction
  endclass

  typedef class arn_tb_config;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  class arn_tb_env;
    static virtual arn_tb_xgmii_if xgmii_vif[NUM_PORTS];
    static virtual arn_tb_axil_if  axil_vif;
    static virtual arn_tb_core_if  core_vif;
    static longint                 watchdog_cycles;
    static longint                 clock_shift_ps[NUM_PORTS];

    // Drivers and monitors of the lines, stepped by the testbench top
    static arn_tb_env              active;
    static bit                     lines_running;

    string            name;
    string            out_dir;
    arn_ref_model     model;
    arn_scoreboard    scoreboard;
    arn_xgmii_driver  drivers[NUM_PORTS];
    arn_xgmii_monitor monitors[NUM_PORTS];
    arn_xgmii_monitor rx_monitors[NUM_PORTS];
    arn_axil_master   axil;
    arn_cpu_master    cpu_master;
    arn_cpu_slave     cpu_slave;
    arn_tb_config     settings;
    int               errors;
    longint           core_release_cycle;   // testbench cycle count when core_rst_n rose

    // Buffer settings written by the test, for the idle check
    int               cell_reserve[NUM_QUEUES];
    int               desc_reserve[NUM_QUEUES];
    int               allowance[NUM_CHANNELS];

    function new(string test_name);
      name = test_name;
      if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
      void'($system({"mkdir -p ", out_dir}));
      model      = new();
      scoreboard = new(model);
      for (int p = 0; p < NUM_PORTS; p++) begin
        drivers[p]              = new(p, xgmii_vif[p]);
        drivers[p].listener     = scoreboard;
        monitors[p]             = new(p, 0, xgmii_vif[p], core_vif,
                                      $sformatf("%s/port%0d.pcap", out_dir, p));
        monitors[p].listener    = scoreboard;
        monitors[p].partner     = drivers[p];
        rx_monitors[p]          = new(p, 1, xgmii_vif[p], core_vif,
                                      $sformatf("%s/ingress%0d.pcap", out_dir, p));
      end
      axil                 = new(axil_vif);
      cpu_master           = new(core_vif);
      cpu_master.listener  = scoreboard;
      cpu_slave            = new(core_vif);
      cpu_slave.listener   = scoreboard;
      settings             = new(this);
      reset_buffer_settings();
    endfunction

    function void reset_buffer_settings();
      foreach (cell_reserve[q]) begin
        cell_reserve[q] = BM_RESET_CELL_RESERVE;
        desc_reserve[q] = BM_RESET_DESC_RESERVE;
      end
      foreach (allowance[c]) allowance[c] = BM_RESET_ALLOWANCE;
    endfunction

    // -------------------------------------------------------------------------
    // Statistics
    // -------------------------------------------------------------------------
    task read_counter(int port, int id, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      write(STATS_INDEX, port * 64 + id);
      read(STATS_VALUE_LOW, low);
      read(STATS_VALUE_HIGH, high);
      value = {high, low};
    endtask

    task compare_counter(int port, int id, string label, longint expected);
      longint value;
      read_counter(port, id, value);
      if (value != expected) begin
        error($sformatf("port %0d counter %s is %0d, model %0d", port, label, value, expected));
      end
    endtask

    // Receive, drop and transmit counters against the model. Ports in
    // skip_tx lost frames to a reset, so their transmit counts are not exact.
    task check_counters(bit check_rx = 1, bit [NUM_DEST-1:0] skip_tx = '0);
      for (int p = 0; p < NUM_DEST; p++) begin
        port_counts_t counts;
        counts = model.counts[p];
        if (check_rx) begin
          compare_counter(p, STAT_RX_FRAMES, "RX_FRAMES", counts.rx_frames);
          compare_counter(p, STAT_RX_BYTES, "RX_BYTES", counts.rx_bytes);
          compare_counter(p, STAT_RX_VLAN, "RX_VLAN", counts.drop_vlan);
          compare_counter(p, STAT_RX_NO_DEST, "RX_NO_DEST", counts.drop_no_dest);
        end
        if (p < NUM_PORTS) begin
          compare_counter(p, STAT_RX_FCS, "RX_FCS", counts.rx_fcs);
          compare_counter(p, STAT_RX_RUNT, "RX_RUNT", counts.rx_runt);
          compare_counter(p, STAT_RX_OVERSIZE, "RX_OVERSIZE", counts.rx_oversize);
          compare_counter(p, STAT_RX_CODING, "RX_CODING", counts.rx_coding);
        end
        if (!skip_tx[p]) begin
          compare_counter(p, STAT_TX_FRAMES, "TX_FRAMES", counts.tx_frames);
          compare_counter(p, STAT_TX_BYTES, "TX_BYTES", counts.tx_bytes);
          for (int c = 0; c < NUM_CLASSES; c++) begin
            compare_counter(p, STAT_TX_CLASS_FRAMES + c, $sformatf("TX_CLASS_FRAMES[%0d]", c),
                            model.tclass_tx[p][c]);
          end
        end
      end
    endtask

    // Copies refused at admission, summed over every port and class
    task read_queue_drops(output longint total);
      total = 0;
      for (int p = 0; p < NUM_DEST; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint value;
          read_counter(p, STAT_QUEUE_DROP + c, value);
          total += value;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Egress timestamp FIFO
    // -------------------------------------------------------------------------
    task pop_timestamp(output bit valid, output int port, output int tag,
                       output longint stamp_ns);
      logic [31:0] count;
      logic [31:0] port_tag;
      logic [31:0] sec_high;
      logic [31:0] sec_low;
      logic [31:0] ns;
      read(MGMT_TS_COUNT, count);
      valid = count[4:0] != 0;
      if (!valid) return;
      read(MGMT_TS_PORT_TAG, port_tag);
      read(MGMT_TS_SEC_HIGH, sec_high);
      read(MGMT_TS_SEC_LOW, sec_low);
      read(MGMT_TS_NS, ns);
      port     = port_tag[3:0];
      tag      = port_tag[15:8];
      stamp_ns = longint'({sec_high[15:0], sec_low}) * 1_000_000_000 + longint'(ns[29:0]);
    endtask

    // -------------------------------------------------------------------------
    // Buffer back to its idle counts
    // -------------------------------------------------------------------------
    // With no traffic the bank free counts add up to every cell less the one
    // pre-allocated per channel, and every use counter is zero.
    task check_buffer_idle();
      logic [31:0] value;
      longint      free_total;
      longint      pool;
      longint      desc_pool;
      pool      = NUM_CELLS - NUM_CHANNELS;
      desc_pool = NUM_DESC;
      foreach (allowance[c]) pool -= allowance[c];
      foreach (cell_reserve[q]) begin
        pool      -= cell_reserve[q];
        desc_pool -= desc_reserve[q];
      end
      read(BM_STATUS, value);
      if (value[1:0] != 2'b01) error($sformatf("buffer STATUS %08h, expected init done and release idle", value));
      free_total = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        read(BM_BANK_FREE + 24'(4 * b), value);
        free_total += value;
      end
      if (free_total != NUM_CELLS - NUM_CHANNELS) begin
        error($sformatf("free cells %0d after the drain, expected %0d", free_total,
                        NUM_CELLS - NUM_CHANNELS));
      end
      read(BM_SHARED_POOL, value);
      if ($signed(value) != pool) error($sformatf("SHARED_POOL %0d, expected %0d", $signed(value), pool));
      read(BM_DESC_POOL, value);
      if ($signed(value) != desc_pool) begin
        error($sformatf("DESC_POOL %0d, expected %0d", $signed(value), desc_pool));
      end
      read(BM_SHARED_USED, value);
      if (value != 0) error($sformatf("SHARED_USED %0d after the drain", value));
      read(BM_RELEASE_PENDING, value);
      if (value != 0) error($sformatf("RELEASE_PENDING %0d after the drain", value));
      read(BM_DESC_SHARED_USED, value);
      if (value != 0) error($sformatf("DESC_SHARED_USED %0d after the drain", value));
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        read(BM_CHANNEL_INFLIGHT + 24'(4 * c), value);
        if (value != 0) error($sformatf("CHANNEL_INFLIGHT[%0d] %0d after the drain", c, value));
      end
      read(QM_ERRORS, value);
      if (value != 0) error($sformatf("queue manager ERRORS %08h", value));
      read(QM_FREE_DESC, value);
      if (value != NUM_DESC) error($sformatf("FREE_DESC %0d after the drain, expected %0d", value,
                                             NUM_DESC));
      read(QM_FIFO_LEVEL, value);
      if (value != 0) error($sformatf("frame FIFO levels %08h after the drain", value));
      for (int q = 0; q < NUM_QUEUES; q++) begin
        read(QM_QUEUE_COUNT + 24'(4 * q), value);
        if (value != 0) error($sformatf("QUEUE_COUNT[%0d] %0d after the drain", q, value));
      end
      $display("buffer idle check: %0d free cells, shared pool %0d", free_total, pool);
    endtask

    function void error(string text);
      errors++;
      $display("ERROR %0t %s", $time, text);
    endfunction

    function longint cycles();
      return core_vif.cycles;
    endfunction

    task wait_cycles(int count);
      repeat (count) @(negedge core_vif.clk);
    endtask

    // -------------------------------------------------------------------------
    // Start-up and resets
    // -------------------------------------------------------------------------
    task start();
      axil.init();
      foreach (drivers[p]) drivers[p].begin_run();
      active        = this;
      lines_running = 1;
      fork
        cpu_master.run();
        cpu_slave.run();
      join_none
      core_vif.rst_n = 0;
      for (int p = 0; p < NUM_PORTS; p++) xgmii_vif[p].rst_n = 0;
      wait_cycles(20);
      for (int p = 0; p < NUM_PORTS; p++) xgmii_vif[p].rst_n = 1;
      wait_cycles($urandom_range(0, 7));
      core_vif.rst_n     = 1;
      core_release_cycle = cycles();
      wait_init();
    endtask

    // The first access waits for the initialisation sweep, and frames that
    // arrive before its end are dropped.
    task wait_init();
      logic [31:0] value;
      longint      begin_cycle;
      begin_cycle = cycles();
      read(MGMT_ID, value);
      if (value != 32'h4152_4E54) error($sformatf("ID register reads %08h", value));
      $display("initialisation sweep done after %0d cycles", cycles() - begin_cycle);
    endtask

    // Delays a port clock so that one of its rising edges falls on edge_ps.
    // The ppm offset moves later edges by up to 64 fs a cycle.
    task align_clock(int port, longint edge_ps);
      longint now_ps;
      @(posedge xgmii_vif[port].clk);
      now_ps               = $time;
      clock_shift_ps[port] = ((edge_ps - now_ps) % XGMII_PERIOD_PS + XGMII_PERIOD_PS)
                             % XGMII_PERIOD_PS;
      repeat (3) @(posedge xgmii_vif[port].clk);
    endtask

    // Phase of a port clock's rising edge after the reference port's, in ps
    task clock_phase(int port, int reference_port, output longint phase_ps);
      longint reference_ps;
      @(posedge xgmii_vif[reference_port].clk);
      reference_ps = $time;
      @(posedge xgmii_vif[port].clk);
      phase_ps = ($time - reference_ps) % XGMII_PERIOD_PS;
    endtask

    // Delays a port clock so that its rising edges follow the reference
    // port's by phase_ps. The ppm offsets of the two clocks move the phase by
    // up to 20 ps a microsecond afterwards.
    task set_clock_phase(int port, int reference_port, longint phase_ps);
      longint now_ps;
      clock_phase(port, reference_port, now_ps);
      clock_shift_ps[port] = ((phase_ps - now_ps) % XGMII_PERIOD_PS + XGMII_PERIOD_PS)
                             % XGMII_PERIOD_PS;
      repeat (3) @(posedge xgmii_vif[port].clk);
    endtask

    task reset_core(int length_cycles = 20);
      core_vif.rst_n = 0;
      wait_cycles(length_cycles);
      core_vif.rst_n     = 1;
      core_release_cycle = cycles();
    endtask

    task reset_port(int port, int length_cycles = 10);
      repeat (length_cycles) @(negedge xgmii_vif[port].clk) xgmii_vif[port].rst_n = 0;
      @(negedge xgmii_vif[port].clk) xgmii_vif[port].rst_n = 1;
    endtask

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task write(logic [23:0] address, logic [31:0] data, logic [1:0] expect_resp = RESP_OKAY,
               logic [3:0] strobe = 4'hF);
      logic [1:0] response;
      axil.write(address, data, response, strobe);
      if (response !== expect_resp) begin
        error($sformatf("write %06h: response %0d, expected %0d", address, response,
                        expect_resp));
      end
    endtask

    task read(logic [23:0] address, output logic [31:0] data,
              input logic [1:0] expect_resp = RESP_OKAY, input bit immediate = 0);
      logic [1:0] response;
      axil.read(address, data, response, immediate);
      if (response !== expect_resp) begin
        error($sformatf("read %06h: response %0d, expected %0d", address, response,
                        expect_resp));
      end
    endtask

    // -------------------------------------------------------------------------
    // Traffic
    // -------------------------------------------------------------------------
    function void send(arn_frame item);
      if (item.ingress_port == CPU_PORT) cpu_master.send(item);
      else drivers[item.ingress_port].send(item);
    endfunction

    function bit ingress_idle();
      if (!cpu_master.idle()) return 0;
      foreach (drivers[p]) if (!drivers[p].idle()) return 0;
      return 1;
    endfunction

    function bit egress_busy();
      if (cpu_slave.current != null) return 1;
      // A frame suspended before a reset is abandoned and never resumes
      foreach (monitors[p]) begin
        if (monitors[p].state != 0) return 1;
        if (monitors[p].reassembly != null && !monitors[p].abandon_allowed) return 1;
      end
      return 0;
    endfunction

    // Waits for the stimulus to go out and every expected copy to leave
    task drain(int limit_cycles = 200_000, int quiet_cycles = 2000);
      longint begin_cycle;
      int     quiet;
      begin_cycle = cycles();
      while (!ingress_idle()) begin
        wait_cycles(16);
        if (cycles() - begin_cycle > limit_cycles) begin
          error("stimulus did not go out in time");
          return;
        end
      end
      quiet = 0;
      while (quiet < quiet_cycles) begin
        int previous;
        previous = scoreboard.outstanding();
        wait_cycles(16);
        if (egress_busy()) quiet = 0;
        else if (scoreboard.outstanding() == 0) quiet += 16 * 8;
        else if (scoreboard.outstanding() == previous) quiet += 16;
        else quiet = 0;
        if (cycles() - begin_cycle > limit_cycles) begin
          error($sformatf("drain not finished after %0d cycles, %0d copies outstanding",
                          limit_cycles, scoreboard.outstanding()));
          return;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------
    function int total_errors();
      int total;
      total = errors + scoreboard.errors + cpu_slave.errors;
      foreach (monitors[p]) total += monitors[p].errors + rx_monitors[p].errors;
      return total;
    endfunction

    function void finish();
      scoreboard.final_check();
      scoreboard.write_summary({out_dir, "/expected.txt"});
      foreach (monitors[p]) begin
        monitors[p].pcap.close();
        rx_monitors[p].pcap.close();
      end
      $display("RESULT %s: %s, %0d errors, %0d frames in, %0d copies out, %0d refused, %0d cut",
               name, total_errors() == 0 ? "PASS" : "FAIL", total_errors(),
               sum(scoreboard.ingress_frames), sum(scoreboard.egress_frames),
               scoreboard.refused, scoreboard.cut_frames);
      if (total_errors() != 0) $fatal(1, "test %s failed", name);
    endfunction

    function longint sum(longint values[NUM_DEST]);
      longint total;
      foreach (values[i]) total += values[i];
      return total;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Configuration through the registers, mirrored into the model
  // ---------------------------------------------------------------------------
  class arn_tb_config;
    arn_tb_env    env;
    arn_ref_model model;

    function new(arn_tb_env test_env);
      env   = test_env;
      model = test_env.model;
    endfunction

    // Waits for a table command to finish
    task wait_command(logic [23:0] address, string what);
      logic [31:0] status;
      for (int i = 0; i < 200; i++) begin
        env.read(address, status);
        if (!status[0] && status[1]) return;
      end
      env.error($sformatf("%s command still busy", what));
    endtask

    task set_vlan(int vid, bit [NUM_DEST-1:0] member, bit [NUM_DEST-1:0] untagged, bit learn);
      model.vlan_member[vid]   = member;
      model.vlan_untagged[vid] = untagged;
      model.vlan_learn[vid]    = learn;
      env.write(FWD_VLAN_INDEX, vid);
      env.write(FWD_VLAN_MEMBER, member);
      env.write(FWD_VLAN_UNTAGGED, untagged);
      env.write(FWD_VLAN_LEARN, learn);
      env.write(FWD_VLAN_CMD, 2);
      wait_command(FWD_VLAN_CMD, "VLAN");
    endtask

    task set_port(int port, int pvid, int default_priority, bit learn);
      model.pvid[port]             = pvid;
      model.default_priority[port] = default_priority;
      model.port_learn[port]       = learn;
      env.write(FWD_PORT_VLAN + 24'(16 * port), (32'(learn) << 16) |
                                                (32'(default_priority) << 12) | 32'(pvid));
    endtask

    task set_priority_class(int port, int prio, int tclass);
      logic [31:0] value;
      model.priority_class[port][prio] = tclass;
      value = '0;
      for (int i = 0; i < 8; i++) value[4*i+:3] = 3'(model.priority_class[port][i]);
      env.write(FWD_PORT_CLASS + 24'(16 * port), value);
    endtask

    task set_pcp_remap(int port, int prio, int pcp);
      logic [31:0] value;
      model.pcp_remap[port][prio] = pcp;
      value = '0;
      for (int i = 0; i < 8; i++) value[3*i+:3] = 3'(model.pcp_remap[port][i]);
      env.write(EDIT_PCP_REMAP + 24'(4 * port), value);
    endtask

    // An entry goes no earlier than one period and no later than two sweeps
    // and a visit wait after its last refresh.
    task set_aging(int units);
      longint period_cycles;
      period_cycles  = longint'(units) * AGE_UNIT_CYCLES;
      model.aging_ps = units == 0 ? 0 : longint'(real'(period_cycles) * 2222.222);
      model.aging_max_ps = longint'(real'(2 * (period_cycles + 128) + 64) * 2222.222);
      env.write(FWD_AGE_PERIOD, units);
    endtask

    task set_traps(bit [15:0] reserved_mask, trap_action_e reserved_action,
                   trap_action_e ptp_action);
      logic [31:0] control;
      model.reserved_mask   = reserved_mask;
      model.reserved_action = reserved_action;
      model.ptp_action      = ptp_action;
      if (reserved_action == TRAP_OFF) model.reserved_mask = '0;
      control    = '0;
      control[0] = reserved_action == TRAP_COPY;
      control[1] = ptp_action != TRAP_OFF;
      control[2] = ptp_action == TRAP_COPY;
      env.write(FWD_TRAP_MASK, model.reserved_mask);
      env.write(FWD_TRAP_CTRL, control);
    endtask

    task add_static(int vid, logic [47:0] mac, int port);
      logic [31:0] status;
      model.add_static(vid, mac, port);
      env.write(FWD_FDB_MAC_LO, mac[31:0]);
      env.write(FWD_FDB_MAC_HI, {4'h0, 12'(vid), mac[47:32]});
      env.write(FWD_FDB_ENTRY, (32'h1 << 8) | 32'(port));
      env.write(FWD_FDB_CMD, 1);
      wait_command(FWD_FDB_CMD, "FDB");
      env.read(FWD_FDB_CMD, status);
      if (status[3]) env.error("static FDB insert refused as full");
    endtask

    // MAC merge settings of one port. The values are written before
    // PREEMPT_ENABLE, which the port domain requires.
    task set_preemption(int port, bit enable, bit disable_verify = 0, int add_frag_size = 0,
                        int verify_ms = 1, int verify_limit = 3);
      logic [23:0] base;
      base = MAC_BASE + 24'(port) * PORT_STRIDE;
      env.write(base + MAC_MM_CONTROL, 32'(add_frag_size) << 2);
      env.write(base + MAC_MM_VERIFY, (32'(verify_limit) << 8) | 32'(verify_ms));
      env.write(base + MAC_MM_CONTROL, (32'(add_frag_size) << 2) | (32'(disable_verify) << 1) |
                                       32'(enable));
      env.monitors[port].min_fragment = 64 * (1 + add_frag_size) - 4;
    endtask

    task set_pmac_mask(int port, logic [7:0] mask);
      env.write(SCH_BASE + 24'(port) * PORT_STRIDE + SCH_PMAC_MASK, 32'(mask));
    endtask

    task read_mac(int port, logic [23:0] offset, output logic [31:0] value);
      env.read(MAC_BASE + 24'(port) * PORT_STRIDE + offset, value);
    endtask

    // Waits up to limit_cycles for a verify status, returns the last one read
    task wait_verify(int port, verify_status_e status, int limit_cycles,
                     output verify_status_e seen);
      logic [31:0] value;
      longint      begin_cycle;
      begin_cycle = env.cycles();
      do begin
        read_mac(port, MAC_MM_STATUS, value);
        seen = verify_status_e'(value[2:0]);
        if (seen == status) return;
        env.wait_cycles(200);
      end while (env.cycles() - begin_cycle < limit_cycles);
    endtask

    // Buffer reservations of one queue (8 x port + class)
    task set_queue_reserve(int queue_index, int cells, int descriptors);
      env.write(BM_QUEUE_INDEX, queue_index);
      env.write(BM_QUEUE_CELL_RESERVE, cells);
      env.write(BM_QUEUE_DESC_RESERVE, descriptors);
      env.cell_reserve[queue_index] = cells;
      env.desc_reserve[queue_index] = descriptors;
    endtask

  endclass

endpackage
