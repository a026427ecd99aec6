// =============================================================================
// arn_bm_reader.sv : egress reader of the transmit channels
// =============================================================================

module arn_bm_reader
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  // jobs
  input  logic                                   qm_bm_job_valid,
  input  egress_job_t                            qm_bm_job,
  output logic        [NUM_CHANNELS-1:0]         bm_sch_job_done,
  output logic                                   rd_adm_desc_free_valid,
  output queue_t                                 rd_adm_desc_free_queue,

  // transmit room
  input  logic        [NUM_CHANNELS-1:0][5:0]    tx_free,
  input  logic        [NUM_CHANNELS-1:0]         edit_bm_tx_write,
  input  logic        [LIMIT_W-1:0]              regs_rd_frame_limit,
  input  logic        [NUM_PORTS-1:0]            mac_bm_pmac_busy,
  input  logic        [NUM_PORTS-1:0]            mac_bm_pmac_reserve,
  input  logic        [NUM_PORTS-1:0]            sch_bm_hold,
  input  logic        [NUM_PORTS-1:0]            mac_bm_tx_enable,
  input  logic        [NUM_PORTS-1:0]            mac_bm_preempt_active,
  input  logic        [NUM_PORTS-1:0]            mac_bm_stopped,
  output logic        [NUM_PORTS-1:0]            bm_mac_stop,

  // data RAM
  input  logic                                   write_ram_valid_s1,
  input  logic        [BANK_W-1:0]               write_ram_bank_s1,
  output logic                                   rd_ram_valid,
  output cell_addr_t                             rd_ram_cell,
  input  word_data_t  [NUM_BANKS-1:0]            ram_rd_data,
  input  cell_addr_t  [NUM_BANKS-1:0]            ram_rd_next,

  // editor
  output logic                                   bm_edit_valid,
  output egress_word_t                           bm_edit_word,

  // frees and completed copies
  output logic                                   rd_rel_push_next,
  output logic                                   rd_stack_push,
  output cell_addr_t                             rd_stack_cell,
  output logic                                   rd_ref_valid,
  output done_op_t                               rd_ref_op,
  input  logic                                   ref_rd_credit_return,
  input  logic                                   rel_rd_credit_return
);

  localparam int NUM_PORT_CHANNELS = 2 * NUM_PORTS;
  localparam int CREDIT_W          = $clog2(RELEASE_B_DEPTH + 1);
  localparam int CPU_WAIT_W        = $clog2(CPU_SHARE);
  localparam int FILL_WAIT_W       = $clog2(FILL_SHARE);

  typedef logic signed [TX_CNT_W:0] metric_t;

  // ---------------------------------------------------------------------------
  // Job arrival
  // ---------------------------------------------------------------------------
  reader_job_t arrival;

  always_comb begin
    logic signed [LEN_W+1:0] out_length;
    out_length = $signed({2'b00, qm_bm_job.desc.length});
    unique case (qm_bm_job.desc.edit.vlan_action)
      VLAN_ADD:   out_length = out_length + 4;
      VLAN_STRIP: out_length = out_length - 4;
      default: begin
      end
    endcase
    unique case (qm_bm_job.desc.edit.rtag_action)
      RTAG_INSERT: out_length = out_length + 6;
      RTAG_STRIP:  out_length = out_length - 6;
      default: begin
      end
    endcase
    arrival.job     = qm_bm_job;
    arrival.egress_queue   = queue_of(qm_bm_job.channel, qm_bm_job.desc.tclass);
    arrival.cells   = cells_of(qm_bm_job.desc.length);
    arrival.grows   = cells_of(frame_len_t'(out_length)) > arrival.cells;
    arrival.shrinks = cells_of(frame_len_t'(out_length)) < arrival.cells;
    // The editor writes a tail word after the last cell when the frame gains
    // a word, or when it shrinks within the same word count, because its
    // output then runs one word behind.
    arrival.tail_slot = arrival.grows
                     || ((out_length < $signed({2'b00, qm_bm_job.desc.length}))
                         && !arrival.shrinks);
  end

  assign rd_adm_desc_free_valid = qm_bm_job_valid;
  assign rd_adm_desc_free_queue = arrival.egress_queue;

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_CHANNELS-1:0][1:0] job_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NUM_CHANNELS-1:0] job_valid;
  logic        [NUM_CHANNELS-1:0] job_pop;
  // The push ready of a job FIFO is only looked at by the bound checker,
  // because a scheduler never has more than two jobs out per channel.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_CHANNELS-1:0] job_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reader_job_t                    job       [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] started_q;
  logic        [NUM_CHANNELS-1:0] waiting_q;
  cell_addr_t                     cell_q    [NUM_CHANNELS];
  frame_len_t                     remain_q  [NUM_CHANNELS];
  logic        [TX_CNT_W-1:0]     pending_q [NUM_CHANNELS];
  logic                           idle_q;
  logic        [CREDIT_W-1:0]     credit_used_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_job_fifo
    arn_fifo #(
      .WIDTH ($bits(reader_job_t)),
      .DEPTH (JOB_FIFO_DEPTH)
    ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (qm_bm_job_valid && (qm_bm_job.channel == chan_t'(c))),
      .wr_ready (job_push_ready[c]),
      .wr_data  (arrival),
      .rd_valid (job_valid[c]),
      .rd_ready (job_pop[c]),
      .rd_data  (job[c]),
      .level    (job_level[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------
  logic                           credit_ok;
  cell_addr_t                     next_cell   [NUM_CHANNELS];
  frame_len_t                     next_remain [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] next_last;
  logic        [NUM_CHANNELS-1:0] is_discard;
  logic        [1:0]              extra       [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] eligible;
  logic        [NUM_CHANNELS-1:0] room_ok;
  logic        [5:0]              tx_free_q   [NUM_CHANNELS];

  assign credit_ok = credit_used_q < CREDIT_W'(RELEASE_B_DEPTH);

  // The MAC drives tx_free late in the cycle, so it is registered here and
  // the room test below keeps one more entry to spare for the extra cycle.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_tx_free
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_free_q[c] <= '0;
      end else begin
        tx_free_q[c] <= tx_free[c];
      end
    end
  end

  // A read needs room for its word, plus the word an edit adds after the
  // last cell, and two entries to spare against tx_free_q lagging two
  // writes. The test is registered. A channel is not eligible in the cycle
  // after it was read, also after a last cell, so the registered test always
  // includes its own reads, and a channel whose FIFO was empty is tested for
  // the largest increment.
  logic [NUM_CHANNELS-1:0] read_hot;
  logic [NUM_CHANNELS-1:0] read_hot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hot_s1 <= '0;
    end else begin
      read_hot_s1 <= read_hot;
    end
  end

  logic [NUM_CHANNELS-1:0] room_ok_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_room
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        room_ok_q[c] <= 1'b0;
      end else begin
        room_ok_q[c] <= (TX_CNT_W'(pending_q[c]) + TX_CNT_W'(job_valid[c] ? extra[c] : 2'd2)
                         + TX_CNT_W'(1)) < TX_CNT_W'(tx_free_q[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frames at the pins
  // ---------------------------------------------------------------------------
  // A frame has reached the pins once the channel holds fewer words than were
  // issued for the frame, counting the FIFO, the words the editor owes and
  // the writes of the last two cycles, which tx_free_q may not show yet. The
  // count is high by at most those writes, so a frame is never taken for one
  // at the pins before a word of it has left the FIFO. The flag stays set to
  // the frame's last read, also while a preempted frame waits.
  //
  // The FIFO of a preemptable channel drains into the MAC merge queue ahead
  // of the line, also while the frame waits behind an express frame or a
  // hold, so a word that has left it does not show that the frame is at the
  // pins. Its line also needs the port's progress report, which is busy from
  // the first byte of a preemptable frame at the pins to its last, also while
  // the frame is preempted, and lags the pins by up to 64 ns. For the same
  // reason a short FIFO does not make a preemptable line urgent while the
  // port reports five words or more in its FIFO and merge queue together.
  // That reserve is low only while a frame is open in the MAC, and it crosses
  // in two stages, so a low reserve also marks the line ahead of the report.
  logic [NUM_PORT_CHANNELS-1:0] write_s1;
  logic [NUM_PORT_CHANNELS-1:0] write_s2;
  logic [NUM_PORT_CHANNELS-1:0] at_pins_q;
  logic [TX_CNT_W-1:0]          frame_words_q [NUM_PORT_CHANNELS];
  logic [TX_CNT_W:0]            held          [NUM_PORT_CHANNELS];
  logic [NUM_PORT_CHANNELS-1:0] line_at;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1 <= '0;
      write_s2 <= '0;
    end else begin
      write_s1 <= edit_bm_tx_write[NUM_PORT_CHANNELS-1:0];
      write_s2 <= write_s1;
    end
  end

  for (genvar c = 0; c < NUM_PORT_CHANNELS; c++) begin : g_pins
    assign held[c] = (TX_CNT_W + 1)'(PORT_TX_FIFO_DEPTH) - (TX_CNT_W + 1)'(tx_free_q[c])
                   + (TX_CNT_W + 1)'(pending_q[c])
                   + (TX_CNT_W + 1)'(write_s1[c]) + (TX_CNT_W + 1)'(write_s2[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        at_pins_q[c]     <= 1'b0;
        frame_words_q[c] <= '0;
      end else begin
        if (read_hot[c] && !started_q[c]) begin
          at_pins_q[c]     <= 1'b0;
          frame_words_q[c] <= TX_CNT_W'(extra[c]);
        end else begin
          if (read_hot[c] && !at_pins_q[c]) begin
            frame_words_q[c] <= frame_words_q[c] + TX_CNT_W'(extra[c]);
          end
          if (started_q[c] && (held[c] < (TX_CNT_W + 1)'(frame_words_q[c]))) begin
            at_pins_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  logic [NUM_PORT_CHANNELS-1:0] line_reserve;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_line
    assign line_at[2*p]        = at_pins_q[2*p];
    assign line_at[2*p+1]      = at_pins_q[2*p+1]
                              && (mac_bm_pmac_busy[p] || !mac_bm_pmac_reserve[p]);
    assign line_reserve[2*p]   = 1'b0;
    assign line_reserve[2*p+1] = mac_bm_pmac_reserve[p];
  end

  // ---------------------------------------------------------------------------
  // Frame starts
  // ---------------------------------------------------------------------------
  // A port is busy while one of its channels has a frame in progress, and it
  // counts against regs_rd_frame_limit unless it is parked. A frame start on
  // an idle port, or the release of a parked one, takes an open start. The
  // count is registered, so the cycle after a start admits no other one.
  logic [NUM_PORTS-1:0]    port_busy;
  logic [NUM_PORTS-1:0]    port_counted;
  logic [PORT_COUNT_W-1:0] busy_count;
  logic                    at_limit;
  logic                    at_limit_q;
  logic [NUM_CHANNELS-1:0] start_ok;
  logic                    port_start;
  logic                    start_open_q;
  logic [NUM_PORTS-1:0]    stop_q;
  logic [NUM_PORTS-1:0]    parked_q;

  always_comb begin
    busy_count = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_busy[p]    = started_q[2*p] || started_q[2*p+1];
      port_counted[p] = port_busy[p] && !parked_q[p];
      busy_count      = busy_count + PORT_COUNT_W'(port_counted[p]);
    end
    at_limit = !(32'(busy_count) < 32'(regs_rd_frame_limit));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_open_q <= 1'b0;
      at_limit_q   <= 1'b0;
    end else begin
      start_open_q <= !at_limit && !port_start;
      at_limit_q   <= at_limit;
    end
  end

  // Port state from the MAC and the scheduler
  // The express channel is idle once its last frame is read in full and has
  // reached the line, which a stop does not cut short.
  logic [NUM_PORTS-1:0] tx_enable_q;
  logic [NUM_PORTS-1:0] hold_q;
  logic [NUM_PORTS-1:0] express_empty;
  logic [NUM_PORTS-1:0] express_idle;
  logic [NUM_PORTS-1:0] express_ready;
  logic [NUM_PORTS-1:0] pmac_in_use;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_enable_q <= '0;
      hold_q      <= '0;
    end else begin
      tx_enable_q <= mac_bm_tx_enable;
      hold_q      <= sch_bm_hold;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      express_empty[p] = !started_q[2*p] && (held[2*p] == '0);
      express_idle[p]  = !started_q[2*p] && ((held[2*p] == '0) || at_pins_q[2*p]);
      express_ready[p] = job_valid[2*p] && !is_discard[2*p] && room_ok_q[2*p];
      pmac_in_use[p]   = started_q[2*p+1] || job_valid[2*p+1] || (held[2*p+1] != '0)
                      || mac_bm_pmac_busy[p];
    end
  end

  // Start requests
  // An idle port whose TX_ENABLE is clear asks for no start, because its
  // line would not drain the frame. A parked port asks to be released once
  // its cause has ended, and it always waits in the start order. An express
  // request comes from an idle or parked port with an express frame ready
  // and, for an idle port, preemptable frames on its other channel.
  logic [NUM_PORTS-1:0]                port_request;
  logic [NUM_PORTS-1:0]                resume_request;
  logic [NUM_PORTS-1:0]                express_request;
  logic [NUM_PORTS-1:0]                request_q;
  logic [NUM_PORTS-1:0]                request_rise;
  logic [NUM_PORTS-1:0]                express_rise;
  logic [NUM_PORTS-1:0]                wait_q;
  logic                                start_wait_q;
  logic                                contended;
  logic [NUM_PORTS-1:0]                express_q;
  logic [NUM_PORTS-1:0]                express_first_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] first_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] express_age_q;
  logic [NUM_PORTS-1:0]                oldest_q;
  logic [NUM_PORTS-1:0]                victim_q;
  logic [NUM_PORTS-1:0]                budget_q;

  // A hold or a clear TX_ENABLE parks a port only while a port that is not
  // parked waits, so that an uncontended hold resumes at the MAC as before.
  assign contended = |(wait_q & ~parked_q);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      resume_request[p]  = parked_q[p] && tx_enable_q[p]
                        && (victim_q[p] || budget_q[p] || !hold_q[p] || express_ready[p]
                            || !contended);
      express_request[p] = tx_enable_q[p] && express_ready[p]
                        && (parked_q[p] || (!port_busy[p] && pmac_in_use[p]));
      port_request[p]    = resume_request[p]
                        || (!port_busy[p] && tx_enable_q[p]
                            && ((job_valid[2*p] && !is_discard[2*p] && room_ok_q[2*p])
                                || (job_valid[2*p+1] && !is_discard[2*p+1] && room_ok_q[2*p+1])));
      request_rise[p]    = port_request[p] && !request_q[p];
      express_rise[p]    = express_request[p] && !express_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q    <= '0;
      wait_q       <= '0;
      start_wait_q <= 1'b0;
      express_q    <= '0;
    end else begin
      request_q    <= port_request;
      wait_q       <= port_request & (wait_q | resume_request | {NUM_PORTS{at_limit}});
      start_wait_q <= |(port_request & (wait_q | resume_request | {NUM_PORTS{at_limit}}));
      express_q    <= express_request;
    end
  end

  // Request age. first_q[i][j], i < j, is set when port i asked first, and
  // express_age_q[i][j] when its express request came first. Two requests
  // of the same cycle go by port index.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q       <= '0;
      express_age_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = i + 1; j < NUM_PORTS; j++) begin
          if (request_rise[i] || request_rise[j]) begin
            first_q[i][j] <= request_rise[j];
          end
          if (express_rise[i] || express_rise[j]) begin
            express_age_q[i][j] <= express_rise[j];
          end
        end
      end
    end
  end

  // Oldest waiting port and oldest express request, registered
  logic [NUM_PORTS-1:0] oldest;
  logic [NUM_PORTS-1:0] express_first;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      oldest[i]        = wait_q[i];
      express_first[i] = express_q[i];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (j < i && wait_q[j] && first_q[j][i]) begin
          oldest[i] = 1'b0;
        end else if (j > i && wait_q[j] && !first_q[i][j]) begin
          oldest[i] = 1'b0;
        end
        if (j < i && express_q[j] && express_age_q[j][i]) begin
          express_first[i] = 1'b0;
        end else if (j > i && express_q[j] && !express_age_q[i][j]) begin
          express_first[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q        <= '0;
      express_first_q <= '0;
    end else begin
      oldest_q        <= oldest;
      express_first_q <= express_first & express_request;
    end
  end

  // Express budget of a busy port. Every express frame in progress during a
  // wait is charged its length and WAIT_CHARGE_BYTES once. The charges are
  // cleared while the port is idle or no port waits, and when a parked port
  // is released.
  localparam int SPENT_W = $clog2(EXPRESS_WAIT_BYTES + MAX_FRAME_BYTES + WAIT_CHARGE_BYTES + 1);

  logic [SPENT_W-1:0]   express_spent_q [NUM_PORTS];
  logic [SPENT_W-1:0]   express_spent   [NUM_PORTS];
  logic [NUM_PORTS-1:0] express_charged_q;
  logic [NUM_PORTS-1:0] express_allow_q;
  logic [NUM_PORTS-1:0] release_port;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      express_spent[p] = express_spent_q[p];
      if (!port_busy[p] || !start_wait_q || release_port[p]) begin
        express_spent[p] = '0;
      end else if (started_q[2*p] && !express_charged_q[p]) begin
        express_spent[p] = express_spent_q[p] + SPENT_W'(job[2*p].job.desc.length)
                         + SPENT_W'(WAIT_CHARGE_BYTES);
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_budget
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        express_spent_q[p]   <= '0;
        express_charged_q[p] <= 1'b0;
        express_allow_q[p]   <= 1'b1;
      end else begin
        express_spent_q[p]   <= express_spent[p];
        express_charged_q[p] <= port_busy[p] && start_wait_q && started_q[2*p];
        express_allow_q[p]   <= 32'(express_spent[p]) < EXPRESS_WAIT_BYTES;
      end
    end
  end

  // Start grants
  // An open start goes to the oldest waiting port while any port waits, and
  // else to any idle port. An express request at the limit takes a token
  // with the stop of a victim and starts at once, so the victim's line
  // drains beside it until its cut. The token serves one request at a time,
  // and no other start is granted while it is held, because a victim that
  // parks before the express read would otherwise give its place twice.
  logic                 token_q;
  logic [NUM_PORTS-1:0] token_owner_q;
  logic                 overlap_room_q;
  logic [NUM_PORTS-1:0] express_grant;
  logic [NUM_PORTS-1:0] order_grant;
  logic                 free_grant;

  always_comb begin
    free_grant = start_open_q && !start_wait_q && !token_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      express_grant[p] = token_q && token_owner_q[p];
      order_grant[p]   = oldest_q[p] && start_open_q && start_wait_q && !token_q;
      release_port[p]  = parked_q[p] && ((express_grant[p] && express_q[p])
                                        || (order_grant[p] && request_q[p]));
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_PORT_CHANNELS; c++) begin
      if (parked_q[c/2]) begin
        start_ok[c] = 1'b0;
      end else if (port_busy[c/2]) begin
        start_ok[c] = started_q[c]
                   || (!stop_q[c/2]
                       && (!start_wait_q || ((c % 2 == 0) && express_allow_q[c/2])));
      end else begin
        start_ok[c] = !stop_q[c/2] && tx_enable_q[c/2]
                   && (free_grant || order_grant[c/2] || ((c % 2 == 0) && express_grant[c/2]));
      end
    end
    start_ok[CPU_CHANNEL] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Stop and park
  // ---------------------------------------------------------------------------
  // A busy port whose line cannot drain is stopped while another port
  // waits: its TX_ENABLE is clear, or the scheduler holds it with no express
  // frame in hand. So is a busy port that has spent its express budget
  // during a wait, and a victim that makes room for an express request at
  // the limit. The port leaves the count once the MAC acknowledges the
  // stop, which needs a rise of mac_bm_stopped after it was seen low while
  // the stop was high. A stop rises only while mac_bm_stopped is low, so a
  // MAC that missed a short release cannot hold an old acknowledgement into
  // the next stop. A stop also stays low for four cycles after it falls,
  // because the MAC's synchronizer may miss a shorter low.
  logic [NUM_PORTS-1:0] stopped_low_q;
  logic [1:0]           stop_rest_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] stop_ready;
  logic [NUM_PORTS-1:0] preempt_active_q;
  logic [NUM_PORTS-1:0] off_cause;
  logic [NUM_PORTS-1:0] hold_cause;
  logic [NUM_PORTS-1:0] budget_cause;
  logic [NUM_PORTS-1:0] stop_keep;
  logic [NUM_PORTS-1:0] stop_acknowledged;
  logic [NUM_PORTS-1:0] port_ending;
  logic [NUM_PORTS-1:0] victim_candidate;
  logic [NUM_PORTS-1:0] victim_pick;
  logic                 token_take;
  logic                 token_done;
  logic [NUM_PORTS-1:0] token_owner;
  logic                 victim_found;
  port_t                last_victim_q;

  // A victim must cut soon: preemption is active on its port, and its
  // preemptable FIFO and merge queue hold five words, which carry its line
  // to the next permitted cut without another read. Victims are taken in
  // turn after the last one, so that no port pays for every request.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      off_cause[p]         = contended && !tx_enable_q[p];
      hold_cause[p]        = contended && hold_q[p] && express_idle[p] && !job_valid[2*p];
      budget_cause[p]      = start_wait_q && !express_allow_q[p] && started_q[2*p+1]
                          && express_idle[p];
      stop_keep[p]         = port_busy[p]
                          && (off_cause[p] || hold_cause[p]
                              || victim_q[p]
                              || (budget_q[p] && start_wait_q));
      stop_acknowledged[p] = stop_q[p] && !parked_q[p] && stopped_low_q[p] && mac_bm_stopped[p];
      // A port whose last cell is read in the cycle of its acknowledgement
      // is idle next and leaves the count without parking.
      port_ending[p]       = (read_hot[2*p] && next_last[2*p])
                          || (read_hot[2*p+1] && next_last[2*p+1]);
      stop_ready[p]        = !stop_q[p] && !mac_bm_stopped[p] && (stop_rest_q[p] == '0);
      victim_candidate[p]  = port_counted[p] && stop_ready[p]
                          && preempt_active_q[p] && !hold_q[p] && mac_bm_pmac_reserve[p]
                          && started_q[2*p+1] && express_empty[p] && !job_valid[2*p];
    end
    token_owner = express_first_q & express_request;
    token_take  = !token_q && (|token_owner) && at_limit_q && overlap_room_q
               && (|victim_candidate);
    victim_pick  = '0;
    victim_found = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!victim_found && victim_candidate[p] && (32'(p) > 32'(last_victim_q))) begin
        victim_pick[p] = token_take;
        victim_found   = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!victim_found && victim_candidate[p]) begin
        victim_pick[p] = token_take;
        victim_found   = 1'b1;
      end
    end
    token_done = |(token_owner_q & (release_port | ~express_request));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (token_owner_q[p] && (read_hot[2*p] && !port_busy[p])) begin
        token_done = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preempt_active_q <= '0;
      overlap_room_q   <= 1'b0;
      token_q          <= 1'b0;
      token_owner_q    <= '0;
      last_victim_q    <= '0;
    end else begin
      preempt_active_q <= mac_bm_preempt_active;
      overlap_room_q   <= 32'(busy_count) < 32'(regs_rd_frame_limit) + 2;
      if (token_take) begin
        token_q       <= 1'b1;
        token_owner_q <= token_owner;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (victim_pick[p]) last_victim_q <= port_t'(p);
        end
      end else if (token_done) begin
        token_q       <= 1'b0;
        token_owner_q <= '0;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stop_q[p]        <= 1'b0;
        parked_q[p]      <= 1'b0;
        stopped_low_q[p] <= 1'b0;
        victim_q[p]      <= 1'b0;
        budget_q[p]      <= 1'b0;
      end else begin
        if (parked_q[p]) begin
          if (release_port[p]) begin
            stop_q[p]   <= 1'b0;
            parked_q[p] <= 1'b0;
            victim_q[p] <= 1'b0;
            budget_q[p] <= 1'b0;
          end
        end else if (stop_q[p]) begin
          if (!stop_keep[p]) begin
            stop_q[p]   <= 1'b0;
            victim_q[p] <= 1'b0;
            budget_q[p] <= 1'b0;
          end else if (stop_acknowledged[p] && !port_ending[p]) begin
            parked_q[p] <= 1'b1;
          end
        end else if (port_counted[p] && stop_ready[p]
                     && (off_cause[p] || hold_cause[p] || budget_cause[p] || victim_pick[p])) begin
          stop_q[p]   <= 1'b1;
          victim_q[p] <= victim_pick[p];
          budget_q[p] <= budget_cause[p] && !off_cause[p] && !hold_cause[p] && !victim_pick[p];
        end
        stopped_low_q[p] <= stop_q[p] && (stopped_low_q[p] || !mac_bm_stopped[p]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stop_rest_q[p] <= '0;
      end else begin
        if (stop_q[p]) begin
          stop_rest_q[p] <= 2'd3;
        end else if (stop_rest_q[p] != '0) begin
          stop_rest_q[p] <= stop_rest_q[p] - 2'd1;
        end
      end
    end
  end

  assign bm_mac_stop = stop_q;

  // ---------------------------------------------------------------------------
  // Service ranks
  // ---------------------------------------------------------------------------
  // A channel whose frame is at the pins is nearly empty below LINE_URGENT_WORDS
  // and short below LINE_LOW_WORDS. A channel that is not at the pins, holds
  // fewer than START_WORDS and has issued fewer than START_WORDS of its frame
  // is starting it, and it goes ahead of the short ones so that a frame start
  // is not held behind frames that still have words in hand. The count of
  // issued words stops a channel whose earlier frame drains at the pins from
  // taking every read of that line ahead of the short ones.
  rank_t [NUM_PORT_CHANNELS-1:0] rank;
  logic  [NUM_PORT_CHANNELS-1:0] line_low;
  logic  [NUM_PORT_CHANNELS-1:0] line_low_q;

  always_comb begin
    for (int c = 0; c < NUM_PORT_CHANNELS; c++) begin
      logic line;
      line = started_q[c] && line_at[c];
      if (line && !line_reserve[c] && (held[c] < (TX_CNT_W + 1)'(LINE_URGENT_WORDS))) begin
        rank[c] = RANK_LINE_URGENT;
      end else if (!line && (held[c] < (TX_CNT_W + 1)'(START_WORDS))
                   && (!started_q[c] || (frame_words_q[c] < TX_CNT_W'(START_WORDS)))) begin
        rank[c] = RANK_START;
      end else if (line && (held[c] < (TX_CNT_W + 1)'(LINE_LOW_WORDS))) begin
        rank[c] = RANK_LINE_SHORT;
      end else begin
        rank[c] = RANK_FILL;
      end
      line_low[c] = (rank[c] == RANK_LINE_URGENT) || (rank[c] == RANK_LINE_SHORT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_low_q <= '0;
    end else begin
      line_low_q <= line_low;
    end
  end

  // The editor holds the first word of a frame whose edit removes bytes until
  // the next cell arrives, so that read writes nothing and the last read also
  // writes the tail word. Counting the held word as pending would rank the
  // channel one word low for the whole frame and starve it in ties.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic bank_ok;
      logic needs_credit;
      logic runs_behind;
      next_cell[c]   = started_q[c] ? cell_q[c] : job[c].job.desc.head;
      next_remain[c] = started_q[c] ? remain_q[c] : job[c].job.desc.length;
      next_last[c]   = next_remain[c] <= frame_len_t'(WORD_BYTES);
      is_discard[c]  = job[c].job.discard;
      runs_behind    = job[c].shrinks || (job[c].tail_slot && !job[c].grows);
      extra[c]       = 2'd1 + 2'(next_last[c] && job[c].tail_slot)
                     - 2'(!started_q[c] && runs_behind);
      bank_ok        = !(write_ram_valid_s1 && (write_ram_bank_s1 == next_cell[c].bank));
      room_ok[c]     = room_ok_q[c];
      needs_credit   = is_discard[c] || (next_last[c] && job[c].job.desc.multicast);
      if (is_discard[c]) begin
        eligible[c] = job_valid[c] && credit_ok;
      end else begin
        eligible[c] = job_valid[c] && !waiting_q[c] && !read_hot_s1[c] && bank_ok && room_ok[c]
                   && start_ok[c] && !idle_q && (!needs_credit || credit_ok);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CPU share
  // ---------------------------------------------------------------------------
  // Cycles since the CPU channel was last served, counted while it has a job
  // and room. At CPU_SHARE - 1 it goes ahead of the port channels.
  logic                    cpu_work;
  logic                    cpu_urgent;
  logic [CPU_WAIT_W-1:0]   cpu_wait_q;

  assign cpu_work   = job_valid[CPU_CHANNEL]
                   && (is_discard[CPU_CHANNEL] || room_ok[CPU_CHANNEL]);
  assign cpu_urgent = cpu_wait_q >= CPU_WAIT_W'(CPU_SHARE - 1);

  // ---------------------------------------------------------------------------
  // Fill share
  // ---------------------------------------------------------------------------
  // Cycles since a channel whose frame is not at the pins, or which holds
  // LINE_LOW_WORDS or more, was last served, counted while one is eligible.
  // At FILL_SHARE - 1 the frames at the pins that hold fewer step aside for
  // one pick, so frame starts and fills are never held for long.
  logic                    fill_ready;
  logic                    fill_urgent;
  logic [FILL_WAIT_W-1:0]  fill_wait_q;

  assign fill_ready  = |(eligible[NUM_PORT_CHANNELS-1:0] & ~line_low_q);
  assign fill_urgent = fill_ready && (fill_wait_q >= FILL_WAIT_W'(FILL_SHARE - 1));

  // ---------------------------------------------------------------------------
  // Service order
  // ---------------------------------------------------------------------------
  // The higher rank wins, and within a rank the channel with the most room
  // left. Ties go to the first channel at or after the one that follows the
  // last port channel served, so idle ports, which all show the same room,
  // take turns. Ranks and room metrics are compared pairwise a cycle ahead
  // and the order registered, so a pick uses the ranks, metrics and turn of
  // the previous cycle. The order only ranks channels that pass the room test
  // of the current cycle.
  metric_t                                               metric [NUM_PORT_CHANNELS];
  logic    [NUM_PORT_CHANNELS-1:0][NUM_PORT_CHANNELS-1:0] ahead_q;
  chan_t                                                 last_port_q;
  logic    [NUM_PORT_CHANNELS-1:0]                       before_turn;

  always_comb begin
    for (int c = 0; c < NUM_PORT_CHANNELS; c++) begin
      metric[c]      = metric_t'({1'b0, tx_free_q[c]}) - metric_t'({1'b0, pending_q[c]});
      before_turn[c] = chan_t'(c) <= last_port_q;
    end
  end

  // On a tie the lower channel goes first unless the turn lies between them.
  logic [NUM_PORT_CHANNELS-1:0][NUM_PORT_CHANNELS-1:0] room_ahead;

  always_comb begin
    for (int i = 0; i < NUM_PORT_CHANNELS; i++) begin
      for (int j = 0; j < NUM_PORT_CHANNELS; j++) begin
        if (i < j) begin
          room_ahead[i][j] = (metric[i] > metric[j])
                          || ((metric[i] == metric[j]) && !(before_turn[i] && !before_turn[j]));
        end else if (i > j) begin
          room_ahead[i][j] = (metric[i] > metric[j])
                          || ((metric[i] == metric[j]) && before_turn[j] && !before_turn[i]);
        end else begin
          room_ahead[i][j] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_PORT_CHANNELS; i++) begin
        for (int j = 0; j < NUM_PORT_CHANNELS; j++) begin
          ahead_q[i][j] <= i <= j;
        end
      end
    end else begin
      for (int i = 0; i < NUM_PORT_CHANNELS; i++) begin
        for (int j = 0; j < NUM_PORT_CHANNELS; j++) begin
          ahead_q[i][j] <= (rank[i] > rank[j])
                        || ((rank[i] == rank[j]) && room_ahead[i][j]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Service choice
  // ---------------------------------------------------------------------------
  // The CPU channel is served when no port channel can be, or when its share
  // is due.
  logic [NUM_PORT_CHANNELS-1:0] win;
  logic [NUM_PORT_CHANNELS-1:0] contend;
  logic                         port_valid;
  chan_t                        port_pick;
  logic                         pick_valid;
  logic                         pick_cpu;
  chan_t                        pick;
  logic [NUM_CHANNELS-1:0]      pick_hot;

  always_comb begin
    contend = eligible[NUM_PORT_CHANNELS-1:0] & ~(fill_urgent ? line_low_q : '0);
    for (int i = 0; i < NUM_PORT_CHANNELS; i++) begin
      win[i] = contend[i];
      for (int j = 0; j < NUM_PORT_CHANNELS; j++) begin
        if (j != i && contend[j] && !ahead_q[i][j]) begin
          win[i] = 1'b0;
        end
      end
    end
    port_valid = |win;
    port_pick  = '0;
    for (int i = 0; i < NUM_PORT_CHANNELS; i++) begin
      port_pick = port_pick | (win[i] ? chan_t'(i) : '0);
    end
    pick_cpu   = eligible[CPU_CHANNEL] && (cpu_urgent || !port_valid);
    pick_valid = port_valid || eligible[CPU_CHANNEL];
    pick       = pick_cpu ? chan_t'(CPU_CHANNEL) : port_pick;
    // one-hot copy of the pick, which steers the channel updates without
    // decoding the index
    pick_hot                 = '0;
    pick_hot[CPU_CHANNEL]    = pick_cpu;
    for (int i = 0; i < NUM_PORT_CHANNELS; i++) begin
      pick_hot[i] = win[i] && !pick_cpu;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpu_wait_q <= '0;
    end else begin
      if (pick_cpu) begin
        cpu_wait_q <= '0;
      end else if (cpu_work && !cpu_urgent) begin
        cpu_wait_q <= cpu_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait_q <= '0;
    end else begin
      if (|(win & ~line_low_q) && !pick_cpu) begin
        fill_wait_q <= '0;
      end else if (fill_ready && !fill_urgent) begin
        fill_wait_q <= fill_wait_q + 1'b1;
      end
    end
  end

  // Turn for ties
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port_q <= chan_t'(NUM_PORT_CHANNELS - 1);
    end else begin
      if (port_valid && !pick_cpu) begin
        last_port_q <= port_pick;
      end
    end
  end

  logic        issue_read;
  logic        issue_discard;
  logic        issue_last;
  logic        credit_take;
  reader_job_t issue_job;

  logic                    issue_multicast;

  assign issue_job     = job[pick];
  assign issue_discard = |(pick_hot & is_discard);
  assign issue_read    = |(pick_hot & ~is_discard);
  assign issue_last    = |(pick_hot & next_last);
  assign read_hot      = pick_hot & ~is_discard;

  always_comb begin
    issue_multicast = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      issue_multicast = issue_multicast || (pick_hot[c] && job[c].job.desc.multicast);
    end
  end

  always_comb begin
    port_start = 1'b0;
    for (int c = 0; c < NUM_PORT_CHANNELS; c++) begin
      port_start = port_start || (read_hot[c] && !port_busy[c/2]);
    end
    port_start = port_start || (|release_port);
  end

  assign credit_take  = issue_discard || (issue_read && issue_last && issue_multicast);
  assign rd_ram_valid = issue_read;
  assign rd_ram_cell  = next_cell[pick];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      job_pop[c] = pick_hot[c] && (is_discard[c] || next_last[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Channel updates
  // ---------------------------------------------------------------------------
  logic        read_valid_s1;
  logic        discard_valid_s1;
  chan_t       chan_s1;
  cell_addr_t  cell_s1;
  logic        start_s1;
  logic        last_s1;
  word_bytes_t bytes_s1;
  // The word count and tail flags of the job are used at issue only.
  /* verilator lint_off UNUSEDSIGNAL */
  reader_job_t job_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic picked;
    logic returned;

    assign picked   = read_hot[c];
    assign returned = read_valid_s1 && !last_s1 && (chan_s1 == chan_t'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q[c] <= 1'b0;
        waiting_q[c] <= 1'b0;
        cell_q[c]    <= '0;
        remain_q[c]  <= '0;
        pending_q[c] <= '0;
      end else begin
        if (picked) begin
          started_q[c] <= !next_last[c];
          waiting_q[c] <= !next_last[c];
          remain_q[c]  <= next_remain[c] - frame_len_t'(WORD_BYTES);
        end
        if (returned) begin
          waiting_q[c] <= 1'b0;
          cell_q[c]    <= ram_rd_next[cell_s1.bank];
        end
        if (picked || edit_bm_tx_write[c]) begin
          pending_q[c] <= pending_q[c] + (picked ? TX_CNT_W'(extra[c]) : '0)
                        - TX_CNT_W'(edit_bm_tx_write[c]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1    <= 1'b0;
      discard_valid_s1 <= 1'b0;
      idle_q           <= 1'b0;
      credit_used_q    <= '0;
      chan_s1          <= '0;
      cell_s1          <= '0;
      start_s1         <= 1'b0;
      last_s1          <= 1'b0;
      bytes_s1         <= '0;
    end else begin
      read_valid_s1    <= issue_read;
      discard_valid_s1 <= issue_discard;
      idle_q           <= issue_read && issue_last && issue_job.tail_slot;
      if (credit_take || ref_rd_credit_return || rel_rd_credit_return) begin
        credit_used_q <= credit_used_q + CREDIT_W'(credit_take)
                       - CREDIT_W'(ref_rd_credit_return) - CREDIT_W'(rel_rd_credit_return);
      end
      if (pick_valid) begin
        chan_s1  <= pick;
        cell_s1  <= next_cell[pick];
        start_s1 <= !started_q[pick];
        last_s1  <= issue_last;
        bytes_s1 <= issue_last ? word_bytes_t'(next_remain[pick]) : word_bytes_t'(WORD_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      job_s1 <= issue_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  logic done_s1;

  assign done_s1 = discard_valid_s1 || (read_valid_s1 && last_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_edit_valid   <= 1'b0;
      bm_sch_job_done <= '0;
    end else begin
      bm_edit_valid   <= read_valid_s1;
      bm_sch_job_done <= '0;
      if (done_s1) begin
        bm_sch_job_done[chan_s1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      bm_edit_word <= '{channel: chan_s1,
                        start:   start_s1,
                        last:    last_s1,
                        bytes:   bytes_s1,
                        desc:    job_s1.job.desc,
                        data:    ram_rd_data[cell_s1.bank]};
    end
  end

  // Free stage
  // A sole copy frees its cell one cycle after the read, in step with the
  // release engine's frees, which share the stack port.
  assign rd_rel_push_next = read_valid_s1 && !job_s1.job.desc.multicast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stack_push <= 1'b0;
    end else begin
      rd_stack_push <= rd_rel_push_next;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      rd_stack_cell <= cell_s1;
    end
  end

  assign rd_ref_valid = done_s1;
  assign rd_ref_op    = '{head:         job_s1.job.desc.head,
                          cells:        job_s1.cells,
                          egress_queue: job_s1.egress_queue,
                          multicast:    job_s1.job.desc.multicast,
                          discard:      job_s1.job.discard};

endmodule
