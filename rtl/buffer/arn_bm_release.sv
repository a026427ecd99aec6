// =============================================================================
// arn_bm_release.sv : release engine and link RAM
// =============================================================================

module arn_bm_release
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  // link RAM write, with every data write
  input  logic                 write_ram_valid_s1,
  input  cell_addr_t           write_ram_cell_s1,
  input  cell_addr_t           write_ram_next_s1,

  // records leaving admission, and chains to release
  input  logic                 adm_rel_valid,
  input  logic                 adm_rel_release,
  input  chan_t                adm_rel_chan,
  input  release_req_t         adm_rel_req,
  input  logic                 ref_rel_valid,
  input  release_req_t         ref_rel_req,
  output logic                 rel_rd_credit_return,

  // frees, the second through the reader's port when it is idle
  input  logic                 rd_rel_push_next,
  output logic [1:0]           rel_stack_push,
  output cell_addr_t           rel_stack_cell0,
  output cell_addr_t           rel_stack_cell1,

  // closed FIFO room, for admission
  output logic [NUM_CHANNELS-1:0] rel_adm_segment,
  output logic                 rel_adm_closed_full,

  // status
  output cell_count_t          rel_adm_pending,
  output logic                 rel_regs_busy
);

  localparam int SLOT_W = $clog2(RELEASE_SLOTS);

  localparam int CHAN_COUNT_W = $clog2(RELEASE_SLOTS + 1);
  localparam int CLOSED_LW    = $clog2(RELEASE_A_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Channel segments
  // ---------------------------------------------------------------------------
  // A channel's frames form one chain, so released frames that follow each
  // other on a channel are one segment and wait as one entry. A kept frame
  // ends the segment, which then waits in the closed FIFO.
  logic                     released;
  logic                     kept;
  logic                     close;
  logic [NUM_CHANNELS-1:0]  seg_valid_q;
  release_req_t             seg_q [NUM_CHANNELS];
  chan_t                    seg_rotate_q;
  logic [NUM_CHANNELS-1:0]  seg_ready;
  logic                     seg_pick_valid;
  chan_t                    seg_pick;
  logic                     load_segment;

  // A frame cut at its first word has no cell, and its head is the head of
  // the channel's next frame, so it leaves the segment as it is.
  assign released = adm_rel_valid && adm_rel_release && (adm_rel_req.cells != '0);
  assign kept     = adm_rel_valid && !adm_rel_release;
  assign close    = kept && seg_valid_q[adm_rel_chan];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q  <= '0;
      seg_rotate_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        seg_q[c] <= '0;
      end
    end else begin
      if (load_segment) begin
        seg_valid_q[seg_pick] <= 1'b0;
        seg_rotate_q          <= (seg_pick == chan_t'(NUM_CHANNELS - 1)) ? '0 : seg_pick + 1'b1;
      end
      if (released) begin
        seg_valid_q[adm_rel_chan] <= 1'b1;
        if (seg_valid_q[adm_rel_chan]) begin
          seg_q[adm_rel_chan].cells <= seg_q[adm_rel_chan].cells + adm_rel_req.cells;
        end else begin
          seg_q[adm_rel_chan] <= adm_rel_req;
        end
      end
      if (kept) begin
        seg_valid_q[adm_rel_chan] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request FIFOs
  // ---------------------------------------------------------------------------
  // The FIFO ready outputs are only looked at by the bound checker. The
  // copy FIFO is guarded by the reader's credits, the closed FIFO by
  // admission, which refuses a frame that could close a segment while the
  // FIFO has one entry left.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          closed_fifo_ready;
  logic          copy_fifo_ready;
  logic [$clog2(RELEASE_B_DEPTH+1)-1:0] copy_fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLOSED_LW-1:0] closed_fifo_level;
  logic          closed_fifo_valid;
  logic          closed_fifo_pop;
  release_req_t  closed_fifo_req;
  logic          copy_fifo_valid;
  logic          copy_fifo_pop;
  release_req_t  copy_fifo_req;

  arn_fifo #(
    .WIDTH ($bits(release_req_t)),
    .DEPTH (RELEASE_A_DEPTH)
  ) u_closed_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_valid (close),
    .wr_ready (closed_fifo_ready),
    .wr_data  (seg_q[adm_rel_chan]),
    .rd_valid (closed_fifo_valid),
    .rd_ready (closed_fifo_pop),
    .rd_data  (closed_fifo_req),
    .level    (closed_fifo_level)
  );

  arn_fifo #(
    .WIDTH ($bits(release_req_t)),
    .DEPTH (RELEASE_B_DEPTH)
  ) u_copy_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_valid (ref_rel_valid),
    .wr_ready (copy_fifo_ready),
    .wr_data  (ref_rel_req),
    .rd_valid (copy_fifo_valid),
    .rd_ready (copy_fifo_pop),
    .rd_data  (copy_fifo_req),
    .level    (copy_fifo_level)
  );

  assign rel_rd_credit_return = copy_fifo_pop;
  assign rel_adm_segment      = seg_valid_q;
  assign rel_adm_closed_full  = closed_fifo_level >= CLOSED_LW'(RELEASE_A_DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Chain slots
  // ---------------------------------------------------------------------------
  logic        [RELEASE_SLOTS-1:0] slot_active_q;
  logic        [RELEASE_SLOTS-1:0] slot_waiting_q;
  logic        [RELEASE_SLOTS-1:0] slot_segment_q;
  cell_addr_t                      slot_cell_q      [RELEASE_SLOTS];
  cell_count_t                     slot_remaining_q [RELEASE_SLOTS];
  logic        [SLOT_W-1:0]        rotate_q;

  logic        [RELEASE_SLOTS-1:0] more;
  logic        [RELEASE_SLOTS-1:0] ready;
  logic        [1:0]               pick_valid;
  logic        [SLOT_W-1:0]        pick [2];
  logic        [1:0]               pick_read;
  logic                            load_valid;
  logic        [SLOT_W-1:0]        load_slot;
  release_req_t                    load_req;
  logic                            load_copy;
  logic                            prefer_copy_q;

  logic        [1:0]               link_read_valid_s1;
  logic        [SLOT_W-1:0]        link_read_slot_s1 [2];
  logic        [BANK_W-1:0]        link_read_bank_s1 [2];
  logic        [NUM_BANKS-1:0][CELL_AW-1:0] link_rdata;

  // A slot is ready when its cell is known and, unless the cell is the last
  // of its chain, the link RAM bank of that cell is not being written. A
  // second slot is freed in the same cycle through the reader's stack port
  // when the reader leaves it idle, provided its link read goes to another
  // bank, so the engine catches up after lost cycles.
  always_comb begin
    for (int s = 0; s < RELEASE_SLOTS; s++) begin
      more[s]  = slot_remaining_q[s] > cell_count_t'(1);
      ready[s] = slot_active_q[s] && !slot_waiting_q[s]
              && !(more[s] && write_ram_valid_s1
                   && (slot_cell_q[s].bank == write_ram_cell_s1.bank));
    end
    pick_valid = '0;
    pick[0]    = '0;
    pick[1]    = '0;
    for (int k = RELEASE_SLOTS - 1; k >= 0; k--) begin
      if (ready[SLOT_W'(rotate_q + SLOT_W'(k))]) begin
        pick_valid[0] = 1'b1;
        pick[0]       = SLOT_W'(rotate_q + SLOT_W'(k));
      end
    end
    for (int k = RELEASE_SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] slot;
      slot = SLOT_W'(rotate_q + SLOT_W'(k));
      if (ready[slot] && (slot != pick[0]) && !rd_rel_push_next
          && !(more[slot] && more[pick[0]]
               && (slot_cell_q[slot].bank == slot_cell_q[pick[0]].bank))) begin
        pick_valid[1] = pick_valid[0];
        pick[1]       = slot;
      end
    end
    pick_read[0] = pick_valid[0] && more[pick[0]];
    pick_read[1] = pick_valid[1] && more[pick[1]];
  end

  // Segments keep two slots free for the FIFOs, and a segment is not
  // loaded while a record of its channel leaves admission.
  logic [CHAN_COUNT_W-1:0] segment_slots;
  logic                    slot_free;
  logic                    fifo_waiting;

  always_comb begin
    segment_slots = '0;
    for (int s = 0; s < RELEASE_SLOTS; s++) begin
      segment_slots = segment_slots + CHAN_COUNT_W'(slot_active_q[s] && slot_segment_q[s]);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      seg_ready[c] = seg_valid_q[c] && !(adm_rel_valid && (adm_rel_chan == chan_t'(c)));
    end
    seg_pick_valid = 1'b0;
    seg_pick       = '0;
    for (int k = NUM_CHANNELS - 1; k >= 0; k--) begin
      int c;
      c = int'(seg_rotate_q) + k;
      if (c >= NUM_CHANNELS) begin
        c = c - NUM_CHANNELS;
      end
      if (seg_ready[c]) begin
        seg_pick_valid = 1'b1;
        seg_pick       = chan_t'(c);
      end
    end

    slot_free = 1'b0;
    load_slot = '0;
    for (int s = RELEASE_SLOTS - 1; s >= 0; s--) begin
      if (!slot_active_q[s]) begin
        slot_free = 1'b1;
        load_slot = SLOT_W'(s);
      end
    end
    fifo_waiting = closed_fifo_valid || copy_fifo_valid;
    load_copy    = copy_fifo_valid && (!closed_fifo_valid || prefer_copy_q);
    load_segment = slot_free && !fifo_waiting && seg_pick_valid
                && (segment_slots < CHAN_COUNT_W'(SEGMENT_SLOTS));
    load_valid   = slot_free && (fifo_waiting || load_segment);
    if (!fifo_waiting) begin
      load_req = seg_q[seg_pick];
    end else if (load_copy) begin
      load_req = copy_fifo_req;
    end else begin
      load_req = closed_fifo_req;
    end
  end

  // Loads alternate between the two FIFOs while both wait, so the reader's
  // releases, and with them its credits, keep moving.
  assign closed_fifo_pop = slot_free && fifo_waiting && !load_copy;
  assign copy_fifo_pop   = slot_free && fifo_waiting && load_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_copy_q <= 1'b0;
    end else begin
      if (slot_free && fifo_waiting) begin
        prefer_copy_q <= !load_copy;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active_q  <= '0;
      slot_waiting_q <= '0;
      slot_segment_q <= '0;
      rotate_q       <= '0;
      for (int s = 0; s < RELEASE_SLOTS; s++) begin
        slot_cell_q[s]      <= '0;
        slot_remaining_q[s] <= '0;
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (link_read_valid_s1[r]) begin
          slot_waiting_q[link_read_slot_s1[r]] <= 1'b0;
          slot_cell_q[link_read_slot_s1[r]]    <= cell_addr_t'(link_rdata[link_read_bank_s1[r]]);
        end
        if (pick_valid[r]) begin
          if (pick_read[r]) begin
            slot_waiting_q[pick[r]]   <= 1'b1;
            slot_remaining_q[pick[r]] <= slot_remaining_q[pick[r]] - 1'b1;
          end else begin
            slot_active_q[pick[r]] <= 1'b0;
          end
        end
      end
      if (pick_valid[0]) begin
        rotate_q <= pick[0] + 1'b1;
      end
      if (load_valid) begin
        slot_active_q[load_slot]    <= 1'b1;
        slot_segment_q[load_slot]   <= load_segment;
        slot_cell_q[load_slot]      <= load_req.head;
        slot_remaining_q[load_slot] <= load_req.cells;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link RAM, banked like the data
  // ---------------------------------------------------------------------------
  // The write always wins its bank. Link data is valid in the cycle after
  // the read only, so it is taken into the slot then.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_link_bank
    logic                write_hit;
    logic [1:0]          read_hit;
    logic [BANK_AW-1:0]  addr;

    assign write_hit = write_ram_valid_s1 && (write_ram_cell_s1.bank == BANK_W'(b));
    assign read_hit  = {pick_read[1] && (slot_cell_q[pick[1]].bank == BANK_W'(b)),
                        pick_read[0] && (slot_cell_q[pick[0]].bank == BANK_W'(b))};
    assign addr      = write_hit   ? write_ram_cell_s1.index
                     : read_hit[0] ? slot_cell_q[pick[0]].index
                     :               slot_cell_q[pick[1]].index;

    arn_ram_1rw #(
      .WIDTH (CELL_AW),
      .DEPTH (BANK_CELLS)
    ) u_link_ram (
      .clk   (clk),
      .en    (write_hit || (read_hit != '0)),
      .we    (write_hit),
      .addr  (addr),
      .wdata (write_ram_next_s1),
      .rdata (link_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_read_valid_s1 <= '0;
      for (int r = 0; r < 2; r++) begin
        link_read_slot_s1[r] <= '0;
        link_read_bank_s1[r] <= '0;
      end
    end else begin
      link_read_valid_s1 <= pick_read;
      for (int r = 0; r < 2; r++) begin
        if (pick_read[r]) begin
          link_read_slot_s1[r] <= pick[r];
          link_read_bank_s1[r] <= slot_cell_q[pick[r]].bank;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frees and pending count
  // ---------------------------------------------------------------------------
  // The frees are registered, which takes the slot choice off the path
  // into the stack caches. A cell stays in the pending count until it is
  // pushed.
  cell_count_t pending_q;
  logic [1:0]  free_valid_q;
  cell_addr_t  free_cell_q [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= '0;
    end else begin
      free_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      if (pick_valid[r]) begin
        free_cell_q[r] <= slot_cell_q[pick[r]];
      end
    end
  end

  assign rel_stack_push  = free_valid_q;
  assign rel_stack_cell0 = free_cell_q[0];
  assign rel_stack_cell1 = free_cell_q[1];

  // The release verdict of admission can come late in the cycle, so both
  // sums are formed and the verdict selects one.
  cell_count_t pending_base;
  cell_count_t pending_released;

  assign pending_base     = pending_q + (ref_rel_valid ? ref_rel_req.cells : '0)
                          - cell_count_t'(free_valid_q[0]) - cell_count_t'(free_valid_q[1]);
  assign pending_released = pending_base + adm_rel_req.cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= released ? pending_released : pending_base;
    end
  end

  assign rel_adm_pending = pending_q;
  assign rel_regs_busy   = (pending_q != '0);

endmodule
