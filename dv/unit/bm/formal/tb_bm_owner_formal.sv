// =============================================================================
// tb_bm_owner_formal.sv : proof of cell ownership in the buffer manager
// =============================================================================

// The harness stands in for forwarding, policing, admission and the queue
// manager and keeps a shadow owner for every cell. Register writes and edits
// are left out, and the transmit FIFOs always have room.
module tb_bm_owner_formal
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input logic              clk,

  // writes and records on the express channel of either port
  input logic              wr_go,
  input logic              wr_port,
  input logic              wr_last,
  input logic              rec_go,
  input logic              rec_port,
  input logic              rec_drop,
  input logic              rec_refund,
  input port_mask_t        rec_dest,

  // jobs
  input logic              job_go,
  input port_t             job_dest,
  input logic              job_discard
);

  localparam int QM_DEPTH    = 4;
  localparam int QM_W        = $clog2(QM_DEPTH);
  localparam int REF_W       = COPY_W + 1;
  localparam int CACHE_AW    = $clog2(STACK_CACHE_DEPTH);
  localparam int STACK_WORDS = BANK_CELLS / 2;
  localparam int AWAIT_MAX   = 2;
  localparam int SUM_W       = CELL_CNT_W + 2;

  typedef logic [REF_W-1:0] refs_t;
  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    cell_addr_t  head;
    cell_count_t cells;
    logic        cut;
  } frame_t;

  chan_t wr_chan;
  chan_t rec_chan;

  assign wr_chan  = chan_t'({wr_port, 1'b0});
  assign rec_chan = chan_t'({rec_port, 1'b0});

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Blocks of the buffer manager that hold cells
  // ---------------------------------------------------------------------------
  // Admission and the register block only count cells. The harness decides
  // in their place, so any admit mask is tried.
  logic                               bm_init_done;
  logic                               fwd_bm_wr_valid;
  chan_word_t                         fwd_bm_wr_word;
  cell_addr_t                         bm_fwd_wr_cell;
  logic                               bm_fwd_wr_cut;
  logic                               psfp_bm_rec_valid;
  frame_record_t                      psfp_bm_rec;
  logic                               qm_bm_job_valid;
  egress_job_t                        qm_bm_job;
  logic        [NUM_CHANNELS-1:0]     bm_sch_job_done;
  logic        [NUM_CHANNELS-1:0][5:0] tx_free;
  logic        [NUM_CHANNELS-1:0]     edit_bm_tx_write;
  logic                               bm_edit_valid;
  egress_word_t                       bm_edit_word;

  logic [NUM_BANKS-1:0]              stack_init_done;
  logic                              init_sweep_valid;
  logic [BANK_AW-1:0]                init_sweep_index;
  logic [NUM_BANKS-1:0]              alloc_stack_pop;
  logic [NUM_BANKS-1:0][BANK_AW-1:0] stack_alloc_index;
  logic [NUM_BANKS-1:0]              stack_alloc_ready;
  cell_count_t [NUM_BANKS-1:0]       stack_free_count;
  logic                              write_adm_stored;
  logic                              write_ram_valid_s1;
  cell_addr_t                        write_ram_cell_s1;
  cell_addr_t                        write_ram_next_s1;
  word_data_t                        write_ram_data_s1;
  logic                              rd_ram_valid;
  cell_addr_t                        rd_ram_cell;
  cell_addr_t  [NUM_BANKS-1:0]       ram_rd_next;
  logic                              rd_rel_push_next;
  logic                              rd_stack_push;
  cell_addr_t                        rd_stack_cell;
  logic [1:0]                        rel_stack_push;
  cell_addr_t                        rel_stack_cell0;
  cell_addr_t                        rel_stack_cell1;
  logic                              free_push;
  cell_addr_t                        free_cell;
  logic                              rd_ref_valid;
  done_op_t                          rd_ref_op;
  logic                              rd_adm_desc_free_valid;
  queue_t                            rd_adm_desc_free_queue;
  logic                              ref_adm_uncharge_valid;
  uncharge_t                         ref_adm_uncharge;
  cell_count_t                       ref_adm_deciding;
  logic                              ref_adm_deciding_add;
  logic                              ref_rel_valid;
  release_req_t                      ref_rel_req;
  logic                              ref_rd_credit_return;
  logic                              rel_rd_credit_return;
  logic                              adm_rel_valid;
  logic                              adm_rel_release;
  chan_t                             adm_rel_chan;
  release_req_t                      adm_rel_req;
  logic                              adm_ref_valid;
  cell_addr_t                        adm_ref_head;
  copy_count_t                       adm_ref_copies;
  logic [NUM_CHANNELS-1:0]           rel_adm_segment;
  logic                              rel_adm_closed_full;
  cell_count_t                       rel_adm_pending;
  logic                              rel_regs_busy;

  arn_bm_write u_write (
    .clk                (clk),
    .rst_n              (rst_n),
    .stack_init_done    (&stack_init_done),
    .init_sweep_valid   (init_sweep_valid),
    .init_sweep_index   (init_sweep_index),
    .bm_init_done       (bm_init_done),
    .fwd_bm_wr_valid    (fwd_bm_wr_valid),
    .fwd_bm_wr_chan     (wr_chan),
    .fwd_bm_wr_word     (fwd_bm_wr_word),
    .bm_fwd_wr_cell     (bm_fwd_wr_cell),
    .bm_fwd_wr_cut      (bm_fwd_wr_cut),
    .write_adm_stored   (write_adm_stored),
    .alloc_stack_pop    (alloc_stack_pop),
    .stack_alloc_index  (stack_alloc_index),
    .stack_alloc_ready  (stack_alloc_ready),
    .stack_free_count   (stack_free_count),
    .write_ram_valid_s1 (write_ram_valid_s1),
    .write_ram_cell_s1  (write_ram_cell_s1),
    .write_ram_next_s1  (write_ram_next_s1),
    .write_ram_data_s1  (write_ram_data_s1)
  );

  // Port 0 of each stack takes the reader's frees, or a second release
  // free in a cycle without one, as in arn_buffer_manager.
  assign free_push = rd_stack_push || rel_stack_push[1];
  assign free_cell = rd_stack_push ? rd_stack_cell : rel_stack_cell1;

  // The data banks keep only the next pointers, which is all the reader
  // follows.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic                    write_hit;
    logic                    read_hit;
    logic [1:0]              push;
    logic [1:0][BANK_AW-1:0] push_index;

    assign write_hit = write_ram_valid_s1 && (write_ram_cell_s1.bank == BANK_W'(b));
    assign read_hit  = rd_ram_valid && (rd_ram_cell.bank == BANK_W'(b));

    arn_ram_1rw #(
      .WIDTH ($bits(cell_addr_t)),
      .DEPTH (BANK_CELLS)
    ) u_next_ram (
      .clk   (clk),
      .en    (write_hit || read_hit),
      .we    (write_hit),
      .addr  (write_hit ? write_ram_cell_s1.index : rd_ram_cell.index),
      .wdata (write_ram_next_s1),
      .rdata (ram_rd_next[b])
    );

    assign push       = {rel_stack_push[0] && (rel_stack_cell0.bank == BANK_W'(b)),
                         free_push && (free_cell.bank == BANK_W'(b))};
    assign push_index = {rel_stack_cell0.index, free_cell.index};

    arn_bm_free_stack u_free_stack (
      .clk               (clk),
      .rst_n             (rst_n),
      .stack_init_done   (stack_init_done[b]),
      .alloc_stack_pop   (alloc_stack_pop[b]),
      .stack_alloc_index (stack_alloc_index[b]),
      .stack_alloc_ready (stack_alloc_ready[b]),
      .free_stack_push   (push),
      .free_stack_index  (push_index),
      .stack_free_count  (stack_free_count[b])
    );
  end

  arn_bm_refcount u_refcount (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_sweep_valid       (init_sweep_valid),
    .init_sweep_index       (init_sweep_index),
    .adm_ref_valid          (adm_ref_valid),
    .adm_ref_head           (adm_ref_head),
    .adm_ref_copies         (adm_ref_copies),
    .rd_ref_valid           (rd_ref_valid),
    .rd_ref_op              (rd_ref_op),
    .ref_adm_uncharge_valid (ref_adm_uncharge_valid),
    .ref_adm_uncharge       (ref_adm_uncharge),
    .ref_adm_deciding       (ref_adm_deciding),
    .ref_adm_deciding_add   (ref_adm_deciding_add),
    .ref_rel_valid          (ref_rel_valid),
    .ref_rel_req            (ref_rel_req),
    .ref_rd_credit_return   (ref_rd_credit_return)
  );

  arn_bm_release u_release (
    .clk                  (clk),
    .rst_n                (rst_n),
    .write_ram_valid_s1   (write_ram_valid_s1),
    .write_ram_cell_s1    (write_ram_cell_s1),
    .write_ram_next_s1    (write_ram_next_s1),
    .adm_rel_valid        (adm_rel_valid),
    .adm_rel_release      (adm_rel_release),
    .adm_rel_chan         (adm_rel_chan),
    .adm_rel_req          (adm_rel_req),
    .ref_rel_valid        (ref_rel_valid),
    .ref_rel_req          (ref_rel_req),
    .rel_rd_credit_return (rel_rd_credit_return),
    .rd_rel_push_next     (rd_rel_push_next),
    .rel_stack_push       (rel_stack_push),
    .rel_stack_cell0      (rel_stack_cell0),
    .rel_stack_cell1      (rel_stack_cell1),
    .rel_adm_segment      (rel_adm_segment),
    .rel_adm_closed_full  (rel_adm_closed_full),
    .rel_adm_pending      (rel_adm_pending),
    .rel_regs_busy        (rel_regs_busy)
  );

  arn_bm_reader u_reader (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .qm_bm_job_valid        (qm_bm_job_valid),
    .qm_bm_job              (qm_bm_job),
    .bm_sch_job_done        (bm_sch_job_done),
    .rd_adm_desc_free_valid (rd_adm_desc_free_valid),
    .rd_adm_desc_free_queue (rd_adm_desc_free_queue),
    .tx_free                (tx_free),
    .edit_bm_tx_write       (edit_bm_tx_write),
    .regs_rd_frame_limit    (LIMIT_W'(FRAME_LIMIT_RESET)),
    .write_ram_valid_s1     (write_ram_valid_s1),
    .write_ram_bank_s1      (write_ram_cell_s1.bank),
    .rd_ram_valid           (rd_ram_valid),
    .rd_ram_cell            (rd_ram_cell),
    .ram_rd_data            ('0),
    .ram_rd_next            (ram_rd_next),
    .bm_edit_valid          (bm_edit_valid),
    .bm_edit_word           (bm_edit_word),
    .rd_rel_push_next       (rd_rel_push_next),
    .rd_stack_push          (rd_stack_push),
    .rd_stack_cell          (rd_stack_cell),
    .rd_ref_valid           (rd_ref_valid),
    .rd_ref_op              (rd_ref_op),
    .ref_rd_credit_return   (ref_rd_credit_return),
    .rel_rd_credit_return   (rel_rd_credit_return)
  );

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // A channel may start its next frame before the record of the last one,
  // with up to AWAIT_MAX frames waiting for records. Any write may find no
  // cell and be cut, because the in-flight allowance of admission is not
  // modelled.
  logic [NUM_CHANNELS-1:0] in_frame_q;
  logic [NUM_CHANNELS-1:0] open_live_q;
  logic [1:0]              awaiting_q   [NUM_CHANNELS];
  frame_t                  open_q       [NUM_CHANNELS];
  frame_t                  ended_q      [NUM_CHANNELS][AWAIT_MAX];
  logic [1:0]              ended_level_q [NUM_CHANNELS];
  logic                    wr_valid_s1;
  chan_t                   wr_chan_s1;
  logic                    wr_start_s1;
  logic                    wr_last_s1;
  frame_t                  open_next;

  assign fwd_bm_wr_valid = rst_n && bm_init_done && wr_go
                        && (in_frame_q[wr_chan] || (awaiting_q[wr_chan] < 2'(AWAIT_MAX)));

  always_comb begin
    fwd_bm_wr_word       = '0;
    fwd_bm_wr_word.start = !in_frame_q[wr_chan];
    fwd_bm_wr_word.last  = wr_last;
    fwd_bm_wr_word.bytes = word_bytes_t'(WORD_BYTES);
  end

  // the cell of a write returns one cycle later, as forwarding sees it
  always_comb begin
    open_next = open_q[wr_chan_s1];
    if (wr_start_s1) begin
      open_next = '{head: bm_fwd_wr_cell, cells: cell_count_t'(!bm_fwd_wr_cut), cut: bm_fwd_wr_cut};
    end else begin
      open_next.cells = open_next.cells + cell_count_t'(!bm_fwd_wr_cut);
      open_next.cut   = open_next.cut || bm_fwd_wr_cut;
    end
  end

  // ---------------------------------------------------------------------------
  // Records, in frame order, with any verdict and destination mask
  // ---------------------------------------------------------------------------
  logic   record_drop;
  frame_t record_frame;

  assign record_frame      = ended_q[rec_chan][0];
  assign psfp_bm_rec_valid = rst_n && rec_go && (ended_level_q[rec_chan] != '0);
  assign record_drop       = rec_drop || record_frame.cut || (rec_dest == '0);

  always_comb begin
    psfp_bm_rec                  = '0;
    psfp_bm_rec.channel          = rec_chan;
    psfp_bm_rec.head             = record_frame.head;
    psfp_bm_rec.cells            = record_frame.cells;
    psfp_bm_rec.length           = frame_len_t'(record_frame.cells) << $clog2(WORD_BYTES);
    psfp_bm_rec.drop             = record_drop;
    psfp_bm_rec.lookup.dest_mask = record_drop ? '0 : rec_dest;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q  <= '0;
      open_live_q <= '0;
      wr_valid_s1 <= 1'b0;
      wr_chan_s1  <= '0;
      wr_start_s1 <= 1'b0;
      wr_last_s1  <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        awaiting_q[c]    <= '0;
        open_q[c]        <= '0;
        ended_level_q[c] <= '0;
        for (int k = 0; k < AWAIT_MAX; k++) begin
          ended_q[c][k] <= '0;
        end
      end
    end else begin
      wr_valid_s1 <= fwd_bm_wr_valid;
      wr_chan_s1  <= wr_chan;
      wr_start_s1 <= fwd_bm_wr_word.start;
      wr_last_s1  <= wr_last;
      if (fwd_bm_wr_valid) begin
        in_frame_q[wr_chan] <= !wr_last;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic [1:0] level;
        level = ended_level_q[c];
        awaiting_q[c] <= awaiting_q[c]
                       + 2'(fwd_bm_wr_valid && wr_last && (wr_chan == chan_t'(c)))
                       - 2'(psfp_bm_rec_valid && (rec_chan == chan_t'(c)));
        if (psfp_bm_rec_valid && (rec_chan == chan_t'(c))) begin
          ended_q[c][0] <= ended_q[c][1];
          level         = level - 1'b1;
        end
        if (wr_valid_s1 && (wr_chan_s1 == chan_t'(c))) begin
          open_live_q[c] <= !wr_last_s1;
          if (wr_last_s1) begin
            ended_q[c][level[0]] <= open_next;
            level                = level + 1'b1;
          end else begin
            open_q[c] <= open_next;
          end
        end
        ended_level_q[c] <= level;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission in the harness
  // ---------------------------------------------------------------------------
  // A record is decided in the cycle it arrives and leaves one cycle later.
  // Every destination of a kept record is admitted while its queue has room.
  // The closed FIFO guard of admission is not modelled. A refund releases
  // the frame after its copy count was written, as admission does.
  typedef struct packed {
    cell_addr_t  head;
    cell_count_t cells;
    logic        multicast;
  } copy_t;

  copy_t                   qm_copy_q  [NUM_DEST][QM_DEPTH];
  logic [QM_W:0]           qm_level_q [NUM_DEST];

  logic                decided_valid_q;
  chan_t               decided_chan_q;
  release_req_t        decided_req_q;
  port_mask_t          decided_admit_q;
  logic                decided_refund_q;
  port_mask_t          admit;

  always_comb begin
    for (int d = 0; d < NUM_DEST; d++) begin
      admit[d] = !record_drop && rec_dest[d]
              && ((qm_level_q[d] + (QM_W + 1)'(decided_valid_q && decided_admit_q[d]
                                                 && !decided_refund_q))
                  < (QM_W + 1)'(QM_DEPTH));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_valid_q  <= 1'b0;
      decided_chan_q   <= '0;
      decided_req_q    <= '0;
      decided_admit_q  <= '0;
      decided_refund_q <= 1'b0;
    end else begin
      decided_valid_q <= psfp_bm_rec_valid;
      if (psfp_bm_rec_valid) begin
        decided_chan_q   <= rec_chan;
        decided_req_q    <= '{head: psfp_bm_rec.head, cells: psfp_bm_rec.cells};
        decided_admit_q  <= admit;
        decided_refund_q <= rec_refund && (admit != '0);
      end
    end
  end

  assign adm_rel_valid   = decided_valid_q;
  assign adm_rel_release = (decided_admit_q == '0) || decided_refund_q;
  assign adm_rel_chan    = decided_chan_q;
  assign adm_rel_req     = decided_req_q;
  assign adm_ref_valid   = decided_valid_q && ($countones(decided_admit_q) > 1);
  assign adm_ref_head    = decided_req_q.head;
  assign adm_ref_copies  = copy_count_t'($countones(decided_admit_q));

  // ---------------------------------------------------------------------------
  // Queue manager: one queue per destination, jobs on the express channel
  // ---------------------------------------------------------------------------
  logic [1:0]              outstanding_q [NUM_CHANNELS];
  chan_t                   job_chan;
  copy_t                   job_copy;
  logic                    qm_overflow;

  assign job_chan = (job_dest == port_t'(CPU_PORT)) ? chan_t'(CPU_CHANNEL)
                                                     : chan_t'({job_dest, 1'b0});
  assign job_copy = qm_copy_q[job_dest][0];

  assign qm_bm_job_valid = rst_n && job_go && (job_dest < port_t'(NUM_DEST))
                        && (qm_level_q[job_dest] != '0)
                        && (outstanding_q[job_chan] < 2'(JOB_FIFO_DEPTH));

  always_comb begin
    qm_bm_job                  = '0;
    qm_bm_job.channel          = job_chan;
    qm_bm_job.discard          = job_discard;
    qm_bm_job.desc.head        = job_copy.head;
    qm_bm_job.desc.length      = frame_len_t'(job_copy.cells) << $clog2(WORD_BYTES);
    qm_bm_job.desc.multicast   = job_copy.multicast;
  end

  port_mask_t admitted;
  logic       multicast_frame;

  assign admitted        = (adm_rel_valid && !decided_refund_q) ? decided_admit_q : '0;
  assign multicast_frame = $countones(decided_admit_q) > 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qm_overflow <= 1'b0;
      for (int d = 0; d < NUM_DEST; d++) begin
        qm_level_q[d] <= '0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        outstanding_q[c] <= '0;
      end
    end else begin
      for (int d = 0; d < NUM_DEST; d++) begin
        logic          pop;
        logic [QM_W:0] level;
        pop   = qm_bm_job_valid && (job_dest == port_t'(d));
        level = qm_level_q[d];
        if (pop) begin
          for (int i = 0; i < QM_DEPTH - 1; i++) begin
            qm_copy_q[d][i] <= qm_copy_q[d][i + 1];
          end
          level = level - 1'b1;
        end
        if (admitted[d]) begin
          if (level == (QM_W + 1)'(QM_DEPTH)) begin
            qm_overflow <= 1'b1;
          end else begin
            qm_copy_q[d][level[QM_W-1:0]] <= '{head:      decided_req_q.head,
                                               cells:     decided_req_q.cells,
                                               multicast: multicast_frame};
            level = level + 1'b1;
          end
        end
        qm_level_q[d] <= level;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        outstanding_q[c] <= outstanding_q[c]
                          + 2'(qm_bm_job_valid && (job_chan == chan_t'(c)))
                          - 2'(bm_sch_job_done[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit FIFOs that always have room, written one cycle after a read
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edit_bm_tx_write <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        edit_bm_tx_write[c] <= bm_edit_valid && (bm_edit_word.channel == chan_t'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      tx_free[c] = 6'd32;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow owner of every cell
  // ---------------------------------------------------------------------------
  // taken_q: off the free stacks. written_q: holds a stored word. decided_q:
  // its frame has left admission. refs_q: references still to leave, one
  // for the channel until the frame is decided, then one for each admitted
  // copy. frame_of_q: head of the cell's frame.
  logic [NUM_CELLS-1:0] taken_q;
  logic [NUM_CELLS-1:0] written_q;
  logic [NUM_CELLS-1:0] decided_q;
  logic [NUM_CELLS-1:0] multicast_q;
  logic [NUM_CELLS-1:0] dead_q;
  logic [NUM_CELLS-1:0] orphan_q;
  refs_t                refs_q     [NUM_CELLS];
  cell_addr_t           frame_of_q [NUM_CELLS];

  logic [NUM_CELLS-1:0] popped;
  logic [NUM_CELLS-1:0] pushed [3];
  logic [NUM_CELLS-1:0] any_push;
  logic [NUM_CELLS-1:0] stored;
  logic [NUM_CELLS-1:0] decided;
  logic [NUM_CELLS-1:0] read_hit;
  logic [NUM_CELLS-1:0] discard_hit;
  logic [NUM_CELLS-1:0] held;
  logic [NUM_CELLS-1:0] held_match;
  logic [NUM_CELLS-1:0] frame_dead;
  logic [NUM_CELLS-1:0] dead;
  refs_t                copies;
  logic                 discard_issue;

  assign copies        = decided_refund_q ? '0 : refs_t'($countones(decided_admit_q));
  assign discard_issue = u_reader.issue_discard;

  always_comb begin
    for (int x = 0; x < NUM_CELLS; x++) begin
      cell_addr_t addr;
      addr      = cell_addr_t'(x);
      popped[x] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        popped[x] = popped[x] || (alloc_stack_pop[b] && (addr.bank == BANK_W'(b))
                                  && (addr.index == stack_alloc_index[b]));
      end
      pushed[0][x]   = rd_stack_push && (rd_stack_cell == addr);
      pushed[1][x]   = rel_stack_push[0] && (rel_stack_cell0 == addr);
      pushed[2][x]   = rel_stack_push[1] && !rd_stack_push && (rel_stack_cell1 == addr);
      any_push[x]    = pushed[0][x] || pushed[1][x] || pushed[2][x];
      stored[x]      = write_ram_valid_s1 && (write_ram_cell_s1 == addr);
      decided[x]     = adm_rel_valid && (adm_rel_req.cells != '0) && taken_q[x] && written_q[x]
                    && !decided_q[x] && (frame_of_q[x] == adm_rel_req.head);
      read_hit[x]    = rd_ram_valid && (rd_ram_cell == addr);
      discard_hit[x] = discard_issue && taken_q[x] && decided_q[x]
                    && (frame_of_q[x] == u_reader.issue_job.job.desc.head);
      held[x]        = taken_q[x] && decided_q[x] && (refs_q[x] != '0);
      held_match[x]  = held[x] && !orphan_q[x];
    end
  end

  // A multicast frame is dead once no cell of it is held, and each cell of a
  // sole copy once it has been read. A dead cell stays dead, because the
  // head of its frame can be freed and taken by a new frame first. For the
  // same reason the later cells of a sole copy whose head was freed are
  // marked as orphans and no longer matched by head.
  always_comb begin
    for (int x = 0; x < NUM_CELLS; x++) begin
      frame_dead[x] = 1'b1;
      for (int y = 0; y < NUM_CELLS; y++) begin
        if (held_match[y] && (frame_of_q[y] == frame_of_q[x])) begin
          frame_dead[x] = 1'b0;
        end
      end
      dead[x] = taken_q[x] && decided_q[x] && (refs_q[x] == '0)
             && (!multicast_q[x] || frame_dead[x] || dead_q[x]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q     <= '0;
      written_q   <= '0;
      decided_q   <= '0;
      multicast_q <= '0;
      dead_q      <= '0;
      orphan_q    <= '0;
      for (int x = 0; x < NUM_CELLS; x++) begin
        refs_q[x]     <= '0;
        frame_of_q[x] <= '0;
      end
    end else begin
      dead_q <= dead & ~popped;
      for (int x = 0; x < NUM_CELLS; x++) begin
        for (int y = 0; y < NUM_CELLS; y++) begin
          if (any_push[y] && (frame_of_q[x] == cell_addr_t'(y)) && (x != y)) begin
            orphan_q[x] <= 1'b1;
          end
        end
        if (popped[x]) begin
          orphan_q[x] <= 1'b0;
        end
      end
      for (int x = 0; x < NUM_CELLS; x++) begin
        if (popped[x]) begin
          taken_q[x]   <= 1'b1;
          written_q[x] <= 1'b0;
          decided_q[x] <= 1'b0;
          refs_q[x]    <= refs_t'(1);
        end else if (any_push[x]) begin
          taken_q[x]   <= 1'b0;
          written_q[x] <= 1'b0;
          decided_q[x] <= 1'b0;
        end else if (stored[x]) begin
          written_q[x]  <= 1'b1;
          frame_of_q[x] <= wr_start_s1 ? cell_addr_t'(x) : open_q[wr_chan_s1].head;
        end else if (decided[x]) begin
          decided_q[x]   <= 1'b1;
          multicast_q[x] <= multicast_frame;
          refs_q[x]      <= copies;
        end else begin
          refs_q[x] <= refs_q[x] - refs_t'(read_hit[x]) - refs_t'(discard_hit[x]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cells owed to the free stacks
  // ---------------------------------------------------------------------------
  // A dead cell is owed by the release engine (its pending count), by a
  // refcount decision still to come, or by the reader's free stage.
  logic        op_last;
  cell_count_t op_cells;
  sum_t        owed_deciding_q;
  sum_t        owed;
  sum_t        dead_count;
  sum_t        channel_count;
  sum_t        channel_cells;
  sum_t        unwritten_count;
  sum_t        held_count;
  logic [31:0] free_sum;

  always_comb begin
    op_last = 1'b1;
    for (int y = 0; y < NUM_CELLS; y++) begin
      if (held_match[y] && (frame_of_q[y] == rd_ref_op.head)) begin
        op_last = 1'b0;
      end
    end
    op_last  = op_last && rd_ref_valid && (rd_ref_op.multicast || rd_ref_op.discard);
    op_cells = op_last ? rd_ref_op.cells : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_deciding_q <= '0;
    end else begin
      owed_deciding_q <= owed_deciding_q + sum_t'(op_cells)
                       - (ref_rel_valid ? sum_t'(ref_rel_req.cells) : '0);
    end
  end

  always_comb begin
    owed = sum_t'(rel_adm_pending) + owed_deciding_q + sum_t'(op_cells)
         + sum_t'(rd_rel_push_next) + sum_t'(rd_stack_push);
    dead_count      = '0;
    channel_count   = '0;
    unwritten_count = '0;
    held_count      = '0;
    free_sum        = '0;
    for (int x = 0; x < NUM_CELLS; x++) begin
      dead_count      = dead_count + sum_t'(dead[x]);
      channel_count   = channel_count + sum_t'(taken_q[x] && written_q[x] && !decided_q[x]);
      unwritten_count = unwritten_count + sum_t'(taken_q[x] && !written_q[x]);
      held_count      = held_count + sum_t'(held[x]);
    end
    channel_cells = decided_valid_q ? sum_t'(decided_req_q.cells) : '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (open_live_q[c]) begin
        channel_cells = channel_cells + sum_t'(open_q[c].cells);
      end
      for (int k = 0; k < AWAIT_MAX; k++) begin
        if (2'(k) < ended_level_q[c]) begin
          channel_cells = channel_cells + sum_t'(ended_q[c][k].cells);
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_sum = free_sum + 32'(stack_free_count[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Free stack contents
  // ---------------------------------------------------------------------------
  // A cell is on its bank's stack when it is in the live part of the cache,
  // in a stack RAM word below the word count, or in the RAM word on its way
  // back into the cache.
  logic [4:0]        on_stack [NUM_CELLS];
  logic [CACHE_AW:0] level_of [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stack
    logic [CACHE_AW-1:0]      head;
    logic [CACHE_AW:0]        level;
    logic [1:0]               words;
    logic                     fill;
    logic [2*BANK_AW-1:0]     fill_data;
    logic [BANK_AW-1:0]       cache [STACK_CACHE_DEPTH];
    logic [2*BANK_AW-1:0]     ram [STACK_WORDS];

    assign head      = g_bank[b].u_free_stack.head_q;
    assign level     = g_bank[b].u_free_stack.level_q;
    assign words     = 2'(g_bank[b].u_free_stack.words_q);
    assign fill      = g_bank[b].u_free_stack.fill_pending_q;
    assign fill_data = g_bank[b].u_free_stack.ram_rdata;
    assign level_of[b] = level;

    for (genvar e = 0; e < STACK_CACHE_DEPTH; e++) begin : g_entry
      assign cache[e] = g_bank[b].u_free_stack.cache_q[e];
    end
    for (genvar w = 0; w < STACK_WORDS; w++) begin : g_word
      assign ram[w] = g_bank[b].u_free_stack.u_stack_ram.g_flops.mem[w];
    end

    for (genvar i = 0; i < BANK_CELLS; i++) begin : g_cell
      logic [4:0] count;

      always_comb begin
        count = '0;
        for (int e = 0; e < STACK_CACHE_DEPTH; e++) begin
          if (((CACHE_AW + 1)'(CACHE_AW'(e - head)) < level) && (cache[e] == BANK_AW'(i))) begin
            count = count + 1'b1;
          end
        end
        for (int w = 0; w < STACK_WORDS; w++) begin
          if (2'(w) < words) begin
            count = count + 5'(ram[w][BANK_AW-1:0] == BANK_AW'(i))
                          + 5'(ram[w][2*BANK_AW-1:BANK_AW] == BANK_AW'(i));
          end
        end
        if (fill) begin
          count = count + 5'(fill_data[BANK_AW-1:0] == BANK_AW'(i))
                        + 5'(fill_data[2*BANK_AW-1:BANK_AW] == BANK_AW'(i));
        end
      end

      assign on_stack[i * NUM_BANKS + b] = count;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic qm_empty;

  always_comb begin
    qm_empty = 1'b1;
    for (int d = 0; d < NUM_DEST; d++) begin
      qm_empty = qm_empty && (qm_level_q[d] == '0) && (outstanding_q[job_chan_of(d)] == '0);
    end
  end

  function automatic chan_t job_chan_of(int d);
    return (d == CPU_PORT) ? chan_t'(CPU_CHANNEL) : chan_t'(2 * d);
  endfunction

  always_comb begin
    if (rst_n) begin
      for (int x = 0; x < NUM_CELLS; x++) begin
        // one place: taken or on its stack, never both and never neither
        if (stack_init_done == '1) begin
          assert (5'(taken_q[x]) + on_stack[x] == 5'd1);
        end
        // a cell leaves a stack only while free
        assert (!popped[x] || !taken_q[x]);
        // a cell reaches a stack once, and only when its last reference
        // has left
        assert (!any_push[x] || dead[x]);
        assert (32'(pushed[0][x]) + 32'(pushed[1][x]) + 32'(pushed[2][x]) <= 1);
        // a write lands only on its channel's own cell
        assert (!stored[x] || (taken_q[x] && !written_q[x] && (refs_q[x] == refs_t'(1))));
        // references never underflow, and only a stored frame is read
        assert (refs_t'(read_hit[x]) + refs_t'(discard_hit[x]) <= refs_q[x]);
        assert (!read_hit[x] || (taken_q[x] && decided_q[x]));
        assert (refs_q[x] <= refs_t'(NUM_DEST));
      end
      // a frame goes to the release engine only when it is dead
      if (ref_rel_valid) begin
        for (int y = 0; y < NUM_CELLS; y++) begin
          assert (!(held_match[y] && (frame_of_q[y] == ref_rel_req.head)));
        end
      end
      assert (!qm_overflow);
      // the reader and the release engine never free into one stack port
      assert (!(rd_stack_push && rel_stack_push[1]));
      // every cell is counted once: free, held by a channel, held by a
      // frame's copies, or owed to the stacks by the release engine, a
      // refcount decision or the reader
      if (bm_init_done) begin
        assert (free_sum + 32'($countones(taken_q)) == 32'(NUM_CELLS));
        assert (unwritten_count == sum_t'(NUM_CHANNELS) + sum_t'(write_ram_valid_s1));
        assert (channel_count == channel_cells);
        assert (dead_count == owed);
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          assert (taken_q[u_write.prealloc_q[c]] && !written_q[u_write.prealloc_q[c]]);
        end
      end
      // with no copy queued or out, no frame holds a cell
      if (qm_empty && !decided_valid_q) begin
        assert (held_count == '0);
      end
      // the unit's own reference counts never underflow or wrap
      assert (!(u_refcount.dec_valid_s1 && u_refcount.dec_read_s1)
              || ((u_refcount.remaining != '0)
                  && (u_refcount.remaining <= copy_count_t'(NUM_DEST))));
      // no FIFO on the cell paths overflows
      assert (!u_release.close || u_release.closed_fifo_ready);
      assert (!ref_rel_valid || u_release.copy_fifo_ready);
      assert (!u_refcount.op_push || u_refcount.op_ready);
      assert (!qm_bm_job_valid || u_reader.job_push_ready[qm_bm_job.channel]);
      // invariants of the init sequence, the stacks and the write path, as
      // in bm_alloc, which shorten the search
      assert (u_write.init_state_q != 2'd3);
      assert ((written_q & ~taken_q) == '0);
      assert ((decided_q & ~written_q) == '0);
      if (!bm_init_done) begin
        assert (written_q == '0);
        assert (!write_ram_valid_s1);
      end
      if (write_ram_valid_s1) begin
        assert (taken_q[write_ram_cell_s1] && !written_q[write_ram_cell_s1]);
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          assert (u_write.prealloc_q[c] != write_ram_cell_s1);
        end
      end
      if (stack_init_done == '1) begin
        assert (!u_write.alloc_ok_q || (level_of[u_write.alloc_bank_q] != '0));
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stack_check
    always_comb begin
      if (rst_n) begin
        if (g_bank[b].u_free_stack.sweep_busy_q) begin
          assert (g_stack[b].level == '0);
          assert (!g_stack[b].fill);
          for (int w = 0; w < STACK_WORDS; w++) begin
            if (w < int'(g_bank[b].u_free_stack.sweep_word_q)) begin
              assert (g_stack[b].ram[w] == {BANK_AW'(2 * w + 1), BANK_AW'(2 * w)});
            end
          end
        end
        if (g_stack[b].fill) begin
          assert (g_stack[b].fill_data == g_stack[b].ram[g_stack[b].words[0]]);
          assert (g_stack[b].level <= (CACHE_AW + 1)'(STACK_FILL_LEVEL + 2));
        end
        if (stack_init_done == '1) begin
          assert (g_stack[b].level <= (CACHE_AW + 1)'(STACK_CACHE_DEPTH));
          assert (g_stack[b].words <= 2'(STACK_WORDS));
          assert (32'(stack_free_count[b]) == 32'(g_stack[b].level) + 2 * 32'(g_stack[b].words)
                                             + 2 * 32'(g_stack[b].fill));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenes
  // ---------------------------------------------------------------------------
  // Exhaustion with a multicast copy still to read, a discard of one copy
  // while another is read, and every cell taken and then every frame cell
  // back on the stacks.
  logic filled_q;
  logic multicast_held;
  logic discard_meets_read;

  always_comb begin
    multicast_held = 1'b0;
    for (int x = 0; x < NUM_CELLS; x++) begin
      multicast_held = multicast_held || (held[x] && multicast_q[x]);
    end
    discard_meets_read = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      discard_meets_read = discard_meets_read
                        || (u_reader.started_q[c] && (u_reader.job[c].job.desc.head == rd_ref_op.head));
    end
    discard_meets_read = discard_meets_read && rd_ref_valid && rd_ref_op.discard
                      && rd_ref_op.multicast;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= 1'b0;
    end else if (bm_init_done && (free_sum == '0)) begin
      filled_q <= 1'b1;
    end
  end

`ifdef ARN_FORMAL_SCENE
  // One scene reaches all three covers. Port 0 writes four frames of 3, 3, 3
  // and 2 cells, each kept for ports 0 and 1, which takes the last free
  // cell. Then the copies alternate between the two ports. Port 0 reads
  // the first and third frames and port 1 the others, and the other copies
  // are discarded, the first while port 0 reads the same frame.
  localparam int SCENE_WORDS = NUM_CELLS - NUM_CHANNELS;

  logic [5:0] scene_words_q;
  logic [5:0] scene_jobs_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scene_words_q <= '0;
      scene_jobs_q  <= '0;
    end else begin
      scene_words_q <= scene_words_q + 6'(fwd_bm_wr_valid);
      scene_jobs_q  <= scene_jobs_q + 6'(qm_bm_job_valid);
    end
  end

  always_comb begin
    assume (wr_go == (bm_init_done && (scene_words_q < 6'(SCENE_WORDS))));
    assume (!wr_port);
    assume (wr_last == ((scene_words_q == 6'd2) || (scene_words_q == 6'd5)
                        || (scene_words_q == 6'd8) || (scene_words_q == 6'(SCENE_WORDS - 1))));
    assume (rec_go && !rec_port && !rec_drop && !rec_refund);
    assume (rec_dest == port_mask_t'(3));
    assume (job_go == filled_q);
    assume (job_dest == port_t'(scene_jobs_q[0]));
    assume (job_discard == (scene_jobs_q[0] ^ scene_jobs_q[1]));
  end
`endif

  always_comb begin
    if (rst_n) begin
      cover (bm_init_done && (free_sum == '0) && multicast_held);
      cover (discard_meets_read);
      cover (filled_q && (free_sum == 32'(NUM_CELLS - NUM_CHANNELS)));
    end
  end

endmodule
