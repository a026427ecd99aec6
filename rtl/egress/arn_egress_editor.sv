// =============================================================================
// arn_egress_editor.sv : egress tag editor for every transmit channel
// =============================================================================

module arn_egress_editor
  import arn_pkg::*;
  import arn_edit_pkg::*;
(
  input  logic                                core_clk,
  input  logic                                core_rst_n,
  input  logic                                bm_edit_valid,
  input  egress_word_t                        bm_edit_word,
  output logic         [NUM_PORTS-1:0][1:0]   edit_mac_valid,
  output logic                                edit_mgmt_cpu_valid,
  output tx_word_t                            edit_tx_word,
  output logic         [NUM_CHANNELS-1:0]     edit_bm_tx_write,
  output tx_stat_t                            edit_mgmt_tx_stat,
  input  reg_req_t                            mgmt_edit_req,
  output reg_rsp_t                            edit_mgmt_rsp
);

  logic [NUM_PORTS-1:0][23:0] regs_header_remap;
  logic                       header_align_valid_s2;
  edit_chunk_t                header_align_chunk_s2;
  logic [NUM_CHANNELS-1:0]    align_out_write_s3;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  arn_edit_regs u_regs (
    .core_clk          (core_clk),
    .core_rst_n        (core_rst_n),
    .mgmt_edit_req     (mgmt_edit_req),
    .edit_mgmt_rsp     (edit_mgmt_rsp),
    .regs_header_remap (regs_header_remap)
  );

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  arn_edit_header u_header (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .bm_edit_valid         (bm_edit_valid),
    .bm_edit_word          (bm_edit_word),
    .regs_header_remap     (regs_header_remap),
    .header_align_valid_s2 (header_align_valid_s2),
    .header_align_chunk_s2 (header_align_chunk_s2)
  );

  arn_edit_align u_align (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .header_align_valid_s2 (header_align_valid_s2),
    .header_align_chunk_s2 (header_align_chunk_s2),
    .align_out_write_s3    (align_out_write_s3),
    .align_out_word_s3     (edit_tx_word),
    .align_out_stat_s3     (edit_mgmt_tx_stat)
  );

  // ---------------------------------------------------------------------------
  // Channel strobes
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign edit_mac_valid[p] = align_out_write_s3[2*p+1 -: 2];
  end

  assign edit_mgmt_cpu_valid = align_out_write_s3[CPU_CHANNEL];
  assign edit_bm_tx_write    = align_out_write_s3;

endmodule
