// =============================================================================
// arn_bm_reader_checker.sv : assertions bound into arn_bm_reader
// =============================================================================

module arn_bm_reader_checker
  import arn_pkg::*;
  import arn_bm_pkg::*;
#(
  parameter int CREDIT_W = 4
) (
  // Checkers take whole records and look at a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                          clk,
  input logic                          rst_n,
  input logic                          qm_bm_job_valid,
  input egress_job_t                   qm_bm_job,
  input logic [NUM_CHANNELS-1:0]       job_push_ready,
  input logic [NUM_CHANNELS-1:0]       edit_bm_tx_write,
  input logic [TX_CNT_W-1:0]           pending_q [NUM_CHANNELS],
  input logic [CREDIT_W-1:0]           credit_used_q,
  input logic                          bm_edit_valid,
  input egress_word_t                  bm_edit_word,
  input logic                          idle_q,
  input logic                          rd_ram_valid,
  input logic [2*NUM_PORTS-1:0]        win,
  input logic [NUM_CHANNELS-1:0]       read_hot,
  input logic [NUM_CHANNELS-1:0]       started_q,
  input logic [NUM_CHANNELS-1:0]       eligible,
  input rank_t [2*NUM_PORTS-1:0]       rank,
  input logic                          fill_urgent,
  input logic [LIMIT_W-1:0]            regs_rd_frame_limit
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Frame starts against the port limit
  // ---------------------------------------------------------------------------
  // The reads carry the drain of the busy ports only while no more than the
  // limit are busy, so a frame in progress is never left without reads by a
  // frame that starts on another port.
  logic [31:0] busy_ports;
  logic        idle_port_start;

  always_comb begin
    busy_ports      = '0;
    idle_port_start = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic busy;
      busy       = started_q[2*p] || started_q[2*p+1];
      busy_ports = busy_ports + 32'(busy);
      if (!busy && (read_hot[2*p] || read_hot[2*p+1])) begin
        idle_port_start = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Service ranks
  // ---------------------------------------------------------------------------
  // The order is registered, so it ranks by the ranks of the previous cycle.
  rank_t [2*NUM_PORTS-1:0] rank_q;
  logic                    rank_passed;
  logic                    fill_share_won;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= {(2 * NUM_PORTS){RANK_FILL}};
    end else begin
      rank_q <= rank;
    end
  end

  always_comb begin
    rank_passed    = 1'b0;
    fill_share_won = 1'b1;
    for (int i = 0; i < 2 * NUM_PORTS; i++) begin
      if (win[i]) begin
        fill_share_won = (rank_q[i] == RANK_FILL) || (rank_q[i] == RANK_START);
        for (int j = 0; j < 2 * NUM_PORTS; j++) begin
          if (eligible[j] && (rank_q[j] > rank_q[i])) begin
            rank_passed = 1'b1;
          end
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_job_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_bm_job_valid |-> job_push_ready[qm_bm_job.channel])
  else $error("job FIFO overflow on channel %0d", qm_bm_job.channel);

  a_job_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_bm_job_valid |-> 32'(qm_bm_job.channel) < NUM_CHANNELS);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(credit_used_q) <= RELEASE_B_DEPTH)
  else $error("release credits overdrawn");

  a_idle_after_growth :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle_q |-> !rd_ram_valid)
  else $error("read issued in the cycle kept for an added word");

  a_single_port_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(win))
  else $error("two port channels chosen in one cycle");

  a_word_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_edit_valid |-> bm_edit_word.bytes != '0 && 32'(bm_edit_word.bytes) <= WORD_BYTES
                      && (bm_edit_word.last || 32'(bm_edit_word.bytes) == WORD_BYTES));

  a_rank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fill_urgent |-> !rank_passed)
  else $error("port channel read while a channel of a higher rank was eligible");

  a_fill_share :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_urgent |-> fill_share_won)
  else $error("fill share taken by a frame at the pins");

  a_frame_start_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle_port_start |-> busy_ports < 32'(regs_rd_frame_limit))
  else $error("frame started with %0d ports busy, limit %0d", busy_ports, regs_rd_frame_limit);
  /* verilator lint_on SYNCASYNCNET */

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    /* verilator lint_off SYNCASYNCNET */
    a_pending_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      edit_bm_tx_write[c] |-> pending_q[c] != '0)
    else $error("transmit write on channel %0d with no word in flight", c);
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
