// =============================================================================
// arn_time_base_checker.sv : assertions bound into arn_time_base
// =============================================================================

module arn_time_base_checker
  import arn_pkg::NUM_PORTS;
  import arn_pkg::ptp_time_t;
  import arn_pkg::timestamp_t;
  import arn_pkg::cycle_count_t;
(
  input logic                       core_clk,
  input logic                       core_rst_n,
  input ptp_time_t                  tb_ptp_time,
  input logic                       tb_discontinuity,
  input cycle_count_t               tb_cycle_count,
  input timestamp_t [NUM_PORTS-1:0] tb_mac_rx_time,
  input timestamp_t [NUM_PORTS-1:0] tb_mac_tx_time,
  input logic                       mgmt_tb_req_valid,
  input logic                       tb_mgmt_rsp_ready
);

  localparam logic [29:0] NS_PER_SEC = 30'd1_000_000_000;

  logic ports_in_range;

  always_comb begin
    ports_in_range = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tb_mac_rx_time[p].ns >= NS_PER_SEC || tb_mac_tx_time[p].ns >= NS_PER_SEC) begin
        ports_in_range = 1'b0;
      end
    end
  end

  // Every check is disabled by the asynchronous reset, taken as a level.
  // Lint reports that as a reset flopped both ways, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  a_ns_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    tb_ptp_time.ns < NS_PER_SEC && ports_in_range)
  else $error("nanoseconds at or above one second");

  // the seconds counter may wrap from all ones
  a_time_monotonic :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !tb_discontinuity |-> tb_ptp_time >= $past(tb_ptp_time) || $past(&tb_ptp_time.sec))
  else $error("PTP time went back without a discontinuity");

  a_cycle_count_step :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    1'b1 |=> tb_cycle_count == $past(tb_cycle_count) + 1'b1)
  else $error("cycle counter did not advance by one");

  a_rsp_single :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    tb_mgmt_rsp_ready |-> $past(mgmt_tb_req_valid) && !$past(tb_mgmt_rsp_ready))
  else $error("register answer without a request");

  a_rsp_in_time :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    mgmt_tb_req_valid && !tb_mgmt_rsp_ready |=> tb_mgmt_rsp_ready)
  else $error("register request not answered in the next cycle");
  /* verilator lint_on SYNCASYNCNET */

endmodule
