// =============================================================================
// arn_edit_pkg.sv : egress editor internal types
// =============================================================================

package arn_edit_pkg;

  import arn_pkg::*;

  // An edited start word holds up to ten inserted bytes beyond one word
  localparam int CHUNK_BYTES = WORD_BYTES + 10;
  localparam int CHUNK_W     = 8 * CHUNK_BYTES;
  localparam int COUNT_W     = $clog2(CHUNK_BYTES + 1);
  localparam int PAD_BYTES   = MIN_FRAME_BYTES - 4;

  typedef struct packed {
    chan_t              channel;
    logic               start;
    logic               last;
    logic [COUNT_W-1:0] count;
    tclass_t            tclass;
    logic               ts_request;
    logic [7:0]         ts_tag;
    logic [CHUNK_W-1:0] data;
  } edit_chunk_t;

endpackage
