// =============================================================================
// arn_fwd_pkg.sv : forwarding unit types and FDB hash
// =============================================================================

package arn_fwd_pkg;

  import arn_pkg::*;

  // ---------------------------------------------------------------------------
  // FDB geometry
  // ---------------------------------------------------------------------------
  localparam int FDB_WAYS    = 2;
  localparam int FDB_BUCKETS = 2048;
  localparam int FDB_SLOTS   = 4;
  localparam int FDB_BKT_W   = $clog2(FDB_BUCKETS);
  localparam int FDB_SLOT_W  = $clog2(FDB_SLOTS);
  localparam int VLAN_COUNT  = 4096;
  localparam int VID_W       = 12;

  typedef logic [VID_W-1:0]     vid_t;
  typedef logic [47:0]          mac_t;
  typedef logic [FDB_BKT_W-1:0] fdb_bucket_t;
  typedef logic [FDB_SLOT_W-1:0] fdb_slot_t;

  typedef struct packed {
    vid_t vid;
    mac_t mac;
  } fdb_key_t;

  typedef struct packed {
    logic  valid;
    logic  static_entry;
    logic  age;
    vid_t  vid;
    mac_t  mac;
    port_t port;
  } fdb_entry_t;

  typedef fdb_entry_t [FDB_SLOTS-1:0] fdb_row_t;

  typedef struct packed {
    logic        way;
    fdb_bucket_t bucket;
    fdb_slot_t   slot;
  } fdb_index_t;

  // management commands, coded as written to the command register
  typedef enum logic [2:0] {
    FDB_CMD_NONE   = 3'd0,
    FDB_CMD_INSERT = 3'd1,
    FDB_CMD_DELETE = 3'd2,
    FDB_CMD_LOOKUP = 3'd3,
    FDB_CMD_READ   = 3'd4
  } fdb_cmd_t;

  // ---------------------------------------------------------------------------
  // VLAN table entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    port_mask_t member;
    port_mask_t untagged;
    logic       learn;
  } vlan_entry_t;

  // ---------------------------------------------------------------------------
  // Port settings
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       learn;
    logic [7:0][CLASS_W-1:0]    class_map;
    logic [2:0]                 default_pcp;
    vid_t                       pvid;
  } port_cfg_t;

  typedef struct packed {
    logic [15:0] reserved_mask;
    logic        reserved_copy;
    logic        ptp_enable;
    logic        ptp_copy;
  } trap_cfg_t;

  // ---------------------------------------------------------------------------
  // Start word classification, one per frame
  // ---------------------------------------------------------------------------
  typedef struct packed {
    mac_t         da;
    mac_t         sa;
    vid_t         vid;
    logic [2:0]   pcp;
    logic         dei;
    logic         tagged_in;
    tclass_t      tclass;
    logic         rtag_present;
    logic [15:0]  rtag_seq;
    trap_reason_t trap_reason;
    logic         trap_copy;
    port_t        ingress_port;
    logic         from_cpu;
    logic         directed;
    logic [3:0]   directed_port;
    logic         ts_request;
    logic [7:0]   ts_tag;
    logic         port_learn;
    timestamp_t   timestamp;
  } parse_t;

  // One word on its way through the lookup pipeline
  typedef struct packed {
    chan_t       channel;
    logic        start;
    logic        last;
    word_bytes_t bytes;
    rx_error_t   error;
  } pipe_word_t;

  // Lookup outcome written into the channel state with the start word
  typedef struct packed {
    port_mask_t   dest_mask;
    tclass_t      tclass;
    logic [2:0]   pcp;
    logic         dei;
    vid_t         vid;
    logic         tagged_in;
    port_mask_t   untagged_mask;
    trap_reason_t trap_reason;
    drop_reason_t drop_reason;
    logic         rtag_present;
    logic [15:0]  rtag_seq;
    port_t        ingress_port;
    logic         directed;
    logic         ts_request;
    logic [7:0]   ts_tag;
    timestamp_t   timestamp;
    logic         learn;
    mac_t         sa;
  } fwd_result_t;

  typedef struct packed {
    vid_t  vid;
    mac_t  mac;
    port_t port;
  } learn_req_t;

  // ---------------------------------------------------------------------------
  // FDB bucket hash
  // ---------------------------------------------------------------------------
  // CRC-32 (polynomial 0x04C11DB7) over the 60-bit key {VID, MAC}, most
  // significant bit first, zero initial value and no final inversion. Way 0
  // takes bits 10:0 of the remainder and way 1 bits 26:16.
  function automatic logic [31:0] fdb_crc(fdb_key_t key);
    logic [31:0] crc;
    logic        feedback;
    crc = '0;
    for (int i = $bits(fdb_key_t) - 1; i >= 0; i--) begin
      feedback = crc[31] ^ key[i];
      crc      = {crc[30:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 32'h04C1_1DB7;
      end
    end
    return crc;
  endfunction

  function automatic fdb_bucket_t fdb_hash(fdb_key_t key, logic way);
    // Each way takes its own slice of the remainder.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] crc;
    /* verilator lint_on UNUSEDSIGNAL */
    crc = fdb_crc(key);
    return way ? crc[16+:FDB_BKT_W] : crc[0+:FDB_BKT_W];
  endfunction

  function automatic port_mask_t port_onehot(logic [3:0] port);
    port_mask_t mask;
    mask = '0;
    for (int i = 0; i < NUM_DEST; i++) begin
      if (port == 4'(i)) begin
        mask[i] = 1'b1;
      end
    end
    return mask;
  endfunction

endpackage
