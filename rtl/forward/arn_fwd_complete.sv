// =============================================================================
// arn_fwd_complete.sv : per-channel frame state and frame records
// =============================================================================

module arn_fwd_complete
  import arn_pkg::*;
  import arn_fwd_pkg::*;
  import arn_stream_pkg::*;
(
  input  logic          core_clk,
  input  logic          core_rst_n,

  input  logic          lkp_valid_s7,
  input  pipe_word_t    lkp_word_s7,
  input  fwd_result_t   lkp_result_s7,
  input  cell_addr_t    lkp_head_s7,
  input  logic          lkp_cut_s7,
  input  stream_result_t lkp_stream_s7,

  output logic          fwd_psfp_rec_valid,
  output frame_record_t fwd_psfp_rec,
  output rx_stat_t      fwd_psfp_rx_stat,
  output logic          cmp_fdb_learn_valid,
  output learn_req_t    cmp_fdb_learn,
  output logic          cmp_vlan_drop
);

  localparam frame_len_t LEN_MAX = '1;

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  frame_len_t  [NUM_CHANNELS-1:0] length_q;
  cell_count_t [NUM_CHANNELS-1:0] cells_q;
  cell_addr_t  [NUM_CHANNELS-1:0] head_q;
  logic        [NUM_CHANNELS-1:0] cut_q;
  fwd_result_t [NUM_CHANNELS-1:0] result_q;
  stream_result_t [NUM_CHANNELS-1:0] stream_q;

  chan_t       channel;
  frame_len_t  base_length;
  cell_count_t base_cells;
  cell_addr_t  head;
  fwd_result_t result;
  stream_result_t stream;
  frame_len_t  length;
  cell_count_t cells;
  logic        cut;
  logic [LEN_W:0] length_sum;

  assign channel = lkp_word_s7.channel;

  always_comb begin
    if (lkp_word_s7.start) begin
      base_length = '0;
      base_cells  = '0;
      cut         = lkp_cut_s7;
      head        = lkp_head_s7;
      result      = lkp_result_s7;
      stream      = lkp_stream_s7;
    end else begin
      base_length = length_q[channel];
      base_cells  = cells_q[channel];
      cut         = cut_q[channel] || lkp_cut_s7;
      head        = head_q[channel];
      result      = result_q[channel];
      stream      = stream_q[channel];
    end
    length_sum = {1'b0, base_length} + (LEN_W + 1)'(lkp_word_s7.bytes);
    length     = length_sum[LEN_W] ? LEN_MAX : length_sum[LEN_W-1:0];
    // A word that the buffer manager cut is not part of the stored chain.
    cells      = base_cells + cell_count_t'(!lkp_cut_s7);
  end

  always_ff @(posedge core_clk) begin
    if (lkp_valid_s7 && !lkp_word_s7.last) begin
      length_q[channel] <= length;
      cells_q[channel]  <= cells;
      cut_q[channel]    <= cut;
    end
    if (lkp_valid_s7 && lkp_word_s7.start && !lkp_word_s7.last) begin
      head_q[channel]   <= lkp_head_s7;
      result_q[channel] <= lkp_result_s7;
      stream_q[channel] <= lkp_stream_s7;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame record
  // ---------------------------------------------------------------------------
  logic          complete;
  logic          rx_bad;
  logic          drop;
  drop_reason_t  drop_reason;
  frame_record_t record;
  rx_stat_t      stat;
  rx_stat_t      stat_q;
  logic          stat_valid_q;
  frame_len_t    stat_bytes;

  assign complete    = lkp_valid_s7 && lkp_word_s7.last;
  assign rx_bad      = lkp_word_s7.error != RX_OK;
  assign drop_reason = rx_bad ? DROP_RX_ERROR
                     : cut  ? DROP_QUEUE_FULL
                     :        result.drop_reason;
  assign drop        = drop_reason != DROP_NONE;
  assign stat_bytes  = (length > LEN_MAX - 4) ? length : length + 4;

  always_comb begin
    record                          = '0;
    record.channel                  = channel;
    record.ingress_port             = result.ingress_port;
    record.head                     = head;
    record.length                   = length;
    record.cells                    = cells;
    record.timestamp                = result.timestamp;
    record.rx_error                 = lkp_word_s7.error;
    record.drop                     = drop;
    record.lookup.dest_mask         = drop ? '0 : result.dest_mask;
    record.lookup.tclass            = result.tclass;
    record.lookup.pcp               = result.pcp;
    record.lookup.dei               = result.dei;
    record.lookup.vid               = result.vid;
    record.lookup.tagged_in         = result.tagged_in;
    record.lookup.untagged_mask     = result.untagged_mask;
    record.lookup.trap_reason       = result.trap_reason;
    record.lookup.drop_reason       = drop_reason;
    record.lookup.frer.rtag_present = result.rtag_present;
    record.lookup.frer.rtag_seq     = result.rtag_seq;
    record.lookup.psfp              = stream.psfp;
    record.lookup.frer.recovery_valid   = stream.recovery_valid;
    record.lookup.frer.recovery_id      = stream.recovery_id;
    record.lookup.frer.seqgen_valid     = stream.seqgen_valid;
    record.lookup.frer.seqgen_id        = stream.psfp.stream_handle;
    record.lookup.frer.rtag_insert_mask = stream.rtag_mask;
    record.directed                 = result.directed;
    record.ts_request               = result.ts_request;
    record.ts_tag                   = result.ts_tag;

    stat             = '0;
    stat.valid       = 1'b1;
    stat.port        = result.ingress_port;
    stat.bytes       = stat_bytes;
    stat.drop_reason = drop_reason;
    stat.rx_error    = lkp_word_s7.error;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fwd_psfp_rec_valid       <= 1'b0;
      stat_valid_q           <= 1'b0;
      cmp_fdb_learn_valid    <= 1'b0;
      cmp_vlan_drop          <= 1'b0;
    end else begin
      fwd_psfp_rec_valid       <= complete;
      stat_valid_q           <= complete;
      cmp_fdb_learn_valid    <= complete && !rx_bad && result.learn;
      cmp_vlan_drop          <= complete && drop_reason == DROP_VLAN;
    end
  end

  always_ff @(posedge core_clk) begin
    if (complete) begin
      fwd_psfp_rec    <= record;
      stat_q        <= stat;
      cmp_fdb_learn <= '{vid: result.vid, mac: result.sa, port: result.ingress_port};
    end
  end

  always_comb begin
    fwd_psfp_rx_stat       = stat_q;
    fwd_psfp_rx_stat.valid = stat_valid_q;
  end

endmodule
