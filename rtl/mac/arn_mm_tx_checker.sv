// =============================================================================
// arn_mm_tx_checker.sv : MAC merge transmit fragment order assertions
// =============================================================================

module arn_mm_tx_checker (
  input logic        xgmii_clk,
  input logic        port_rst_n,
  input logic [1:0]  kind,
  input logic [15:0] delimiter,
  input logic        frame_end,
  input logic        end_mcrc,
  input logic        pm_abandon,
  input logic        pm_final,
  input logic        pm_start,
  input logic        preempt_active,
  input logic        queue_head_start,
  input logic        hold_tx_hold,
  input logic        cut
);

  localparam logic [1:0] SLICE_PREAMBLE = 2'd1;
  localparam logic [1:0] SLICE_DATA     = 2'd2;
  localparam logic [1:0] SLICE_ABORT    = 2'd3;
  localparam logic [7:0] BYTE_PREAMBLE  = 8'h55;
  localparam logic [7:0] SMD_E          = 8'hD5;

  localparam logic [3:0][7:0] SMD_S      = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SMD_C      = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FRAG_COUNT = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  // ---------------------------------------------------------------------------
  // Delimiter decode
  // ---------------------------------------------------------------------------
  logic       is_start;
  logic       is_continue;
  logic       is_express;
  logic [1:0] start_count;
  logic [1:0] continue_frame;
  logic [1:0] continue_fragment;
  logic       fragment_known;

  assign is_express = delimiter == {SMD_E, BYTE_PREAMBLE};

  always_comb begin
    is_start          = 1'b0;
    is_continue       = 1'b0;
    start_count       = '0;
    continue_frame    = '0;
    continue_fragment = '0;
    fragment_known    = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if ((delimiter[7:0] == BYTE_PREAMBLE) && (delimiter[15:8] == SMD_S[i])) begin
        is_start    = 1'b1;
        start_count = 2'(i);
      end
      if (delimiter[7:0] == SMD_C[i]) begin
        is_continue    = 1'b1;
        continue_frame = 2'(i);
      end
      if (delimiter[15:8] == FRAG_COUNT[i]) begin
        continue_fragment = 2'(i);
        fragment_known    = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic       open_q;
  logic       on_line_q;
  logic       in_fragment_q;
  logic       express_q;
  logic [1:0] frame_q;
  logic [1:0] next_frame_q;
  logic [1:0] next_fragment_q;
  logic       preamble;
  logic       fragment_end;

  assign preamble     = kind == SLICE_PREAMBLE;
  assign fragment_end = in_fragment_q && frame_end && ((kind == SLICE_DATA) || (kind == SLICE_ABORT));

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      open_q          <= 1'b0;
      on_line_q       <= 1'b0;
      in_fragment_q   <= 1'b0;
      express_q       <= 1'b0;
      frame_q         <= '0;
      next_frame_q    <= '0;
      next_fragment_q <= '0;
    end else begin
      if (preamble) begin
        express_q <= is_express;
      end
      if (preamble && is_start) begin
        open_q          <= 1'b1;
        on_line_q       <= 1'b1;
        in_fragment_q   <= 1'b1;
        frame_q         <= start_count;
        next_frame_q    <= start_count + 1'b1;
        next_fragment_q <= '0;
      end else if (preamble && is_continue) begin
        on_line_q       <= 1'b1;
        in_fragment_q   <= 1'b1;
        next_fragment_q <= next_fragment_q + 1'b1;
      end else if (preamble) begin
        in_fragment_q <= 1'b0;
      end

      if (fragment_end) begin
        on_line_q     <= 1'b0;
        in_fragment_q <= 1'b0;
        if ((kind == SLICE_ABORT) || !end_mcrc) begin
          open_q <= 1'b0;
        end
      end
      if (pm_abandon) begin
        open_q    <= 1'b0;
        on_line_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fragment order
  // ---------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  a_start_not_open :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && is_start |-> !open_q)
  else $error("SMD-S while a preemptable frame is open");

  a_pmac_start_not_open :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && pm_start |-> !open_q)
  else $error("preemptable frame started while another is open");

  a_pmac_start_smds :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && pm_start && preempt_active |-> is_start)
  else $error("preemptable frame started without SMD-S while preemption is active");

  a_start_count :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && is_start |-> start_count == next_frame_q)
  else $error("SMD-S frame count out of sequence");

  a_continue_open :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && is_continue |-> open_q && !on_line_q)
  else $error("SMD-C without a suspended frame");

  a_continue_frame :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && is_continue |-> continue_frame == frame_q)
  else $error("SMD-C frame count differs from the open frame");

  a_continue_fragment :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && is_continue |-> fragment_known && (continue_fragment == next_fragment_q))
  else $error("fragment count out of sequence");

  a_resume_word :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && is_continue |-> !queue_head_start)
  else $error("continuation fragment would begin with a start word");

  a_mcrc_only_fragment :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    cut |-> in_fragment_q)
  else $error("cut outside a preemptable fragment");

  a_no_open_while_express :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && !is_start && !is_continue && open_q |-> !on_line_q)
  else $error("mPacket started while a fragment is on the line");

  a_between_fragments :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && open_q && !is_continue |-> is_express)
  else $error("mPacket other than an express frame between two fragments");

  a_fragment_check :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    fragment_end && (kind == SLICE_DATA) |-> (end_mcrc == !pm_final))
  else $error("fragment check other than mCRC before the last fragment or FCS at it");

  a_express_whole :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    express_q && frame_end && (kind == SLICE_DATA) |-> !end_mcrc && !cut)
  else $error("express frame cut or ended with an mCRC");

  c_cut_by_hold :
  cover property (@(posedge xgmii_clk) disable iff (!port_rst_n) cut && hold_tx_hold);

  c_fragment_wrap :
  cover property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    preamble && is_continue && (continue_fragment == 2'd3));
  /* verilator lint_on SYNCASYNCNET */

endmodule
