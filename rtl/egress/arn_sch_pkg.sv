// =============================================================================
// arn_sch_pkg.sv : egress scheduler local types and sizes
// =============================================================================

package arn_sch_pkg;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and fixed point
  // ---------------------------------------------------------------------------
  localparam int FRAC_W      = 16;                             // fraction bits of rates and credit
  localparam int OWED_W      = 16 + FRAC_W;                    // line bytes owed
  localparam int RATE_W      = 8 + FRAC_W;                     // line bytes per cycle
  localparam int SLOPE_W     = 32;                             // idleSlope, bits per cycle
  localparam int CREDIT_W    = 24 + FRAC_W;                    // signed credit, bits
  localparam int QUANTUM_W   = 20;
  localparam int DEFICIT_W   = QUANTUM_W + 1;
  localparam int OPEN_W      = 24;                             // gate open time, bytes
  localparam int WIRE_W      = LEN_W + 1;
  localparam int JOB_LIMIT   = 2;
  localparam int SETTLE      = 3;                              // cycles until a new head shows
  localparam int TX_OVERHEAD = 24;                             // FCS, preamble and gap
  localparam int EDIT_GROWTH = 10;                             // VLAN tag and R-tag added

  // ---------------------------------------------------------------------------
  // Register reset values
  // ---------------------------------------------------------------------------
  localparam logic [RATE_W-1:0]    LINE_RATE_RESET = 24'h02C71C;   // 2.7778 bytes a cycle
  localparam logic [15:0]          LEAD_RESET      = 16'd192;
  localparam logic [7:0]           OVERHEAD_RESET  = 8'(TX_OVERHEAD);
  localparam logic [QUANTUM_W-1:0] QUANTUM_RESET   = 20'd9216;
  // The longest edited frame, so nothing is discarded at reset
  localparam frame_len_t           MAX_SDU_RESET   = frame_len_t'(MAX_FRAME_BYTES - 4 + EDIT_GROWTH);

  typedef enum logic [1:0] {
    MODE_STRICT   = 2'd0,
    MODE_CBS      = 2'd1,
    MODE_BEST     = 2'd2,
    MODE_RESERVED = 2'd3                                       // served as strict
  } class_mode_t;

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic [DEFICIT_W-1:0]       deficit_t;
  typedef logic [OPEN_W-1:0]          open_bytes_t;

  // ---------------------------------------------------------------------------
  // Configuration seen by the selection
  // ---------------------------------------------------------------------------
  typedef struct packed {
    class_mode_t [NUM_CLASSES-1:0]                mode;
    class_mask_t                                  pmac_mask;
    logic        [RATE_W-1:0]                     line_rate;
    logic        [15:0]                           lead;
    logic        [15:0]                           guard_band;
    logic        [7:0]                            overhead;
    logic        [NUM_CLASSES-1:0][QUANTUM_W-1:0] quantum;
    logic        [NUM_CLASSES-1:0][SLOPE_W-1:0]   idle_slope;
    frame_len_t  [NUM_CLASSES-1:0]                max_sdu;
  } sch_config_t;

endpackage
