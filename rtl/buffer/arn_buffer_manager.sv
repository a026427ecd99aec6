// =============================================================================
// arn_buffer_manager.sv : shared buffer, admission, release and reader
// =============================================================================

module arn_buffer_manager
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic                               core_clk,
  input  logic                               core_rst_n,
  output logic                               bm_init_done,

  // ingress writes and completion
  input  logic                               fwd_bm_wr_valid,
  input  chan_t                              fwd_bm_wr_chan,
  input  chan_word_t                         fwd_bm_wr_word,
  output cell_addr_t                         bm_fwd_wr_cell,
  output logic                               bm_fwd_wr_cut,
  input  logic                               psfp_bm_rec_valid,
  input  frame_record_t                      psfp_bm_rec,
  output logic                               bm_frer_frame_valid,
  output frame_record_t                      bm_frer_frame,
  input  logic                               frer_bm_refund_valid,
  // The refunded record is only compared with the frame by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input  frame_record_t                      frer_bm_refund,
  /* verilator lint_on UNUSEDSIGNAL */
  input  class_mask_t [NUM_DEST-1:0]         qm_bm_reserved_map,
  input  class_mask_t [NUM_DEST-1:0]         qm_bm_express_map,
  input  logic        [NUM_COPY_FIFOS-1:0]   qm_bm_fifo_room,
  output queue_drop_stat_t                   bm_mgmt_drop_stat,

  // egress
  input  logic                               qm_bm_job_valid,
  input  egress_job_t                        qm_bm_job,
  output logic        [NUM_CHANNELS-1:0]     bm_sch_job_done,
  input  logic        [NUM_CHANNELS-1:0][5:0] tx_free,
  input  logic        [NUM_PORTS-1:0]         mac_bm_pmac_busy,
  input  logic        [NUM_PORTS-1:0]         mac_bm_pmac_reserve,
  input  logic        [NUM_PORTS-1:0]         sch_bm_hold,
  input  logic        [NUM_PORTS-1:0]         mac_bm_tx_enable,
  input  logic        [NUM_PORTS-1:0]         mac_bm_preempt_active,
  input  logic        [NUM_PORTS-1:0]         mac_bm_stopped,
  output logic        [NUM_PORTS-1:0]         bm_mac_stop,
  input  logic        [NUM_CHANNELS-1:0]     edit_bm_tx_write,
  output logic                               bm_edit_valid,
  output egress_word_t                       bm_edit_word,

  // register bus
  input  reg_req_t                           mgmt_bm_req,
  output reg_rsp_t                           bm_mgmt_rsp
);

  typedef struct packed {
    cell_addr_t next;
    word_data_t data;
  } cell_entry_t;

  // ---------------------------------------------------------------------------
  // Internal signals
  // ---------------------------------------------------------------------------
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
  word_data_t  [NUM_BANKS-1:0]       ram_rd_data;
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

  cell_count_t                       rel_adm_pending;
  logic [NUM_CHANNELS-1:0]           rel_adm_segment;
  logic                              rel_adm_closed_full;
  logic                              rel_regs_busy;

  cell_count_t [NUM_QUEUES-1:0]      regs_adm_cell_reserve;
  desc_count_t [NUM_QUEUES-1:0]      regs_adm_desc_reserve;
  logic signed [SHIFT_W-1:0]         regs_adm_shift;
  pool_t                             regs_adm_pool;
  dpool_t                            regs_adm_desc_pool;
  logic [LIMIT_W-1:0]                regs_rd_frame_limit;
  cell_count_t [NUM_QUEUES-1:0]      adm_regs_cell_reserved;
  cell_count_t [NUM_QUEUES-1:0]      adm_regs_cell_shared;
  desc_count_t [NUM_QUEUES-1:0]      adm_regs_desc_reserved;
  desc_count_t [NUM_QUEUES-1:0]      adm_regs_desc_shared;
  pool_t                             adm_regs_shared_used;
  dpool_t                            adm_regs_desc_shared_used;
  cell_count_t [NUM_CHANNELS-1:0]    adm_regs_inflight;

  // ---------------------------------------------------------------------------
  // Allocation and writes
  // ---------------------------------------------------------------------------
  arn_bm_write u_write (
    .clk                (core_clk),
    .rst_n              (core_rst_n),
    .stack_init_done    (&stack_init_done),
    .init_sweep_valid   (init_sweep_valid),
    .init_sweep_index   (init_sweep_index),
    .bm_init_done       (bm_init_done),
    .fwd_bm_wr_valid    (fwd_bm_wr_valid),
    .fwd_bm_wr_chan     (fwd_bm_wr_chan),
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

  // ---------------------------------------------------------------------------
  // Data banks and free stacks
  // ---------------------------------------------------------------------------
  // Port 0 of each stack takes the reader's frees, or a second release
  // free in a cycle without one. Port 1 takes the release engine.
  assign free_push = rd_stack_push || rel_stack_push[1];
  assign free_cell = rd_stack_push ? rd_stack_cell : rel_stack_cell1;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic               write_hit;
    logic               read_hit;
    logic [BANK_AW-1:0] addr;
    cell_entry_t        wdata;
    cell_entry_t        rdata;

    assign write_hit = write_ram_valid_s1 && (write_ram_cell_s1.bank == BANK_W'(b));
    assign read_hit  = rd_ram_valid && (rd_ram_cell.bank == BANK_W'(b));
    assign addr      = write_hit ? write_ram_cell_s1.index : rd_ram_cell.index;
    assign wdata     = '{next: write_ram_next_s1, data: write_ram_data_s1};

    arn_ram_1rw #(
      .WIDTH ($bits(cell_entry_t)),
      .DEPTH (BANK_CELLS)
    ) u_data_ram (
      .clk   (core_clk),
      .en    (write_hit || read_hit),
      .we    (write_hit),
      .addr  (addr),
      .wdata (wdata),
      .rdata (rdata)
    );

    assign ram_rd_data[b] = rdata.data;
    assign ram_rd_next[b] = rdata.next;

    logic [1:0]                push;
    logic [1:0][BANK_AW-1:0]   push_index;

    assign push       = {rel_stack_push[0] && (rel_stack_cell0.bank == BANK_W'(b)),
                         free_push && (free_cell.bank == BANK_W'(b))};
    assign push_index = {rel_stack_cell0.index, free_cell.index};

    arn_bm_free_stack u_free_stack (
      .clk               (core_clk),
      .rst_n             (core_rst_n),
      .stack_init_done   (stack_init_done[b]),
      .alloc_stack_pop   (alloc_stack_pop[b]),
      .stack_alloc_index (stack_alloc_index[b]),
      .stack_alloc_ready (stack_alloc_ready[b]),
      .free_stack_push   (push),
      .free_stack_index  (push_index),
      .stack_free_count  (stack_free_count[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  arn_bm_admission u_admission (
    .clk                       (core_clk),
    .rst_n                     (core_rst_n),
    .write_adm_stored          (write_adm_stored),
    .fwd_bm_wr_chan            (fwd_bm_wr_chan),
    .psfp_bm_rec_valid         (psfp_bm_rec_valid),
    .psfp_bm_rec               (psfp_bm_rec),
    .qm_bm_reserved_map        (qm_bm_reserved_map),
    .qm_bm_express_map         (qm_bm_express_map),
    .qm_bm_fifo_room           (qm_bm_fifo_room),
    .frer_bm_refund_valid      (frer_bm_refund_valid),
    .regs_adm_cell_reserve     (regs_adm_cell_reserve),
    .regs_adm_desc_reserve     (regs_adm_desc_reserve),
    .regs_adm_shift            (regs_adm_shift),
    .regs_adm_pool             (regs_adm_pool),
    .regs_adm_desc_pool        (regs_adm_desc_pool),
    .rel_adm_pending           (rel_adm_pending),
    .rel_adm_segment           (rel_adm_segment),
    .rel_adm_closed_full       (rel_adm_closed_full),
    .ref_adm_deciding          (ref_adm_deciding),
    .ref_adm_deciding_add      (ref_adm_deciding_add),
    .ref_adm_uncharge_valid    (ref_adm_uncharge_valid),
    .ref_adm_uncharge          (ref_adm_uncharge),
    .rd_adm_desc_free_valid    (rd_adm_desc_free_valid),
    .rd_adm_desc_free_queue    (rd_adm_desc_free_queue),
    .bm_frer_frame_valid       (bm_frer_frame_valid),
    .bm_frer_frame             (bm_frer_frame),
    .bm_mgmt_drop_stat         (bm_mgmt_drop_stat),
    .adm_rel_valid             (adm_rel_valid),
    .adm_rel_release           (adm_rel_release),
    .adm_rel_chan              (adm_rel_chan),
    .adm_rel_req               (adm_rel_req),
    .adm_ref_valid             (adm_ref_valid),
    .adm_ref_head              (adm_ref_head),
    .adm_ref_copies            (adm_ref_copies),
    .adm_regs_cell_reserved    (adm_regs_cell_reserved),
    .adm_regs_cell_shared      (adm_regs_cell_shared),
    .adm_regs_desc_reserved    (adm_regs_desc_reserved),
    .adm_regs_desc_shared      (adm_regs_desc_shared),
    .adm_regs_shared_used      (adm_regs_shared_used),
    .adm_regs_desc_shared_used (adm_regs_desc_shared_used),
    .adm_regs_inflight         (adm_regs_inflight)
  );

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  arn_bm_refcount u_refcount (
    .clk                    (core_clk),
    .rst_n                  (core_rst_n),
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

  // ---------------------------------------------------------------------------
  // Release engine
  // ---------------------------------------------------------------------------
  arn_bm_release u_release (
    .clk                  (core_clk),
    .rst_n                (core_rst_n),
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

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  arn_bm_reader u_reader (
    .clk                    (core_clk),
    .rst_n                  (core_rst_n),
    .qm_bm_job_valid        (qm_bm_job_valid),
    .qm_bm_job              (qm_bm_job),
    .bm_sch_job_done        (bm_sch_job_done),
    .rd_adm_desc_free_valid (rd_adm_desc_free_valid),
    .rd_adm_desc_free_queue (rd_adm_desc_free_queue),
    .tx_free                (tx_free),
    .mac_bm_pmac_busy       (mac_bm_pmac_busy),
    .mac_bm_pmac_reserve    (mac_bm_pmac_reserve),
    .sch_bm_hold            (sch_bm_hold),
    .mac_bm_tx_enable       (mac_bm_tx_enable),
    .mac_bm_preempt_active  (mac_bm_preempt_active),
    .mac_bm_stopped         (mac_bm_stopped),
    .bm_mac_stop            (bm_mac_stop),
    .edit_bm_tx_write       (edit_bm_tx_write),
    .regs_rd_frame_limit    (regs_rd_frame_limit),
    .write_ram_valid_s1     (write_ram_valid_s1),
    .write_ram_bank_s1      (write_ram_cell_s1.bank),
    .rd_ram_valid           (rd_ram_valid),
    .rd_ram_cell            (rd_ram_cell),
    .ram_rd_data            (ram_rd_data),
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
  // Registers
  // ---------------------------------------------------------------------------
  arn_bm_regs u_regs (
    .clk                       (core_clk),
    .rst_n                     (core_rst_n),
    .mgmt_bm_req               (mgmt_bm_req),
    .bm_mgmt_rsp               (bm_mgmt_rsp),
    .regs_adm_cell_reserve     (regs_adm_cell_reserve),
    .regs_adm_desc_reserve     (regs_adm_desc_reserve),
    .regs_adm_shift            (regs_adm_shift),
    .regs_adm_pool             (regs_adm_pool),
    .regs_adm_desc_pool        (regs_adm_desc_pool),
    .regs_rd_frame_limit       (regs_rd_frame_limit),
    .bm_init_done              (bm_init_done),
    .rel_regs_busy             (rel_regs_busy),
    .rel_adm_pending           (rel_adm_pending),
    .stack_free_count          (stack_free_count),
    .adm_regs_shared_used      (adm_regs_shared_used),
    .adm_regs_desc_shared_used (adm_regs_desc_shared_used),
    .adm_regs_cell_reserved    (adm_regs_cell_reserved),
    .adm_regs_cell_shared      (adm_regs_cell_shared),
    .adm_regs_desc_reserved    (adm_regs_desc_reserved),
    .adm_regs_desc_shared      (adm_regs_desc_shared),
    .adm_regs_inflight         (adm_regs_inflight)
  );

endmodule
