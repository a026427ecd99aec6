// =============================================================================
// arn_pkg.sv : shared types, widths and build parameters
// =============================================================================

// Build configuration. Every packed type below depends on these, so a build
// sets them once for the whole design (for example +define+ARN_NUM_PORTS=12).
`ifndef ARN_NUM_PORTS
`define ARN_NUM_PORTS 8
`endif
`ifndef ARN_BUFFER_BYTES
`define ARN_BUFFER_BYTES 1048576
`endif
`ifndef ARN_NUM_STREAMS
`define ARN_NUM_STREAMS 1024
`endif
`ifndef ARN_NUM_RECOVERY
`define ARN_NUM_RECOVERY 256
`endif

// Every unit uses only part of the package.
/* verilator lint_off UNUSEDPARAM */
package arn_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  localparam int NUM_PORTS        = `ARN_NUM_PORTS;
  localparam int BUFFER_BYTES     = `ARN_BUFFER_BYTES;
  localparam int NUM_STREAMS      = `ARN_NUM_STREAMS;
  localparam int NUM_STREAM_GATES = 256;
  localparam int NUM_METERS       = 512;
  localparam int NUM_RECOVERY     = `ARN_NUM_RECOVERY;
  localparam int FDB_ENTRIES      = 16384;
  localparam int NUM_BANKS        = 4;

  // ---------------------------------------------------------------------------
  // Ports, channels and classes
  // ---------------------------------------------------------------------------
  localparam int NUM_DEST     = NUM_PORTS + 1;              // port mask width, CPU included
  localparam int CPU_PORT     = NUM_PORTS;
  localparam int PORT_W       = $clog2(NUM_DEST);
  localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1;          // express, preemptable, CPU
  localparam int CPU_CHANNEL  = 2 * NUM_PORTS;
  localparam int CHAN_W       = $clog2(NUM_CHANNELS);
  localparam int NUM_CLASSES  = 8;
  localparam int CLASS_W      = 3;
  localparam int NUM_QUEUES   = NUM_DEST * NUM_CLASSES;
  localparam int QUEUE_W      = $clog2(NUM_QUEUES);

  typedef logic [PORT_W-1:0]   port_t;
  typedef logic [NUM_DEST-1:0] port_mask_t;
  typedef logic [CHAN_W-1:0]   chan_t;
  typedef logic [CLASS_W-1:0]  tclass_t;
  typedef logic [7:0]          class_mask_t;

  // ---------------------------------------------------------------------------
  // Core path and frame lengths
  // ---------------------------------------------------------------------------
  localparam int WORD_BYTES      = 32;
  localparam int WORD_W          = 8 * WORD_BYTES;
  localparam int MIN_FRAME_BYTES = 64;                      // FCS included
  localparam int MAX_FRAME_BYTES = 9216;                    // FCS included
  localparam int LEN_W           = 14;
  localparam int MAX_FRAME_CELLS = (MAX_FRAME_BYTES + WORD_BYTES - 1) / WORD_BYTES;

  typedef logic [WORD_W-1:0] word_data_t;                   // byte i in bits 8i+7:8i
  typedef logic [5:0]        word_bytes_t;                  // 1 to 32 valid bytes
  typedef logic [LEN_W-1:0]  frame_len_t;                   // bytes, FCS excluded

  // preemptable frames ended, as reported by the MAC to the scheduler
  localparam int PMAC_ENDED_W = 4;
  typedef logic [PMAC_ENDED_W-1:0] pmac_ended_t;            // wraps

  // ---------------------------------------------------------------------------
  // Buffer geometry
  // ---------------------------------------------------------------------------
  localparam int CELL_BYTES = 32;
  localparam int NUM_CELLS  = BUFFER_BYTES / CELL_BYTES;
  localparam int CELL_AW    = $clog2(NUM_CELLS);
  localparam int BANK_W     = $clog2(NUM_BANKS);
  localparam int BANK_CELLS = NUM_CELLS / NUM_BANKS;
  localparam int BANK_AW    = CELL_AW - BANK_W;
  localparam int NUM_DESC   = BUFFER_BYTES / 64;
  localparam int DESC_AW    = $clog2(NUM_DESC);
  localparam int CELL_CNT_W = CELL_AW + 1;

  // The bank is the low field, so consecutive allocations spread naturally.
  typedef struct packed {
    logic [BANK_AW-1:0] index;
    logic [BANK_W-1:0]  bank;
  } cell_addr_t;

  typedef logic [DESC_AW-1:0]    desc_addr_t;
  typedef logic [CELL_CNT_W-1:0] cell_count_t;

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } ptp_time_t;

  // Frame timestamp, fraction dropped
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
  } timestamp_t;

  typedef logic [47:0] cycle_count_t;

  // ---------------------------------------------------------------------------
  // Receive channel word (MAC or CPU adapter to forwarding)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RX_OK       = 3'd0,
    RX_FCS      = 3'd1,
    RX_RUNT     = 3'd2,
    RX_OVERSIZE = 3'd3,
    RX_CODING   = 3'd4,                                     // error or control character
    RX_ABORT    = 3'd5,                                     // cut by a reset
    RX_FRAGMENT = 3'd6,                                     // reassembly error
    RX_OVERFLOW = 3'd7                                      // cut by a full receive FIFO
  } rx_error_t;

  // error is meaningful on the last word only
  typedef struct packed {
    logic        start;
    logic        last;
    word_bytes_t bytes;
    rx_error_t   error;
    word_data_t  data;
  } chan_word_t;

  // ---------------------------------------------------------------------------
  // CPU port sideband
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] tag;
    logic       ts_request;
    tclass_t    tclass;
    logic [3:0] port;
    logic       directed;
  } cpu_in_user_t;

  typedef enum logic [3:0] {
    TRAP_NONE     = 4'd0,                                   // forwarded to the CPU port by the FDB or flood
    TRAP_RESERVED = 4'd1,                                   // 01-80-C2-00-00-0x
    TRAP_PTP      = 4'd2,                                   // EtherType 0x88F7
    TRAP_LEARN    = 4'd3                                    // reserved for learning copies
  } trap_reason_t;

  typedef struct packed {
    logic [47:0]  sec;
    logic [31:0]  ns;
    trap_reason_t trap_reason;
    logic [3:0]   ingress_port;
  } cpu_out_user_t;

  // ---------------------------------------------------------------------------
  // Edit instructions (per copy)
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    VLAN_NONE    = 2'd0,                                    // untagged in, untagged out
    VLAN_ADD     = 2'd1,
    VLAN_STRIP   = 2'd2,
    VLAN_REWRITE = 2'd3                                     // VID and PCP replaced
  } vlan_action_t;

  typedef enum logic [1:0] {
    RTAG_KEEP   = 2'd0,
    RTAG_INSERT = 2'd1,
    RTAG_STRIP  = 2'd2
  } rtag_action_t;

  typedef struct packed {
    vlan_action_t vlan_action;
    logic [11:0]  vid;
    logic [2:0]   pcp;                                      // before the egress remap
    logic         dei;
    rtag_action_t rtag_action;
    logic [15:0]  rtag_seq;
    logic         ts_request;                               // CPU directed send
    logic [7:0]   ts_tag;
  } edit_t;

  // ---------------------------------------------------------------------------
  // Lookup result, held per channel until the last word
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    DROP_NONE       = 4'd0,
    DROP_RX_ERROR   = 4'd1,                                 // reason in rx_error
    DROP_VLAN       = 4'd2,                                 // ingress port not a member
    DROP_NO_DEST    = 4'd3,                                 // empty destination mask
    DROP_FILTER     = 4'd4,                                 // stream filter, gate or meter
    DROP_SDU        = 4'd5,
    DROP_DUPLICATE  = 4'd6,                                 // FRER elimination
    DROP_QUEUE_FULL = 4'd7                                  // every copy refused at admission
  } drop_reason_t;

  // ---------------------------------------------------------------------------
  // Stream identification, filtering and policing
  // ---------------------------------------------------------------------------
  localparam int STREAM_W    = $clog2(NUM_STREAMS);
  localparam int GATE_ID_W   = $clog2(NUM_STREAM_GATES);
  localparam int METER_ID_W  = $clog2(NUM_METERS);
  localparam int RECOVERY_W  = $clog2(NUM_RECOVERY);

  typedef logic [STREAM_W-1:0]   stream_handle_t;
  typedef logic [GATE_ID_W-1:0]  gate_id_t;
  typedef logic [METER_ID_W-1:0] meter_id_t;
  typedef logic [RECOVERY_W-1:0] recovery_id_t;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_t;

  // Stream gate query from the lookup pipeline, answered a fixed
  // STREAM_GATE_LATENCY cycles later
  localparam int STREAM_GATE_LATENCY = 2;

  typedef struct packed {
    logic       valid;
    gate_id_t   gate;
    timestamp_t timestamp;
  } gate_query_t;

  typedef struct packed {
    logic       open;
    logic       ipv_valid;
    logic [2:0] ipv;
  } gate_verdict_t;

  // Stream filtering and policing fields. Lookup fills the filter fields and
  // the gate verdict, the policing step fills color and sdu_fail.
  typedef struct packed {
    logic           stream_valid;
    stream_handle_t stream_handle;
    logic           gate_valid;
    gate_id_t       gate;
    logic           gate_open;
    logic [2:0]     ipv;                                    // internal priority
    logic           ipv_valid;
    logic           meter_valid;
    meter_id_t      meter;
    frame_len_t     max_sdu;                                // 0: no check
    logic           block_oversize;                         // StreamBlockedDueToOversizeFrameEnable
    color_t         color;
    logic           sdu_fail;
  } psfp_info_t;

  // Replication and elimination fields. Lookup fills the R-tag and the
  // stream filter's FRER fields, the FRER step fills seq_assigned and
  // duplicate.
  typedef struct packed {
    logic           rtag_present;
    logic [15:0]    rtag_seq;                               // received, or generated when seq_assigned
    logic           recovery_valid;
    recovery_id_t   recovery_id;
    logic           seqgen_valid;
    stream_handle_t seqgen_id;                              // one generator per stream filter
    logic           seq_assigned;
    port_mask_t     rtag_insert_mask;                       // egress ports that carry the R-tag
    logic           duplicate;
  } frer_info_t;

  typedef struct packed {
    port_mask_t   dest_mask;
    tclass_t      tclass;
    logic [2:0]   pcp;
    logic         dei;
    logic [11:0]  vid;
    logic         tagged_in;                                // arrived with an 802.1Q tag
    port_mask_t   untagged_mask;
    trap_reason_t trap_reason;
    drop_reason_t drop_reason;                              // none, VLAN or no destination
    psfp_info_t   psfp;
    frer_info_t   frer;
  } lookup_result_t;

  // ---------------------------------------------------------------------------
  // Frame FIFO of a copy, chosen at queue admission
  // ---------------------------------------------------------------------------
  localparam int NUM_COPY_FIFOS = 3;

  typedef enum logic [1:0] {
    COPY_BULK     = 2'd0,
    COPY_EXPRESS  = 2'd1,
    COPY_RESERVED = 2'd2
  } copy_fifo_t;

  // ---------------------------------------------------------------------------
  // Frame completion record, one per frame
  // ---------------------------------------------------------------------------
  typedef struct packed {
    chan_t          channel;
    port_t          ingress_port;
    cell_addr_t     head;
    frame_len_t     length;
    cell_count_t    cells;
    timestamp_t     timestamp;
    rx_error_t      rx_error;
    logic           drop;
    lookup_result_t lookup;
    logic           directed;                               // CPU send, lookup bypassed
    logic           ts_request;
    logic [7:0]     ts_tag;
    port_mask_t     admit_mask;                             // set by queue admission
    port_mask_t     reserved_mask;                          // admitted, reserved FIFO
    port_mask_t     express_mask;                           // admitted, express FIFO
  } frame_record_t;

  // ---------------------------------------------------------------------------
  // Descriptor and egress job
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cell_addr_t   head;
    frame_len_t   length;
    tclass_t      tclass;
    logic         multicast;                                // frame has more than one copy
    port_t        ingress_port;
    trap_reason_t trap_reason;
    edit_t        edit;
  } descriptor_t;

  typedef struct packed {
    chan_t       channel;
    logic        discard;                                   // free without reading
    descriptor_t desc;
  } egress_job_t;

  // Reader to editor, one cell a cycle
  typedef struct packed {
    chan_t       channel;
    logic        start;
    logic        last;
    word_bytes_t bytes;
    descriptor_t desc;                                      // valid on the start word
    word_data_t  data;
  } egress_word_t;

  // Editor to transmit FIFO
  typedef struct packed {
    logic        start;
    logic        last;
    word_bytes_t bytes;
    logic        ts_request;                                // start word only
    logic [7:0]  ts_tag;
    word_data_t  data;
  } tx_word_t;

  localparam int PORT_TX_FIFO_DEPTH = 16;                   // words, each port channel
  localparam int CPU_TX_FIFO_DEPTH  = 32;                   // words, CPU channel

  // The MAC starts or resumes a frame with START_WORDS words in hand unless
  // it holds the whole frame, and the reader serves a start until it has
  // issued that many. The reader gives channels that only fill one read in
  // FILL_SHARE cycles. The scheduler's latency terms count both.
  localparam int START_WORDS        = 4;
  localparam int FILL_SHARE         = 32;

  // ---------------------------------------------------------------------------
  // Register bus from management to every unit
  // ---------------------------------------------------------------------------
  // A request is held until ready. A unit answers within REG_TIMEOUT cycles.
  localparam int REG_AW      = 16;
  localparam int REG_TIMEOUT = 256;

  typedef struct packed {
    logic              valid;
    logic              write;
    logic [REG_AW-1:0] addr;                                // byte address inside the unit block
    logic [31:0]       wdata;
  } reg_req_t;

  typedef struct packed {
    logic        ready;
    logic        error;
    logic [31:0] rdata;
  } reg_rsp_t;

  // ---------------------------------------------------------------------------
  // Statistics events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic         valid;
    port_t        port;
    frame_len_t   bytes;
    drop_reason_t drop_reason;
    rx_error_t    rx_error;
  } rx_stat_t;

  typedef struct packed {
    logic       valid;
    port_t      port;
    tclass_t    tclass;
    frame_len_t bytes;
  } tx_stat_t;

  typedef struct packed {
    logic       valid;
    port_mask_t drop_mask;
    tclass_t    tclass;
    frame_len_t bytes;
  } queue_drop_stat_t;

  // Per-stream filter counters, one frame an event
  typedef struct packed {
    logic           valid;
    stream_handle_t handle;
    logic           matching;
    logic           passing;
    logic           not_passing;                            // stream gate closed
    logic           passing_sdu;
    logic           not_passing_sdu;
    logic           red;
  } stream_stat_t;

  // FRER counters per recovery function, one frame an event
  typedef struct packed {
    logic         valid;
    recovery_id_t id;
    logic         passed;
    logic         discarded;
    logic         out_of_order;
    logic         rogue;
    logic         tagless;
    logic         reset;
    logic         latent_reset;
    logic         latent_error;
    logic [6:0]   lost;                                     // sequence numbers given up as lost
  } frer_stat_t;

  // Egress timestamp of a CPU frame that asked for one
  typedef struct packed {
    logic       valid;
    port_t      port;
    logic [7:0] tag;
    timestamp_t timestamp;
  } tx_ts_t;

  // CPU egress sideband, popped with the descriptor
  typedef struct packed {
    timestamp_t   timestamp;
    trap_reason_t trap_reason;
    port_t        ingress_port;
  } cpu_meta_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
