// =============================================================================
// arn_bm_line_probe.sv : reader service of the lines in a time window
// =============================================================================

module arn_bm_line_probe
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic  [NUM_CHANNELS-1:0]      read_hot,
  input logic  [NUM_CHANNELS-1:0]      eligible,
  input logic  [NUM_CHANNELS-1:0]      started_q,
  input logic  [NUM_CHANNELS-1:0]      job_valid,
  input logic  [2*NUM_PORTS-1:0]       at_pins_q,
  input logic  [2*NUM_PORTS-1:0]       line_at,
  input rank_t [2*NUM_PORTS-1:0]       rank,
  input logic  [TX_CNT_W:0]            held [2*NUM_PORTS],
  input logic  [NUM_PORTS-1:0]         port_busy,
  input logic  [NUM_PORTS-1:0]         mac_bm_pmac_busy,
  input logic                          start_open_q,
  input logic                          fill_urgent,
  input logic                          pick_cpu,
  input logic  [NUM_CHANNELS-1:0]      edit_bm_tx_write
);

  // Silent unless +line_trace is given. Between +line_trace_from and
  // +line_trace_to (ns) every reader cycle is printed with the winner, its
  // rank and words held, the busy ports and the channels of each rank.
  // +line_trace_channel also prints that channel's state every cycle.

  localparam int PORT_CHANNELS = 2 * NUM_PORTS;

  bit  trace;
  real from_ns;
  real to_ns;
  int  focus;

  initial begin
    trace   = $test$plusargs("line_trace");
    from_ns = 0.0;
    to_ns   = 1.0e12;
    focus   = -1;
    void'($value$plusargs("line_trace_from=%f", from_ns));
    void'($value$plusargs("line_trace_to=%f", to_ns));
    void'($value$plusargs("line_trace_channel=%d", focus));
  end

  function automatic string rank_letter(rank_t value);
    case (value)
      RANK_LINE_URGENT: return "U";
      RANK_START:       return "S";
      RANK_LINE_SHORT:  return "s";
      default:          return "f";
    endcase
  endfunction

  always @(posedge clk) begin
    real now;
    now = $realtime / 1ns;
    if (rst_n && trace && (now >= from_ns) && (now <= to_ns)) begin
      int    busy;
      int    urgent;
      int    urgent_eligible;
      int    lines;
      int    winner;
      string ranks;
      string writes;
      busy            = $countones(port_busy);
      urgent          = 0;
      urgent_eligible = 0;
      lines           = 0;
      winner          = -1;
      ranks           = "";
      writes          = "";
      for (int c = 0; c < PORT_CHANNELS; c++) begin
        if (started_q[c] && line_at[c] && (rank[c] == RANK_LINE_URGENT)) begin
          urgent++;
          if (eligible[c]) urgent_eligible++;
        end
        if (started_q[c] && line_at[c]) lines++;
        if (read_hot[c]) winner = c;
        ranks = {ranks, job_valid[c] ? rank_letter(rank[c]) : "."};
        if (edit_bm_tx_write[c]) writes = {writes, $sformatf(" %0d", c)};
      end
      $display("line_trace %0.3f busy %0d open %0d lines %0d urgent %0d/%0d fill %0d cpu %0d read %0s %0s held %0d ranks %s writes%s",
               now, busy, start_open_q, lines, urgent_eligible, urgent, fill_urgent, pick_cpu,
               (winner < 0) ? "-" : $sformatf("%0d", winner),
               (winner < 0) ? "-" : rank_letter(rank[winner]),
               (winner < 0) ? 0 : int'(held[winner]), ranks, writes);
      if ((focus >= 0) && (focus < PORT_CHANNELS)) begin
        $display("line_trace %0.3f channel %0d held %0d rank %s started %0d at_pins %0d pmac_busy %0d line %0d eligible %0d job %0d",
                 now, focus, held[focus], rank_letter(rank[focus]), started_q[focus],
                 at_pins_q[focus], mac_bm_pmac_busy[focus / 2], line_at[focus], eligible[focus],
                 job_valid[focus]);
      end
    end
  end

endmodule
