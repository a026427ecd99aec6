// =============================================================================
// arn_psfp_pkg.sv : stream gate and flow meter types
// =============================================================================

package arn_psfp_pkg;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Stream gates
  // ---------------------------------------------------------------------------
  localparam int POOL_ENTRIES     = 1024;
  localparam int POOL_W           = $clog2(POOL_ENTRIES);
  localparam int POOL_LEN_W       = POOL_W + 1;
  localparam int INTERVAL_W       = 30;
  localparam int MIN_INTERVAL_NS  = 1000;
  localparam int NS_PER_SEC       = 1_000_000_000;
  localparam int GATE_WORDS       = NUM_STREAM_GATES / 32;
  localparam int SEARCH_MARGIN_NS = 1024;                   // search point ahead of the time

  typedef logic [POOL_W-1:0]     pool_index_t;
  typedef logic [POOL_LEN_W-1:0] pool_len_t;
  typedef logic [INTERVAL_W-1:0] interval_t;

  typedef struct packed {
    logic       open;
    logic       ipv_valid;
    logic [2:0] ipv;
  } gate_state_t;

  localparam gate_state_t GATE_OPEN   = '{open: 1'b1, ipv_valid: 1'b0, ipv: 3'd0};
  localparam gate_state_t GATE_CLOSED = '{open: 1'b0, ipv_valid: 1'b0, ipv: 3'd0};
  localparam timestamp_t  TIME_NEVER = '{sec: '1, ns: '0};

  typedef struct packed {
    gate_state_t state;
    interval_t   interval;
  } pool_entry_t;

  // What a gate query sees
  typedef struct packed {
    gate_state_t older;
    gate_state_t prev;
    gate_state_t cur;
    gate_state_t next;
    timestamp_t  t_older;                                   // start of older, earlier stamps are stale
    timestamp_t  t_prev;
    timestamp_t  t_cur;
    timestamp_t  t_next;
    logic        change_next;                               // next starts a committed change
    interval_t   ext;                                       // extension of the running list
  } gate_view_t;

  // Operational schedule, kept by the gate engine
  typedef struct packed {
    gate_view_t  view;
    pool_index_t next_index;
    interval_t   next_interval;
    timestamp_t  cycle_end;                                 // end of the cycle holding next
    logic        hold;                                      // list of length 0, no further change
    pool_index_t base;
    pool_index_t last;
    interval_t   cycle_time;
  } gate_oper_t;

  // Administrative configuration, as written through the gate window
  typedef struct packed {
    gate_state_t state;
    pool_index_t base;
    pool_len_t   length;
    interval_t   cycle_time;
    interval_t   cycle_ext;
    timestamp_t  base_time;
  } gate_admin_t;

  // A committed change, waiting for its change time
  typedef struct packed {
    timestamp_t  change_time;
    timestamp_t  ext_time;                                  // change time less the extension
    gate_state_t state;
    logic        hold;
    pool_index_t base;
    pool_index_t last;
    interval_t   cycle_time;
    interval_t   cycle_ext;
  } gate_pending_t;

  typedef enum logic [1:0] {
    GATE_CMD_NONE   = 2'd0,
    GATE_CMD_READ   = 2'd1,
    GATE_CMD_WRITE  = 2'd2,
    GATE_CMD_COMMIT = 2'd3
  } gate_cmd_t;

  // ---------------------------------------------------------------------------
  // Flow meters
  // ---------------------------------------------------------------------------
  localparam int METER_WORDS = NUM_METERS / 32;
  localparam int RATE_W      = 32;                          // 2^-24 byte per cycle
  localparam int BURST_W     = 24;                          // bytes
  localparam int TOKEN_FRAC  = 16;
  localparam int TOKEN_W     = BURST_W + TOKEN_FRAC;        // 2^-16 byte
  localparam int MTIME_W     = 40;
  localparam int ELAPSED_W   = 26;

  typedef logic [RATE_W-1:0]  rate_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [MTIME_W-1:0] meter_time_t;

  typedef struct packed {
    rate_t  cir;
    burst_t cbs;
    rate_t  eir;
    burst_t ebs;
    logic   coupling;
    logic   color_aware;
    logic   drop_yellow;
    logic   mark_red_enable;
  } meter_cfg_t;

  typedef struct packed {
    token_t      committed;
    token_t      excess;
    meter_time_t last;
  } meter_state_t;

  // ---------------------------------------------------------------------------
  // Time arithmetic
  // ---------------------------------------------------------------------------
  // Timestamps compare as {sec, ns} because ns stays below 10^9.
  function automatic logic time_before(timestamp_t a, timestamp_t b);
    return {a.sec, a.ns} < {b.sec, b.ns};
  endfunction

endpackage
