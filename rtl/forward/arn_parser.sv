// =============================================================================
// arn_parser.sv : start word classification and port settings
// =============================================================================

module arn_parser
  import arn_pkg::*;
  import arn_fwd_pkg::*;
(
  input  logic                       core_clk,
  input  logic                       core_rst_n,

  input  logic                       arb_valid_s1,
  input  chan_t                      arb_chan_s1,
  // Classification reads the first 24 bytes only.
  /* verilator lint_off UNUSEDSIGNAL */
  input  chan_word_t                 arb_word_s1,
  /* verilator lint_on UNUSEDSIGNAL */
  input  timestamp_t                 arb_ts_s1,
  input  cpu_in_user_t               arb_user_s1,

  input  port_cfg_t   [NUM_DEST-1:0] regs_port_cfg,
  input  trap_cfg_t                  regs_trap_cfg,

  output logic                       prs_valid_s2,
  output pipe_word_t                 prs_word_s2,
  output parse_t                     prs_parse_s2
);

  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [15:0] ETH_RTAG = 16'hF1C1;
  localparam logic [15:0] ETH_PTP  = 16'h88F7;
  localparam logic [43:0] RESERVED_PREFIX = 44'h0180_C200_000;

  // ---------------------------------------------------------------------------
  // Header fields
  // ---------------------------------------------------------------------------
  logic [23:0][7:0] frame_byte;
  mac_t             da;
  mac_t             sa;
  logic [15:0]      ethertype_outer;
  logic [15:0]      tci;
  logic [15:0]      ethertype_inner;
  logic [15:0]      ethertype;
  logic             vlan_tagged;
  logic             rtag;
  logic [15:0]      rtag_seq;

  assign frame_byte = arb_word_s1.data[191:0];

  assign da              = {frame_byte[0], frame_byte[1], frame_byte[2],
                            frame_byte[3], frame_byte[4], frame_byte[5]};
  assign sa              = {frame_byte[6], frame_byte[7], frame_byte[8],
                            frame_byte[9], frame_byte[10], frame_byte[11]};
  assign ethertype_outer = {frame_byte[12], frame_byte[13]};
  assign vlan_tagged          = ethertype_outer == ETH_VLAN;
  assign tci             = {frame_byte[14], frame_byte[15]};
  assign ethertype_inner = vlan_tagged ? {frame_byte[16], frame_byte[17]} : ethertype_outer;
  assign rtag            = ethertype_inner == ETH_RTAG;

  always_comb begin
    if (vlan_tagged) begin
      rtag_seq  = {frame_byte[20], frame_byte[21]};
      ethertype = rtag ? {frame_byte[22], frame_byte[23]} : ethertype_inner;
    end else begin
      rtag_seq  = {frame_byte[16], frame_byte[17]};
      ethertype = rtag ? {frame_byte[18], frame_byte[19]} : ethertype_inner;
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress port settings
  // ---------------------------------------------------------------------------
  logic      from_cpu;
  port_t     ingress_port;
  port_cfg_t port_cfg;

  assign from_cpu     = arb_chan_s1 == chan_t'(CPU_CHANNEL);
  assign ingress_port = from_cpu ? port_t'(CPU_PORT) : port_t'(arb_chan_s1 >> 1);
  assign port_cfg     = regs_port_cfg[ingress_port];

  // ---------------------------------------------------------------------------
  // Priority, VLAN and traps
  // ---------------------------------------------------------------------------
  parse_t parse;
  logic   reserved_hit;
  logic   ptp_hit;
  logic   directed;

  assign directed     = from_cpu && arb_user_s1.directed;
  assign reserved_hit = da[47:4] == RESERVED_PREFIX && regs_trap_cfg.reserved_mask[da[3:0]];
  assign ptp_hit      = ethertype == ETH_PTP && regs_trap_cfg.ptp_enable;

  always_comb begin
    parse              = '0;
    parse.da           = da;
    parse.sa           = sa;
    parse.tagged_in    = vlan_tagged;
    parse.pcp          = vlan_tagged ? tci[15:13] : port_cfg.default_pcp;
    parse.dei          = vlan_tagged && tci[12];
    parse.vid          = (vlan_tagged && tci[11:0] != '0) ? tci[11:0] : port_cfg.pvid;
    parse.tclass       = directed ? arb_user_s1.tclass : port_cfg.class_map[parse.pcp];
    parse.rtag_present = rtag;
    parse.rtag_seq     = rtag ? rtag_seq : '0;
    parse.ingress_port = ingress_port;
    parse.from_cpu     = from_cpu;
    parse.port_learn   = port_cfg.learn;
    parse.timestamp    = arb_ts_s1;
    if (directed) begin
      parse.directed      = 1'b1;
      parse.directed_port = arb_user_s1.port;
      parse.ts_request    = arb_user_s1.ts_request;
      parse.ts_tag        = arb_user_s1.tag;
    end
    // frames from the CPU are never trapped
    if (!from_cpu) begin
      if (reserved_hit) begin
        parse.trap_reason = TRAP_RESERVED;
        parse.trap_copy   = regs_trap_cfg.reserved_copy;
      end else if (ptp_hit) begin
        parse.trap_reason = TRAP_PTP;
        parse.trap_copy   = regs_trap_cfg.ptp_copy;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prs_valid_s2 <= 1'b0;
    end else begin
      prs_valid_s2 <= arb_valid_s1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (arb_valid_s1) begin
      prs_word_s2 <= '{channel: arb_chan_s1,
                       start:   arb_word_s1.start,
                       last:    arb_word_s1.last,
                       bytes:   arb_word_s1.bytes,
                       error:   arb_word_s1.error};
    end
    if (arb_valid_s1 && arb_word_s1.start) begin
      prs_parse_s2 <= parse;
    end
  end

endmodule
