// =============================================================================
// tb_bm_owner_formal.sv : proof of cell ownership in the buffer manager
// =============================================================================

// The blocks that hold cells run with free writes, records, verdicts, copy
// masks and jobs. The harness stands in for forwarding, policing, admission
// and the queue manager, and keeps a shadow owner for every cell. Frame
// refunds, register writes and edits are left out.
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
  input port_mask_t        rec_dest,

  // jobs
  input logic              job_go,
  input port_t             job_dest,
  input logic              job_discard
);

  localparam int QM_DEPTH   = 4;

  chan_t wr_chan;
  chan_t rec_chan;

  assign wr_chan  = chan_t'({wr_port, 1'b0});
  assign rec_chan = chan_t'({rec_port, 1'b0});
  localparam int QM_W       = $clog2(QM_DEPTH);
  localparam int REF_W      = COPY_W + 1;
  localparam int CACHE_AW   = $clog2(STACK_CACHE_DEPTH);
  localparam int STACK_WORDS = BANK_CELLS / 2;

  typedef logic [REF_W-1:0] refs_t;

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
  // Writes, one frame open and one record awaited per channel
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] in_frame_q;
  logic [NUM_CHANNELS-1:0] awaits_record_q;
  cell_addr_t              frame_head_q  [NUM_CHANNELS];
  cell_count_t             frame_cells_q [NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] frame_cut_q;
  logic                    wr_valid_s1;
  chan_t                   wr_chan_s1;
  logic                    wr_start_s1;

  logic [31:0] free_sum;

  always_comb begin
    free_sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_sum = free_sum + 32'(stack_free_count[b]);
    end
  end

  assign fwd_bm_wr_valid = rst_n && bm_init_done && wr_go
                        && (wr_chan < chan_t'(NUM_CHANNELS)) && !awaits_record_q[wr_chan];

  always_comb begin
    fwd_bm_wr_word       = '0;
    fwd_bm_wr_word.start = !in_frame_q[wr_chan];
    fwd_bm_wr_word.last  = wr_last;
    fwd_bm_wr_word.bytes = word_bytes_t'(WORD_BYTES);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q      <= '0;
      awaits_record_q <= '0;
      frame_cut_q     <= '0;
      wr_valid_s1     <= 1'b0;
      wr_chan_s1      <= '0;
      wr_start_s1     <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        frame_head_q[c]  <= '0;
        frame_cells_q[c] <= '0;
      end
    end else begin
      wr_valid_s1 <= fwd_bm_wr_valid;
      wr_chan_s1  <= wr_chan;
      wr_start_s1 <= fwd_bm_wr_word.start;
      if (fwd_bm_wr_valid) begin
        in_frame_q[wr_chan] <= !wr_last;
        if (wr_last) begin
          awaits_record_q[wr_chan] <= 1'b1;
        end
      end
      // the cell of a write returns one cycle later, as forwarding sees it
      if (wr_valid_s1) begin
        if (wr_start_s1) begin
          frame_head_q[wr_chan_s1]  <= bm_fwd_wr_cell;
          frame_cells_q[wr_chan_s1] <= cell_count_t'(!bm_fwd_wr_cut);
          frame_cut_q[wr_chan_s1]   <= bm_fwd_wr_cut;
        end else begin
          frame_cells_q[wr_chan_s1] <= frame_cells_q[wr_chan_s1] + cell_count_t'(!bm_fwd_wr_cut);
          frame_cut_q[wr_chan_s1]   <= frame_cut_q[wr_chan_s1] || bm_fwd_wr_cut;
        end
      end
      if (psfp_bm_rec_valid) begin
        awaits_record_q[rec_chan] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Records, with any verdict and destination mask
  // ---------------------------------------------------------------------------
  logic record_drop;

  assign psfp_bm_rec_valid = rst_n && rec_go && (rec_chan < chan_t'(NUM_CHANNELS))
                          && awaits_record_q[rec_chan]
                          && !(wr_valid_s1 && (wr_chan_s1 == rec_chan));
  assign record_drop       = rec_drop || frame_cut_q[rec_chan] || (rec_dest == '0);

  always_comb begin
    psfp_bm_rec                  = '0;
    psfp_bm_rec.channel          = rec_chan;
    psfp_bm_rec.head             = frame_head_q[rec_chan];
    psfp_bm_rec.cells            = frame_cells_q[rec_chan];
    psfp_bm_rec.length           = frame_len_t'(frame_cells_q[rec_chan]) << $clog2(WORD_BYTES);
    psfp_bm_rec.drop             = record_drop;
    psfp_bm_rec.lookup.dest_mask = record_drop ? '0 : rec_dest;
  end

  // ---------------------------------------------------------------------------
  // Admission in the harness
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cell_addr_t  head;
    cell_count_t cells;
    logic        multicast;
  } copy_t;

  copy_t                   qm_copy_q  [NUM_DEST][QM_DEPTH];
  logic [QM_W:0]           qm_level_q [NUM_DEST];

  // A record is decided in the cycle it arrives and leaves one cycle later.
  // Every destination of a kept record is admitted while its queue has room,
  // and the closed FIFO is held as admission holds it.
  logic                decided_valid_q;
  chan_t               decided_chan_q;
  release_req_t        decided_req_q;
  port_mask_t          decided_admit_q;
  port_mask_t          admit;
  logic                close_hold;

  assign close_hold = rel_adm_closed_full
                   && (rel_adm_segment[rec_chan] || (decided_valid_q && (decided_chan_q == rec_chan)));

  always_comb begin
    for (int d = 0; d < NUM_DEST; d++) begin
      admit[d] = !record_drop && rec_dest[d] && !close_hold
              && ((qm_level_q[d] + (QM_W + 1)'(decided_valid_q && decided_admit_q[d]))
                  < (QM_W + 1)'(QM_DEPTH));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_valid_q <= 1'b0;
      decided_chan_q  <= '0;
      decided_req_q   <= '0;
      decided_admit_q <= '0;
    end else begin
      decided_valid_q <= psfp_bm_rec_valid;
      if (psfp_bm_rec_valid) begin
        decided_chan_q  <= rec_chan;
        decided_req_q   <= '{head: psfp_bm_rec.head, cells: psfp_bm_rec.cells};
        decided_admit_q <= admit;
      end
    end
  end

  assign adm_rel_valid   = decided_valid_q;
  assign adm_rel_release = (decided_admit_q == '0);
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

  logic [NUM_DEST-1:0] admitted;
  logic                multicast_frame;

  assign admitted        = adm_rel_valid ? decided_admit_q : '0;
  assign multicast_frame = $countones(admitted) > 1;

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
  // taken_q: off the free stacks. refs_q: references still to leave, one for
  // the channel while the cell waits or its frame arrives, then one for each
  // admitted copy. written_q and head_q name the frame of a written cell.
  logic [NUM_CELLS-1:0] taken_q;
  logic [NUM_CELLS-1:0] written_q;
  refs_t                refs_q [NUM_CELLS];
  cell_addr_t           frame_of_q [NUM_CELLS];

  logic [NUM_CELLS-1:0] popped;
  logic [NUM_CELLS-1:0] pushed [3];
  logic [NUM_CELLS-1:0] stored;
  logic [NUM_CELLS-1:0] decided;
  logic [NUM_CELLS-1:0] read_hit;
  logic [NUM_CELLS-1:0] discard_hit;
  refs_t                copies;
  logic                 discard_issue;

  assign copies        = refs_t'($countones(decided_admit_q));
  assign discard_issue = qm_bm_job_valid && job_discard;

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
      pushed[2][x]   = rel_stack_push[1] && (rel_stack_cell1 == addr);
      stored[x]      = write_ram_valid_s1 && (write_ram_cell_s1 == addr);
      decided[x]     = adm_rel_valid && written_q[x]
                    && (frame_of_q[x] == adm_rel_req.head);
      read_hit[x]    = rd_ram_valid && (rd_ram_cell == addr);
      discard_hit[x] = discard_issue && written_q[x] && taken_q[x]
                    && (frame_of_q[x] == job_copy.head);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q   <= '0;
      written_q <= '0;
      for (int x = 0; x < NUM_CELLS; x++) begin
        refs_q[x]     <= '0;
        frame_of_q[x] <= '0;
      end
    end else begin
      for (int x = 0; x < NUM_CELLS; x++) begin
        if (popped[x]) begin
          taken_q[x]   <= 1'b1;
          written_q[x] <= 1'b0;
          refs_q[x]    <= refs_t'(1);
        end else if (pushed[0][x] || pushed[1][x] || pushed[2][x]) begin
          taken_q[x]   <= 1'b0;
          written_q[x] <= 1'b0;
        end else if (stored[x]) begin
          written_q[x]  <= 1'b1;
          frame_of_q[x] <= wr_start_s1 ? cell_addr_t'(x) : frame_head_q[wr_chan_s1];
        end else if (decided[x]) begin
          refs_q[x] <= copies;
        end else begin
          refs_q[x] <= refs_q[x] - refs_t'(read_hit[x]) - refs_t'(discard_hit[x]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free stack contents
  // ---------------------------------------------------------------------------
  // A cell is on its bank's stack when it is in the live part of the cache,
  // in a stack RAM word below the word count, or in the RAM word on its way
  // back into the cache.
  logic [2:0] on_stack [NUM_CELLS];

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

    for (genvar e = 0; e < STACK_CACHE_DEPTH; e++) begin : g_entry
      assign cache[e] = g_bank[b].u_free_stack.cache_q[e];
    end
    for (genvar w = 0; w < STACK_WORDS; w++) begin : g_word
      assign ram[w] = g_bank[b].u_free_stack.u_stack_ram.g_flops.mem[w];
    end

    for (genvar i = 0; i < BANK_CELLS; i++) begin : g_cell
      logic [2:0] count;

      always_comb begin
        count = '0;
        for (int e = 0; e < STACK_CACHE_DEPTH; e++) begin
          if (((CACHE_AW + 1)'(CACHE_AW'(e - head)) < level) && (cache[e] == BANK_AW'(i))) begin
            count = count + 1'b1;
          end
        end
        for (int w = 0; w < STACK_WORDS; w++) begin
          if (2'(w) < words) begin
            count = count + 3'(ram[w][BANK_AW-1:0] == BANK_AW'(i))
                          + 3'(ram[w][2*BANK_AW-1:BANK_AW] == BANK_AW'(i));
          end
        end
        if (fill) begin
          count = count + 3'(fill_data[BANK_AW-1:0] == BANK_AW'(i))
                        + 3'(fill_data[2*BANK_AW-1:BANK_AW] == BANK_AW'(i));
        end
      end

      assign on_stack[i * NUM_BANKS + b] = count;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int x = 0; x < NUM_CELLS; x++) begin
`ifdef ARN_FORMAL_PLACE
        // one place: taken or on its stack, never both and never neither
        if (bm_init_done) begin
          assert (3'(taken_q[x]) + on_stack[x] == 3'd1);
        end
`endif
        // a cell leaves a stack only while free
        assert (!popped[x] || !taken_q[x]);
        // a cell reaches a stack only after its last reference has left
        assert (!(pushed[0][x] || pushed[1][x] || pushed[2][x]) || (taken_q[x] && refs_q[x] == '0));
        // a write lands only on its channel's own cell
        assert (!stored[x] || (taken_q[x] && !written_q[x] && refs_q[x] == refs_t'(1)));
        // references never underflow
        assert (refs_t'(read_hit[x]) + refs_t'(discard_hit[x]) <= refs_q[x]);
        assert (!read_hit[x] || taken_q[x]);
      end
      assert (!qm_overflow);
      // the free counts and the shadow agree on the number of free cells
      assert (!bm_init_done || (free_sum + 32'($countones(taken_q)) == 32'(NUM_CELLS)));
      // the unit's own reference counts never underflow or wrap
      assert (!(u_refcount.dec_valid_s1 && u_refcount.dec_read_s1)
              || ((u_refcount.remaining != '0)
                  && (u_refcount.remaining <= copy_count_t'(NUM_DEST))));
    end
  end

endmodule
