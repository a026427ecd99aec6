// =============================================================================
// arn_bm_write.sv : cell allocation, ingress writes and init sequence
// =============================================================================

module arn_bm_write
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,

  // initialisation
  input  logic                              stack_init_done,
  output logic                              init_sweep_valid,
  output logic [BANK_AW-1:0]                init_sweep_index,
  output logic                              bm_init_done,

  // ingress writes
  input  logic                              fwd_bm_wr_valid,
  input  chan_t                             fwd_bm_wr_chan,
  // Only the data and the start flag are used, because the reader rebuilds
  // the framing from the frame length.
  /* verilator lint_off UNUSEDSIGNAL */
  input  chan_word_t                        fwd_bm_wr_word,
  /* verilator lint_on UNUSEDSIGNAL */
  output cell_addr_t                        bm_fwd_wr_cell,
  output logic                              bm_fwd_wr_cut,
  output logic                              write_adm_stored,

  // free stacks
  output logic       [NUM_BANKS-1:0]        alloc_stack_pop,
  input  logic       [NUM_BANKS-1:0][BANK_AW-1:0] stack_alloc_index,
  input  logic       [NUM_BANKS-1:0]        stack_alloc_ready,
  input  cell_count_t [NUM_BANKS-1:0]       stack_free_count,

  // data and link RAM write, one cycle after the request
  output logic                              write_ram_valid_s1,
  output cell_addr_t                        write_ram_cell_s1,
  output cell_addr_t                        write_ram_next_s1,
  output word_data_t                        write_ram_data_s1
);

  typedef enum logic [1:0] {
    INIT_SWEEP = 2'd0,
    INIT_ALLOC = 2'd1,
    INIT_DONE  = 2'd2
  } init_state_t;

  init_state_t           init_state_q;
  logic [CELL_AW-1:0]    init_count_q;
  cell_addr_t            prealloc_q [NUM_CHANNELS];
  logic [BANK_W-1:0]     alloc_bank_q;
  logic                  alloc_ok_q;
  logic [BANK_W-1:0]     rotate_q;
  logic [BANK_W-1:0]     alloc_bank_d;
  logic                  alloc_ok_d;
  logic                  pop;
  chan_t                 pop_chan;
  cell_addr_t            pop_cell;
  logic [NUM_CHANNELS-1:0] cut_q;
  logic                  cut;
  logic                  stored;

  // ---------------------------------------------------------------------------
  // Init sequence
  // ---------------------------------------------------------------------------
  // The sweep clears one reference entry of every bank a cycle, then every
  // channel takes its first cell, one channel a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state_q <= INIT_SWEEP;
      init_count_q <= '0;
    end else begin
      unique case (init_state_q)
        INIT_SWEEP: begin
          init_count_q <= init_count_q + 1'b1;
          if (init_count_q == CELL_AW'(BANK_CELLS - 1)) begin
            init_state_q <= INIT_ALLOC;
            init_count_q <= '0;
          end
        end
        INIT_ALLOC: begin
          if (stack_init_done && alloc_ok_q) begin
            init_count_q <= init_count_q + 1'b1;
            if (init_count_q == CELL_AW'(NUM_CHANNELS - 1)) begin
              init_state_q <= INIT_DONE;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign init_sweep_valid = (init_state_q == INIT_SWEEP);
  assign init_sweep_index = BANK_AW'(init_count_q);
  assign bm_init_done     = (init_state_q == INIT_DONE);

  // ---------------------------------------------------------------------------
  // Allocation bank
  // ---------------------------------------------------------------------------
  // The bank with the most free cells is taken, ties going to the first bank
  // at or after the rotation pointer. A bank that will have no cached cell
  // left after this cycle's pop is passed over, because the choice is
  // registered.
  always_comb begin
    logic [NUM_BANKS-1:0] wins;
    alloc_bank_d = '0;
    alloc_ok_d   = |stack_alloc_ready;
    for (int b = 0; b < NUM_BANKS; b++) begin
      wins[b] = stack_alloc_ready[b];
      for (int j = 0; j < NUM_BANKS; j++) begin
        if ((j != b) && stack_alloc_ready[j]) begin
          if (stack_free_count[j] > stack_free_count[b]) begin
            wins[b] = 1'b0;
          end else if ((stack_free_count[j] == stack_free_count[b])
                       && (BANK_W'(j - rotate_q) < BANK_W'(b - rotate_q))) begin
            wins[b] = 1'b0;
          end
        end
      end
    end
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (wins[b]) begin
        alloc_bank_d = BANK_W'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_bank_q <= '0;
      alloc_ok_q   <= 1'b0;
      rotate_q     <= '0;
    end else begin
      alloc_bank_q <= alloc_bank_d;
      alloc_ok_q   <= alloc_ok_d;
      if (pop) begin
        rotate_q <= alloc_bank_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame cut
  // ---------------------------------------------------------------------------
  // A write that finds no cell to take is not stored, and neither is any
  // later word of its frame. The channel keeps its pre-allocated cell, so
  // the stored part of the frame still links to the head of the next frame.
  assign cut    = fwd_bm_wr_valid
               && (!alloc_ok_q || (cut_q[fwd_bm_wr_chan] && !fwd_bm_wr_word.start));
  assign stored = fwd_bm_wr_valid && !cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else begin
      if (fwd_bm_wr_valid) begin
        cut_q[fwd_bm_wr_chan] <= cut;
      end
    end
  end

  assign write_adm_stored = stored;

  // ---------------------------------------------------------------------------
  // Pre-allocated cells
  // ---------------------------------------------------------------------------
  assign pop      = stored
                 || ((init_state_q == INIT_ALLOC) && stack_init_done && alloc_ok_q);
  assign pop_chan = fwd_bm_wr_valid ? fwd_bm_wr_chan : chan_t'(init_count_q);
  assign pop_cell = '{index: stack_alloc_index[alloc_bank_q], bank: alloc_bank_q};

  always_comb begin
    alloc_stack_pop = '0;
    alloc_stack_pop[alloc_bank_q] = pop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        prealloc_q[c] <= '0;
      end
    end else begin
      if (pop) begin
        prealloc_q[pop_chan] <= pop_cell;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // The cell is returned for a cut write too, because the head of a frame
  // cut at its first word is the head of the channel's next frame.
  logic write_cut_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ram_valid_s1 <= 1'b0;
      write_cut_s1       <= 1'b0;
      write_ram_cell_s1  <= '0;
      write_ram_next_s1  <= '0;
    end else begin
      write_ram_valid_s1 <= stored;
      write_cut_s1       <= cut;
      if (fwd_bm_wr_valid) begin
        write_ram_cell_s1 <= prealloc_q[fwd_bm_wr_chan];
        write_ram_next_s1 <= pop_cell;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stored) begin
      write_ram_data_s1 <= fwd_bm_wr_word.data;
    end
  end

  assign bm_fwd_wr_cell = write_ram_cell_s1;
  assign bm_fwd_wr_cut  = write_cut_s1;

endmodule
