// =============================================================================
// arn_bm_admission.sv : queue admission and buffer accounting
// =============================================================================

module arn_bm_admission
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  // writes and completion
  input  logic                                   write_adm_stored,
  input  chan_t                                  fwd_bm_wr_chan,
  input  logic                                   psfp_bm_rec_valid,
  input  frame_record_t                          psfp_bm_rec,
  input  class_mask_t [NUM_DEST-1:0]             qm_bm_reserved_map,
  input  class_mask_t [NUM_DEST-1:0]             qm_bm_express_map,
  input  logic        [NUM_COPY_FIFOS-1:0]       qm_bm_fifo_room,
  input  logic                                   frer_bm_refund_valid,

  // configuration
  input  cell_count_t [NUM_QUEUES-1:0]           regs_adm_cell_reserve,
  input  desc_count_t [NUM_QUEUES-1:0]           regs_adm_desc_reserve,
  input  logic signed [SHIFT_W-1:0]              regs_adm_shift,
  input  pool_t                                  regs_adm_pool,
  input  dpool_t                                 regs_adm_desc_pool,

  // returns
  input  cell_count_t                            rel_adm_pending,
  input  logic [NUM_CHANNELS-1:0]                rel_adm_segment,
  input  logic                                   rel_adm_closed_full,
  input  cell_count_t                            ref_adm_deciding,
  input  logic                                   ref_adm_deciding_add,
  input  logic                                   ref_adm_uncharge_valid,
  input  uncharge_t                              ref_adm_uncharge,
  input  logic                                   rd_adm_desc_free_valid,
  input  queue_t                                 rd_adm_desc_free_queue,

  // results
  output logic                                   bm_frer_frame_valid,
  output frame_record_t                          bm_frer_frame,
  output queue_drop_stat_t                       bm_mgmt_drop_stat,
  output logic                                   adm_rel_valid,
  output logic                                   adm_rel_release,
  output chan_t                                  adm_rel_chan,
  output release_req_t                           adm_rel_req,
  output logic                                   adm_ref_valid,
  output cell_addr_t                             adm_ref_head,
  output copy_count_t                            adm_ref_copies,

  // status
  output cell_count_t [NUM_QUEUES-1:0]           adm_regs_cell_reserved,
  output cell_count_t [NUM_QUEUES-1:0]           adm_regs_cell_shared,
  output desc_count_t [NUM_QUEUES-1:0]           adm_regs_desc_reserved,
  output desc_count_t [NUM_QUEUES-1:0]           adm_regs_desc_shared,
  output pool_t                                  adm_regs_shared_used,
  output dpool_t                                 adm_regs_desc_shared_used,
  output cell_count_t [NUM_CHANNELS-1:0]         adm_regs_inflight
);

  localparam int BOUND_W   = CELL_CNT_W + COPY_W;
  localparam int THRESH_W  = POOL_W + 8;
  localparam int DTHRESH_W = DPOOL_W + 8;

  typedef logic [BOUND_W-1:0]   bound_t;
  typedef logic [THRESH_W-1:0]  thresh_t;
  typedef logic [DTHRESH_W-1:0] dthresh_t;

  // Counts of one queue
  typedef struct packed {
    cell_count_t cell_reserved;
    cell_count_t cell_shared;
    desc_count_t desc_reserved;
    desc_count_t desc_shared;
  } queue_count_t;

  // Free shared space and its threshold, registered for the next decision
  typedef struct packed {
    pool_t    free;
    thresh_t  threshold;
    dpool_t   desc_free;
    dthresh_t desc_threshold;
  } space_t;

  // Outcome of one copy
  typedef struct packed {
    logic        admit;
    cell_count_t to_reserved;
    cell_count_t to_shared;
    logic        desc_to_reserved;
  } copy_result_t;

  function automatic thresh_t shifted(pool_t value, logic signed [SHIFT_W-1:0] shift);
    thresh_t result;
    result = '0;
    if (value > 0) begin
      if (shift >= 0) begin
        result = thresh_t'(value) << shift;
      end else begin
        result = thresh_t'(value) >> (-shift);
      end
    end
    return result;
  endfunction

  function automatic dthresh_t dshifted(dpool_t value, logic signed [SHIFT_W-1:0] shift);
    dthresh_t result;
    result = '0;
    if (value > 0) begin
      if (shift >= 0) begin
        result = dthresh_t'(value) << shift;
      end else begin
        result = dthresh_t'(value) >> (-shift);
      end
    end
    return result;
  endfunction

  function automatic space_t space_of(pool_t free, dpool_t desc_free,
                                      logic signed [SHIFT_W-1:0] shift);
    space_t result;
    result.free           = free;
    result.threshold      = shifted(free, shift);
    result.desc_free      = desc_free;
    result.desc_threshold = dshifted(desc_free, shift);
    return result;
  endfunction

  // One copy against its queue counts and the shared space. Whether the
  // copy fits its reservation is found from the sum, in parallel with the
  // room, so that the admit does not wait for the split of the cells.
  function automatic copy_result_t decide(logic want, cell_count_t cells, bound_t bound,
                                          copy_count_t copies, queue_count_t count,
                                          cell_count_t cell_reserve, desc_count_t desc_reserve,
                                          space_t space);
    copy_result_t        result;
    cell_count_t         room;
    logic [CELL_CNT_W:0] reserved_after;
    logic                fits;
    logic                cell_ok;
    logic                desc_ok;
    room           = (count.cell_reserved < cell_reserve) ? cell_reserve - count.cell_reserved : '0;
    reserved_after = {1'b0, count.cell_reserved} + {1'b0, cells};
    fits           = reserved_after <= {1'b0, cell_reserve};
    result.to_reserved      = fits ? cells : room;
    result.to_shared        = fits ? '0 : cells - room;
    result.desc_to_reserved = count.desc_reserved < desc_reserve;
    cell_ok = fits
           || ((space.free >= 0) && (pool_t'(bound) <= space.free)
               && (thresh_t'(count.cell_shared) < space.threshold));
    desc_ok = result.desc_to_reserved
           || ((space.desc_free >= 0) && (dpool_t'(copies) <= space.desc_free)
               && (dthresh_t'(count.desc_shared) < space.desc_threshold));
    result.admit = want && cell_ok && desc_ok;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue counters
  // ---------------------------------------------------------------------------
  queue_count_t count_q [NUM_QUEUES];
  pool_t        shared_used_q;
  dpool_t       desc_shared_used_q;
  cell_count_t  inflight_q [NUM_CHANNELS];

  // ---------------------------------------------------------------------------
  // Stage 1: record registered, copy bound worked out
  // ---------------------------------------------------------------------------
  logic           valid_s1;
  frame_record_t  rec_s1;
  class_mask_t    class_hot_s1;
  copy_count_t    copies_s1;
  bound_t         bound_s1;
  copy_count_t    copies_d;
  bound_t         bound_d;

  // The bound N x C is summed over groups of four destinations. Each group
  // selects 0 to 4 times N by its own count, and 3 N is formed beside the
  // counts, so no adder waits for the whole destination count.
  localparam int GROUP_SIZE = 4;
  localparam int NUM_GROUPS = (NUM_DEST + GROUP_SIZE - 1) / GROUP_SIZE;

  bound_t         cells_once;
  bound_t         cells_thrice;
  logic   [2:0]   group_count [NUM_GROUPS];
  bound_t         group_bound [NUM_GROUPS];

  always_comb begin
    cells_once   = bound_t'(psfp_bm_rec.cells);
    cells_thrice = cells_once + (cells_once << 1);
    copies_d     = '0;
    bound_d      = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_count[g] = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if (g * GROUP_SIZE + i < NUM_DEST) begin
          group_count[g] = group_count[g]
                         + 3'(psfp_bm_rec.lookup.dest_mask[g * GROUP_SIZE + i]);
        end
      end
      unique case (group_count[g])
        3'd0:    group_bound[g] = '0;
        3'd1:    group_bound[g] = cells_once;
        3'd2:    group_bound[g] = cells_once << 1;
        3'd3:    group_bound[g] = cells_thrice;
        default: group_bound[g] = cells_once << 2;
      endcase
      copies_d = copies_d + copy_count_t'(group_count[g]);
      bound_d  = bound_d + group_bound[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1     <= 1'b0;
      class_hot_s1 <= '0;
      copies_s1    <= '0;
      bound_s1     <= '0;
    end else begin
      valid_s1 <= psfp_bm_rec_valid;
      if (psfp_bm_rec_valid) begin
        class_hot_s1 <= class_mask_t'(1) << psfp_bm_rec.lookup.tclass;
        copies_s1    <= copies_d;
        bound_s1     <= bound_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (psfp_bm_rec_valid) begin
      rec_s1 <= psfp_bm_rec;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 registers: the frame decided in the previous cycle
  // ---------------------------------------------------------------------------
  logic           valid_s2;
  frame_record_t  rec_s2;
  class_mask_t    class_hot_s2;
  port_mask_t     admit_s2;
  port_mask_t     reserved_s2;
  port_mask_t     express_s2;
  port_mask_t     refused_s2;
  cell_count_t    to_shared_s2 [NUM_DEST];
  port_mask_t     desc_to_shared_s2;
  logic           shared_any_s2;
  logic           desc_shared_any_s2;
  bound_t         bound_s2;
  copy_count_t    copies_s2;
  queue_count_t   spare_s2 [NUM_DEST];
  logic           refund;

  // A refund names the frame now on bm_frer_frame_valid.
  assign refund = frer_bm_refund_valid && valid_s2;

  // ---------------------------------------------------------------------------
  // Free space for the next decision
  // ---------------------------------------------------------------------------
  // The space registered now serves the decision of the next cycle, so it
  // holds back every charge that enters the pool sums at the end of this
  // cycle, and has a second copy that also holds back the frame decided
  // now. The refund of the frame in stage 2 picks the variant in which its
  // charge never enters the pool and its cells go to release instead.
  space_t space_base_q;
  space_t space_minus_q;

  pool_t  free_common;
  pool_t  free_kept;
  pool_t  free_refunded;
  dpool_t desc_free_kept;
  dpool_t desc_free_refunded;
  space_t kept_base;
  space_t kept_minus;
  space_t refunded_base;
  space_t refunded_minus;

  always_comb begin
    free_common = regs_adm_pool - shared_used_q - pool_t'(rel_adm_pending)
                - pool_t'(ref_adm_deciding) - pool_t'(ALLOC_MARGIN);
    if (ref_adm_deciding_add) begin
      free_common = free_common - pool_t'(ref_adm_uncharge.cells);
    end
    if (valid_s2 && (admit_s2 == '0)) begin
      free_common = free_common - pool_t'(rec_s2.cells);
    end
    free_kept     = free_common;
    free_refunded = free_common - pool_t'(rec_s2.cells);
    if (valid_s2 && shared_any_s2) begin
      free_kept = free_kept - pool_t'(bound_s2);
    end
    desc_free_refunded = regs_adm_desc_pool - desc_shared_used_q;
    desc_free_kept     = desc_free_refunded;
    if (valid_s2 && desc_shared_any_s2) begin
      desc_free_kept = desc_free_kept - dpool_t'(copies_s2);
    end
    kept_base      = space_of(free_kept, desc_free_kept, regs_adm_shift);
    kept_minus     = space_of(free_kept - pool_t'(bound_s1),
                              desc_free_kept - dpool_t'(copies_s1), regs_adm_shift);
    refunded_base  = space_of(free_refunded, desc_free_refunded, regs_adm_shift);
    refunded_minus = space_of(free_refunded - pool_t'(bound_s1),
                              desc_free_refunded - dpool_t'(copies_s1), regs_adm_shift);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      space_base_q  <= '0;
      space_minus_q <= '0;
    end else begin
      space_base_q  <= refund ? refunded_base : kept_base;
      space_minus_q <= refund ? refunded_minus : kept_minus;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision of every copy
  // ---------------------------------------------------------------------------
  // Everything that a refund of the stage 2 frame changes is worked out
  // twice, as variant 0 without the refund and variant 1 with it, and the
  // refund only selects between them in front of the registers.
  localparam int KEPT     = 0;
  localparam int REFUNDED = 1;

  space_t        space_kept;
  port_mask_t    want;
  port_mask_t    same_queue;
  queue_t        dest_queue [NUM_DEST];
  queue_count_t  live_count [NUM_DEST];
  cell_count_t   cell_reserve [NUM_DEST];
  desc_count_t   desc_reserve [NUM_DEST];
  copy_result_t  result     [2][NUM_DEST];
  queue_count_t  view       [2][NUM_DEST];
  port_mask_t    admit_v    [2];
  port_mask_t    admit;
  copy_fifo_t    copy_fifo  [NUM_DEST];
  port_mask_t    reserved_hit;
  port_mask_t    express_hit;

  assign space_kept = (valid_s2 && shared_any_s2) ? space_minus_q : space_base_q;

  // Closed FIFO hold. A kept frame closes its channel's waiting segment one
  // cycle after the decision, so a frame that may find one waiting then is
  // refused while the closed FIFO of the release engine cannot take both
  // that push and the one of the frame in stage 2.
  logic close_hold;

  assign close_hold = rel_adm_closed_full
                   && (rel_adm_segment[rec_s1.channel]
                       || (valid_s2 && (rec_s2.channel == rec_s1.channel)));

  // Copy FIFO, reserved before express, and the room of that FIFO alone
  always_comb begin
    for (int d = 0; d < NUM_DEST; d++) begin
      reserved_hit[d] = ((qm_bm_reserved_map[d] & class_hot_s1) != '0);
      express_hit[d]  = !reserved_hit[d] && ((qm_bm_express_map[d] & class_hot_s1) != '0);
      if (reserved_hit[d]) begin
        copy_fifo[d] = COPY_RESERVED;
      end else if (express_hit[d]) begin
        copy_fifo[d] = COPY_EXPRESS;
      end else begin
        copy_fifo[d] = COPY_BULK;
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DEST; d++) begin
      copy_result_t unshared;
      copy_result_t spare;
      // The class of the record is one-hot, so the counts of its queues are
      // picked with an and-or rather than a wide index.
      dest_queue[d]   = queue_t'({port_t'(d), rec_s1.lookup.tclass});
      live_count[d]   = '0;
      cell_reserve[d] = '0;
      desc_reserve[d] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (class_hot_s1[c]) begin
          live_count[d]   = live_count[d] | count_q[d * NUM_CLASSES + c];
          cell_reserve[d] = cell_reserve[d] | regs_adm_cell_reserve[d * NUM_CLASSES + c];
          desc_reserve[d] = desc_reserve[d] | regs_adm_desc_reserve[d * NUM_CLASSES + c];
        end
      end
      want[d] = valid_s1 && !rec_s1.drop && rec_s1.lookup.dest_mask[d] && !close_hold
             && qm_bm_fifo_room[copy_fifo[d]];
      same_queue[d] = valid_s2 && admit_s2[d] && ((class_hot_s2 & class_hot_s1) != '0);
      result[KEPT][d] = decide(want[d], rec_s1.cells, bound_s1, copies_s1, live_count[d],
                               cell_reserve[d], desc_reserve[d], space_kept);
      unshared = decide(want[d], rec_s1.cells, bound_s1, copies_s1, live_count[d],
                        cell_reserve[d], desc_reserve[d], space_base_q);
      spare    = decide(want[d], rec_s1.cells, bound_s1, copies_s1, spare_s2[d],
                        cell_reserve[d], desc_reserve[d], space_base_q);
      result[REFUNDED][d] = same_queue[d] ? spare : unshared;
      view[KEPT][d]       = live_count[d];
      view[REFUNDED][d]   = same_queue[d] ? spare_s2[d] : live_count[d];
      admit_v[KEPT][d]     = result[KEPT][d].admit;
      admit_v[REFUNDED][d] = result[REFUNDED][d].admit;
    end
  end

  assign admit = refund ? admit_v[REFUNDED] : admit_v[KEPT];

  // ---------------------------------------------------------------------------
  // Charges returned by leaving copies
  // ---------------------------------------------------------------------------
  // A copy leaving returns its cells to the shared pool first, then to its
  // reservation, and likewise for its descriptor. With a refund, its queue
  // is seen as it would be without the refunded frame.
  port_t       uncharge_port;
  port_t       desc_port;
  logic        uncharge_spare;
  logic        desc_spare;
  cell_count_t uncharge_shared   [2];
  cell_count_t uncharge_reserved [2];
  logic        desc_return_shared [2];

  assign uncharge_port  = port_t'(ref_adm_uncharge.egress_queue >> $clog2(NUM_CLASSES));
  assign desc_port      = port_t'(rd_adm_desc_free_queue >> $clog2(NUM_CLASSES));
  assign uncharge_spare = valid_s2 && admit_s2[uncharge_port]
                       && (rec_s2.lookup.tclass == tclass_t'(ref_adm_uncharge.egress_queue));
  assign desc_spare     = valid_s2 && admit_s2[desc_port]
                       && (rec_s2.lookup.tclass == tclass_t'(rd_adm_desc_free_queue));

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      cell_count_t shared_now;
      logic        spare_view;
      spare_view = (v == REFUNDED) && uncharge_spare;
      shared_now = spare_view ? spare_s2[uncharge_port].cell_shared
                              : count_q[ref_adm_uncharge.egress_queue].cell_shared;
      uncharge_shared[v]   = (ref_adm_uncharge.cells <= shared_now) ? ref_adm_uncharge.cells
                                                                    : shared_now;
      uncharge_reserved[v] = ref_adm_uncharge.cells - uncharge_shared[v];
      desc_return_shared[v] = ((v == REFUNDED) && desc_spare)
                            ? (spare_s2[desc_port].desc_shared != '0)
                            : (count_q[rd_adm_desc_free_queue].desc_shared != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue counter updates
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam int DEST  = q / NUM_CLASSES;
    localparam int CLASS = q % NUM_CLASSES;

    logic         refund_hit;
    logic         uncharge_hit;
    logic         desc_hit;
    logic         update [2];
    queue_count_t next   [2];

    assign refund_hit   = valid_s2 && admit_s2[DEST] && class_hot_s2[CLASS];
    assign uncharge_hit = ref_adm_uncharge_valid && (ref_adm_uncharge.egress_queue == queue_t'(q));
    assign desc_hit     = rd_adm_desc_free_valid && (rd_adm_desc_free_queue == queue_t'(q));

    always_comb begin
      for (int v = 0; v < 2; v++) begin
        logic         adm_hit;
        logic         spare_base;
        queue_count_t current;
        queue_count_t returned;
        queue_count_t charged;
        adm_hit    = admit_v[v][DEST] && class_hot_s1[CLASS];
        spare_base = (v == REFUNDED) && refund_hit;
        current    = spare_base ? spare_s2[DEST] : count_q[q];
        // The leave is taken off first and the admission added last, so
        // that the admit only selects between two finished sums.
        returned = current;
        if (uncharge_hit) begin
          returned.cell_reserved = current.cell_reserved - uncharge_reserved[v];
          returned.cell_shared   = current.cell_shared - uncharge_shared[v];
        end
        if (desc_hit) begin
          returned.desc_reserved = current.desc_reserved - desc_count_t'(!desc_return_shared[v]);
          returned.desc_shared   = current.desc_shared - desc_count_t'(desc_return_shared[v]);
        end
        charged = returned;
        charged.cell_reserved = returned.cell_reserved + result[v][DEST].to_reserved;
        charged.cell_shared   = returned.cell_shared + result[v][DEST].to_shared;
        charged.desc_reserved = returned.desc_reserved
                              + desc_count_t'(result[v][DEST].desc_to_reserved);
        charged.desc_shared   = returned.desc_shared
                              + desc_count_t'(!result[v][DEST].desc_to_reserved);
        next[v] = adm_hit ? charged : returned;
        update[v] = adm_hit || spare_base || uncharge_hit || desc_hit;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[q] <= '0;
      end else begin
        if (refund ? update[REFUNDED] : update[KEPT]) begin
          count_q[q] <= refund ? next[REFUNDED] : next[KEPT];
        end
      end
    end

    assign adm_regs_cell_reserved[q] = count_q[q].cell_reserved;
    assign adm_regs_cell_shared[q]   = count_q[q].cell_shared;
    assign adm_regs_desc_reserved[q] = count_q[q].desc_reserved;
    assign adm_regs_desc_shared[q]   = count_q[q].desc_shared;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: decided frame, and its queues' counts without its charges
  // ---------------------------------------------------------------------------
  queue_count_t spare_next [2][NUM_DEST];
  port_mask_t   to_shared_any [2];
  port_mask_t   desc_shared_mask [2];

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      for (int d = 0; d < NUM_DEST; d++) begin
        spare_next[v][d] = view[v][d];
        if (ref_adm_uncharge_valid && (ref_adm_uncharge.egress_queue == dest_queue[d])) begin
          spare_next[v][d].cell_reserved = view[v][d].cell_reserved - uncharge_reserved[v];
          spare_next[v][d].cell_shared   = view[v][d].cell_shared - uncharge_shared[v];
        end
        if (rd_adm_desc_free_valid && (rd_adm_desc_free_queue == dest_queue[d])) begin
          spare_next[v][d].desc_reserved = view[v][d].desc_reserved
                                         - desc_count_t'(!desc_return_shared[v]);
          spare_next[v][d].desc_shared   = view[v][d].desc_shared
                                         - desc_count_t'(desc_return_shared[v]);
        end
        to_shared_any[v][d]    = admit_v[v][d] && (result[v][d].to_shared != '0);
        desc_shared_mask[v][d] = admit_v[v][d] && !result[v][d].desc_to_reserved;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2           <= 1'b0;
      class_hot_s2       <= '0;
      admit_s2           <= '0;
      reserved_s2        <= '0;
      express_s2         <= '0;
      refused_s2         <= '0;
      desc_to_shared_s2  <= '0;
      shared_any_s2      <= 1'b0;
      desc_shared_any_s2 <= 1'b0;
      bound_s2           <= '0;
      copies_s2          <= '0;
      for (int d = 0; d < NUM_DEST; d++) begin
        to_shared_s2[d] <= '0;
        spare_s2[d]     <= '0;
      end
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        logic v;
        v = refund;
        class_hot_s2       <= class_hot_s1;
        admit_s2           <= admit;
        reserved_s2        <= admit & reserved_hit;
        express_s2         <= admit & express_hit;
        refused_s2         <= rec_s1.drop ? '0 : (rec_s1.lookup.dest_mask & ~admit);
        shared_any_s2      <= |to_shared_any[v];
        desc_shared_any_s2 <= |desc_shared_mask[v];
        desc_to_shared_s2  <= desc_shared_mask[v];
        bound_s2           <= bound_s1;
        copies_s2          <= copies_s1;
        for (int d = 0; d < NUM_DEST; d++) begin
          spare_s2[d]     <= spare_next[v][d];
          to_shared_s2[d] <= admit_v[v][d] ? result[v][d].to_shared : '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      rec_s2 <= rec_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pool sums and in-flight return
  // ---------------------------------------------------------------------------
  pool_t  frame_shared;
  dpool_t frame_desc_shared;
  logic   charge_pool;

  always_comb begin
    frame_shared      = '0;
    frame_desc_shared = '0;
    for (int d = 0; d < NUM_DEST; d++) begin
      frame_shared      = frame_shared + pool_t'(to_shared_s2[d]);
      frame_desc_shared = frame_desc_shared + dpool_t'(desc_to_shared_s2[d]);
    end
  end

  pool_t  shared_used_next      [2];
  dpool_t desc_shared_used_next [2];

  assign charge_pool = valid_s2;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      shared_used_next[v] = shared_used_q
                          + ((charge_pool && (v == KEPT)) ? frame_shared : '0)
                          - (ref_adm_uncharge_valid ? pool_t'(uncharge_shared[v]) : '0);
      desc_shared_used_next[v] = desc_shared_used_q
                               + ((charge_pool && (v == KEPT)) ? frame_desc_shared : '0)
                               - dpool_t'(rd_adm_desc_free_valid && desc_return_shared[v]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_used_q      <= '0;
      desc_shared_used_q <= '0;
    end else begin
      if (valid_s2 || ref_adm_uncharge_valid) begin
        shared_used_q <= refund ? shared_used_next[REFUNDED] : shared_used_next[KEPT];
      end
      if (valid_s2 || rd_adm_desc_free_valid) begin
        desc_shared_used_q <= refund ? desc_shared_used_next[REFUNDED]
                                     : desc_shared_used_next[KEPT];
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_inflight
    logic write_hit;
    logic done_hit;

    assign write_hit = write_adm_stored && (fwd_bm_wr_chan == chan_t'(c));
    assign done_hit  = valid_s2 && (rec_s2.channel == chan_t'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[c] <= '0;
      end else begin
        if (write_hit || done_hit) begin
          inflight_q[c] <= inflight_q[c] + cell_count_t'(write_hit)
                         - (done_hit ? rec_s2.cells : '0);
        end
      end
    end

    assign adm_regs_inflight[c] = inflight_q[c];
  end

  copy_count_t admitted_copies;

  always_comb begin
    admitted_copies = '0;
    for (int d = 0; d < NUM_DEST; d++) begin
      admitted_copies = admitted_copies + copy_count_t'(admit_s2[d]);
    end
  end

  assign adm_regs_shared_used      = shared_used_q;
  assign adm_regs_desc_shared_used = desc_shared_used_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    bm_frer_frame               = rec_s2;
    bm_frer_frame.admit_mask    = admit_s2;
    bm_frer_frame.reserved_mask = reserved_s2;
    bm_frer_frame.express_mask  = express_s2;
  end

  assign bm_frer_frame_valid = valid_s2 && (admit_s2 != '0);

  assign bm_mgmt_drop_stat = '{valid:     valid_s2 && (refused_s2 != '0) && !refund,
                               drop_mask: refused_s2,
                               tclass:    rec_s2.lookup.tclass,
                               bytes:     rec_s2.length};

  // Every record is handed over with its release verdict, so that the
  // release engine can join the released frames of one channel.
  assign adm_rel_valid   = valid_s2;
  assign adm_rel_release = (admit_s2 == '0) || refund;
  assign adm_rel_chan    = rec_s2.channel;
  assign adm_rel_req     = '{head: rec_s2.head, cells: rec_s2.cells};

  // A refunded frame may still have its count written. The count is never
  // read, because no copy of the frame reaches a queue.
  assign adm_ref_valid  = valid_s2 && (admitted_copies > copy_count_t'(1));
  assign adm_ref_head   = rec_s2.head;
  assign adm_ref_copies = admitted_copies;

endmodule
