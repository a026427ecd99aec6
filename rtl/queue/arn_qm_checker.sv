// =============================================================================
// arn_qm_checker.sv : assertions bound into arn_queue_manager
// =============================================================================

module arn_qm_checker
  import arn_pkg::*;
  import arn_qm_pkg::*;
(
  input logic                                        core_clk,
  input logic                                        core_rst_n,
  input logic                                        qm_init_done,
  input logic                                        frer_qm_frame_valid,
  input port_mask_t                                  bm_qm_admit_mask,
  input port_mask_t                                  bm_qm_reserved_mask,
  input port_mask_t                                  bm_qm_express_mask,
  input logic        [NUM_DEST-1:0][NUM_CLASSES-1:0] head_valid_q,
  input desc_count_t [NUM_DEST-1:0][NUM_CLASSES-1:0] count_q,
  input logic        [NUM_DEST-1:0]                  sch_qm_deq_valid,
  input tclass_t     [NUM_DEST-1:0]                  sch_qm_deq_class,
  input logic        [NUM_DEST-1:0]                  sch_qm_deq_pmac,
  input logic        [NUM_DEST-1:0]                  sch_qm_deq_discard,
  input logic        [NUM_DEST-1:0]                  qm_sch_deq_ready,
  input logic                                        qm_bm_job_valid,
  input logic                                        enq_a_q,
  input logic                                        deq_a_q,
  input logic                                        enq_go,
  input logic                                        free_avail,
  input logic                                        fifo_overflow,
  input desc_count_t                                 free_count
);

  // ---------------------------------------------------------------------------
  // Queue totals
  // ---------------------------------------------------------------------------
  logic [DESC_CNT_W+7:0] queued;
  logic                  head_without_entry;

  always_comb begin
    queued             = '0;
    head_without_entry = 1'b0;
    for (int p = 0; p < NUM_DEST; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queued = queued + (DESC_CNT_W+8)'(count_q[p][c]);
        if (head_valid_q[p][c] && (count_q[p][c] == '0)) begin
          head_without_entry = 1'b1;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.

  // ---------------------------------------------------------------------------
  // Dequeue handshake
  // ---------------------------------------------------------------------------
  a_one_grant :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $onehot0(qm_sch_deq_ready))
  else $error("more than one dequeue granted");

  a_grant_needs_request :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (qm_sch_deq_ready & ~sch_qm_deq_valid) == '0);

  for (genvar p = 0; p < NUM_DEST; p++) begin : g_requester
    a_request_held :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sch_qm_deq_valid[p] && !qm_sch_deq_ready[p]
      |=> sch_qm_deq_valid[p] && $stable(sch_qm_deq_class[p])
          && $stable(sch_qm_deq_pmac[p]) && $stable(sch_qm_deq_discard[p]))
    else $error("dequeue request changed before it was granted");
  end

  for (genvar p = 0; p < NUM_DEST; p++) begin : g_spacing
    a_queue_grant_spacing :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      qm_sch_deq_ready[p]
      |-> !($past(qm_sch_deq_ready[p], 1) && ($past(sch_qm_deq_class[p], 1) == sch_qm_deq_class[p]))
          && !($past(qm_sch_deq_ready[p], 2) && ($past(sch_qm_deq_class[p], 2) == sch_qm_deq_class[p])))
    else $error("one queue dequeued twice within three cycles");
  end

  a_job_follows_grant :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (qm_sch_deq_ready != '0) |-> ##3 qm_bm_job_valid)
  else $error("granted dequeue produced no job");

  // ---------------------------------------------------------------------------
  // Access slot and descriptors
  // ---------------------------------------------------------------------------
  a_slot_exclusive :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !(enq_a_q && deq_a_q));

  a_alloc_from_cache :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    enq_go |-> free_avail);

  a_head_has_entry :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !head_without_entry)
  else $error("queue shows a head with no descriptor");

  a_descriptors_conserved :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    qm_init_done |-> queued + (DESC_CNT_W+8)'(enq_a_q) + (DESC_CNT_W+8)'(free_count)
                     == (DESC_CNT_W+8)'(NUM_DESC))
  else $error("descriptor lost or duplicated");

  // ---------------------------------------------------------------------------
  // Frame FIFOs
  // ---------------------------------------------------------------------------
  a_frame_has_copy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    frer_qm_frame_valid |-> bm_qm_admit_mask != '0);

  a_fifo_masks_in_admit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    frer_qm_frame_valid |-> ((bm_qm_reserved_mask & bm_qm_express_mask) == '0)
                            && ((bm_qm_reserved_mask & ~bm_qm_admit_mask) == '0)
                            && ((bm_qm_express_mask & ~bm_qm_admit_mask) == '0))
  else $error("reserved and express copies overlap or were not admitted");

  a_no_fifo_overflow :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !fifo_overflow)
  else $error("frame FIFO written while full");

  a_no_frame_before_init :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    frer_qm_frame_valid |-> qm_init_done);

  c_grant_and_enqueue :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
    enq_a_q ##1 deq_a_q ##1 enq_a_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
