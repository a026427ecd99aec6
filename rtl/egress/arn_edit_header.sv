// =============================================================================
// arn_edit_header.sv : egress editor tag rewrite stage
// =============================================================================

module arn_edit_header
  import arn_pkg::*;
  import arn_edit_pkg::*;
(
  input  logic                           core_clk,
  input  logic                           core_rst_n,
  input  logic                           bm_edit_valid,
  input  egress_word_t                   bm_edit_word,
  input  logic        [NUM_PORTS-1:0][23:0] regs_header_remap,
  output logic                           header_align_valid_s2,
  output edit_chunk_t                    header_align_chunk_s2
);

  localparam int TAG_OFFSET  = 12;
  localparam int VLAN_BYTES  = 4;
  localparam int RTAG_BYTES  = 6;
  localparam int MAX_SHIFT   = VLAN_BYTES + RTAG_BYTES;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic         valid_s1;
  egress_word_t word_s1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= bm_edit_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (bm_edit_valid) begin
      word_s1 <= bm_edit_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag decode
  // ---------------------------------------------------------------------------
  logic [WORD_BYTES-1:0][7:0] in_byte;
  logic                       editable;
  logic                       in_vlan;
  logic                       rtag_found;
  logic [2:0]                 pcp_remapped;
  logic [15:0]                tci;
  logic [VLAN_BYTES-1:0][7:0] vlan_tag;
  logic [RTAG_BYTES-1:0][7:0] rtag;
  int                         vlan_in_len;
  int                         vlan_out_len;
  int                         rtag_in_len;
  int                         rtag_out_len;
  int                         rtag_pos;
  int                         insert_len;
  int                         shift;
  edit_t                      edit;

  assign edit     = word_s1.desc.edit;
  assign editable = word_s1.start && (word_s1.channel != chan_t'(CPU_CHANNEL));

  // bytes past the word count read as zero, so padding needs no mask later
  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      in_byte[i] = (i < int'(word_s1.bytes)) ? word_s1.data[8*i+:8] : 8'h00;
    end
  end

  // egress port remap
  always_comb begin
    pcp_remapped = edit.pcp;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (word_s1.channel[CHAN_W-1:1] == (CHAN_W - 1)'(p)) begin
        pcp_remapped = regs_header_remap[p][3*edit.pcp+:3];
      end
    end
  end

  assign tci = {pcp_remapped, edit.dei, edit.vid};

  always_comb begin
    in_vlan = (in_byte[TAG_OFFSET] == 8'h81) && (in_byte[TAG_OFFSET+1] == 8'h00);

    unique case (edit.vlan_action)
      VLAN_ADD: begin
        vlan_in_len  = 0;
        vlan_out_len = VLAN_BYTES;
        vlan_tag     = {tci[7:0], tci[15:8], 8'h00, 8'h81};
      end
      VLAN_STRIP: begin
        vlan_in_len  = VLAN_BYTES;
        vlan_out_len = 0;
        vlan_tag     = '0;
      end
      VLAN_REWRITE: begin
        vlan_in_len  = VLAN_BYTES;
        vlan_out_len = VLAN_BYTES;
        vlan_tag     = {tci[7:0], tci[15:8], in_byte[TAG_OFFSET+1], in_byte[TAG_OFFSET]};
      end
      default: begin
        vlan_in_len  = in_vlan ? VLAN_BYTES : 0;
        vlan_out_len = vlan_in_len;
        vlan_tag     = {in_byte[TAG_OFFSET+3], in_byte[TAG_OFFSET+2],
                        in_byte[TAG_OFFSET+1], in_byte[TAG_OFFSET]};
      end
    endcase

    rtag_pos   = TAG_OFFSET + vlan_in_len;
    rtag_found = (in_byte[rtag_pos] == 8'hF1) && (in_byte[rtag_pos+1] == 8'hC1);

    rtag_in_len  = (edit.rtag_action == RTAG_STRIP && rtag_found) ? RTAG_BYTES : 0;
    rtag_out_len = (edit.rtag_action == RTAG_INSERT) ? RTAG_BYTES : 0;
    rtag         = {edit.rtag_seq[7:0], edit.rtag_seq[15:8], 8'h00, 8'h00, 8'hC1, 8'hF1};

    insert_len = vlan_out_len + rtag_out_len;
    shift      = insert_len - vlan_in_len - rtag_in_len;
  end

  // ---------------------------------------------------------------------------
  // Chunk assembly
  // ---------------------------------------------------------------------------
  logic [CHUNK_BYTES-1:0][7:0] chunk;
  logic [COUNT_W-1:0]          count;

  always_comb begin
    for (int j = 0; j < CHUNK_BYTES; j++) begin
      chunk[j] = (j < WORD_BYTES) ? in_byte[j % WORD_BYTES] : 8'h00;
    end
    count = COUNT_W'(word_s1.bytes);

    if (editable) begin
      for (int j = TAG_OFFSET; j < CHUNK_BYTES; j++) begin
        if (j < TAG_OFFSET + vlan_out_len) begin
          chunk[j] = vlan_tag[(j - TAG_OFFSET) % VLAN_BYTES];
        end else if (j < TAG_OFFSET + insert_len) begin
          chunk[j] = rtag[(j - TAG_OFFSET - vlan_out_len) % RTAG_BYTES];
        end else begin
          chunk[j] = 8'h00;
          for (int k = -MAX_SHIFT; k <= MAX_SHIFT; k++) begin
            if (shift == k && j - k >= 0 && j - k < WORD_BYTES) begin
              chunk[j] = in_byte[(j - k) % WORD_BYTES];
            end
          end
        end
      end
      count = COUNT_W'(int'(word_s1.bytes) + shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      header_align_valid_s2 <= 1'b0;
    end else begin
      header_align_valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (valid_s1) begin
      header_align_chunk_s2.channel    <= word_s1.channel;
      header_align_chunk_s2.start      <= word_s1.start;
      header_align_chunk_s2.last       <= word_s1.last;
      header_align_chunk_s2.count      <= count;
      header_align_chunk_s2.tclass     <= word_s1.desc.tclass;
      header_align_chunk_s2.ts_request <= edit.ts_request;
      header_align_chunk_s2.ts_tag     <= edit.ts_tag;
      header_align_chunk_s2.data       <= chunk;
    end
  end

endmodule
