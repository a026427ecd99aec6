// =============================================================================
// arn_mm_line_probe.sv : transmit sequencer and merge queue in a window
// =============================================================================

module arn_mm_line_probe #(
  parameter int CW = 6
) (
  input logic                xgmii_clk,
  input logic [1:0]          fifo_rd_valid,
  input logic [1:0][CW-1:0]  fifo_rd_level,
  input logic [3:0]          queue_count,
  input logic [1:0]          eligible,
  input logic                express_go,
  input logic                start_go,
  input logic                resume_go,
  input logic                cut,
  input logic                underrun,
  input logic [1:0]          kind,
  input logic [1:0]          source_q,
  input logic                state_q,
  input logic                pm_open_q,
  input logic                hold_tx_hold,
  input logic                queue_last_present,
  input logic                current_last
);

  // Silent unless +line_trace or +line_margin is given. Between
  // +line_trace_from and +line_trace_to (ns) every XGMII cycle of the port
  // named by +line_trace_port is printed. +line_margin prints, for every
  // port, each new low of the words in hand while a preemptable frame is on
  // the line, and the lowest at the end of a run that is not stopped.

  bit    trace;
  bit    margin;
  real   from_ns;
  real   to_ns;
  int    port;
  string name;

  initial begin
    trace   = $test$plusargs("line_trace");
    margin  = $test$plusargs("line_margin");
    from_ns = 0.0;
    to_ns   = 1.0e12;
    port    = -1;
    void'($value$plusargs("line_trace_from=%f", from_ns));
    void'($value$plusargs("line_trace_to=%f", to_ns));
    void'($value$plusargs("line_trace_port=%d", port));
    name  = $sformatf("%m");
    trace = trace && (port >= 0) && (find(name, $sformatf("g_port[%0d]", port)) >= 0);
  end

  function automatic int find(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return i;
    end
    return -1;
  endfunction

  // Fewest words in the preemptable FIFO and merge queue while the frame's
  // last word is not among them
  int  least_pmac = 1 << 30;
  real least_pmac_ns;
  int  pmac_slices;

  always @(posedge xgmii_clk) begin
    if (margin && state_q && (kind == 2'd2) && (source_q == 2'd1) && !queue_last_present
        && !current_last) begin
      pmac_slices++;
      if (int'(fifo_rd_level[1]) + int'(queue_count) < least_pmac) begin
        least_pmac    = int'(fifo_rd_level[1]) + int'(queue_count);
        least_pmac_ns = $realtime / 1ns;
        $display("line_margin %s fewest words now %0d at %0.3f ns", name, least_pmac,
                 least_pmac_ns);
      end
    end
  end

  final begin
    if (margin) begin
      $display("line_margin %s preemptable %0d slices, fewest words %0d at %0.3f ns",
               name, pmac_slices, (pmac_slices == 0) ? -1 : least_pmac, least_pmac_ns);
    end
  end

  always @(posedge xgmii_clk) begin
    real now;
    now = $realtime / 1ns;
    if (trace && (now >= from_ns) && (now <= to_ns)) begin
      $display("mac_trace %0.3f express level %0d valid %0d pmac level %0d valid %0d queue %0d eligible %b state %0d source %0d kind %0d open %0d go e%0d s%0d r%0d cut %0d hold %0d underrun %0d",
               now, fifo_rd_level[0], fifo_rd_valid[0], fifo_rd_level[1], fifo_rd_valid[1],
               queue_count, eligible, state_q, source_q, kind, pm_open_q, express_go, start_go,
               resume_go, cut, hold_tx_hold, underrun);
    end
  end

endmodule
