// =============================================================================
// arn_qm_expand.sv : frame FIFOs and copy expansion
// =============================================================================

module arn_qm_expand
  import arn_pkg::*;
  import arn_qm_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  // admitted frames
  input  logic                              frer_qm_frame_valid,
  // The channel, cell count, error and policing fields are not queued.
  /* verilator lint_off UNUSEDSIGNAL */
  input  frame_record_t                     frer_qm_frame,
  /* verilator lint_on UNUSEDSIGNAL */
  output class_mask_t [NUM_DEST-1:0]        qm_bm_copy_room,

  // configuration and status
  input  class_mask_t                       regs_exp_priority_mask,
  input  class_mask_t [NUM_DEST-1:0]        sch_qm_pmac_mask,
  output logic [1:0][FRAME_LEVEL_W-1:0]     exp_regs_level,
  output logic                              exp_regs_overflow,

  // copies to the linker
  output logic                              exp_link_copy_valid_e,
  output qm_copy_t                          exp_link_copy_e,
  input  logic                              link_exp_copy_take
);

  localparam int PRIO          = 0;
  localparam int BULK          = 1;
  localparam int SETTLE_CYCLES = ROOM_MARGIN - 1;             // room to frame, at most
  localparam int SETTLE_W      = $clog2(SETTLE_CYCLES + 1);

  localparam class_mask_t [NUM_DEST-1:0] PRIORITY_MAP_RESET = {NUM_DEST{PRIORITY_RESET}};

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  class_mask_t [NUM_DEST-1:0]      map_request;
  class_mask_t [NUM_DEST-1:0]      map_request_q;
  class_mask_t [NUM_DEST-1:0]      map_q;
  logic       [SETTLE_W-1:0]       settle_q;
  logic                            settling;

  qm_frame_t                       frame_in;
  port_mask_t                      frame_priority;
  port_mask_t [1:0]                fifo_wr_mask;
  qm_frame_t  [1:0]                fifo_wr_data;
  logic       [1:0]                fifo_wr_valid;
  logic       [1:0]                fifo_wr_ready;
  logic       [1:0]                fifo_rd_valid;
  logic       [1:0]                fifo_rd_ready;
  qm_frame_t  [1:0]                fifo_rd_data;
  logic       [1:0][FRAME_LEVEL_W-1:0] fifo_level;
  logic       [1:0]                fifo_room;

  port_mask_t [1:0]                issued_mask_q;
  logic                            pick_fifo;
  qm_frame_t                       pick_frame;
  port_mask_t                      pick_remaining;
  port_mask_t                      pick_onehot;
  port_t                           pick_port;
  logic                            pick_last;
  logic                            pick_valid;
  logic                            load_e;
  qm_copy_t                        copy_next;
  vlan_action_t                    vlan_next;
  rtag_action_t                    rtag_next;

  // ---------------------------------------------------------------------------
  // Priority copies
  // ---------------------------------------------------------------------------
  // A copy is a priority copy when its class is in PRIORITY_MASK, or when it
  // is express at a port whose PMAC_MASK is not 0.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      map_request[p] = regs_exp_priority_mask
                     | ((sch_qm_pmac_mask[p] != '0) ? ~sch_qm_pmac_mask[p] : '0);
    end
  end

  // A changed map is taken only after the room of both FIFOs has been shown
  // for SETTLE_CYCLES cycles, so every frame finds an entry in the FIFOs whose
  // room its copies were admitted on.
  assign settling = (settle_q != '0);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      map_request_q <= PRIORITY_MAP_RESET;
      map_q         <= PRIORITY_MAP_RESET;
      settle_q      <= '0;
    end else begin
      map_request_q <= map_request;
      if (settle_q == SETTLE_W'(SETTLE_CYCLES)) begin
        map_q    <= map_request_q;
        settle_q <= '0;
      end else if (settling || (map_request_q != map_q)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame FIFOs
  // ---------------------------------------------------------------------------
  always_comb begin
    frame_in               = '0;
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

  // A frame with copies of both kinds is written to both FIFOs, each entry
  // with its own copies.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      frame_priority[p] = map_q[p][frer_qm_frame.lookup.tclass];
    end
  end

  assign fifo_wr_mask[PRIO] = frer_qm_frame.admit_mask & frame_priority;
  assign fifo_wr_mask[BULK] = frer_qm_frame.admit_mask & ~frame_priority;

  always_comb begin
    for (int f = 0; f < 2; f++) begin
      fifo_wr_data[f]            = frame_in;
      fifo_wr_data[f].admit_mask = fifo_wr_mask[f];
      fifo_wr_valid[f]           = frer_qm_frame_valid && (fifo_wr_mask[f] != '0);
    end
  end

  for (genvar f = 0; f < 2; f++) begin : g_fifo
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

    assign fifo_room[f] = (fifo_level[f] <= FRAME_LEVEL_W'(FRAME_FIFO_DEPTH - ROOM_MARGIN));
  end

  assign exp_regs_level    = fifo_level;
  assign exp_regs_overflow = |(fifo_wr_valid & ~fifo_wr_ready);

  // ---------------------------------------------------------------------------
  // Copy room
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (settling) begin
          qm_bm_copy_room[p][c] = fifo_room[PRIO] && fifo_room[BULK];
        end else begin
          qm_bm_copy_room[p][c] = map_q[p][c] ? fifo_room[PRIO] : fifo_room[BULK];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Copy pick, priority FIFO first
  // ---------------------------------------------------------------------------
  // The priority FIFO is checked every cycle, so a priority copy overtakes a
  // bulk frame that is half expanded.
  assign pick_fifo      = fifo_rd_valid[PRIO] ? 1'b0 : 1'b1;
  assign pick_valid     = fifo_rd_valid[PRIO] || fifo_rd_valid[BULK];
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
