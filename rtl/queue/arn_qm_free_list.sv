// =============================================================================
// arn_qm_free_list.sv : descriptor free stack with register cache
// =============================================================================

module arn_qm_free_list
  import arn_pkg::*;
  import arn_qm_pkg::*;
(
  input  logic        core_clk,
  input  logic        core_rst_n,
  output logic        free_init_done,

  // allocation, from the cache top
  output logic        free_link_avail,
  output desc_addr_t  free_link_addr,
  input  logic        link_free_alloc,

  // return
  input  logic        link_free_push,
  input  desc_addr_t  link_free_addr,

  output desc_count_t free_regs_count
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                             ready_q;
  desc_count_t                      stack_ptr_q;
  desc_count_t                      fresh_q;
  logic                             fresh_left;
  desc_addr_t [CACHE_DEPTH-1:0]     cache_q;
  desc_addr_t [CACHE_DEPTH-1:0]     cache_next;
  logic       [CACHE_W-1:0]         cache_count_q;
  logic       [CACHE_W-1:0]         cache_top;
  logic                             refill_pending_q;
  logic                             refill_fresh_q;
  desc_addr_t                       refill_fresh_addr_q;
  logic                             refill;
  logic                             refill_fresh;
  logic                             spill;
  desc_addr_t                       spill_addr;

  logic                             ram_en;
  logic                             ram_we;
  desc_addr_t                       ram_addr;
  desc_addr_t                       ram_wdata;
  desc_addr_t                       ram_rdata;

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  // The free descriptors are the stack and those never handed out, counted
  // from fresh_q up. Those are taken in index order once the stack is empty,
  // so the stack RAM needs no initialisation sweep.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end
  end

  assign free_init_done = ready_q;
  assign fresh_left     = (fresh_q != desc_count_t'(NUM_DESC));

  // ---------------------------------------------------------------------------
  // Cache refill and spill
  // ---------------------------------------------------------------------------
  assign spill        = ready_q && (cache_count_q > CACHE_W'(CACHE_SPILL_LEVEL)) && !refill_pending_q;
  assign refill       = ready_q && !spill && ((stack_ptr_q != '0) || fresh_left)
                        && ((cache_count_q + CACHE_W'(refill_pending_q)) < CACHE_W'(CACHE_FILL_LEVEL));
  assign refill_fresh = refill && (stack_ptr_q == '0);

  assign free_link_avail = (cache_count_q != '0);
  assign free_link_addr  = cache_q[cache_count_q - 1'b1];

  // Pops come off the top, allocation first, and pushes land above what is left.
  always_comb begin
    cache_next = cache_q;
    cache_top  = cache_count_q;
    if (link_free_alloc) begin
      cache_top = cache_top - 1'b1;
    end
    spill_addr = cache_q[cache_top - 1'b1];
    if (spill) begin
      cache_top = cache_top - 1'b1;
    end
    if (link_free_push) begin
      cache_next[cache_top] = link_free_addr;
      cache_top             = cache_top + 1'b1;
    end
    if (refill_pending_q) begin
      cache_next[cache_top] = refill_fresh_q ? refill_fresh_addr_q : ram_rdata;
      cache_top             = cache_top + 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cache_count_q    <= '0;
      refill_pending_q <= 1'b0;
      refill_fresh_q   <= 1'b0;
      stack_ptr_q      <= '0;
      fresh_q          <= '0;
    end else begin
      cache_count_q    <= cache_top;
      refill_pending_q <= refill;
      refill_fresh_q   <= refill_fresh;
      if (spill) begin
        stack_ptr_q <= stack_ptr_q + 1'b1;
      end else if (refill && !refill_fresh) begin
        stack_ptr_q <= stack_ptr_q - 1'b1;
      end
      if (refill_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (refill_fresh) begin
      refill_fresh_addr_q <= desc_addr_t'(fresh_q);
    end
  end

  always_ff @(posedge core_clk) begin
    if (link_free_alloc || spill || link_free_push || refill_pending_q) begin
      cache_q <= cache_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stack RAM
  // ---------------------------------------------------------------------------
  assign ram_en    = spill || (refill && !refill_fresh);
  assign ram_we    = spill;
  assign ram_addr  = spill ? desc_addr_t'(stack_ptr_q) : desc_addr_t'(stack_ptr_q - 1'b1);
  assign ram_wdata = spill_addr;

  arn_ram_1rw #(
    .WIDTH (DESC_AW),
    .DEPTH (NUM_DESC)
  ) u_stack_ram (
    .clk   (core_clk),
    .en    (ram_en),
    .we    (ram_we),
    .addr  (ram_addr),
    .wdata (ram_wdata),
    .rdata (ram_rdata)
  );

  assign free_regs_count = stack_ptr_q + desc_count_t'(cache_count_q) + desc_count_t'(refill_pending_q)
                           + (desc_count_t'(NUM_DESC) - fresh_q);

endmodule
