// =============================================================================
// arn_cpu_tx_checker.sv : assertions bound into arn_cpu_tx
// =============================================================================

module arn_cpu_tx_checker #(
  parameter int DEPTH   = 32,
  parameter int COUNT_W = 6
) (
  input logic               core_clk,
  input logic               core_rst_n,
  input logic               edit_mgmt_cpu_valid,
  input logic [COUNT_W-1:0] count_q,
  input logic               read_inflight_q,
  input logic               hold_ready,
  input logic               qm_mgmt_cpu_meta_valid,
  input logic               meta_ready,
  input logic               m_axis_cpu_tvalid,
  input logic               m_axis_cpu_tready,
  input logic [63:0]        m_axis_cpu_tdata,
  input logic [ 7:0]        m_axis_cpu_tkeep,
  input logic               m_axis_cpu_tlast
);

  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    edit_mgmt_cpu_valid |-> count_q < COUNT_W'(DEPTH))
  else $error("write into a full CPU transmit FIFO");

  a_hold_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    read_inflight_q |-> hold_ready);

  a_meta_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    qm_mgmt_cpu_meta_valid |-> meta_ready)
  else $error("CPU metadata FIFO overflow");

  a_stream_hold :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    m_axis_cpu_tvalid && !m_axis_cpu_tready |=>
      m_axis_cpu_tvalid && $stable(m_axis_cpu_tdata) && $stable(m_axis_cpu_tkeep) && $stable(m_axis_cpu_tlast));

  a_keep_contiguous :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    m_axis_cpu_tvalid |-> m_axis_cpu_tkeep != '0 && ((m_axis_cpu_tkeep & (m_axis_cpu_tkeep + 8'd1)) == '0)
      && (m_axis_cpu_tlast || m_axis_cpu_tkeep == 8'hFF));
  /* verilator lint_on SYNCASYNCNET */

endmodule
