// =============================================================================
// arn_qm_expand.sv : frame FIFOs and copy expansion
// =============================================================================

module arn_qm_expand
  import arn_pkg::*;
  import arn_qm_pkg::*;
(
  input  logic                                         core_clk,
  input  logic                                         core_rst_n,

  // admitted frames
  input  logic                                         frer_qm_frame_valid,
  // The channel, cell count, error and policing fields are not queued.
  /* verilator lint_off UNUSEDSIGNAL */
  input  frame_record_t                                frer_qm_frame,
  /* verilator lint_on UNUSEDSIGNAL */

  // copy FIFO choice and room, to admission
  output class_mask_t  [NUM_DEST-1:0]                  qm_bm_reserved_map,
  output class_mask_t  [NUM_DEST-1:0]                  qm_bm_express_map,
  output logic         [NUM_COPY_FIFOS-1:0]            qm_bm_fifo_room,

  // configuration and status
  input  class_mask_t                                  regs_exp_priority_mask,
  input  class_mask_t  [NUM_DEST-1:0]                  sch_qm_pmac_mask,
  output frame_level_t [NUM_COPY_FIFOS-1:0]            exp_regs_level,
  output logic                                         exp_regs_overflow,

  // copies to the linker
  output logic                                         exp_link_copy_valid_e,
  output qm_copy_t                                     exp_link_copy_e,
  input  logic                                         link_exp_copy_take
);

  localparam class_mask_t [NUM_DEST-1:0] RESERVED_MAP_RESET = {NUM_DEST{PRIORITY_RESET}};

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  class_mask_t  [NUM_DEST-1:0]                  express_map;
  class_mask_t  [NUM_DEST-1:0]                  reserved_map_q;
  class_mask_t  [NUM_DEST-1:0]                  express_map_q;

  qm_frame_t                                    frame_in;
  port_mask_t   [NUM_COPY_FIFOS-1:0]            fifo_wr_mask;
  qm_frame_t    [NUM_COPY_FIFOS-1:0]            fifo_wr_data;
  logic         [NUM_COPY_FIFOS-1:0]            fifo_wr_valid;
  logic         [NUM_COPY_FIFOS-1:0]            fifo_wr_ready;
  logic         [NUM_COPY_FIFOS-1:0]            fifo_rd_valid;
  logic         [NUM_COPY_FIFOS-1:0]            fifo_rd_ready;
  qm_frame_t    [NUM_COPY_FIFOS-1:0]            fifo_rd_data;
  frame_level_t [NUM_COPY_FIFOS-1:0]            fifo_level;

  port_mask_t   [NUM_COPY_FIFOS-1:0]            issued_mask_q;
  copy_fifo_t                                   pick_fifo;
  qm_frame_t                                    pick_frame;
  port_mask_t                                   pick_remaining;
  port_mask_t                                   pick_onehot;
  port_t                                        pick_port;
  logic                                         pick_last;
  logic                                         pick_valid;
  logic                                         load_e;
  qm_copy_t                                     copy_next;
  vlan_action_t                                 vlan_next;
  rtag_action_t                                 rtag_next;

  // ---------------------------------------------------------------------------
  // Class maps for admission
  // ---------------------------------------------------------------------------
  // A class of PRIORITY_MASK is reserved at every port. The other classes
  // are express at a port whose PMAC_MASK is not 0 and leaves them clear.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      express_map[p] = (sch_qm_pmac_mask[p] != '0)
                     ? ~(sch_qm_pmac_mask[p] | regs_exp_priority_mask) : '0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reserved_map_q <= RESERVED_MAP_RESET;
      express_map_q  <= '0;
    end else begin
      reserved_map_q <= {NUM_DEST{regs_exp_priority_mask}};
      express_map_q  <= express_map;
    end
  end

  assign qm_bm_reserved_map = reserved_map_q;
  assign qm_bm_express_map  = express_map_q;

  // ---------------------------------------------------------------------------
  // Frame FIFOs
  // ---------------------------------------------------------------------------
  always_comb begin
    frame_in                 = '0;
    frame_in.head            = frer_qm_frame.head;
    frame_in.length          = frer_qm_frame.length;
    frame_in.tclass          = frer_qm_frame.lookup.tclass;
    frame_in.ingress_port    = frer_qm_frame.ingress_port;
    frame_in.trap_reason     = frer_qm_frame.lookup.trap_reason;
    frame_in.timestamp       = frer_qm_frame.timestamp;
    frame_in.tagged_in       = frer_qm_frame.lookup.tagged_in;
    frame_in.untagged_mask   = frer_qm_frame.lookup.untagged_mask;
    frame_in.vid             = frer_qm_frame.lookup.vid;
    frame_in.pcp             = frer_qm_frame.lookup.pcp;
    frame_in.dei             = frer_qm_frame.lookup.dei;
    frame_in.rtag_seq        = frer_qm_frame.lookup.frer.rtag_seq;
    frame_in.rtag_present    = frer_qm_frame.lookup.frer.rtag_present;
    frame_in.seq_assigned    = frer_qm_frame.lookup.frer.seq_assigned;
    frame_in.rtag_carry_mask = frer_qm_frame.lookup.frer.rtag_insert_mask;
    frame_in.directed        = frer_qm_frame.directed;
    frame_in.ts_request      = frer_qm_frame.ts_request;
    frame_in.ts_tag          = frer_qm_frame.ts_tag;
    frame_in.multicast       = ((frer_qm_frame.admit_mask & (frer_qm_frame.admit_mask - 1'b1)) != '0);
  end

  // Admission chose the FIFO of every copy, so the record's masks alone
  // place the frame.
  assign fifo_wr_mask[COPY_RESERVED] = frer_qm_frame.reserved_mask;
  assign fifo_wr_mask[COPY_EXPRESS]  = frer_qm_frame.express_mask;
  assign fifo_wr_mask[COPY_BULK]     = frer_qm_frame.admit_mask
                                     & ~(frer_qm_frame.reserved_mask | frer_qm_frame.express_mask);

  always_comb begin
    for (int f = 0; f < NUM_COPY_FIFOS; f++) begin
      fifo_wr_data[f]            = frame_in;
      fifo_wr_data[f].admit_mask = fifo_wr_mask[f];
      fifo_wr_valid[f]           = frer_qm_frame_valid && (fifo_wr_mask[f] != '0);
    end
  end

  for (genvar f = 0; f < NUM_COPY_FIFOS; f++) begin : g_fifo
    arn_fifo #(
      .WIDTH ($bits(qm_frame_t)),
      .DEPTH (FRAME_FIFO_DEPTH),
      .LW    (FRAME_LEVEL_W)
    ) u_frame_fifo (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .wr_valid (fifo_wr_valid[f]),
      .wr_ready (fifo_wr_ready[f]),
      .wr_data  (fifo_wr_data[f]),
      .rd_valid (fifo_rd_valid[f]),
      .rd_ready (fifo_rd_ready[f]),
      .rd_data  (fifo_rd_data[f]),
      .level    (fifo_level[f])
    );

    assign qm_bm_fifo_room[f] = (fifo_level[f] <= FRAME_LEVEL_W'(FRAME_FIFO_DEPTH - ROOM_MARGIN));
  end

  assign exp_regs_level    = fifo_level;
  assign exp_regs_overflow = |(fifo_wr_valid & ~fifo_wr_ready);

  // ---------------------------------------------------------------------------
  // Copy pick, reserved then express then bulk
  // ---------------------------------------------------------------------------
  // Every FIFO is checked every cycle, so a copy of an earlier FIFO
  // overtakes a frame of a later one that is half expanded.
  always_comb begin
    if (fifo_rd_valid[COPY_RESERVED]) begin
      pick_fifo = COPY_RESERVED;
    end else if (fifo_rd_valid[COPY_EXPRESS]) begin
      pick_fifo = COPY_EXPRESS;
    end else begin
      pick_fifo = COPY_BULK;
    end
  end

  assign pick_valid     = (fifo_rd_valid != '0);
  assign pick_frame     = fifo_rd_data[pick_fifo];
  assign pick_remaining = pick_frame.admit_mask & ~issued_mask_q[pick_fifo];
  assign pick_onehot    = pick_remaining & (~pick_remaining + 1'b1);
  assign pick_last      = ((pick_remaining & ~pick_onehot) == '0);

  always_comb begin
    pick_port = '0;
    for (int p = 0; p < NUM_DEST; p++) begin
      if (pick_onehot[p]) begin
        pick_port = port_t'(p);
      end
    end
  end

  assign load_e = pick_valid && (!exp_link_copy_valid_e || link_exp_copy_take);

  always_comb begin
    fifo_rd_ready            = '0;
    fifo_rd_ready[pick_fifo] = load_e && pick_last;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issued_mask_q <= '0;
    end else if (load_e) begin
      issued_mask_q[pick_fifo] <= pick_last ? '0 : (issued_mask_q[pick_fifo] | pick_onehot);
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor of the copy
  // ---------------------------------------------------------------------------
  always_comb begin
    if (pick_frame.directed || (pick_port == port_t'(CPU_PORT))) begin
      vlan_next = VLAN_NONE;
    end else if (pick_frame.tagged_in) begin
      vlan_next = pick_frame.untagged_mask[pick_port] ? VLAN_STRIP : VLAN_REWRITE;
    end else begin
      vlan_next = pick_frame.untagged_mask[pick_port] ? VLAN_NONE : VLAN_ADD;
    end
  end

  always_comb begin
    if (pick_frame.directed || (pick_port == port_t'(CPU_PORT))) begin
      rtag_next = RTAG_KEEP;
    end else if (pick_frame.rtag_present) begin
      rtag_next = pick_frame.rtag_carry_mask[pick_port] ? RTAG_KEEP : RTAG_STRIP;
    end else if (pick_frame.seq_assigned && pick_frame.rtag_carry_mask[pick_port]) begin
      rtag_next = RTAG_INSERT;
    end else begin
      rtag_next = RTAG_KEEP;
    end
  end

  always_comb begin
    copy_next                       = '0;
    copy_next.port                  = pick_port;
    copy_next.timestamp             = pick_frame.timestamp;
    copy_next.desc.head             = pick_frame.head;
    copy_next.desc.length           = pick_frame.length;
    copy_next.desc.tclass           = pick_frame.tclass;
    copy_next.desc.multicast        = pick_frame.multicast;
    copy_next.desc.ingress_port     = pick_frame.ingress_port;
    copy_next.desc.trap_reason      = pick_frame.trap_reason;
    copy_next.desc.edit.vlan_action = vlan_next;
    copy_next.desc.edit.vid         = pick_frame.vid;
    copy_next.desc.edit.pcp         = pick_frame.pcp;
    copy_next.desc.edit.dei         = pick_frame.dei;
    copy_next.desc.edit.rtag_action = rtag_next;
    copy_next.desc.edit.rtag_seq    = pick_frame.rtag_seq;
    copy_next.desc.edit.ts_request  = pick_frame.ts_request;
    copy_next.desc.edit.ts_tag      = pick_frame.ts_tag;
  end

  // ---------------------------------------------------------------------------
  // Copy register
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      exp_link_copy_valid_e <= 1'b0;
    end else if (load_e || link_exp_copy_take) begin
      exp_link_copy_valid_e <= load_e;
    end
  end

  always_ff @(posedge core_clk) begin
    if (load_e) begin
      exp_link_copy_e <= copy_next;
    end
  end

endmodule
