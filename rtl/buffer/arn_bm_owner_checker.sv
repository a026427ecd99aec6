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
  input cell_count_t [NUM_CHANNELS-1:0]    adm_regs_inflight,
  input logic                              rd_ram_valid,
  input cell_addr_t                        rd_ram_cell,
  input logic                              rd_ref_valid,
  input done_op_t                          rd_ref_op,
  input logic                              rd_rel_push_next,
  input logic                              rd_stack_push,
  input cell_addr_t                        rd_stack_cell,
  input logic                              ref_rel_valid,
  input release_req_t                      ref_rel_req,
  input cell_count_t                       rel_adm_pending,
  input logic [1:0]                        rel_stack_push,
  input cell_addr_t                        rel_stack_cell0,
  input cell_addr_t                        rel_stack_cell1
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  // taken: off the free stacks. written: holds a stored word. decided: its
  // frame has left admission. refs: references still to leave, one for the
  // channel until the frame is decided, then one for each admitted copy.
  // Frames are numbered at completion, because the head of a sole copy is
  // freed and can head a new frame while later cells of the old one are
  // still read. frame_held counts the cells of a frame that a copy still
  // holds. A cell is dead when no reference is left to it, and a cell of a
  // multicast frame only when no cell of the frame is held. Dead cells must
  // be owed to the stacks by the release engine, a refcount decision or the
  // reader's free stage.
  //
  // The events of a cycle are applied in order with blocking updates,
  // because a read and a discard can meet on one cell. The shadow is read
  // only by the assertions, so the blocking updates are waived for lint.
  bit          taken      [NUM_CELLS];
  bit          written    [NUM_CELLS];
  bit          decided    [NUM_CELLS];
  bit          multicast  [NUM_CELLS];
  bit          dead       [NUM_CELLS];
  int unsigned refs       [NUM_CELLS];
  cell_addr_t  link       [NUM_CELLS];
  int unsigned frame_of   [NUM_CELLS];
  int unsigned frame_held [int unsigned];
  cell_addr_t  frame_head [int unsigned];
  int unsigned frame_cells [int unsigned];
  int unsigned frame_count;
  int          taken_count;
  int          unwritten_count;
  int          channel_count;
  int          dead_count;
  int          held_count;
  int          copies_out;
  int          owed_deciding;

  logic        place_error;
  logic        early_free;
  logic        early_release;
  logic        underflow;
  logic        write_error;
  logic        owe_error;
  logic        channel_error;
  logic        drain_error;
  cell_addr_t  error_cell;
  int          owed;
  int          inflight_sum;

  /* verilator lint_off BLKSEQ */

  function automatic int unsigned held_cells(cell_addr_t head);
    if (!taken[head] || !decided[head] || !frame_held.exists(frame_of[head])) begin
      return 0;
    end
    return frame_held[frame_of[head]];
  endfunction

  function automatic void mark_dead(cell_addr_t head, int cells);
    cell_addr_t addr;
    addr = head;
    for (int k = 0; k < WALK_MAX; k++) begin
      if (k < cells) begin
        dead[addr] = 1'b1;
        addr       = link[addr];
      end
    end
    dead_count = dead_count + cells;
  endfunction

  function automatic void free_cell(cell_addr_t addr);
    if (!taken[addr]) begin
      place_error = 1'b1;
      error_cell  = addr;
    end else if (!dead[addr]) begin
      early_free = 1'b1;
      error_cell = addr;
    end else begin
      dead_count = dead_count - 1;
    end
    taken[addr]   = 1'b0;
    dead[addr]    = 1'b0;
    written[addr] = 1'b0;
    decided[addr] = 1'b0;
    taken_count   = taken_count - 1;
  endfunction

  // A copy leaves a cell. The last reference makes the cell dead, or for a
  // multicast frame every cell of the frame once none is held.
  function automatic void leave(cell_addr_t addr);
    int unsigned frame;
    if (!taken[addr] || !decided[addr] || refs[addr] == 0) begin
      underflow  = 1'b1;
      error_cell = addr;
    end else begin
      frame      = frame_of[addr];
      refs[addr] = refs[addr] - 1;
      if (refs[addr] == 0) begin
        held_count        = held_count - 1;
        frame_held[frame] = frame_held[frame] - 1;
        if (!multicast[addr]) begin
          dead[addr] = 1'b1;
          dead_count = dead_count + 1;
        end else if (frame_held[frame] == 0) begin
          mark_dead(frame_head[frame], int'(frame_cells[frame]));
        end
        if (frame_held[frame] == 0) begin
          frame_held.delete(frame);
          frame_head.delete(frame);
          frame_cells.delete(frame);
        end
      end
    end
  endfunction

  function automatic void leave_frame(cell_addr_t head, cell_count_t cells);
    cell_addr_t addr;
    addr = head;
    for (int k = 0; k < WALK_MAX; k++) begin
      if (k < int'(cells)) begin
        leave(addr);
        addr = link[addr];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < NUM_CELLS; x++) begin
        taken[x]      = 1'b0;
        written[x]    = 1'b0;
        decided[x]    = 1'b0;
        multicast[x]  = 1'b0;
        dead[x]       = 1'b0;
        refs[x]       = 0;
        frame_of[x]   = 0;
      end
      frame_held.delete();
      frame_head.delete();
      frame_cells.delete();
      frame_count     = 0;
      taken_count     = 0;
      unwritten_count = 0;
      channel_count   = 0;
      dead_count      = 0;
      held_count      = 0;
      copies_out      = 0;
      owed_deciding   = 0;
      owed            = 0;
      inflight_sum    = 0;
      place_error     = 1'b0;
      early_free      = 1'b0;
      early_release   = 1'b0;
      underflow       = 1'b0;
      write_error     = 1'b0;
      owe_error       = 1'b0;
      channel_error   = 1'b0;
      drain_error     = 1'b0;
      error_cell      = '0;
    end else begin
      int op_cells;

      place_error   = 1'b0;
      early_free    = 1'b0;
      early_release = 1'b0;
      underflow     = 1'b0;
      write_error   = 1'b0;
      owe_error     = 1'b0;
      channel_error = 1'b0;
      drain_error   = 1'b0;

      // A discard leaves every cell of its copy. The reader decided it a
      // cycle before it reports it, so it is applied ahead of the checks.
      if (rd_ref_valid && rd_ref_op.discard) begin
        leave_frame(rd_ref_op.head, rd_ref_op.cells);
      end

      // dead cells and the cells owed to the stacks
      op_cells = 0;
      if (rd_ref_valid && (rd_ref_op.multicast || rd_ref_op.discard)
          && (held_cells(rd_ref_op.head) == 0)) begin
        op_cells = int'(rd_ref_op.cells);
      end
      owed = int'(rel_adm_pending) + owed_deciding + op_cells
           + int'(rd_rel_push_next) + int'(rd_stack_push);
      if (bm_init_done && (dead_count != owed)) begin
        owe_error = 1'b1;
      end
      if (ref_rel_valid && (held_cells(ref_rel_req.head) != 0)) begin
        early_release = 1'b1;
        error_cell    = ref_rel_req.head;
      end
      owed_deciding = owed_deciding + op_cells - (ref_rel_valid ? int'(ref_rel_req.cells) : 0);

      // every copy admitted leaves once, read or discarded, and with none
      // left no frame holds a cell
      if (rd_ref_valid) begin
        copies_out = copies_out - 1;
      end
      if ((copies_out < 0) || ((copies_out == 0) && (held_count != 0))) begin
        drain_error = 1'b1;
      end

      // cells held by the channels: pre-allocated and being written, or
      // written and counted in flight by admission
      inflight_sum = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        inflight_sum = inflight_sum + int'(adm_regs_inflight[c]);
      end
      if (bm_init_done
          && ((unwritten_count != NUM_CHANNELS + int'(write_ram_valid_s1))
              || (inflight_sum != channel_count + int'(write_ram_valid_s1)))) begin
        channel_error = 1'b1;
      end

      // frees, on the state at the start of the cycle
      if (rd_stack_push) free_cell(rd_stack_cell);
      if (rel_stack_push[0]) free_cell(rel_stack_cell0);
      if (rel_stack_push[1]) begin
        if (rd_stack_push) begin
          place_error = 1'b1;
          error_cell  = rel_stack_cell1;
        end
        free_cell(rel_stack_cell1);
      end

      // allocation
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (alloc_stack_pop[b]) begin
          cell_addr_t popped;
          popped = '{index: stack_alloc_index[b], bank: BANK_W'(b)};
          if (taken[popped]) begin
            place_error = 1'b1;
            error_cell  = popped;
          end
          taken[popped]   = 1'b1;
          written[popped] = 1'b0;
          decided[popped] = 1'b0;
          dead[popped]    = 1'b0;
          refs[popped]    = 1;
          taken_count     = taken_count + 1;
          unwritten_count = unwritten_count + 1;
        end
      end

      // writes land on a cell that only the channel holds
      if (write_ram_valid_s1) begin
        if (!taken[write_ram_cell_s1] || written[write_ram_cell_s1]
            || refs[write_ram_cell_s1] != 1) begin
          write_error = 1'b1;
          error_cell  = write_ram_cell_s1;
        end
        written[write_ram_cell_s1] = 1'b1;
        link[write_ram_cell_s1]    = write_ram_next_s1;
        unwritten_count            = unwritten_count - 1;
        channel_count              = channel_count + 1;
      end

      // completion: the channel's reference becomes one per admitted copy
      if (adm_rel_valid && (adm_rel_req.cells != '0)) begin
        cell_addr_t  head;
        cell_addr_t  addr;
        int unsigned copies;
        bit          shared;
        head   = adm_rel_req.head;
        addr   = head;
        copies = adm_rel_release ? 0 : $countones(bm_frer_frame.admit_mask);
        shared = $countones(bm_frer_frame.admit_mask) > 1;
        frame_count = frame_count + 1;
        copies_out  = copies_out + int'(copies);
        held_count  = held_count + ((copies == 0) ? 0 : int'(adm_rel_req.cells));
        if (copies != 0) begin
          frame_held[frame_count]  = int'(adm_rel_req.cells);
          frame_head[frame_count]  = head;
          frame_cells[frame_count] = int'(adm_rel_req.cells);
        end
        for (int k = 0; k < WALK_MAX; k++) begin
          if (k < int'(adm_rel_req.cells)) begin
            if (!taken[addr] || !written[addr] || decided[addr] || refs[addr] != 1) begin
              write_error = 1'b1;
              error_cell  = addr;
            end
            decided[addr]   = 1'b1;
            multicast[addr] = shared;
            frame_of[addr]  = frame_count;
            refs[addr]      = copies;
            channel_count   = channel_count - 1;
            addr            = link[addr];
          end
        end
        if (copies == 0) begin
          mark_dead(head, int'(adm_rel_req.cells));
        end
      end

      // a copy leaves a cell when it reads it
      if (rd_ram_valid) leave(rd_ram_cell);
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

  a_release_after_last_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !early_release)
  else $error("frame %0h released with %0d cells still held", error_cell,
              held_cells(error_cell));

  a_reference_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !underflow)
  else $error("cell %0h read or discarded with no reference left", error_cell);

  a_write_own_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !write_error)
  else $error("cell %0h written or completed while not held by its channel alone", error_cell);

  a_dead_cells_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !owe_error)
  else $error("%0d cells without a reference, %0d owed to the free stacks", dead_count, owed);

  a_copies_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !drain_error)
  else $error("%0d copies out while frames hold %0d cells", copies_out, held_count);

  a_channel_cells :
  assert property (@(posedge clk) disable iff (!rst_n) !channel_error)
  else $error("channels hold %0d unwritten and %0d written cells, %0d counted in flight",
              unwritten_count, channel_count, inflight_sum);
  /* verilator lint_on SYNCASYNCNET */

endmodule
