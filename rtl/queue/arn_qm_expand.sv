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

  localparam class_mask_t [NUM_DEST-1:0]    RESERVED_MAP_RESET = {NUM_DEST{PRIORITY_RESET}};
  localparam int                            ENTRY_W            = $clog2(FRAME_FIFO_DEPTH);
  localparam int                            FILLING_LEVEL      = (FRAME_FIFO_DEPTH - ROOM_MARGIN) / 2;
  localparam queue_choice_t                 CHOICE_NONE        = '{valid: 1'b0, preempted: 1'b0, tclass: '0,
                                                                    fifo: COPY_EXPRESS};

  typedef logic [ENTRY_W-1:0]          entry_t;
  typedef logic [FRAME_FIFO_DEPTH-1:0] entry_mask_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  class_mask_t   [NUM_DEST-1:0]                             express_map;
  class_mask_t   [NUM_DEST-1:0]                             reserved_map_q;
  class_mask_t   [NUM_DEST-1:0]                             express_map_q;
  class_mask_t   [NUM_DEST-1:0]                             preempt_map_q;

  // frame FIFOs
  qm_frame_t                                                frame_in;
  port_mask_t    [NUM_COPY_FIFOS-1:0]                       fifo_wr_mask;
  logic          [NUM_COPY_FIFOS-1:0]                       fifo_wr_valid;
  logic          [NUM_COPY_FIFOS-1:0]                       fifo_wr_ready;
  logic          [NUM_COPY_FIFOS-1:0]                       fifo_push;
  logic          [NUM_COPY_FIFOS-1:0]                       fifo_pop;
  entry_t        [NUM_COPY_FIFOS-1:0]                       wr_ptr_q;
  entry_t        [NUM_COPY_FIFOS-1:0]                       rd_ptr_q;
  frame_level_t  [NUM_COPY_FIFOS-1:0]                       level_q;
  port_mask_t    [NUM_COPY_FIFOS-1:0][FRAME_FIFO_DEPTH-1:0] copy_mask_q;
  port_mask_t    [NUM_COPY_FIFOS-1:0][FRAME_FIFO_DEPTH-1:0] copy_clear;
  tclass_t       [NUM_COPY_FIFOS-1:0][FRAME_FIFO_DEPTH-1:0] entry_class_q;
  entry_mask_t   [NUM_COPY_FIFOS-1:0]                       age_upper;
  port_mask_t    [NUM_COPY_FIFOS-1:0]                       head_mask;
  logic          [NUM_COPY_FIFOS-1:0]                       head_picked;
  qm_frame_t     [NUM_COPY_FIFOS-1:0]                       entry_data;

  // queue choice per port
  class_mask_t   [NUM_DEST-1:0]                             reserved_held;
  class_mask_t   [NUM_DEST-1:0]                             express_held;
  class_mask_t   [NUM_DEST-1:0]                             reserved_arriving;
  class_mask_t   [NUM_DEST-1:0]                             express_arriving;
  logic                                                     reserved_first;
  logic          [NUM_DEST-1:0]                             express_crowded;
  logic          [NUM_DEST-1:0][1:0]                        reserved_run_q;
  logic          [NUM_DEST-1:0][1:0]                        reserved_run_next;
  logic          [NUM_DEST-1:0]                             reserved_ahead;
  logic          [NUM_DEST-1:0]                             reserved_ahead_next;
  queue_choice_t [NUM_DEST-1:0]                             choice_kept;
  queue_choice_t [NUM_DEST-1:0]                             choice_picked;
  queue_choice_t [NUM_DEST-1:0]                             choice_emptied;
  queue_choice_t [NUM_DEST-1:0]                             choice_q;

  // copy pick
  entry_mask_t   [NUM_DEST-1:0]                             port_match;
  entry_mask_t   [NUM_DEST-1:0]                             port_entry;
  entry_t        [NUM_DEST-1:0]                             port_index;
  port_mask_t                                               port_single;
  port_mask_t                                               port_early;
  logic                                                     pick_early;
  entry_t                                                   bulk_next;
  entry_t                                                   bulk_entry;
  port_mask_t                                               bulk_mask;
  port_mask_t                                               bulk_first;
  port_mask_t                                               pick_upper;
  port_mask_t                                               pick_first;
  port_mask_t                                               pick_onehot;
  port_mask_t                                               rr_upper_q;
  logic                                                     pick_go;
  port_t                                                    pick_port;
  copy_fifo_t                                               pick_fifo;
  entry_t                                                   pick_entry;
  logic                                                     pick_valid_q;
  port_t                                                    pick_port_q;
  copy_fifo_t                                               pick_fifo_q;
  entry_t                                                   pick_entry_q;

  // copy register
  qm_frame_t                                                pick_frame;
  logic                                                     load_e;
  qm_copy_t                                                 copy_next;
  vlan_action_t                                             vlan_next;
  rtag_action_t                                             rtag_next;

  function automatic tclass_t top_class(class_mask_t classes);
    top_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (classes[c]) begin
        top_class = tclass_t'(c);
      end
    end
  endfunction

  // Reserved copies of a class the port does not preempt, then express
  // copies, then reserved copies of a preemptable class, highest class first
  // in each. While the reserved FIFO is filling, preemptable reserved copies
  // go ahead of express copies for one pick after each express pick, or for
  // CROWDED_RUN picks while more express copies to the port wait. Express
  // load then cannot hold an entry at the reserved FIFO's head until its
  // room is gone, and an express copy waits for few reserved copies that
  // cannot go on the line before it.
  function automatic queue_choice_t choose_queue(class_mask_t reserved, class_mask_t express,
                                                 class_mask_t preempt, logic preempted_first);
    queue_choice_t choice;
    choice = CHOICE_NONE;
    if ((reserved & ~preempt) != '0) begin
      choice = '{valid: 1'b1, preempted: 1'b0, tclass: top_class(reserved & ~preempt), fifo: COPY_RESERVED};
    end else if ((reserved != '0) && (preempted_first || (express == '0))) begin
      choice = '{valid: 1'b1, preempted: 1'b1, tclass: top_class(reserved), fifo: COPY_RESERVED};
    end else if (express != '0) begin
      choice = '{valid: 1'b1, preempted: 1'b0, tclass: top_class(express), fifo: COPY_EXPRESS};
    end
    return choice;
  endfunction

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
      preempt_map_q  <= '0;
    end else begin
      reserved_map_q <= {NUM_DEST{regs_exp_priority_mask}};
      express_map_q  <= express_map;
      preempt_map_q  <= sch_qm_pmac_mask;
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

  for (genvar f = 0; f < NUM_COPY_FIFOS; f++) begin : g_fifo
    assign fifo_wr_valid[f] = frer_qm_frame_valid && (fifo_wr_mask[f] != '0);
    assign fifo_wr_ready[f] = (level_q[f] != FRAME_LEVEL_W'(FRAME_FIFO_DEPTH));
    assign fifo_push[f]     = fifo_wr_valid[f] && fifo_wr_ready[f];

    // An entry leaves from the head once every copy is picked, at the
    // earliest in the cycle its last pick is read. A frame whose copies
    // finished early keeps its entry until the frames ahead of it are done.
    assign head_mask[f]   = copy_mask_q[f][rd_ptr_q[f]];
    assign head_picked[f] = pick_valid_q && (pick_fifo_q == copy_fifo_t'(f)) && (pick_entry_q == rd_ptr_q[f]);
    assign fifo_pop[f]    = (level_q[f] != '0) && (head_mask[f] == '0) && (!head_picked[f] || load_e);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        wr_ptr_q[f] <= '0;
        rd_ptr_q[f] <= '0;
        level_q[f]  <= '0;
      end else begin
        if (fifo_push[f]) begin
          wr_ptr_q[f] <= (wr_ptr_q[f] == entry_t'(FRAME_FIFO_DEPTH - 1)) ? '0 : wr_ptr_q[f] + 1'b1;
        end
        if (fifo_pop[f]) begin
          rd_ptr_q[f] <= (rd_ptr_q[f] == entry_t'(FRAME_FIFO_DEPTH - 1)) ? '0 : rd_ptr_q[f] + 1'b1;
        end
        if (fifo_push[f] != fifo_pop[f]) begin
          level_q[f] <= fifo_push[f] ? level_q[f] + 1'b1 : level_q[f] - 1'b1;
        end
      end
    end

    // copies still to pick, per entry
    for (genvar e = 0; e < FRAME_FIFO_DEPTH; e++) begin : g_entry
      assign age_upper[f][e] = (entry_t'(e) >= rd_ptr_q[f]);

      always_ff @(posedge core_clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
          copy_mask_q[f][e] <= '0;
        end else if (fifo_push[f] && (wr_ptr_q[f] == entry_t'(e))) begin
          copy_mask_q[f][e] <= fifo_wr_mask[f];
        end else if (copy_clear[f][e] != '0) begin
          copy_mask_q[f][e] <= copy_mask_q[f][e] & ~copy_clear[f][e];
        end
      end

      always_ff @(posedge core_clk) begin
        if (fifo_push[f] && (wr_ptr_q[f] == entry_t'(e))) begin
          entry_class_q[f][e] <= frame_in.tclass;
        end
      end
    end

    arn_flop_array #(
      .WIDTH ($bits(qm_frame_t)),
      .DEPTH (FRAME_FIFO_DEPTH),
      .AW    (ENTRY_W)
    ) u_frame_store (
      .wr_clk  (core_clk),
      .wr_en   (fifo_push[f]),
      .wr_addr (wr_ptr_q[f]),
      .wr_data (frame_in),
      .rd_addr (pick_entry_q),
      .rd_data (entry_data[f])
    );

    assign qm_bm_fifo_room[f] = (level_q[f] <= FRAME_LEVEL_W'(FRAME_FIFO_DEPTH - ROOM_MARGIN));
  end

  assign exp_regs_level    = level_q;
  assign exp_regs_overflow = |(fifo_wr_valid & ~fifo_wr_ready);

  // ---------------------------------------------------------------------------
  // Queue choice per port
  // ---------------------------------------------------------------------------
  // Classes with copies per port. A frame written in this cycle is counted
  // at once.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      reserved_held[p]     = '0;
      express_held[p]      = '0;
      reserved_arriving[p] = '0;
      express_arriving[p]  = '0;
      for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
        if (copy_mask_q[COPY_RESERVED][e][p]) begin
          reserved_held[p][entry_class_q[COPY_RESERVED][e]] = 1'b1;
        end
        if (copy_mask_q[COPY_EXPRESS][e][p]) begin
          express_held[p][entry_class_q[COPY_EXPRESS][e]] = 1'b1;
        end
      end
      if (fifo_push[COPY_RESERVED] && fifo_wr_mask[COPY_RESERVED][p]) begin
        reserved_arriving[p][frame_in.tclass] = 1'b1;
      end
      if (fifo_push[COPY_EXPRESS] && fifo_wr_mask[COPY_EXPRESS][p]) begin
        express_arriving[p][frame_in.tclass] = 1'b1;
      end
    end
  end

  assign reserved_first = (level_q[COPY_RESERVED] >= FRAME_LEVEL_W'(FILLING_LEVEL));

  // Express copies to a port in two entries or more, one of them arriving
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      logic [FRAME_FIFO_DEPTH:0] present;
      for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
        present[e] = copy_mask_q[COPY_EXPRESS][e][p];
      end
      present[FRAME_FIFO_DEPTH] = fifo_push[COPY_EXPRESS] && fifo_wr_mask[COPY_EXPRESS][p];
      express_crowded[p] = ((present & (present - 1'b1)) != '0);
    end
  end

  // Preemptable reserved copies picked since the port's last express pick,
  // up to CROWDED_RUN. A pick of group 1 leaves the count.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      if (choice_q[p].fifo == COPY_EXPRESS) begin
        reserved_run_next[p] = '0;
      end else if (choice_q[p].preempted && (reserved_run_q[p] != 2'(CROWDED_RUN))) begin
        reserved_run_next[p] = reserved_run_q[p] + 1'b1;
      end else begin
        reserved_run_next[p] = reserved_run_q[p];
      end
      reserved_ahead[p]      = reserved_first
                               && (reserved_run_q[p] < (express_crowded[p] ? 2'(CROWDED_RUN) : 2'd1));
      reserved_ahead_next[p] = reserved_first
                               && (reserved_run_next[p] < (express_crowded[p] ? 2'(CROWDED_RUN) : 2'd1));
    end
  end

  // Each port's choice is made for the three outcomes of this cycle's pick:
  // the port not picked, picked with copies left in its queue, and picked
  // for the queue's last copy. The pick only steers the final mux, so the
  // registered choice is always exact and no cycle is lost.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      class_mask_t reserved_all;
      class_mask_t express_all;
      class_mask_t reserved_rest;
      class_mask_t express_rest;
      reserved_all  = reserved_held[p] | reserved_arriving[p];
      express_all   = express_held[p] | express_arriving[p];
      reserved_rest = reserved_held[p];
      express_rest  = express_held[p];
      if (choice_q[p].fifo == COPY_RESERVED) begin
        reserved_rest[choice_q[p].tclass] = 1'b0;
      end else begin
        express_rest[choice_q[p].tclass] = 1'b0;
      end
      choice_kept[p]    = choose_queue(reserved_all, express_all, preempt_map_q[p], reserved_ahead[p]);
      choice_picked[p]  = choose_queue(reserved_all, express_all, preempt_map_q[p], reserved_ahead_next[p]);
      choice_emptied[p] = choose_queue(reserved_rest | reserved_arriving[p], express_rest | express_arriving[p],
                                       preempt_map_q[p], reserved_ahead_next[p]);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      choice_q        <= {NUM_DEST{CHOICE_NONE}};
      reserved_run_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_DEST; p++) begin
        if (pick_go && pick_onehot[p]) begin
          choice_q[p]        <= port_single[p] ? choice_emptied[p] : choice_picked[p];
          reserved_run_q[p]  <= reserved_run_next[p];
        end else begin
          choice_q[p]        <= choice_kept[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Copy pick, round robin over ports
  // ---------------------------------------------------------------------------
  // oldest copy of each port's queue
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      entry_mask_t upper;
      entry_mask_t pool;
      for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
        port_match[p][e] = choice_q[p].valid && copy_mask_q[choice_q[p].fifo][e][p]
                           && (entry_class_q[choice_q[p].fifo][e] == choice_q[p].tclass);
      end
      upper          = port_match[p] & age_upper[choice_q[p].fifo];
      pool           = (upper != '0) ? upper : port_match[p];
      port_entry[p]  = pool & (~pool + 1'b1);
      port_early[p]  = (port_match[p] != '0);
      port_single[p] = ((port_match[p] & (port_match[p] - 1'b1)) == '0);
    end
  end

  // Entries are encoded per port beside the round robin, to keep the
  // encoder off the pick path.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      port_index[p] = '0;
      for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
        port_index[p] = port_index[p] | ({ENTRY_W{port_entry[p][e]}} & entry_t'(e));
      end
    end
  end

  // Bulk copies are taken in delivery order, lowest port first, from the
  // head entry or, once the head is done but not yet freed, the next one.
  assign bulk_next  = (rd_ptr_q[COPY_BULK] == entry_t'(FRAME_FIFO_DEPTH - 1)) ? '0 : rd_ptr_q[COPY_BULK] + 1'b1;
  assign bulk_entry = (head_mask[COPY_BULK] != '0) ? rd_ptr_q[COPY_BULK] : bulk_next;
  assign bulk_mask  = copy_mask_q[COPY_BULK][bulk_entry];
  assign bulk_first = bulk_mask & (~bulk_mask + 1'b1);

  // Ports with reserved or express copies go first, round robin, so bulk
  // copies to other ports never delay them.
  assign pick_early  = (port_early != '0);
  assign pick_upper  = port_early & rr_upper_q;
  assign pick_first  = (pick_upper != '0) ? pick_upper : port_early;
  assign pick_onehot = pick_early ? (pick_first & (~pick_first + 1'b1)) : bulk_first;
  assign pick_go     = (pick_early || (bulk_mask != '0)) && (!pick_valid_q || load_e);

  always_comb begin
    pick_port  = '0;
    pick_fifo  = COPY_BULK;
    pick_entry = bulk_entry;
    for (int p = 0; p < NUM_DEST; p++) begin
      pick_port = pick_port | ({PORT_W{pick_onehot[p]}} & port_t'(p));
    end
    if (pick_early) begin
      pick_fifo  = COPY_BULK;
      pick_entry = '0;
      for (int p = 0; p < NUM_DEST; p++) begin
        pick_fifo  = copy_fifo_t'(pick_fifo | ({2{pick_onehot[p]}} & choice_q[p].fifo));
        pick_entry = pick_entry | ({ENTRY_W{pick_onehot[p]}} & port_index[p]);
      end
    end
  end

  always_comb begin
    copy_clear = '0;
    for (int f = 0; f < NUM_COPY_FIFOS; f++) begin
      for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
        for (int p = 0; p < NUM_DEST; p++) begin
          if (f == int'(COPY_BULK)) begin
            copy_clear[f][e][p] = pick_go && !pick_early && bulk_first[p] && (bulk_entry == entry_t'(e));
          end else begin
            copy_clear[f][e][p] = pick_go && pick_onehot[p] && (choice_q[p].fifo == copy_fifo_t'(f))
                                  && port_entry[p][e];
          end
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rr_upper_q <= '0;
    end else if (pick_go && pick_early) begin
      for (int p = 0; p < NUM_DEST; p++) begin
        rr_upper_q[p] <= ((pick_onehot & ((port_mask_t'(1) << p) - 1'b1)) != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pick register
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pick_valid_q <= 1'b0;
      pick_fifo_q  <= COPY_BULK;
      pick_entry_q <= '0;
    end else if (pick_go || load_e) begin
      pick_valid_q <= pick_go;
      pick_fifo_q  <= pick_fifo;
      pick_entry_q <= pick_entry;
    end
  end

  always_ff @(posedge core_clk) begin
    if (pick_go) begin
      pick_port_q <= pick_port;
    end
  end

  assign pick_frame = entry_data[pick_fifo_q];
  assign load_e     = pick_valid_q && (!exp_link_copy_valid_e || link_exp_copy_take);

  // ---------------------------------------------------------------------------
  // Descriptor of the copy
  // ---------------------------------------------------------------------------
  always_comb begin
    if (pick_frame.directed || (pick_port_q == port_t'(CPU_PORT))) begin
      vlan_next = VLAN_NONE;
    end else if (pick_frame.tagged_in) begin
      vlan_next = pick_frame.untagged_mask[pick_port_q] ? VLAN_STRIP : VLAN_REWRITE;
    end else begin
      vlan_next = pick_frame.untagged_mask[pick_port_q] ? VLAN_NONE : VLAN_ADD;
    end
  end

  always_comb begin
    if (pick_frame.directed || (pick_port_q == port_t'(CPU_PORT))) begin
      rtag_next = RTAG_KEEP;
    end else if (pick_frame.rtag_present) begin
      rtag_next = pick_frame.rtag_carry_mask[pick_port_q] ? RTAG_KEEP : RTAG_STRIP;
    end else if (pick_frame.seq_assigned && pick_frame.rtag_carry_mask[pick_port_q]) begin
      rtag_next = RTAG_INSERT;
    end else begin
      rtag_next = RTAG_KEEP;
    end
  end

  always_comb begin
    copy_next                       = '0;
    copy_next.port                  = pick_port_q;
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
