// =============================================================================
// arn_bm_owner_checker.sv : shadow owner and references of every cell
// =============================================================================

module arn_bm_owner_checker
  import arn_pkg::*;
  import arn_bm_pkg::*;
#(
  parameter int WALK_MAX = (NUM_CELLS < MAX_FRAME_CELLS) ? NUM_CELLS : MAX_FRAME_CELLS
) (
  // Checkers take whole records and look at a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                              clk,
  input logic                              rst_n,
  input logic                              bm_init_done,
  input logic [NUM_BANKS-1:0]              alloc_stack_pop,
  input logic [NUM_BANKS-1:0][BANK_AW-1:0] stack_alloc_index,
  input cell_count_t [NUM_BANKS-1:0]       stack_free_count,
  input logic                              write_ram_valid_s1,
  input cell_addr_t                        write_ram_cell_s1,
  input cell_addr_t                        write_ram_next_s1,
  input logic                              adm_rel_valid,
  input logic                              adm_rel_release,
  input release_req_t                      adm_rel_req,
  input frame_record_t                     bm_frer_frame,
  input logic                              rd_ram_valid,
  input cell_addr_t                        rd_ram_cell,
  input logic                              rd_ref_valid,
  input done_op_t                          rd_ref_op,
  input logic                              rd_stack_push,
  input cell_addr_t                        rd_stack_cell,
  input logic [1:0]                        rel_stack_push,
  input cell_addr_t                        rel_stack_cell0,
  input cell_addr_t                        rel_stack_cell1
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  // taken: off the free stacks. refs: references still to leave, one for the
  // channel while the cell waits or its frame arrives, then one for each
  // admitted copy. link: the next pointer written with the cell. The events
  // of a cycle are applied in order with blocking updates, because a read
  // and a discard can meet on one cell. The shadow is read only by the
  // assertions, so the blocking updates are waived for lint.
  bit          taken [NUM_CELLS];
  int unsigned refs  [NUM_CELLS];
  cell_addr_t  link  [NUM_CELLS];
  int          taken_count;

  logic        place_error;
  logic        early_free;
  logic        underflow;
  logic        write_error;
  cell_addr_t  error_cell;

  /* verilator lint_off BLKSEQ */

  // Frees first, since they act on the state at the start of the cycle
  function automatic void free_cell(cell_addr_t addr);
    if (!taken[addr]) begin
      place_error = 1'b1;
      error_cell  = addr;
    end
    if (refs[addr] != 0) begin
      early_free = 1'b1;
      error_cell = addr;
    end
    taken[addr] = 1'b0;
    taken_count = taken_count - 1;
  endfunction

  function automatic void leave(cell_addr_t addr);
    if (!taken[addr] || refs[addr] == 0) begin
      underflow  = 1'b1;
      error_cell = addr;
    end else begin
      refs[addr] = refs[addr] - 1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < NUM_CELLS; x++) begin
        taken[x] = 1'b0;
        refs[x]  = 0;
      end
      taken_count = 0;
      place_error = 1'b0;
      early_free  = 1'b0;
      underflow   = 1'b0;
      write_error = 1'b0;
      error_cell  = '0;
    end else begin
      place_error = 1'b0;
      early_free  = 1'b0;
      underflow   = 1'b0;
      write_error = 1'b0;

      // frees
      if (rd_stack_push) free_cell(rd_stack_cell);
      if (rel_stack_push[0]) free_cell(rel_stack_cell0);
      if (rel_stack_push[1]) free_cell(rel_stack_cell1);

      // allocation
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (alloc_stack_pop[b]) begin
          cell_addr_t popped;
          popped = '{index: stack_alloc_index[b], bank: BANK_W'(b)};
          if (taken[popped]) begin
            place_error = 1'b1;
            error_cell  = popped;
          end
          taken[popped] = 1'b1;
          refs[popped]  = 1;
          taken_count   = taken_count + 1;
        end
      end

      // writes land on a cell that only the channel holds
      if (write_ram_valid_s1) begin
        if (!taken[write_ram_cell_s1] || refs[write_ram_cell_s1] != 1) begin
          write_error = 1'b1;
          error_cell  = write_ram_cell_s1;
        end
        link[write_ram_cell_s1] = write_ram_next_s1;
      end

      // completion: the channel's reference becomes one per admitted copy
      if (adm_rel_valid) begin
        cell_addr_t  addr;
        int unsigned copies;
        addr   = adm_rel_req.head;
        copies = adm_rel_release ? 0 : $countones(bm_frer_frame.admit_mask);
        for (int k = 0; k < WALK_MAX; k++) begin
          if (k < int'(adm_rel_req.cells)) begin
            if (!taken[addr] || refs[addr] != 1) begin
              write_error = 1'b1;
              error_cell  = addr;
            end
            refs[addr] = copies;
            addr       = link[addr];
          end
        end
      end

      // a copy leaves a cell when it reads it, or every cell when discarded
      if (rd_ram_valid) leave(rd_ram_cell);
      if (rd_ref_valid && rd_ref_op.discard) begin
        cell_addr_t addr;
        addr = rd_ref_op.head;
        for (int k = 0; k < WALK_MAX; k++) begin
          if (k < int'(rd_ref_op.cells)) begin
            leave(addr);
            addr = link[addr];
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  logic [31:0] free_sum;

  always_comb begin
    free_sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_sum = free_sum + 32'(stack_free_count[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  a_cell_one_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    !place_error && (!bm_init_done || (free_sum + 32'(taken_count) == 32'(NUM_CELLS))))
  else $error("cell %0h on a free stack and taken, or neither (%0d free, %0d taken)",
              error_cell, free_sum, taken_count);

  a_free_after_last_reference :
  assert property (@(posedge clk) disable iff (!rst_n) !early_free)
  else $error("cell %0h freed with %0d references left", error_cell, refs[error_cell]);

  a_reference_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !underflow)
  else $error("cell %0h read or discarded with no reference left", error_cell);

  a_write_own_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !write_error)
  else $error("cell %0h written or completed while not held by its channel alone", error_cell);
  /* verilator lint_on SYNCASYNCNET */

endmodule
