// =============================================================================
// arn_bm_start_probe.sv : reader events of every port channel's frame start
// =============================================================================

module arn_bm_start_probe
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic                          qm_bm_job_valid,
  input egress_job_t                   qm_bm_job,
  input logic  [NUM_CHANNELS-1:0]      job_valid,
  input logic  [NUM_CHANNELS-1:0]      started_q,
  input logic  [NUM_CHANNELS-1:0]      eligible,
  input logic  [NUM_CHANNELS-1:0]      room_ok,
  input logic  [NUM_CHANNELS-1:0]      start_ok,
  input logic  [NUM_CHANNELS-1:0]      waiting_q,
  input logic  [NUM_CHANNELS-1:0]      read_hot,
  input logic  [NUM_CHANNELS-1:0]      read_hot_s1,
  input logic                          idle_q,
  input rank_t [2*NUM_PORTS-1:0]       rank,
  input logic  [NUM_CHANNELS-1:0]      edit_bm_tx_write,
  input logic  [NUM_CHANNELS-1:0][5:0] tx_free
);

  // A simulation probe, silent unless +start_trace is given. For every frame
  // start on a port channel it prints, in simulation time, the job's arrival,
  // the first and fourth reads and the first and fourth words written, with
  // the cycles lost to each eligibility test and to each rank of the
  // winners. +start_trace_reads also prints every read.

  // The counts are simulation variables updated in place.
  /* verilator lint_off BLKSEQ */

  localparam int PORT_CHANNELS = 2 * NUM_PORTS;
  localparam int START_WRITES  = 4;

  typedef enum int {
    LOST_ROOM,
    LOST_START,
    LOST_WAITING,
    LOST_HOT,
    LOST_IDLE,
    LOST_BANK,
    LOST_RANK,
    LOSSES
  } loss_t;

  bit trace;
  bit trace_reads;

  initial begin
    trace       = $test$plusargs("start_trace");
    trace_reads = $test$plusargs("start_trace_reads");
  end

  // ---------------------------------------------------------------------------
  // Per channel, from the job's arrival to the fourth word written
  // ---------------------------------------------------------------------------
  int losses  [PORT_CHANNELS][LOSSES];
  int winners [PORT_CHANNELS][2][4];
  int reads   [PORT_CHANNELS];
  int writes  [PORT_CHANNELS];
  bit open    [PORT_CHANNELS];

  function automatic string kind_of(int channel);
    return (channel % 2 == 0) ? "express" : "preemptable";
  endfunction

  function automatic string tally(int channel);
    return $sformatf({"lost to room %0d, start %0d, waiting %0d, hot %0d, idle %0d, bank %0d, rank %0d; ",
                      "winners express fill %0d short %0d start %0d urgent %0d, ",
                      "preemptable fill %0d short %0d start %0d urgent %0d"},
                     losses[channel][LOST_ROOM], losses[channel][LOST_START],
                     losses[channel][LOST_WAITING], losses[channel][LOST_HOT],
                     losses[channel][LOST_IDLE], losses[channel][LOST_BANK],
                     losses[channel][LOST_RANK], winners[channel][0][0], winners[channel][0][1],
                     winners[channel][0][2], winners[channel][0][3], winners[channel][1][0],
                     winners[channel][1][1], winners[channel][1][2], winners[channel][1][3]);
  endfunction

  function automatic void clear(int channel);
    losses[channel]  = '{default: 0};
    winners[channel] = '{default: 0};
  endfunction

  // Why a channel that waits for its start was not read in this cycle
  function automatic void count_loss(int channel);
    loss_t loss;
    if (!room_ok[channel])          loss = LOST_ROOM;
    else if (!start_ok[channel])    loss = LOST_START;
    else if (waiting_q[channel])    loss = LOST_WAITING;
    else if (read_hot_s1[channel])  loss = LOST_HOT;
    else if (idle_q)                loss = LOST_IDLE;
    else if (!eligible[channel])    loss = LOST_BANK;
    else                            loss = LOST_RANK;
    losses[channel][loss]++;
    for (int winner = 0; winner < PORT_CHANNELS; winner++) begin
      if (read_hot[winner]) begin
        winners[channel][winner % 2][rank[winner]]++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && trace) begin
      for (int c = 0; c < PORT_CHANNELS; c++) begin
        if (qm_bm_job_valid && (qm_bm_job.channel == chan_t'(c))) begin
          $display("start_trace %0.3f reader job channel %0d port %0d %s class %0d length %0d",
                   $realtime / 1ns, c, c / 2, kind_of(c), qm_bm_job.desc.tclass,
                   qm_bm_job.desc.length);
        end

        // waiting for the first read, then for the start's words
        if (job_valid[c] && !read_hot[c] && (!started_q[c] || open[c])) begin
          count_loss(c);
        end

        if (read_hot[c] && !started_q[c]) begin
          $display("start_trace %0.3f reader first read channel %0d port %0d %s, %s",
                   $realtime / 1ns, c, c / 2, kind_of(c), tally(c));
          clear(c);
          reads[c]  = 0;
          writes[c] = 0;
          open[c]   = 1'b1;
        end
        if (open[c] && read_hot[c]) begin
          reads[c]++;
          if (reads[c] == START_WRITES) begin
            $display("start_trace %0.3f reader read %0d channel %0d port %0d", $realtime / 1ns,
                     reads[c], c, c / 2);
          end
        end
        if (open[c] && edit_bm_tx_write[c]) begin
          writes[c]++;
          if ((writes[c] == 1) || (writes[c] == START_WRITES)) begin
            $display("start_trace %0.3f reader write %0d channel %0d port %0d after %0d reads, %s",
                     $realtime / 1ns, writes[c], c, c / 2, reads[c], tally(c));
          end
          if (writes[c] == START_WRITES) begin
            open[c] = 1'b0;
            clear(c);
          end
        end

        if (trace_reads && read_hot[c]) begin
          $display("start_trace %0.3f reader read channel %0d %s, tx_free %0d", $realtime / 1ns, c,
                   rank[c].name(), tx_free[c]);
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
