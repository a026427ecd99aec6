// =============================================================================
// arn_sch_hold.sv : guard hold of the preemptable frame on the line
// =============================================================================

module arn_sch_hold
  import arn_pkg::*;
  import arn_sch_pkg::*;
(
  input  logic                              core_clk,
  input  logic                              core_rst_n,

  input  logic       [7:0]                  regs_hold_overhead,
  input  logic       [15:0]                 regs_hold_guard_band,
  input  logic       [BYTE_TIME_W-1:0]      regs_hold_byte_time,
  input  logic       [15:0]                 regs_hold_advance,

  // preemptable picks
  input  logic                              sel_hold_push,
  input  tclass_t                           sel_hold_class,
  input  frame_len_t                        sel_hold_length,

  // gate state
  input  class_mask_t                       gate_hold_open,
  input  open_ns_t   [NUM_CLASSES-1:0]      gate_hold_open_ns,
  input  class_mask_t                       gate_hold_unlimited,

  // MAC merge sublayer
  input  logic                              mac_sch_preempt_active,
  input  logic                              mac_sch_pmac_busy,
  input  frame_len_t                        mac_sch_pmac_sent,
  input  pmac_ended_t                       mac_sch_pmac_ended,
  input  logic       [1:0]                  mac_sch_add_frag_size,
  input  logic                              mac_sch_pmac_flush,

  output logic                              hold_sch_guard
);

  // Frames picked and not yet reported ended: 2 jobs, 12 frames of two words
  // in the 25 words of the transmit FIFO and queue, the frame on the line and
  // one ended frame whose report is still crossing (Egress Scheduler, 7.2).
  localparam int FRAMES   = 16;
  localparam int INDEX_W  = $clog2(FRAMES);
  localparam int PTR_W    = INDEX_W + 1;
  localparam int REMAIN_W = 18;
  localparam int HOLD_W   = REMAIN_W + BYTE_TIME_W;
  localparam int SLOTS    = 2;                                 // the frame on the line, the next
  localparam int LINE     = 0;
  localparam int NEXT     = 1;
  // The next frame is judged once fewer than 64 x (1 + addFragSize) + 76
  // bytes of the line frame are reported unsent: its last 64 x (1 +
  // addFragSize) - 4, plus the 80 byte times of report lag.
  localparam int NEXT_WINDOW = 140;

  typedef struct packed {
    logic                active;
    logic                busy;
    frame_len_t          sent;
    pmac_ended_t         ended;
    logic [1:0]          frag_size;
    logic                flush;
  } report_t;

  typedef struct packed {
    tclass_t             tclass;
    frame_len_t          length;
    logic [REMAIN_W-1:0] wire_bytes;                           // with overhead and guard band
  } pmac_frame_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  report_t                      report_q;
  pmac_frame_t                  push_frame;
  pmac_frame_t                  frames_q [FRAMES];
  logic [PTR_W-1:0]             write_ptr_q;
  logic [PTR_W-1:0]             read_ptr_q;
  pmac_ended_t                  ended_seen_q;
  pmac_ended_t                  ended_new;
  logic [PTR_W-1:0]             level;
  logic [PTR_W-1:0]             retire;
  logic [PTR_W-1:0]             line_ptr;
  logic                         line_valid;
  pmac_frame_t                  line_frame;
  logic                         push;
  logic                         push_ready;

  pmac_frame_t                  next_frame;
  logic                         next_valid;
  logic [REMAIN_W-1:0]          frag_extra;
  logic [REMAIN_W-1:0]          line_unsent;
  logic [REMAIN_W-1:0]          next_window;
  logic                         near_end;

  pmac_frame_t [SLOTS-1:0]      slot_frame;
  logic        [SLOTS-1:0]      slot_valid;
  logic        [SLOTS-1:0]      slot_busy;
  logic        [SLOTS-1:0]      whole;
  logic [REMAIN_W-1:0]          remain         [SLOTS];
  logic [15:0]                  advance        [SLOTS];
  logic        [SLOTS-1:0]      remain_valid_q;
  tclass_t                      remain_class_q [SLOTS];
  logic [REMAIN_W-1:0]          remain_q       [SLOTS];
  logic        [SLOTS-1:0]      remain_whole_q;
  logic [HOLD_W-1:0]            product        [SLOTS];
  logic [15:0]                  advance_q      [SLOTS];
  logic        [SLOTS-1:0]      product_valid_q;
  tclass_t                      product_class_q [SLOTS];
  logic [HOLD_W-1:0]            product_q      [SLOTS];
  logic        [SLOTS-1:0]      need_valid_q;
  tclass_t                      need_class_q   [SLOTS];
  logic [OPEN_W:0]              need_q         [SLOTS];
  logic        [SLOTS-1:0]      fits;

  // ---------------------------------------------------------------------------
  // MAC report, registered at the input
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= '{active: mac_sch_preempt_active,
                    busy: mac_sch_pmac_busy,
                    sent: mac_sch_pmac_sent,
                    ended: mac_sch_pmac_ended,
                    frag_size: mac_sch_add_frag_size,
                    flush: mac_sch_pmac_flush};
    end
  end

  // ---------------------------------------------------------------------------
  // Preemptable frames in pick order
  // ---------------------------------------------------------------------------
  // Every preemptable pick is recorded, whatever the state of preemption,
  // because the MAC sends them all in that order on its preemptable channel.
  assign push_frame = '{tclass: sel_hold_class,
                        length: sel_hold_length,
                        wire_bytes: REMAIN_W'(sel_hold_length) + REMAIN_W'(regs_hold_overhead)
                                    + REMAIN_W'(regs_hold_guard_band)};

  assign level      = write_ptr_q - read_ptr_q;
  assign push_ready = (level != PTR_W'(FRAMES));
  assign push       = sel_hold_push && push_ready && !report_q.flush;

  // Frames ended since the last report are retired in the cycle in which the
  // report arrives, so the oldest frame left always belongs to the busy and
  // sent values shown with it. Ends beyond the frames recorded are dropped.
  assign ended_new  = report_q.ended - ended_seen_q;
  assign retire     = (PTR_W'(ended_new) > level) ? level : PTR_W'(ended_new);
  assign line_ptr   = read_ptr_q + retire;
  assign line_valid = (retire != level);
  assign line_frame = frames_q[line_ptr[INDEX_W-1:0]];
  assign next_valid = (level - retire) > PTR_W'(1);
  assign next_frame = frames_q[INDEX_W'(line_ptr[INDEX_W-1:0] + 1'b1)];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      ended_seen_q <= '0;
    end else if (report_q.flush) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      ended_seen_q <= report_q.ended;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      read_ptr_q   <= line_ptr;
      ended_seen_q <= report_q.ended;
    end
  end

  always_ff @(posedge core_clk) begin
    if (push) begin
      frames_q[write_ptr_q[INDEX_W-1:0]] <= push_frame;
    end
  end

  // ---------------------------------------------------------------------------
  // Remainder
  // ---------------------------------------------------------------------------
  // The bytes already sent are a lower bound, so the remainder is an upper
  // bound. Each addFragSize step adds 128 bytes to the longest run to the
  // next permitted cut, which HOLD_ADVANCE covers for addFragSize 0.
  //
  // A frame that has not started is held unless its gate is open for its
  // first fragment, or, while preemption is off, for the whole frame. A
  // whole frame cannot be cut, so only the release path to the pins
  // matters, and that is shorter than MIN_LATENCY, which the open time
  // already leaves out. HOLD_ADVANCE is not added for it.
  //
  // The next frame can start before the end of the line frame is reported,
  // so it is judged as not started during the line frame's last bytes. The
  // hold can then cut the line frame only within those bytes.
  assign frag_extra  = REMAIN_W'({report_q.frag_size, FRAG_STEP_W'(0)});
  assign line_unsent = (report_q.sent < line_frame.length)
                       ? REMAIN_W'(line_frame.length - report_q.sent) : '0;
  assign next_window = REMAIN_W'(NEXT_WINDOW) + (frag_extra >> 1);
  assign near_end    = report_q.busy && (line_unsent < next_window);

  assign slot_frame[LINE] = line_frame;
  assign slot_valid[LINE] = line_valid;
  assign slot_busy[LINE]  = report_q.busy;
  assign slot_frame[NEXT] = next_frame;
  assign slot_valid[NEXT] = next_valid && near_end;
  assign slot_busy[NEXT]  = 1'b0;

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot

    assign whole[k] = !slot_busy[k] && !report_q.active;

    always_comb begin
      if (whole[k]) begin
        remain[k] = slot_frame[k].wire_bytes;
      end else if (slot_busy[k]) begin
        remain[k] = slot_frame[k].wire_bytes - REMAIN_W'(slot_frame[k].length) + line_unsent
                    + frag_extra;
      end else begin
        remain[k] = slot_frame[k].wire_bytes - REMAIN_W'(slot_frame[k].length) + frag_extra;
      end
    end

    // -------------------------------------------------------------------------
    // Remainder against the open time
    // -------------------------------------------------------------------------
    // Each stage carries the class, validity and advance of its own frame.
    // These four stages and the report register are part of HOLD_ADVANCE.
    assign product[k] = HOLD_W'(remain_q[k]) * HOLD_W'(regs_hold_byte_time);
    assign advance[k] = remain_whole_q[k] ? '0 : regs_hold_advance;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        remain_valid_q[k]  <= 1'b0;
        remain_class_q[k]  <= '0;
        remain_q[k]        <= '0;
        remain_whole_q[k]  <= 1'b0;
        product_valid_q[k] <= 1'b0;
        product_class_q[k] <= '0;
        product_q[k]       <= '0;
        advance_q[k]       <= '0;
        need_valid_q[k]    <= 1'b0;
        need_class_q[k]    <= '0;
        need_q[k]          <= '0;
      end else begin
        remain_valid_q[k]  <= slot_valid[k] && !report_q.flush;
        remain_class_q[k]  <= slot_frame[k].tclass;
        remain_q[k]        <= remain[k];
        remain_whole_q[k]  <= whole[k];
        product_valid_q[k] <= remain_valid_q[k];
        product_class_q[k] <= remain_class_q[k];
        product_q[k]       <= product[k];
        advance_q[k]       <= advance[k];
        need_valid_q[k]    <= product_valid_q[k];
        need_class_q[k]    <= product_class_q[k];
        need_q[k]          <= (OPEN_W + 1)'(product_q[k][HOLD_W-1:FRAC_W])
                              + (OPEN_W + 1)'(product_q[k][FRAC_W-1:0] != '0)
                              + (OPEN_W + 1)'(advance_q[k]);
      end
    end

    assign fits[k] = !need_valid_q[k]
                     || (gate_hold_open[need_class_q[k]]
                         && (gate_hold_unlimited[need_class_q[k]]
                             || (need_q[k] <= (OPEN_W + 1)'(gate_hold_open_ns[need_class_q[k]]))));

  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hold_sch_guard <= 1'b0;
    end else begin
      hold_sch_guard <= (fits != '1);
    end
  end

endmodule
