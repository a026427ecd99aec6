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
  input logic [LIMIT_W-1:0]            regs_rd_frame_limit,
  input logic [NUM_PORTS-1:0]          mac_bm_tx_enable,
  input logic [NUM_PORTS-1:0]          mac_bm_stopped,
  input logic [NUM_PORTS-1:0]          bm_mac_stop,
  input logic [NUM_PORTS-1:0]          parked_q,
  input logic [NUM_PORTS-1:0]          victim_q
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Frame starts against the port limit
  // ---------------------------------------------------------------------------
  // The reads carry the drain of the counted ports only while no more than
  // the limit are counted, so a frame in progress is never left without
  // reads by a frame that starts on another port. A parked port is busy but
  // not counted, and its release is a start.
  logic [31:0]          busy_ports;
  logic [31:0]          busy_ports_q;
  logic [LIMIT_W-1:0]   limit_q;
  logic                 idle_port_start;
  logic [NUM_PORTS-1:0] port_busy;
  logic [NUM_PORTS-1:0] parked_before_q;
  logic [NUM_PORTS-1:0] tx_enable_q;
  logic [NUM_PORTS-1:0] stop_before_q;
  logic [NUM_PORTS-1:0] stopped_before_q;
  logic [NUM_PORTS-1:0] stopped_low_q;
  logic [NUM_PORTS-1:0] acknowledge_q;
  logic                 first_read_stopped;
  logic                 first_read_disabled;
  logic                 parked_read;
  logic [31:0]          victims;

  always_comb begin
    busy_ports          = '0;
    idle_port_start     = 1'b0;
    first_read_stopped  = 1'b0;
    first_read_disabled = 1'b0;
    parked_read         = 1'b0;
    victims             = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      victims = victims + 32'(victim_q[p] && bm_mac_stop[p] && !parked_q[p]);
      port_busy[p] = started_q[2*p] || started_q[2*p+1];
      busy_ports   = busy_ports + 32'(port_busy[p] && !parked_q[p]);
      if (!port_busy[p] && (read_hot[2*p] || read_hot[2*p+1])) begin
        idle_port_start = 1'b1;
        if (!tx_enable_q[p]) first_read_disabled = 1'b1;
      end
      if ((read_hot[2*p] && !started_q[2*p]) || (read_hot[2*p+1] && !started_q[2*p+1])) begin
        if (bm_mac_stop[p]) first_read_stopped = 1'b1;
      end
      if (parked_q[p] && (read_hot[2*p] || read_hot[2*p+1])) parked_read = 1'b1;
    end
  end

  // Acknowledgement as the handshake defines it, kept apart from the reader
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_ports_q     <= '0;
      limit_q          <= '0;
      parked_before_q  <= '0;
      tx_enable_q      <= '0;
      stop_before_q    <= '0;
      stopped_before_q <= '0;
      stopped_low_q    <= '0;
      acknowledge_q    <= '0;
    end else begin
      busy_ports_q     <= busy_ports;
      limit_q          <= regs_rd_frame_limit;
      parked_before_q  <= parked_q;
      tx_enable_q      <= mac_bm_tx_enable;
      stop_before_q    <= bm_mac_stop;
      stopped_before_q <= mac_bm_stopped;
      stopped_low_q    <= bm_mac_stop & (stopped_low_q | ~mac_bm_stopped);
      acknowledge_q    <= bm_mac_stop & stopped_low_q & mac_bm_stopped;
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

  // Beyond the limit only while victims that make room have not parked,
  // and by at most two ports
  a_frame_start_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle_port_start && victims == 0 |-> busy_ports < 32'(regs_rd_frame_limit))
  else $error("frame started with %0d ports counted, limit %0d", busy_ports, regs_rd_frame_limit);

  a_count_rise_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_ports > busy_ports_q |-> busy_ports <= 32'(limit_q) + victims
                                  && busy_ports <= 32'(limit_q) + 2
                                  && busy_ports <= busy_ports_q + 2)
  else $error("counted ports rose from %0d to %0d, limit %0d, %0d victims", busy_ports_q,
              busy_ports, limit_q, victims);

  a_no_first_read_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !first_read_stopped)
  else $error("first read of a frame on a port whose stop is high");

  a_no_first_read_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !first_read_disabled)
  else $error("frame started on an idle port whose TX_ENABLE is clear");

  a_parked_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    !parked_read)
  else $error("parked port read");
  /* verilator lint_on SYNCASYNCNET */

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    /* verilator lint_off SYNCASYNCNET */
    a_park_acknowledged :
    assert property (@(posedge clk) disable iff (!rst_n)
      parked_q[p] && !parked_before_q[p] |-> acknowledge_q[p])
    else $error("port %0d left the count without an acknowledgement", p);

    a_parked_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
      parked_q[p] |-> bm_mac_stop[p] && port_busy[p])
    else $error("port %0d parked without its stop or without a frame", p);

    a_stop_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
      bm_mac_stop[p] && !stop_before_q[p] |-> !stopped_before_q[p])
    else $error("stop of port %0d rose while its MAC still reported stopped", p);
    /* verilator lint_on SYNCASYNCNET */
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    /* verilator lint_off SYNCASYNCNET */
    a_pending_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      edit_bm_tx_write[c] |-> pending_q[c] != '0)
    else $error("transmit write on channel %0d with no word in flight", c);
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
