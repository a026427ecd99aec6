// =============================================================================
// arn_bm_refcount.sv : multicast reference counts and copy completion
// =============================================================================

module arn_bm_refcount
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,

  // init sweep
  input  logic          init_sweep_valid,
  input  cell_addr_t    init_sweep_cell,

  // copies admitted, one frame a cycle
  input  logic          adm_ref_valid,
  input  cell_addr_t    adm_ref_head,
  input  copy_count_t   adm_ref_copies,

  // copies leaving the reader
  input  logic          rd_ref_valid,
  input  done_op_t      rd_ref_op,

  // results
  output logic          ref_adm_uncharge_valid,
  output uncharge_t     ref_adm_uncharge,
  output logic          ref_rel_valid,
  output release_req_t  ref_rel_req,
  output logic          ref_rd_credit_return
);

  // The count of admitted copies is written once per frame. Departed copies
  // are counted in a second RAM, which the last copy sets back to zero, so
  // the admission write never meets the reader's read-modify-write.
  logic          op_valid_s1;
  done_op_t      op_s1;
  copy_count_t   copies_rdata;
  copy_count_t   departed_rdata;
  logic          last_write_valid_q;
  cell_addr_t    last_write_head_q;
  copy_count_t   last_write_value_q;
  copy_count_t   departed;
  copy_count_t   departed_next;
  logic          last_copy;
  logic          departed_we;
  cell_addr_t    departed_waddr;
  copy_count_t   departed_wdata;

  // ---------------------------------------------------------------------------
  // Count RAMs
  // ---------------------------------------------------------------------------
  arn_ram_1r1w #(
    .WIDTH (COPY_W),
    .DEPTH (NUM_CELLS)
  ) u_copies_ram (
    .clk     (clk),
    .rd_en   (rd_ref_valid && rd_ref_op.multicast),
    .rd_addr (rd_ref_op.head),
    .rd_data (copies_rdata),
    .wr_en   (adm_ref_valid),
    .wr_addr (adm_ref_head),
    .wr_data (adm_ref_copies)
  );

  arn_ram_1r1w #(
    .WIDTH (COPY_W),
    .DEPTH (NUM_CELLS)
  ) u_departed_ram (
    .clk     (clk),
    .rd_en   (rd_ref_valid && rd_ref_op.multicast),
    .rd_addr (rd_ref_op.head),
    .rd_data (departed_rdata),
    .wr_en   (departed_we),
    .wr_addr (departed_waddr),
    .wr_data (departed_wdata)
  );

  // ---------------------------------------------------------------------------
  // Decrement
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= rd_ref_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_ref_valid) begin
      op_s1 <= rd_ref_op;
    end
  end

  // The previous operation writes in the cycle this one reads, and the RAM
  // returns the old value then, so that write is forwarded.
  assign departed = (last_write_valid_q && (last_write_head_q == op_s1.head))
                  ? last_write_value_q : departed_rdata;
  assign departed_next = departed + 1'b1;
  assign last_copy     = departed_next >= copies_rdata;

  always_comb begin
    departed_we    = 1'b0;
    departed_waddr = op_s1.head;
    departed_wdata = last_copy ? '0 : departed_next;
    if (init_sweep_valid) begin
      departed_we    = 1'b1;
      departed_waddr = init_sweep_cell;
      departed_wdata = '0;
    end else if (op_valid_s1 && op_s1.multicast) begin
      departed_we    = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid_q <= 1'b0;
      last_write_head_q  <= '0;
      last_write_value_q <= '0;
    end else begin
      last_write_valid_q <= op_valid_s1 && op_s1.multicast;
      if (op_valid_s1 && op_s1.multicast) begin
        last_write_head_q  <= op_s1.head;
        last_write_value_q <= departed_wdata;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic release_s1;

  assign release_s1 = op_s1.multicast ? last_copy : op_s1.discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_adm_uncharge_valid <= 1'b0;
      ref_rel_valid          <= 1'b0;
      ref_rd_credit_return   <= 1'b0;
      ref_adm_uncharge       <= '0;
      ref_rel_req            <= '0;
    end else begin
      ref_adm_uncharge_valid <= op_valid_s1;
      ref_rel_valid          <= op_valid_s1 && release_s1;
      ref_rd_credit_return   <= op_valid_s1 && (op_s1.multicast || op_s1.discard)
                             && !release_s1;
      if (op_valid_s1) begin
        ref_adm_uncharge <= '{egress_queue: op_s1.egress_queue, cells: op_s1.cells};
        ref_rel_req      <= '{head: op_s1.head, cells: op_s1.cells};
      end
    end
  end

endmodule
