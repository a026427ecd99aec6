// =============================================================================
// arn_sch_latency_probe.sv : selection-to-pins latency of every port
// =============================================================================

module arn_sch_latency_probe
  import arn_pkg::*;
  import arn_probe_pkg::*;
#(
  // Egress Scheduler document, section 6.2
  parameter realtime EXPRESS_LEAST     = 0ns,
  parameter realtime PMAC_LEAST        = 0ns,
  parameter realtime PICK_GREATEST     = 0ns,
  parameter realtime RELEASE_LEAST     = 0ns,
  parameter realtime RELEASE_GREATEST  = 0ns,
  parameter int      FRAME_PORT_LIMIT  = 10,
  parameter int      START_WORDS       = 4,
  // clock offsets of the testbench, which runs XGMII up to 10 ppm off
  parameter realtime TOLERANCE         = 0.1ns
) (
  input logic                                core_clk,
  input logic                                core_rst_n,
  input logic [NUM_PORTS-1:0]                sch_qm_deq_valid,
  input logic [NUM_PORTS-1:0]                qm_sch_deq_ready,
  input tclass_t [NUM_PORTS-1:0]             sch_qm_deq_class,
  input logic [NUM_PORTS-1:0]                sch_qm_deq_pmac,
  input logic [NUM_PORTS-1:0]                sch_qm_deq_discard,
  input logic [NUM_PORTS-1:0]                sch_mac_hold,
  input logic [NUM_PORTS-1:0]                mac_sch_preempt_active,
  input logic [NUM_PORTS-1:0]                xgmii_clk,
  input logic [NUM_PORTS-1:0][63:0]          xgmii_txd,
  input logic [NUM_PORTS-1:0][ 7:0]          xgmii_txc
);

  // A simulation probe. Every frame is timed from the core edge at which its
  // dequeue request rises to the XGMII edge that launches its first byte,
  // and every release of sch_mac_hold to the next preemptable start or
  // resume. Every time is checked against its least bound. The greatest
  // bound is checked where the line was free, so that the time is the
  // pipeline's own. A time outside its bounds is printed, and fails the run
  // when +sch_latency is given.

  // The records are simulation variables updated in place, read by the other
  // clock's process, so blocking updates are intended.
  /* verilator lint_off BLKSEQ */

  localparam logic [7:0] CHAR_START     = 8'hFB;
  localparam logic [7:0] CHAR_TERMINATE = 8'hFD;
  localparam logic [7:0] SFD            = 8'hD5;
  localparam realtime    BYTE_TIME      = 0.8ns;
  localparam realtime    XGMII_PERIOD   = 6.4ns;
  localparam realtime    CORE_PERIOD    = 2.2223ns;
  localparam int         REPORT_LIMIT   = 10;

  // Arbitration in the queue manager and the reader, section 6.2
  localparam int QUEUE_WAIT   = 2 * NUM_DEST;
  localparam int READ_RIVALS  = ((NUM_CHANNELS < 2 * FRAME_PORT_LIMIT + 1) ? NUM_CHANNELS
                                 : 2 * FRAME_PORT_LIMIT + 1) - 1;
  localparam int READ_WAIT    = START_WORDS * (READ_RIVALS + 1) - (2 * START_WORDS - 1);
  // From eleven ports on, a start also waits for the busy ports to send the
  // words left in their FIFOs, the express frames of the wait and the rest
  // of a frame of the longest length.
  localparam realtime CELL_TIME   = 25.6ns;
  localparam int START_BYTES  = 1_360 + 512 + MAX_FRAME_BYTES + 44;
  localparam int START_CELLS  = (MAX_FRAME_BYTES - 4 + WORD_BYTES - 1) / WORD_BYTES - 8;
  localparam realtime START_WAIT = (NUM_PORTS - 1 >= FRAME_PORT_LIMIT)
                                   ? START_BYTES * BYTE_TIME + START_CELLS * CELL_TIME
                                     + 5 * CORE_PERIOD
                                   : 0ns;
  localparam realtime PICK_BOUND = PICK_GREATEST + (QUEUE_WAIT + READ_WAIT) * CORE_PERIOD
                                   + START_WAIT;

  typedef enum int {
    PATH_EXPRESS,
    PATH_PMAC,
    PATH_START,
    PATH_RESUME,
    PATHS
  } path_t;

  localparam string PATH_NAMES[PATHS] = '{
    "express frame",
    "preemptable frame",
    "release to start",
    "release to resume"
  };

  typedef struct {
    realtime at;
    tclass_t tclass;
    bit      free;
  } pick_t;

  function automatic bit is_smd_s(logic [7:0] code);
    return code inside {8'hE6, 8'h4C, 8'h7F, 8'hB3};
  endfunction

  function automatic bit is_smd_c(logic [7:0] code);
    return code inside {8'h61, 8'h52, 8'h2A, 8'h9E};
  endfunction

  // ---------------------------------------------------------------------------
  // Figures and checks, summed over the ports
  // ---------------------------------------------------------------------------
  figure_t all_times [PATHS];
  figure_t free_times[PATHS];
  int      outside   [PATHS];
  int      reported;
  bit      trace;

  initial begin
    trace = $test$plusargs("sch_latency_trace");
  end

  function automatic void judge(path_t path, int port, int tclass, realtime from, realtime value,
                                bit free);
    realtime low;
    realtime high;
    bit      late;
    bit      early;
    low  = (path == PATH_EXPRESS) ? EXPRESS_LEAST : (path == PATH_PMAC) ? PMAC_LEAST : RELEASE_LEAST;
    high = (path <= PATH_PMAC) ? PICK_BOUND : RELEASE_GREATEST;
    take(all_times[path], value);
    if (free) begin
      take(free_times[path], value);
    end
    early = value < low - TOLERANCE;
    late  = free && (value > high + TOLERANCE);
    if (trace) begin
      $display("sch_latency trace: port %0d class %0d %s from %0.1f ns took %0.1f ns%s",
               port, tclass, PATH_NAMES[path], from / 1ns, value / 1ns, free ? ", line free" : "");
    end
    if (early || late) begin
      outside[path]++;
      if (reported < REPORT_LIMIT) begin
        reported++;
        $display("sch_latency: port %0d class %0d %s from %0.1f ns took %0.1f ns, bounds %0.1f to %0.1f ns%s",
                 port, tclass, PATH_NAMES[path], from / 1ns, value / 1ns, low / 1ns, high / 1ns,
                 free ? "" : " (least only)");
      end
    end
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    pick_t   picks[2][$];
    bit      request_q;
    realtime request_at;
    tclass_t request_class;
    bit      request_free;
    bit      hold_q;
    bit      release_open;
    bit      release_free;
    bit      release_picked;
    tclass_t release_class;
    realtime release_at;
    bit      on_line;
    realtime end_at;
    bit      lane4_pending;
    realtime lane4_at;
    realtime last_edge;

    // Selections and releases, timed at the edge that launched them, which
    // is the edge before the one at which they are seen here.
    realtime core_edge;

    initial begin
      end_at = -1us;
    end

    always @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        request_q <= 1'b0;
        hold_q    <= 1'b0;
      end else begin
        if (sch_qm_deq_valid[p] && !request_q) begin
          request_at    = core_edge;
          request_class = sch_qm_deq_class[p];
          request_free  = !on_line && (picks[0].size() == 0) && (picks[1].size() == 0);
        end
        request_q <= sch_qm_deq_valid[p] && !qm_sch_deq_ready[p];
        if (sch_qm_deq_valid[p] && qm_sch_deq_ready[p] && !sch_qm_deq_discard[p]) begin
          picks[sch_qm_deq_pmac[p]].push_back('{at: request_at, tclass: request_class,
                                                free: request_free
                                                      && !(sch_qm_deq_pmac[p] && sch_mac_hold[p])});
        end

        // A preemptable frame that meets a hold waits for the release.
        if (sch_mac_hold[p]) begin
          foreach (picks[1][i]) picks[1][i].free = 1'b0;
          release_open = 1'b0;
        end

        // A release is judged against the greatest bound when the line was
        // free and the frame behind it had certainly reached the MAC.
        if (hold_q && !sch_mac_hold[p]) begin
          release_at     = core_edge;
          release_open   = 1'b1;
          release_class  = (picks[1].size() != 0) ? picks[1][0].tclass : '0;
          release_picked = picks[1].size() != 0;
          release_free   = !on_line && (core_edge - end_at >= 4 * XGMII_PERIOD)
                           && (picks[0].size() == 0)
                           && (!release_picked || (core_edge - picks[1][0].at > PICK_BOUND));
        end
        hold_q <= sch_mac_hold[p];
      end
      core_edge = $realtime;
    end

    // starts at the pins, timed at the edge that launched their word
    always @(posedge xgmii_clk[p]) begin
      realtime    first;
      logic [7:0] code;
      bit         start;
      start = 1'b0;
      if (lane4_pending) begin
        lane4_pending = 1'b0;
        start         = 1'b1;
        first         = lane4_at;
        code          = xgmii_txd[p][31:24];
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (xgmii_txc[p][lane] && (xgmii_txd[p][8*lane+:8] == CHAR_TERMINATE)) begin
          on_line = 1'b0;
          end_at  = last_edge + lane * BYTE_TIME;
        end
      end
      if (xgmii_txc[p][0] && (xgmii_txd[p][7:0] == CHAR_START)) begin
        start   = 1'b1;
        first   = last_edge;
        code    = xgmii_txd[p][63:56];
        on_line = 1'b1;
      end else if (xgmii_txc[p][4] && (xgmii_txd[p][39:32] == CHAR_START)) begin
        lane4_pending = 1'b1;
        lane4_at      = last_edge + 4 * BYTE_TIME;
        on_line       = 1'b1;
      end
      if (start) begin
        bit channel_found;
        bit channel;
        bit preemptable;
        channel_found = 1'b0;
        if (code == SFD) begin
          // Without preemption the preemptable channel also starts with an
          // SFD. Only an unambiguous pairing is timed.
          if (picks[0].size() != 0 && (mac_sch_preempt_active[p] || picks[1].size() == 0)) begin
            channel_found = 1'b1;
            channel       = 1'b0;
          end else if (picks[1].size() != 0 && picks[0].size() == 0) begin
            channel_found = 1'b1;
            channel       = 1'b1;
          end else if (picks[0].size() != 0) begin
            void'(picks[0].pop_front());
          end
        end else if (is_smd_s(code) && picks[1].size() != 0) begin
          channel_found = 1'b1;
          channel       = 1'b1;
        end
        if (channel_found) begin
          pick_t pick;
          pick = picks[channel].pop_front();
          judge(channel ? PATH_PMAC : PATH_EXPRESS, p, int'(pick.tclass), pick.at,
                first - pick.at, pick.free);
        end

        // the first preemptable mPacket after a release
        preemptable = is_smd_s(code) || is_smd_c(code) || (code == SFD && channel_found && channel);
        // With no frame picked at the release, a new frame is picked after
        // it, so only a resume is the release's own.
        if (release_open && preemptable) begin
          judge(is_smd_c(code) ? PATH_RESUME : PATH_START, p, int'(release_class), release_at,
                first - release_at, release_free && (is_smd_c(code) || release_picked));
          release_open = 1'b0;
        end else begin
          release_free = 1'b0;
        end

        // Every frame still waiting now starts behind this one.
        foreach (picks[0][i]) picks[0][i].free = 1'b0;
        foreach (picks[1][i]) picks[1][i].free = 1'b0;
      end
      last_edge = $realtime;
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  final begin
    int failures;
    failures = 0;
    for (int path = 0; path < PATHS; path++) begin
      $display("sch_latency %-18s : all %0d, %0.1f to %0.1f ns; line free %0d, %0.1f to %0.1f ns; %0d outside",
               PATH_NAMES[path], all_times[path].count, all_times[path].low, all_times[path].high,
               free_times[path].count, free_times[path].low, free_times[path].high, outside[path]);
      failures += outside[path];
    end
    $display("sch_latency bounds             : express from %0.1f ns, preemptable from %0.1f ns, both to %0.1f ns; releases %0.1f to %0.1f ns",
             EXPRESS_LEAST / 1ns, PMAC_LEAST / 1ns, PICK_BOUND / 1ns, RELEASE_LEAST / 1ns,
             RELEASE_GREATEST / 1ns);
    if (failures != 0 && $test$plusargs("sch_latency")) begin
      $error("sch_latency: %0d times outside their bounds", failures);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
