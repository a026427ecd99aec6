// =============================================================================
// arn_bm_pkg.sv : buffer manager local types and sizes
// =============================================================================

package arn_bm_pkg;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int STACK_CACHE_DEPTH = 16;
  localparam int STACK_FILL_LEVEL  = 4;
  localparam int STACK_SPILL_LEVEL = 12;
  localparam int RELEASE_SLOTS     = 8;
  localparam int SEGMENT_SLOTS     = RELEASE_SLOTS - 2;        // slots open to channel segments
  localparam int RELEASE_A_DEPTH   = 32;                       // closed segments
  localparam int RELEASE_B_DEPTH   = 8;                        // reader releases
  localparam int JOB_FIFO_DEPTH    = 2;
  localparam int CPU_SHARE         = 32;                       // reader cycles per CPU read
  localparam int LINE_URGENT_WORDS = 4;                        // below this a frame at the pins leads
  localparam int LINE_LOW_WORDS    = 8;                        // words held by a short channel
  localparam int ALLOC_MARGIN      = 2;                        // cells kept out of the shared pool
  localparam int COPY_W            = $clog2(NUM_DEST + 1);
  localparam int DESC_CNT_W        = DESC_AW + 1;
  localparam int POOL_W            = CELL_CNT_W + 9;           // signed pool arithmetic
  localparam int DPOOL_W           = DESC_CNT_W + 9;
  localparam int SHIFT_W           = 4;
  localparam int TX_CNT_W          = 7;
  localparam int LIMIT_W           = 4;                        // frame port limit
  localparam int PORT_COUNT_W      = $clog2(NUM_PORTS + 1);
  localparam int EXPRESS_WAIT_BYTES = 512;                     // express a busy port sends in a wait
  localparam int WAIT_CHARGE_BYTES  = 58;                      // FCS, edit, preamble, gaps and cut

  // ---------------------------------------------------------------------------
  // Register reset values
  // ---------------------------------------------------------------------------
  localparam int CELL_RESERVE_RESET = 16;
  localparam int DESC_RESERVE_RESET = 4;
  localparam int ALLOWANCE_RESET    = MAX_FRAME_CELLS;
  localparam int SHIFT_RESET        = 0;
  localparam int FRAME_LIMIT_RESET  = 10;                      // ports read at 10 Gb/s
  localparam int FRAME_LIMIT_MAX    = 10;                      // larger writes store this

  localparam int POOL_RESET  = NUM_CELLS - NUM_CHANNELS - NUM_CHANNELS * ALLOWANCE_RESET
                               - NUM_QUEUES * CELL_RESERVE_RESET;
  localparam int DPOOL_RESET = NUM_DESC - NUM_QUEUES * DESC_RESERVE_RESET;

  // Reader service rank, highest first
  typedef enum logic [1:0] {
    RANK_FILL        = 2'd0,
    RANK_LINE_SHORT  = 2'd1,
    RANK_START       = 2'd2,
    RANK_LINE_URGENT = 2'd3
  } rank_t;

  typedef logic [QUEUE_W-1:0]     queue_t;
  typedef logic [DESC_CNT_W-1:0]  desc_count_t;
  typedef logic [COPY_W-1:0]      copy_count_t;
  typedef logic signed [POOL_W-1:0]  pool_t;
  typedef logic signed [DPOOL_W-1:0] dpool_t;

  // Chain handed to the release engine
  typedef struct packed {
    cell_addr_t  head;
    cell_count_t cells;
  } release_req_t;

  // Copy leaving the reader, resolved against the reference count
  typedef struct packed {
    cell_addr_t  head;
    cell_count_t cells;
    queue_t      egress_queue;
    logic        multicast;
    logic        discard;
  } done_op_t;

  // Charge returned to a queue
  typedef struct packed {
    queue_t      egress_queue;
    cell_count_t cells;
  } uncharge_t;

  // Reader job entry, with the word counts worked out on arrival
  typedef struct packed {
    egress_job_t job;
    queue_t      egress_queue;
    cell_count_t cells;
    logic        grows;
    logic        shrinks;
    logic        tail_slot;
  } reader_job_t;

  // Queue of an egress channel and class
  function automatic queue_t queue_of(chan_t channel, tclass_t tclass);
    port_t port;
    port = (channel == chan_t'(CPU_CHANNEL)) ? port_t'(CPU_PORT) : port_t'(channel >> 1);
    return queue_t'({port, tclass});
  endfunction

  // Cells of a frame of the given length
  function automatic cell_count_t cells_of(frame_len_t length);
    frame_len_t rounded;
    rounded = length + frame_len_t'(WORD_BYTES - 1);
    rounded = rounded >> $clog2(WORD_BYTES);
    return cell_count_t'(rounded);
  endfunction

endpackage
