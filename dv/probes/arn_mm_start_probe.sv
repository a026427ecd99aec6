// =============================================================================
// arn_mm_start_probe.sv : merge decisions ahead of an express start
// =============================================================================

module arn_mm_start_probe #(
  parameter int CW = 5
) (
  input logic               xgmii_clk,
  input logic [1:0]         eligible,
  input logic               fifo_rd_valid,
  input logic [CW-1:0]      fifo_rd_level,
  input logic               express_go,
  input logic               cut,
  input logic               fragment_ok,
  input logic               rest_ok,
  input logic               channel_lost,
  input logic               current_last,
  input logic               pm_smds_q,
  input logic               abort_next_q,
  input logic               hold_tx_hold,
  input logic [1:0]         kind,
  input logic [1:0]         source_q,
  input logic               state_q,
  input logic               pm_open_q,
  input logic [3:0]         queue_count
);

  // A simulation probe, silent unless +start_trace is given. In simulation
  // time it prints the express FIFO level up to the start threshold while no
  // express frame is on the line, the cycle the express frame becomes
  // eligible, the cut of the preemptable fragment with the XGMII cycles that
  // each cut rule held it back, every preamble and the changes of the hold.

  // The records are simulation variables updated in place.
  /* verilator lint_off BLKSEQ */

  localparam logic [1:0] SLICE_PREAMBLE = 2'd1;
  localparam logic [1:0] SRC_EXPRESS    = 2'd0;
  localparam logic [1:0] SRC_PMAC       = 2'd1;
  localparam int         SHOWN_LEVEL    = 4;

  typedef enum int {
    HELD_LAST,
    HELD_FRAGMENT,
    HELD_REST,
    HELD_LOST,
    HELD_SMD,
    HELD_ABORT,
    HELD_OTHER,
    HELDS
  } held_t;

  bit   trace;
  logic eligible_q;
  logic hold_q;
  int   level;
  int   level_q;
  int   held[HELDS];

  initial begin
    trace = $test$plusargs("start_trace");
  end

  always @(posedge xgmii_clk) begin
    if (trace) begin
      level = fifo_rd_valid ? int'(fifo_rd_level) : 0;
      if ((level != level_q) && (level <= SHOWN_LEVEL) && (level != 0)
          && !(state_q && (source_q == SRC_EXPRESS))) begin
        $display("start_trace %0.3f %m express level %0d", $realtime / 1ns, level);
      end
      level_q = level;

      if (eligible[0] && !eligible_q) begin
        $display("start_trace %0.3f %m express eligible, line %s, preemptable frame %s",
                 $realtime / 1ns, state_q ? "busy" : "idle", pm_open_q ? "open" : "closed");
        held = '{default: 0};
      end

      // cut rules that keep the express frame behind the fragment
      if (eligible[0] && state_q && (source_q == SRC_PMAC) && !cut) begin
        if (current_last)      held[HELD_LAST]++;
        else if (!fragment_ok) held[HELD_FRAGMENT]++;
        else if (!rest_ok)     held[HELD_REST]++;
        else if (channel_lost) held[HELD_LOST]++;
        else if (!pm_smds_q)   held[HELD_SMD]++;
        else if (abort_next_q) held[HELD_ABORT]++;
        else                   held[HELD_OTHER]++;
      end
      if (cut) begin
        $display("start_trace %0.3f %m cut, express eligible %0d, hold %0d, queue %0d, held by last %0d fragment %0d rest %0d lost %0d smd %0d abort %0d other %0d",
                 $realtime / 1ns, eligible[0], hold_tx_hold, queue_count, held[HELD_LAST],
                 held[HELD_FRAGMENT], held[HELD_REST], held[HELD_LOST], held[HELD_SMD],
                 held[HELD_ABORT], held[HELD_OTHER]);
      end

      if (kind == SLICE_PREAMBLE) begin
        $display("start_trace %0.3f %m preamble %s", $realtime / 1ns,
                 express_go ? "express" : (pm_open_q ? "resume" : "preemptable or control"));
      end
      if (hold_tx_hold != hold_q) begin
        $display("start_trace %0.3f %m hold %0d", $realtime / 1ns, hold_tx_hold);
      end
      eligible_q = eligible[0];
      hold_q     = hold_tx_hold;
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
