// =============================================================================
// arn_tb_cover.sv : test plan cover points of the top-level testbench
// =============================================================================

module arn_tb_cover
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input logic                                core_clk,
  input logic                                core_rst_n,
  input logic                [NUM_PORTS-1:0] xgmii_clk,
  input logic                [NUM_PORTS-1:0] xgmii_rst_n,
  input logic [NUM_PORTS-1:0][ 7:0]          xgmii_rxc,
  input logic [NUM_PORTS-1:0][ 7:0]          xgmii_txc
);

  localparam int NUM_PAIRS     = NUM_PORTS * (NUM_PORTS - 1);
  localparam int DEFAULT_PORTS = 8;

  // A failing run keeps its data, so the report can name what it reached
  import "DPI-C" function void arn_tb_cover_write_on_exit();

  initial arn_tb_cover_write_on_exit();

  // ---------------------------------------------------------------------------
  // Event codes
  // ---------------------------------------------------------------------------
  localparam int GATE_SET     = 0;
  localparam int GATE_HOLD    = 1;
  localparam int GATE_RELEASE = 2;
  localparam int GATE_SWAP    = 3;

  localparam int FRER_PASSED       = 0;
  localparam int FRER_DISCARDED    = 1;
  localparam int FRER_OUT_OF_ORDER = 2;
  localparam int FRER_ROGUE        = 3;
  localparam int FRER_LOST         = 4;
  localparam int FRER_TAGLESS      = 5;
  localparam int FRER_RESET        = 6;
  localparam int FRER_LATENT_ERROR = 7;

  localparam int REFUSE_RESERVATION = 0;
  localparam int REFUSE_THRESHOLD   = 1;
  localparam int REFUSE_POOL        = 2;

  localparam int RESET_CORE    = 0;
  localparam int RESET_PORT_RX = 1;
  localparam int RESET_PORT_TX = 2;

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------
  // frame size at the queue, FCS included
  covergroup cg_size_pair with function sample(int pair, int size);
    cp_pair: coverpoint pair {
      bins pair[] = {[0:NUM_PAIRS-1]};
    }
    cp_size: coverpoint size {
      bins size_64        = {64};
      bins size_65_127    = {[65:127]};
      bins size_128_255   = {[128:255]};
      bins size_256_511   = {[256:511]};
      bins size_512_1023  = {[512:1023]};
      bins size_1024_1518 = {[1024:1518]};
      bins size_1519_9216 = {[1519:9216]};
    }
    x_pair_size: cross cp_pair, cp_size;
  endgroup

  covergroup cg_mm_frag_count with function sample(int count);
    cp_frag_count: coverpoint count {
      bins frag_count[] = {[0:3]};
    }
  endgroup

  covergroup cg_mm_add_frag_size with function sample(int size);
    cp_add_frag_size: coverpoint size {
      bins add_frag_size[] = {[0:3]};
    }
  endgroup

  covergroup cg_mm_cut_edge with function sample(bit last);
    cp_cut: coverpoint last {
      bins last_cut = {1'b1};
    }
  endgroup

  covergroup cg_gate_op with function sample(int op);
    cp_op: coverpoint op {
      bins set_gate_states      = {GATE_SET};
      bins set_and_hold_mac     = {GATE_HOLD};
      bins set_and_release_mac  = {GATE_RELEASE};
      bins list_swap            = {GATE_SWAP};
    }
  endgroup

  covergroup cg_meter_color with function sample(bit aware, int color);
    cp_mode: coverpoint aware {
      bins color_blind = {1'b0};
      bins color_aware = {1'b1};
    }
    cp_color: coverpoint color {
      bins green  = {COLOR_GREEN};
      bins yellow = {COLOR_YELLOW};
      bins red    = {COLOR_RED};
    }
    x_mode_color: cross cp_mode, cp_color;
  endgroup

  covergroup cg_frer_outcome with function sample(int outcome);
    cp_outcome: coverpoint outcome {
      bins passed       = {FRER_PASSED};
      bins discarded    = {FRER_DISCARDED};
      bins out_of_order = {FRER_OUT_OF_ORDER};
      bins rogue        = {FRER_ROGUE};
      bins lost         = {FRER_LOST};
      bins tagless      = {FRER_TAGLESS};
      bins reset        = {FRER_RESET};
      bins latent_error = {FRER_LATENT_ERROR};
    }
  endgroup

  covergroup cg_admission_refusal with function sample(int reason);
    cp_reason: coverpoint reason {
      bins reservation = {REFUSE_RESERVATION};
      bins threshold   = {REFUSE_THRESHOLD};
      bins empty_pool  = {REFUSE_POOL};
    }
  endgroup

  covergroup cg_reset_traffic with function sample(int kind);
    cp_reset: coverpoint kind {
      bins core_mid_traffic    = {RESET_CORE};
      bins port_mid_receive    = {RESET_PORT_RX};
      bins port_mid_transmit   = {RESET_PORT_TX};
    }
  endgroup

  cg_mm_frag_count     mm_frag_count     = new();
  cg_mm_add_frag_size  mm_add_frag_size  = new();
  cg_mm_cut_edge       mm_cut_edge       = new();
  cg_gate_op           gate_op           = new();
  cg_meter_color       meter_color       = new();
  cg_frer_outcome      frer_outcome      = new();
  cg_admission_refusal admission_refusal = new();
  cg_reset_traffic     reset_traffic     = new();

  // ---------------------------------------------------------------------------
  // Frame size through each port pair
  // ---------------------------------------------------------------------------
  // Sampled in the eight-port build only, so that a merged bin keeps one
  // port pair across the builds.
  if (NUM_PORTS == DEFAULT_PORTS) begin : g_size_pair
    cg_size_pair size_pair = new();

    always @(posedge core_clk) begin
      egress_job_t job;
      int          source;
      int          dest;
      job    = arn_tb_top.u_switch.u_queue_manager.qm_bm_job;
      source = int'(job.desc.ingress_port);
      dest   = int'(job.channel) / 2;
      if (core_rst_n && arn_tb_top.u_switch.u_queue_manager.qm_bm_job_valid && !job.discard
          && source < NUM_PORTS && dest < NUM_PORTS && source != dest) begin
        size_pair.sample(source * (NUM_PORTS - 1) + (dest < source ? dest : dest - 1),
                         int'(job.desc.length) + 4);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-port events
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic       reset_seen_q;
    logic       rx_busy_q;
    logic       tx_busy_q;

    // MAC merge transmit
    always @(posedge xgmii_clk[p]) begin
      if (arn_tb_top.u_switch.g_port[p].u_port_mac.u_tx.pm_resume) begin
        mm_frag_count.sample(int'(arn_tb_top.u_switch.g_port[p].u_port_mac.u_tx.pm_frag_count_q));
      end
      if (arn_tb_top.u_switch.g_port[p].u_port_mac.u_tx.cut) begin
        mm_add_frag_size.sample(int'(arn_tb_top.u_switch.g_port[p].u_port_mac.u_tx.cfg_add_frag_size));
        // no later slice of this fragment could be cut
        mm_cut_edge.sample(int'(arn_tb_top.u_switch.g_port[p].u_port_mac.u_tx.rest_after)
                           < int'(arn_tb_top.u_switch.g_port[p].u_port_mac.u_tx.min_fragment) + 8);
      end
    end

    // Gate operations of the egress list
    always @(posedge core_clk) begin
      if (core_rst_n && arn_tb_top.u_switch.g_port[p].u_egress_scheduler.u_gate.fire) begin
        case (arn_tb_top.u_switch.g_port[p].u_egress_scheduler.u_gate.skip
              ? arn_tb_top.u_switch.g_port[p].u_egress_scheduler.u_gate.nx_pair[1].state.op
              : arn_tb_top.u_switch.g_port[p].u_egress_scheduler.u_gate.nx_pair[0].state.op)
          arn_sch_pkg::OP_HOLD:    gate_op.sample(GATE_HOLD);
          arn_sch_pkg::OP_RELEASE: gate_op.sample(GATE_RELEASE);
          default:                 gate_op.sample(GATE_SET);
        endcase
      end
      if (core_rst_n && arn_tb_top.u_switch.g_port[p].u_egress_scheduler.u_gate.swap_fire) begin
        gate_op.sample(GATE_SWAP);
      end
    end

    // Port reset while the port's line carries a frame
    always @(posedge xgmii_clk[p]) begin
      reset_seen_q <= !xgmii_rst_n[p];
      rx_busy_q    <= xgmii_rxc[p] != 8'hFF;
      tx_busy_q    <= xgmii_txc[p] != 8'hFF;
      if (!xgmii_rst_n[p] && !reset_seen_q) begin
        if (rx_busy_q) reset_traffic.sample(RESET_PORT_RX);
        if (tx_busy_q) reset_traffic.sample(RESET_PORT_TX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Core reset while any line carries a frame
  // ---------------------------------------------------------------------------
  logic core_reset_seen_q;
  logic lines_busy_q;

  always @(posedge core_clk) begin
    logic busy;
    busy = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      busy |= (xgmii_rxc[p] != 8'hFF) || (xgmii_txc[p] != 8'hFF);
    end
    core_reset_seen_q <= !core_rst_n;
    lines_busy_q      <= busy;
    if (!core_rst_n && !core_reset_seen_q && lines_busy_q) begin
      reset_traffic.sample(RESET_CORE);
    end
  end

  // ---------------------------------------------------------------------------
  // Meter colours
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (core_rst_n && arn_tb_top.u_switch.u_psfp.u_meter.valid_p5
        && !arn_tb_top.u_switch.u_psfp.u_meter.reset_p5) begin
      meter_color.sample(arn_tb_top.u_switch.u_psfp.u_meter.color_aware_p5,
                         int'(arn_tb_top.u_switch.u_psfp.u_meter.color));
    end
  end

  // ---------------------------------------------------------------------------
  // FRER outcomes
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    frer_stat_t stat;
    stat = arn_tb_top.u_switch.u_frer.frer_mgmt_stat;
    if (core_rst_n && stat.valid) begin
      if (stat.passed)       frer_outcome.sample(FRER_PASSED);
      if (stat.discarded)    frer_outcome.sample(FRER_DISCARDED);
      if (stat.out_of_order) frer_outcome.sample(FRER_OUT_OF_ORDER);
      if (stat.rogue)        frer_outcome.sample(FRER_ROGUE);
      if (stat.lost != '0)   frer_outcome.sample(FRER_LOST);
      if (stat.tagless)      frer_outcome.sample(FRER_TAGLESS);
      if (stat.reset)        frer_outcome.sample(FRER_RESET);
      if (stat.latent_error) frer_outcome.sample(FRER_LATENT_ERROR);
    end
  end

  // ---------------------------------------------------------------------------
  // Admission refusals
  // ---------------------------------------------------------------------------
  // The tests of Arnhem-TSN Buffer Manager, section 3.2, are repeated on the
  // admission stage's own terms to name the test that refused a copy. A
  // refund cycle is left out because it decides on other terms.
  always @(posedge core_clk) begin
    if (core_rst_n && !arn_tb_top.u_switch.u_buffer_manager.u_admission.refund) begin
      for (int d = 0; d < NUM_DEST; d++) begin
        if (arn_tb_top.u_switch.u_buffer_manager.u_admission.want[d]
            && !arn_tb_top.u_switch.u_buffer_manager.u_admission.admit[d]) begin
          logic [31:0] cells;
          logic [31:0] reserved;
          logic [31:0] reserve;
          logic [31:0] desc_reserved;
          logic [31:0] desc_reserve;
          logic [31:0] bound;
          logic [31:0] copies;
          logic [31:0] shared;
          logic [31:0] desc_shared;
          pool_t       free;
          dpool_t      desc_free;
          logic [63:0] threshold;
          logic [63:0] desc_threshold;
          logic        reservation_full;
          logic        pool_short;
          logic        over_threshold;
          cells          = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.rec_s1.cells);
          reserved       = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.live_count[d].cell_reserved);
          shared         = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.live_count[d].cell_shared);
          desc_reserved  = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.live_count[d].desc_reserved);
          desc_shared    = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.live_count[d].desc_shared);
          reserve        = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.cell_reserve[d]);
          desc_reserve   = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.desc_reserve[d]);
          bound          = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.bound_s1);
          copies         = 32'(arn_tb_top.u_switch.u_buffer_manager.u_admission.copies_s1);
          free           = arn_tb_top.u_switch.u_buffer_manager.u_admission.space_kept.free;
          desc_free      = arn_tb_top.u_switch.u_buffer_manager.u_admission.space_kept.desc_free;
          threshold      = 64'(arn_tb_top.u_switch.u_buffer_manager.u_admission.space_kept.threshold);
          desc_threshold = 64'(arn_tb_top.u_switch.u_buffer_manager.u_admission.space_kept.desc_threshold);

          reservation_full = (reserve != 0 && reserved + cells > reserve)
                          || (desc_reserve != 0 && desc_reserved >= desc_reserve);
          pool_short       = (reserved + cells > reserve
                              && (free < 0 || longint'(bound) > longint'(free)))
                          || (desc_reserved >= desc_reserve
                              && (desc_free < 0 || longint'(copies) > longint'(desc_free)));
          over_threshold   = (reserved + cells > reserve && 64'(shared) >= threshold)
                          || (desc_reserved >= desc_reserve && 64'(desc_shared) >= desc_threshold);

          if (reservation_full) admission_refusal.sample(REFUSE_RESERVATION);
          if (pool_short) begin
            admission_refusal.sample(REFUSE_POOL);
          end else if (over_threshold) begin
            admission_refusal.sample(REFUSE_THRESHOLD);
          end
        end
      end
    end
  end

endmodule
