// =============================================================================
// arn_mac_tx_stop_checker.sv : transmit stop assertions
// =============================================================================

module arn_mac_tx_stop_checker (
  input logic       xgmii_clk,
  input logic       port_rst_n,
  input logic       stop_tx_stop,
  input logic       stopped_q,
  input logic [1:0] kind,
  input logic [1:0] source_q,
  input logic [1:0] next_source,
  input logic       frame_end,
  input logic       end_spill,
  input logic       end_upper,
  input logic       swap_q,
  input logic       pop_start,
  input logic       pm_start,
  input logic       pm_resume
);

  localparam logic [1:0] SLICE_IDLE     = 2'd0;
  localparam logic [1:0] SLICE_PREAMBLE = 2'd1;
  localparam logic [1:0] SRC_CONTROL    = 2'd2;

  // ---------------------------------------------------------------------------
  // Slices taken from the transmit FIFOs
  // ---------------------------------------------------------------------------
  // A slice reaches the pins one edge after the sequencer takes it. The
  // terminate takes one more when it spills and one more in a lane-4 start
  // when it lies in the upper half. The report may be seen one edge after
  // the pins are quiet.
  logic       fifo_slice;
  logic [2:0] quiet_q;
  logic [2:0] need_q;

  assign fifo_slice = (kind == SLICE_PREAMBLE) ? (next_source != SRC_CONTROL) :
                      (kind != SLICE_IDLE) && (source_q != SRC_CONTROL);

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      quiet_q <= '1;
      need_q  <= '0;
    end else if (fifo_slice) begin
      quiet_q <= '0;
      need_q  <= frame_end ? 3'd2 + 3'(end_spill) + 3'(swap_q && end_upper) : 3'd4;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stop and report
  // ---------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  a_stop_no_start :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    stop_tx_stop |-> !pop_start && !pm_start && !pm_resume)
  else $error("frame started or resumed under the transmit stop");

  // A start may be decided at the edge at which the report falls.
  a_stopped_quiet :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    stopped_q |-> (quiet_q >= need_q) && (!fifo_slice || !stop_tx_stop))
  else $error("transmit FIFO word on the line while stopped is reported");

  a_stopped_only_stop :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    !stop_tx_stop |=> !stopped_q)
  else $error("stopped reported without the stop");

  a_stopped_kept :
  assert property (@(posedge xgmii_clk) disable iff (!port_rst_n)
    stopped_q && stop_tx_stop |=> stopped_q)
  else $error("stopped report fell while the stop was high");

  // Sampled one edge into the reset, because the first edge of a reset held
  // from time zero may still see the initial values.
  a_stop_reset :
  assert property (@(posedge xgmii_clk)
    !port_rst_n |=> !stop_tx_stop && !stopped_q)
  else $error("stop or stopped report high in the port reset");

  c_stopped :
  cover property (@(posedge xgmii_clk) disable iff (!port_rst_n) $rose(stopped_q));
  /* verilator lint_on SYNCASYNCNET */

endmodule
