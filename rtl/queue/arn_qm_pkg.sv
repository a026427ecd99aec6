// =============================================================================
// arn_qm_pkg.sv : queue manager local types and sizes
// =============================================================================

package arn_qm_pkg;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int ROOM_MARGIN      = 4;                         // admission pipeline
  localparam int FRAME_FIFO_DEPTH = 2 * NUM_PORTS + 1 + ROOM_MARGIN;
  localparam int FRAME_LEVEL_W    = $clog2(FRAME_FIFO_DEPTH + 1);
  localparam int CROWDED_RUN      = 2;                         // preemptable reserved picks per express pick
  localparam int TS_DEPTH         = 64;                        // per CPU queue
  localparam int TS_AW            = $clog2(TS_DEPTH);
  localparam int TS_RAM_AW        = TS_AW + CLASS_W;
  localparam int CACHE_DEPTH      = 8;
  localparam int CACHE_W          = $clog2(CACHE_DEPTH + 1);
  localparam int CACHE_FILL_LEVEL = 4;
  localparam int CACHE_SPILL_LEVEL = 6;
  localparam int DESC_CNT_W       = DESC_AW + 1;
  localparam int VLAN_BYTES       = 4;
  localparam int RTAG_BYTES       = 6;
  localparam int PAD_BYTES        = MIN_FRAME_BYTES - 4;       // shortest edited frame, FCS excluded
  localparam int EDIT_W           = 4;                         // growth or shrink, up to 10 bytes

  typedef logic [QUEUE_W-1:0]    queue_t;
  typedef logic [DESC_CNT_W-1:0] desc_count_t;
  typedef logic [TS_AW:0]        ts_ptr_t;
  typedef logic [FRAME_LEVEL_W-1:0] frame_level_t;

  localparam class_mask_t PRIORITY_RESET = 8'hC0;               // classes 6 and 7

  // ---------------------------------------------------------------------------
  // Frame FIFO entry, the record fields the copies need
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cell_addr_t   head;
    frame_len_t   length;
    tclass_t      tclass;
    port_t        ingress_port;
    trap_reason_t trap_reason;
    timestamp_t   timestamp;
    logic         tagged_in;
    port_mask_t   untagged_mask;
    logic [11:0]  vid;
    logic [2:0]   pcp;
    logic         dei;
    logic [15:0]  rtag_seq;
    logic         rtag_present;
    logic         seq_assigned;
    port_mask_t   rtag_carry_mask;                             // copies that leave with an R-tag
    logic         directed;
    logic         ts_request;
    logic [7:0]   ts_tag;
    logic         multicast;                                   // whole frame, every FIFO
  } qm_frame_t;

  // ---------------------------------------------------------------------------
  // Queue offered by one port to the copy pick
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic       preempted;                                     // reserved, class set in PMAC_MASK
    tclass_t    tclass;
    copy_fifo_t fifo;
  } queue_choice_t;

  // ---------------------------------------------------------------------------
  // One copy, ready to link
  // ---------------------------------------------------------------------------
  typedef struct packed {
    port_t       port;
    descriptor_t desc;
    timestamp_t  timestamp;
  } qm_copy_t;

  // Descriptor RAM word
  typedef struct packed {
    logic        ts_valid;                                     // CPU copy has a timestamp entry
    descriptor_t desc;
  } qm_desc_word_t;

  // Next pointer RAM word, with the edited length of the descriptor pointed to
  typedef struct packed {
    desc_addr_t next;
    frame_len_t length;
  } qm_link_t;

  // ---------------------------------------------------------------------------
  // Frame length after the egress edit, FCS excluded
  // ---------------------------------------------------------------------------
  // An R-tag strip is taken as done, as the reader does. Expansion gives a
  // strip only to a frame that carries an R-tag.
  function automatic frame_len_t edited_length(frame_len_t length, vlan_action_t vlan_action,
                                               rtag_action_t rtag_action);
    logic [EDIT_W-1:0] grow;
    logic [EDIT_W-1:0] shrink;
    logic [LEN_W:0]    grown;
    logic [LEN_W:0]    floor;
    grow   = ((vlan_action == VLAN_ADD) ? EDIT_W'(VLAN_BYTES) : '0)
             + ((rtag_action == RTAG_INSERT) ? EDIT_W'(RTAG_BYTES) : '0);
    shrink = ((vlan_action == VLAN_STRIP) ? EDIT_W'(VLAN_BYTES) : '0)
             + ((rtag_action == RTAG_STRIP) ? EDIT_W'(RTAG_BYTES) : '0);
    grown  = {1'b0, length} + (LEN_W + 1)'(grow);
    floor  = (LEN_W + 1)'(PAD_BYTES) + (LEN_W + 1)'(shrink);
    return (grown < floor) ? frame_len_t'(PAD_BYTES) : frame_len_t'(grown - (LEN_W + 1)'(shrink));
  endfunction

endpackage
