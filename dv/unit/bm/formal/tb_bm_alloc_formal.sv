// =============================================================================
// tb_bm_alloc_formal.sv : proof of the free stacks and the write path
// =============================================================================

// The write path and the four free stacks run with free writes and with
// frees of any two written cells in a cycle. Besides the ownership
// properties, the invariants of the init sequence, the stack counts and the
// pre-allocated cells are asserted.
module tb_bm_alloc_formal
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input logic              clk,
  input logic              wr_go,
  input chan_t             wr_chan,
  input logic              wr_last,
  input logic [1:0]        free_go,
  input cell_addr_t        free_cell0,
  input cell_addr_t        free_cell1
);

  localparam int CACHE_AW    = $clog2(STACK_CACHE_DEPTH);
  localparam int STACK_WORDS = BANK_CELLS / 2;

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Write path and free stacks
  // ---------------------------------------------------------------------------
  logic                              bm_init_done;
  logic                              fwd_bm_wr_valid;
  chan_word_t                        fwd_bm_wr_word;
  cell_addr_t                        bm_fwd_wr_cell;
  logic                              bm_fwd_wr_cut;
  logic                              write_adm_stored;
  logic [NUM_BANKS-1:0]              stack_init_done;
  logic                              init_sweep_valid;
  logic [BANK_AW-1:0]                init_sweep_index;
  logic [NUM_BANKS-1:0]              alloc_stack_pop;
  logic [NUM_BANKS-1:0][BANK_AW-1:0] stack_alloc_index;
  logic [NUM_BANKS-1:0]              stack_alloc_ready;
  cell_count_t [NUM_BANKS-1:0]       stack_free_count;
  logic                              write_ram_valid_s1;
  cell_addr_t                        write_ram_cell_s1;
  cell_addr_t                        write_ram_next_s1;
  word_data_t                        write_ram_data_s1;
  logic [1:0]                        free_valid;
  logic [NUM_CHANNELS-1:0]           in_frame_q;

  assign fwd_bm_wr_valid = rst_n && bm_init_done && wr_go && (wr_chan < chan_t'(NUM_CHANNELS));

  always_comb begin
    fwd_bm_wr_word       = '0;
    fwd_bm_wr_word.start = !in_frame_q[wr_chan];
    fwd_bm_wr_word.last  = wr_last;
    fwd_bm_wr_word.bytes = word_bytes_t'(WORD_BYTES);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= '0;
    end else if (fwd_bm_wr_valid) begin
      in_frame_q[wr_chan] <= !wr_last;
    end
  end

  arn_bm_write u_write (
    .clk                (clk),
    .rst_n              (rst_n),
    .stack_init_done    (&stack_init_done),
    .init_sweep_valid   (init_sweep_valid),
    .init_sweep_index   (init_sweep_index),
    .bm_init_done       (bm_init_done),
    .fwd_bm_wr_valid    (fwd_bm_wr_valid),
    .fwd_bm_wr_chan     (wr_chan),
    .fwd_bm_wr_word     (fwd_bm_wr_word),
    .bm_fwd_wr_cell     (bm_fwd_wr_cell),
    .bm_fwd_wr_cut      (bm_fwd_wr_cut),
    .write_adm_stored   (write_adm_stored),
    .alloc_stack_pop    (alloc_stack_pop),
    .stack_alloc_index  (stack_alloc_index),
    .stack_alloc_ready  (stack_alloc_ready),
    .stack_free_count   (stack_free_count),
    .write_ram_valid_s1 (write_ram_valid_s1),
    .write_ram_cell_s1  (write_ram_cell_s1),
    .write_ram_next_s1  (write_ram_next_s1),
    .write_ram_data_s1  (write_ram_data_s1)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [1:0]              push;
    logic [1:0][BANK_AW-1:0] push_index;

    assign push       = {free_valid[1] && (free_cell1.bank == BANK_W'(b)),
                         free_valid[0] && (free_cell0.bank == BANK_W'(b))};
    assign push_index = {free_cell1.index, free_cell0.index};

    arn_bm_free_stack u_free_stack (
      .clk               (clk),
      .rst_n             (rst_n),
      .stack_init_done   (stack_init_done[b]),
      .alloc_stack_pop   (alloc_stack_pop[b]),
      .stack_alloc_index (stack_alloc_index[b]),
      .stack_alloc_ready (stack_alloc_ready[b]),
      .free_stack_push   (push),
      .free_stack_index  (push_index),
      .stack_free_count  (stack_free_count[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Shadow owner of every cell
  // ---------------------------------------------------------------------------
  // taken_q: off the free stacks. written_q: written since it was taken, so
  // no longer a channel's pre-allocated cell and free to be released.
  logic [NUM_CELLS-1:0] taken_q;
  logic [NUM_CELLS-1:0] written_q;
  logic [NUM_CELLS-1:0] popped;
  logic [NUM_CELLS-1:0] pushed;
  logic [NUM_CELLS-1:0] stored;

  assign free_valid[0] = rst_n && free_go[0] && taken_q[free_cell0] && written_q[free_cell0];
  assign free_valid[1] = rst_n && free_go[1] && taken_q[free_cell1] && written_q[free_cell1]
                      && !(free_valid[0] && (free_cell0 == free_cell1));

  always_comb begin
    for (int x = 0; x < NUM_CELLS; x++) begin
      cell_addr_t addr;
      addr      = cell_addr_t'(x);
      popped[x] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        popped[x] = popped[x] || (alloc_stack_pop[b] && (addr.bank == BANK_W'(b))
                                  && (addr.index == stack_alloc_index[b]));
      end
      pushed[x] = (free_valid[0] && (free_cell0 == addr)) || (free_valid[1] && (free_cell1 == addr));
      stored[x] = write_ram_valid_s1 && (write_ram_cell_s1 == addr);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q   <= '0;
      written_q <= '0;
    end else begin
      for (int x = 0; x < NUM_CELLS; x++) begin
        if (popped[x]) begin
          taken_q[x]   <= 1'b1;
          written_q[x] <= 1'b0;
        end else if (pushed[x]) begin
          taken_q[x]   <= 1'b0;
          written_q[x] <= 1'b0;
        end else if (stored[x]) begin
          written_q[x] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free stack contents
  // ---------------------------------------------------------------------------
  // A cell is on its bank's stack when it is in the live part of the cache,
  // in a stack RAM word below the word count, or in the RAM word on its way
  // back into the cache.
  logic [4:0] on_stack [NUM_CELLS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stack
    logic [CACHE_AW-1:0]  head;
    logic [CACHE_AW:0]    level;
    logic [1:0]           words;
    logic                 fill;
    logic [2*BANK_AW-1:0] fill_data;
    logic [BANK_AW-1:0]   cache [STACK_CACHE_DEPTH];
    logic [2*BANK_AW-1:0] ram [STACK_WORDS];

    assign head      = g_bank[b].u_free_stack.head_q;
    assign level     = g_bank[b].u_free_stack.level_q;
    assign words     = 2'(g_bank[b].u_free_stack.words_q);
    assign fill      = g_bank[b].u_free_stack.fill_pending_q;
    assign fill_data = g_bank[b].u_free_stack.ram_rdata;

    for (genvar e = 0; e < STACK_CACHE_DEPTH; e++) begin : g_entry
      assign cache[e] = g_bank[b].u_free_stack.cache_q[e];
    end
    for (genvar w = 0; w < STACK_WORDS; w++) begin : g_word
      assign ram[w] = g_bank[b].u_free_stack.u_stack_ram.g_flops.mem[w];
    end

    for (genvar i = 0; i < BANK_CELLS; i++) begin : g_cell
      logic [4:0] count;

      always_comb begin
        count = '0;
        for (int e = 0; e < STACK_CACHE_DEPTH; e++) begin
          if (((CACHE_AW + 1)'(CACHE_AW'(e - head)) < level) && (cache[e] == BANK_AW'(i))) begin
            count = count + 1'b1;
          end
        end
        for (int w = 0; w < STACK_WORDS; w++) begin
          if (2'(w) < words) begin
            count = count + 5'(ram[w][BANK_AW-1:0] == BANK_AW'(i))
                          + 5'(ram[w][2*BANK_AW-1:BANK_AW] == BANK_AW'(i));
          end
        end
        if (fill) begin
          count = count + 5'(fill_data[BANK_AW-1:0] == BANK_AW'(i))
                        + 5'(fill_data[2*BANK_AW-1:BANK_AW] == BANK_AW'(i));
        end
      end

      assign on_stack[i * NUM_BANKS + b] = count;
    end
  end

  logic [CACHE_AW:0] level_of [NUM_BANKS];
  logic [31:0] free_sum;

  always_comb begin
    free_sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_sum = free_sum + 32'(stack_free_count[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      for (int x = 0; x < NUM_CELLS; x++) begin
        // one place: taken or on its stack, never both and never neither
        if (stack_init_done == '1) begin
          assert (5'(taken_q[x]) + on_stack[x] == 5'd1);
        end
        // a cell leaves a stack only while free
        assert (!popped[x] || !taken_q[x]);
        // a write lands only on a cell its channel holds unwritten
        assert (!stored[x] || (taken_q[x] && !written_q[x]));
      end
      assert (!bm_init_done || (free_sum + 32'($countones(taken_q)) == 32'(NUM_CELLS)));
      // the init sequence, the stacks and the write path stay consistent,
      // which makes the properties above inductive
      assert (u_write.init_state_q != 2'd3);
      if (u_write.init_state_q == 2'd0) begin
        assert (taken_q == '0);
        assert (!write_ram_valid_s1);
      end else begin
        assert (stack_init_done == '1);
      end
      if (u_write.init_state_q == 2'd1) begin
        assert (u_write.init_count_q < CELL_AW'(NUM_CHANNELS));
        assert ($countones(taken_q) == 32'(u_write.init_count_q));
        assert (!write_ram_valid_s1);
      end
      if (stack_init_done == '1) begin
        assert (!u_write.alloc_ok_q || (level_of[u_write.alloc_bank_q] != '0));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (bm_init_done || ((u_write.init_state_q == 2'd1) && (CELL_AW'(c) < u_write.init_count_q))) begin
          assert (taken_q[u_write.prealloc_q[c]] && !written_q[u_write.prealloc_q[c]]);
          for (int d = 0; d < c; d++) begin
            assert (u_write.prealloc_q[c] != u_write.prealloc_q[d]);
          end
        end
      end
      // the cell being written is no longer any channel's pre-allocated cell
      assert ((written_q & ~taken_q) == '0);
      if (!bm_init_done) begin
        assert (written_q == '0);
        assert (!write_ram_valid_s1);
      end
      if (write_ram_valid_s1) begin
        assert (taken_q[write_ram_cell_s1] && !written_q[write_ram_cell_s1]);
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          assert (u_write.prealloc_q[c] != write_ram_cell_s1);
        end
      end
      if (bm_init_done) begin
        assert ($countones(taken_q & ~written_q) == NUM_CHANNELS + int'(write_ram_valid_s1));
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stack_check
    assign level_of[b] = g_stack[b].level;

    always_comb begin
      if (rst_n && g_bank[b].u_free_stack.sweep_busy_q) begin
        assert (g_stack[b].level == '0);
        assert (!g_stack[b].fill);
        assert (g_stack[b].words == 2'(STACK_WORDS));
      end
      if (rst_n && (u_write.init_state_q == 2'd0)) begin
        assert (stack_free_count[b] == cell_count_t'(BANK_CELLS));
        assert (g_bank[b].u_free_stack.sweep_busy_q == (u_write.init_count_q < CELL_AW'(STACK_WORDS)));
        assert (!g_bank[b].u_free_stack.sweep_busy_q
                || (CELL_AW'(g_bank[b].u_free_stack.sweep_word_q) == u_write.init_count_q));
      end
      // the sweep leaves every word it passed holding its two cells, and a
      // fill returns the word it has just taken off the stack
      if (rst_n && g_bank[b].u_free_stack.sweep_busy_q) begin
        for (int w = 0; w < STACK_WORDS; w++) begin
          if (w < int'(g_bank[b].u_free_stack.sweep_word_q)) begin
            assert (g_stack[b].ram[w] == {BANK_AW'(2 * w + 1), BANK_AW'(2 * w)});
          end
        end
      end
      if (rst_n && g_stack[b].fill) begin
        assert (g_stack[b].fill_data == g_stack[b].ram[g_stack[b].words[0]]);
        assert (g_stack[b].level <= (CACHE_AW + 1)'(STACK_FILL_LEVEL + 2));
      end
      if (rst_n && (stack_init_done == '1)) begin
        assert (g_stack[b].level <= (CACHE_AW + 1)'(STACK_CACHE_DEPTH));
        assert (g_stack[b].words <= 2'(STACK_WORDS));
        assert (32'(stack_free_count[b]) == 32'(g_stack[b].level) + 2 * 32'(g_stack[b].words)
                                           + 2 * 32'(g_stack[b].fill));
      end
    end
  end

endmodule
