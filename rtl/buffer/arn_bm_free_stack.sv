// =============================================================================
// arn_bm_free_stack.sv : free cell stack of one bank
// =============================================================================

module arn_bm_free_stack
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  output logic                 stack_init_done,

  // allocation
  input  logic                 alloc_stack_pop,
  output logic [BANK_AW-1:0]   stack_alloc_index,
  output logic                 stack_alloc_ready,

  // frees from the reader (0) and the release engine (1)
  input  logic [1:0]           free_stack_push,
  input  logic [1:0][BANK_AW-1:0] free_stack_index,

  output cell_count_t          stack_free_count
);

  localparam int WORDS       = BANK_CELLS / 2;
  localparam int WORD_AW     = $clog2(WORDS);
  localparam int WORD_CNT_W  = $clog2(WORDS + 1);
  localparam int CACHE_AW    = $clog2(STACK_CACHE_DEPTH);
  localparam int LEVEL_W     = CACHE_AW + 1;

  typedef logic [BANK_AW-1:0] index_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  index_t                  cache_q [STACK_CACHE_DEPTH];
  logic [CACHE_AW-1:0]     head_q;
  logic [LEVEL_W-1:0]      level_q;
  logic [WORD_CNT_W-1:0]   words_q;
  logic                    fill_pending_q;
  logic                    sweep_busy_q;
  logic [WORD_AW-1:0]      sweep_word_q;
  cell_count_t             free_count_q;

  logic                    spill;
  logic                    fill;
  logic [1:0]              removed;
  logic [2:0]              inserted;
  logic [CACHE_AW-1:0]     tail;
  logic [STACK_CACHE_DEPTH-1:0] cache_we;
  index_t                  cache_wdata [STACK_CACHE_DEPTH];
  index_t                  insert_data [4];
  logic [3:0]              insert_valid;

  logic                    ram_en;
  logic                    ram_we;
  logic [WORD_AW-1:0]      ram_addr;
  logic [2*BANK_AW-1:0]    ram_wdata;
  logic [2*BANK_AW-1:0]    ram_rdata;

  // ---------------------------------------------------------------------------
  // Cache traffic
  // ---------------------------------------------------------------------------
  assign stack_alloc_index = cache_q[head_q];
  // The allocation bank is registered, so a bank is offered for the next
  // cycle only if it keeps a cached cell after this cycle's pop.
  assign stack_alloc_ready = fill_pending_q || (level_q > LEVEL_W'(alloc_stack_pop));
  assign stack_free_count  = free_count_q;
  assign stack_init_done   = !sweep_busy_q;

  // A spill moves the two entries behind the popped one. A fill is asked for
  // while the cache, counting the words on their way, is at or below the
  // fill level, so the data returning a cycle later always finds room.
  assign spill = !sweep_busy_q && (level_q >= LEVEL_W'(STACK_SPILL_LEVEL));
  assign fill  = !sweep_busy_q && !spill && (words_q != '0) && !fill_pending_q
              && (level_q <= LEVEL_W'(STACK_FILL_LEVEL));

  assign removed  = 2'(alloc_stack_pop) + (spill ? 2'd2 : 2'd0);
  assign inserted = 3'(free_stack_push[0]) + 3'(free_stack_push[1])
                  + (fill_pending_q ? 3'd2 : 3'd0);
  assign tail     = head_q + level_q[CACHE_AW-1:0];

  // inserts packed in order at the tail
  always_comb begin
    insert_valid = {fill_pending_q, fill_pending_q, free_stack_push};
    insert_data  = '{free_stack_index[0], free_stack_index[1],
                     ram_rdata[BANK_AW-1:0], ram_rdata[2*BANK_AW-1:BANK_AW]};
  end

  always_comb begin
    logic [CACHE_AW-1:0] position;
    cache_we    = '0;
    cache_wdata = cache_q;
    position    = tail;
    for (int k = 0; k < 4; k++) begin
      if (insert_valid[k]) begin
        cache_we[position]    = 1'b1;
        cache_wdata[position] = insert_data[k];
        position              = position + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STACK_CACHE_DEPTH; i++) begin
      if (cache_we[i]) begin
        cache_q[i] <= cache_wdata[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q         <= '0;
      level_q        <= '0;
      fill_pending_q <= 1'b0;
    end else begin
      if ((removed != '0) || (inserted != '0)) begin
        head_q  <= head_q + CACHE_AW'(removed);
        level_q <= level_q - LEVEL_W'(removed) + LEVEL_W'(inserted);
      end
      fill_pending_q <= fill;
    end
  end

  // ---------------------------------------------------------------------------
  // Stack RAM, two entries a word
  // ---------------------------------------------------------------------------
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = words_q[WORD_AW-1:0];
    ram_wdata = {cache_q[head_q + CACHE_AW'(alloc_stack_pop) + 1'b1],
                 cache_q[head_q + CACHE_AW'(alloc_stack_pop)]};
    if (sweep_busy_q) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_word_q;
      ram_wdata = {index_t'({sweep_word_q, 1'b1}), index_t'({sweep_word_q, 1'b0})};
    end else if (spill) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
    end else if (fill) begin
      ram_en    = 1'b1;
      ram_addr  = WORD_AW'(words_q - 1'b1);
    end
  end

  arn_ram_1rw #(
    .WIDTH (2 * BANK_AW),
    .DEPTH (WORDS)
  ) u_stack_ram (
    .clk   (clk),
    .en    (ram_en),
    .we    (ram_we),
    .addr  (ram_addr),
    .wdata (ram_wdata),
    .rdata (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Sweep, word count and free count
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy_q <= 1'b1;
      sweep_word_q <= '0;
      words_q      <= WORD_CNT_W'(WORDS);
      free_count_q <= cell_count_t'(BANK_CELLS);
    end else begin
      if (sweep_busy_q) begin
        sweep_word_q <= sweep_word_q + 1'b1;
        if (sweep_word_q == WORD_AW'(WORDS - 1)) begin
          sweep_busy_q <= 1'b0;
        end
      end
      if (spill) begin
        words_q <= words_q + 1'b1;
      end else if (fill) begin
        words_q <= words_q - 1'b1;
      end
      if (alloc_stack_pop || (free_stack_push != '0)) begin
        free_count_q <= free_count_q + cell_count_t'(free_stack_push[0])
                      + cell_count_t'(free_stack_push[1]) - cell_count_t'(alloc_stack_pop);
      end
    end
  end

endmodule
