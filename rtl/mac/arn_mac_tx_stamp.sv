// =============================================================================
// arn_mac_tx_stamp.sv : transmit timestamp capture and queue
// =============================================================================

module arn_mac_tx_stamp
  import arn_pkg::*;
#(
  parameter int PORT  = 0,
  parameter int DEPTH = 4
) (
  input  logic            core_clk,
  input  logic            core_rst_n,

  input  logic [1:0]      stamp_valid,
  input  logic [1:0][7:0] stamp_tag,
  input  timestamp_t [1:0] stamp_time,

  output tx_ts_t          mac_mgmt_tx_ts,
  input  logic            mgmt_mac_tx_ts_ready,

  output logic [15:0]     stamp_lost
);

  localparam int LW = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [7:0] tag;
    timestamp_t timestamp;
  } stamp_t;

  // Both channels share one line, so their SFDs are a frame apart and never
  // give an edge in the same cycle.
  logic          push;
  logic          push_ready;
  stamp_t        push_stamp;
  logic          head_valid;
  stamp_t        head_stamp;
  // Observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LW-1:0] level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push                 = |stamp_valid;
  assign push_stamp.tag       = stamp_valid[0] ? stamp_tag[0] : stamp_tag[1];
  assign push_stamp.timestamp = stamp_valid[0] ? stamp_time[0] : stamp_time[1];

  arn_fifo #(
    .WIDTH ($bits(stamp_t)),
    .DEPTH (DEPTH)
  ) u_stamp_fifo (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .wr_valid (push),
    .wr_ready (push_ready),
    .wr_data  (push_stamp),
    .rd_valid (head_valid),
    .rd_ready (mgmt_mac_tx_ts_ready),
    .rd_data  (head_stamp),
    .level    (level)
  );

  assign mac_mgmt_tx_ts.valid     = head_valid;
  assign mac_mgmt_tx_ts.port      = port_t'(PORT);
  assign mac_mgmt_tx_ts.tag       = head_stamp.tag;
  assign mac_mgmt_tx_ts.timestamp = head_stamp.timestamp;

  // lost stamps
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stamp_lost <= '0;
    end else if (push && !push_ready) begin
      stamp_lost <= stamp_lost + 1'b1;
    end
  end

endmodule
