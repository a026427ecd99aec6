// =============================================================================
// arn_ref_buffer_pkg.sv : queue admission and reservation model
// =============================================================================

package arn_ref_buffer_pkg;
  import arn_pkg::NUM_CELLS;
  import arn_pkg::NUM_CHANNELS;
  import arn_pkg::NUM_QUEUES;
  import arn_pkg::NUM_DESC;

  // Cells of a frame of the given wire length, FCS included
  function automatic int frame_cells(int wire_bytes);
    return (wire_bytes - 4 + 31) / 32;
  endfunction

  // Wire length of a frame of exactly the given number of cells
  function automatic int wire_bytes_of(int cells);
    int bytes = 32 * cells + 4;
    if (bytes > 9216) bytes = 9216;
    if (bytes < 64) bytes = 64;
    return bytes;
  endfunction

  typedef enum int {
    REFUSE_NONE,
    REFUSE_CELLS_RESERVED,
    REFUSE_CELLS_THRESHOLD,
    REFUSE_CELLS_POOL,
    REFUSE_DESC_RESERVED,
    REFUSE_DESC_THRESHOLD,
    REFUSE_DESC_POOL
  } refusal_e;

  // ---------------------------------------------------------------------------
  // Copy admission with the buffer quiet
  // ---------------------------------------------------------------------------
  // Every decision is taken with no frame in flight and nothing waiting for
  // release, so the registered free space equals its defining sum and no
  // hold-back applies.
  class arn_ref_admission;
    int     cell_reserve[NUM_QUEUES];
    int     desc_reserve[NUM_QUEUES];
    int     allowance[NUM_CHANNELS];
    int     threshold_shift;

    longint reserved_used[NUM_QUEUES];
    longint shared_used[NUM_QUEUES];
    longint desc_reserved_used[NUM_QUEUES];
    longint desc_shared_used[NUM_QUEUES];
    longint held_cells;

    // Copies refused per queue, and the test that refused the last one
    longint   refused[NUM_QUEUES];
    refusal_e last_refusal;

    function new();
      foreach (cell_reserve[q]) begin
        cell_reserve[q] = 16;
        desc_reserve[q] = 4;
      end
      foreach (allowance[c]) allowance[c] = 288;
    endfunction

    function longint shared_pool();
      longint pool = NUM_CELLS - NUM_CHANNELS;
      foreach (allowance[c]) pool -= allowance[c];
      foreach (cell_reserve[q]) pool -= cell_reserve[q];
      return pool;
    endfunction

    function longint desc_pool();
      longint pool = NUM_DESC;
      foreach (desc_reserve[q]) pool -= desc_reserve[q];
      return pool;
    endfunction

    function longint shared_total();
      longint total = 0;
      foreach (shared_used[q]) total += shared_used[q];
      return total;
    endfunction

    function longint desc_shared_total();
      longint total = 0;
      foreach (desc_shared_used[q]) total += desc_shared_used[q];
      return total;
    endfunction

    function longint free_cells();
      return NUM_CELLS - NUM_CHANNELS - held_cells;
    endfunction

    // Signed shift of a free space, zero when it is not positive
    function longint threshold(longint space);
      if (space <= 0) return 0;
      if (threshold_shift >= 0) return space <<< threshold_shift;
      return space >>> (-threshold_shift);
    endfunction

    // Decides every copy of one frame of the given cells. Returns the mask
    // of admitted queues among those given.
    function bit [NUM_QUEUES-1:0] admit(int queues[$], int cells);
      bit [NUM_QUEUES-1:0] admitted = '0;
      longint              space;
      longint              desc_space;
      int                  copies;
      copies       = queues.size();
      space        = shared_pool() - shared_total() - 2;
      desc_space   = desc_pool() - desc_shared_total();
      last_refusal = REFUSE_NONE;
      foreach (queues[i]) begin
        int     q    = queues[i];
        longint room = cell_reserve[q] - reserved_used[q];
        longint to_reserve;
        longint to_shared;
        bit     cells_pass;
        bit     desc_pass;
        if (room < 0) room = 0;
        to_reserve = cells < room ? cells : room;
        to_shared  = cells - to_reserve;
        cells_pass = to_shared == 0 ||
                     (shared_used[q] < threshold(space) && longint'(cells) * copies <= space);
        desc_pass  = desc_reserved_used[q] < desc_reserve[q] ||
                     (desc_shared_used[q] < threshold(desc_space) && copies <= desc_space);
        if (!cells_pass || !desc_pass) begin
          refused[q]++;
          if (!cells_pass) begin
            if (longint'(cells) * copies > space && space <= 0 && to_reserve > 0)
              last_refusal = REFUSE_CELLS_RESERVED;
            else if (longint'(cells) * copies > space) last_refusal = REFUSE_CELLS_POOL;
            else last_refusal = REFUSE_CELLS_THRESHOLD;
          end else begin
            if (desc_space <= 0) last_refusal = REFUSE_DESC_RESERVED;
            else if (copies > desc_space) last_refusal = REFUSE_DESC_POOL;
            else last_refusal = REFUSE_DESC_THRESHOLD;
          end
          continue;
        end
        admitted[q]            = 1'b1;
        reserved_used[q]      += to_reserve;
        shared_used[q]        += to_shared;
        if (desc_reserved_used[q] < desc_reserve[q]) desc_reserved_used[q]++;
        else desc_shared_used[q]++;
      end
      if (admitted != '0) held_cells += cells;
      return admitted;
    endfunction

    // One copy leaves its queue: shared charge first, then the reservation
    function void leave(int q, int cells, bit last_copy = 1);
      longint from_shared = cells < shared_used[q] ? cells : shared_used[q];
      shared_used[q]   -= from_shared;
      reserved_used[q] -= cells - from_shared;
      if (desc_shared_used[q] > 0) desc_shared_used[q]--;
      else desc_reserved_used[q]--;
      if (last_copy) held_cells -= cells;
    endfunction
  endclass

endpackage
