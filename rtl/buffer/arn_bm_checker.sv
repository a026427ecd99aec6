// =============================================================================
// arn_bm_checker.sv : cell ownership and accounting checks
// =============================================================================

module arn_bm_checker
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  // Checkers take whole records and look at a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                              clk,
  input logic                              rst_n,
  input logic                              bm_init_done,
  input logic                              fwd_bm_wr_valid,
  input logic                              psfp_bm_rec_valid,
  input frame_record_t                     psfp_bm_rec,
  input logic                              bm_frer_frame_valid,
  input frame_record_t                     bm_frer_frame,
  input logic                              frer_bm_refund_valid,
  input frame_record_t                     frer_bm_refund,
  input logic [NUM_BANKS-1:0]              alloc_stack_pop,
  input logic [NUM_BANKS-1:0][BANK_AW-1:0] stack_alloc_index,
  input cell_count_t [NUM_BANKS-1:0]       stack_free_count,
  input logic [NUM_BANKS-1:0]              stack_alloc_ready,
  input logic                              rd_stack_push,
  input cell_addr_t                        rd_stack_cell,
  input logic [1:0]                        rel_stack_push,
  input cell_addr_t                        rel_stack_cell0,
  input cell_addr_t                        rel_stack_cell1,
  input logic                              write_ram_valid_s1,
  input cell_addr_t                        write_ram_cell_s1,
  input logic                              rd_ram_valid,
  input cell_addr_t                        rd_ram_cell,
  input logic                              adm_rel_valid,
  input logic                              adm_rel_release,
  input release_req_t                      adm_rel_req,
  input logic                              ref_rel_valid,
  input release_req_t                      ref_rel_req,
  input cell_count_t [NUM_CHANNELS-1:0]    adm_regs_inflight,
  input cell_count_t                       rel_adm_pending,
  input reg_req_t                          mgmt_bm_req,
  input reg_rsp_t                          bm_mgmt_rsp
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Ownership shadow
  // ---------------------------------------------------------------------------
  // One bit a cell, set while the cell is off its free stack. A cell leaving
  // a stack must be free and a cell pushed must be taken.
  logic [NUM_CELLS-1:0] taken_q;
  logic                 shadow_error;
  cell_addr_t           error_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // The shadow is one bit a cell, wider than lint expects of a fill.
      /* verilator lint_off WIDTHCONCAT */
      taken_q      <= '0;
      /* verilator lint_on WIDTHCONCAT */
      shadow_error <= 1'b0;
      error_cell   <= '0;
    end else begin
      shadow_error <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (alloc_stack_pop[b]) begin
          cell_addr_t popped;
          popped = '{index: stack_alloc_index[b], bank: BANK_W'(b)};
          if (taken_q[popped]) begin
            shadow_error <= 1'b1;
            error_cell   <= popped;
          end
          taken_q[popped] <= 1'b1;
        end
      end
      if (rd_stack_push) begin
        if (!taken_q[rd_stack_cell]) begin
          shadow_error <= 1'b1;
          error_cell   <= rd_stack_cell;
        end
        taken_q[rd_stack_cell] <= 1'b0;
      end
      if (rel_stack_push[0]) begin
        if (!taken_q[rel_stack_cell0] || (rd_stack_push && (rd_stack_cell == rel_stack_cell0))) begin
          shadow_error <= 1'b1;
          error_cell   <= rel_stack_cell0;
        end
        taken_q[rel_stack_cell0] <= 1'b0;
      end
      if (rel_stack_push[1]) begin
        if (!taken_q[rel_stack_cell1] || rd_stack_push
            || (rel_stack_push[0] && (rel_stack_cell0 == rel_stack_cell1))) begin
          shadow_error <= 1'b1;
          error_cell   <= rel_stack_cell1;
        end
        taken_q[rel_stack_cell1] <= 1'b0;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_ownership :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_error)
  else $error("cell %0h allocated twice or freed while free", error_cell);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Cell accounting
  // ---------------------------------------------------------------------------
  // Every cell is free, pre-allocated, arriving, held by admitted copies or
  // waiting for release.
  logic [31:0] held_q;
  logic [31:0] free_sum;
  logic [31:0] inflight_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q
              + (bm_frer_frame_valid && !frer_bm_refund_valid ? 32'(bm_frer_frame.cells) : 32'd0)
              - (ref_rel_valid ? 32'(ref_rel_req.cells) : 32'd0)
              - 32'(rd_stack_push);
    end
  end

  always_comb begin
    free_sum     = '0;
    inflight_sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_sum = free_sum + 32'(stack_free_count[b]);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      inflight_sum = inflight_sum + 32'(adm_regs_inflight[c]);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_init_done |-> free_sum + NUM_CHANNELS + inflight_sum + held_q + 32'(rel_adm_pending)
                     == NUM_CELLS)
  else $error("cell accounting broken: free %0d in flight %0d held %0d release %0d",
              free_sum, inflight_sum, held_q, rel_adm_pending);

  // The allocation bank was the freest one cycle earlier, when it could
  // have lost a cell and another bank gained two.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_balance
    for (genvar j = 0; j < NUM_BANKS; j++) begin : g_other
      if (j != b) begin : g_pair
        a_bank_balance :
        assert property (@(posedge clk) disable iff (!rst_n)
          alloc_stack_pop[b] && stack_alloc_ready[j] && $past(stack_alloc_ready[j])
          |-> 32'(stack_free_count[b]) + 3 >= 32'(stack_free_count[j]))
        else $error("bank %0d allocated with %0d free while bank %0d has %0d", b,
                    stack_free_count[b], j, stack_free_count[j]);
      end
    end
  end

  a_reg_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_mgmt_rsp.ready |=> !bm_mgmt_rsp.ready)
  else $error("register request answered twice");

  a_reg_answer_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    mgmt_bm_req.valid && !bm_mgmt_rsp.ready |=> bm_mgmt_rsp.ready)
  else $error("register request not answered in the next cycle");

  a_no_write_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_bm_wr_valid |-> bm_init_done);

  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_ram_valid_s1 && rd_ram_valid |-> write_ram_cell_s1.bank != rd_ram_cell.bank)
  else $error("read and write met on one data bank");

  a_record_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    psfp_bm_rec_valid && !psfp_bm_rec.drop |-> psfp_bm_rec.cells == cells_of(psfp_bm_rec.length))
  else $error("record cell count does not match its length");

  a_record_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    psfp_bm_rec_valid && !psfp_bm_rec.drop |-> psfp_bm_rec.cells != '0);

  a_kept_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_rel_valid && !adm_rel_release |-> adm_rel_req.cells != '0);

  a_refund_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    frer_bm_refund_valid |-> bm_frer_frame_valid)
  else $error("refund without a frame on bm_frer_frame");

  a_refund_names_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    frer_bm_refund_valid |-> frer_bm_refund == bm_frer_frame)
  else $error("refund record differs from the frame on bm_frer_frame");
  /* verilator lint_on SYNCASYNCNET */

endmodule
