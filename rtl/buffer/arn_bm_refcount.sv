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
  input  logic [BANK_AW-1:0] init_sweep_index,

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
  output cell_count_t   ref_adm_deciding,
  output logic          ref_adm_deciding_add,
  output logic          ref_rel_valid,
  output release_req_t  ref_rel_req,
  output logic          ref_rd_credit_return
);

  // One count of copies still to leave per head cell, in one-port banks
  // chosen by the head's bank. Each bank takes one access a cycle, given in
  // this order: the init sweep, the count set at admission, the write-back of
  // a decrement, the read of a decrement. Admission is never held, so a
  // decrement waits in a FIFO while its bank is taken. Every entry of that
  // FIFO holds a release credit of the reader, so it cannot overflow.
  typedef struct packed {
    logic        valid;
    cell_addr_t  head;
    copy_count_t count;
  } count_write_t;

  typedef struct packed {
    cell_addr_t  head;
    cell_count_t cells;
    logic        multicast;
    logic        discard;
  } decrement_t;

  // ---------------------------------------------------------------------------
  // Copy charges
  // ---------------------------------------------------------------------------
  logic      op_valid_s1;
  logic      op_deciding_s1;
  uncharge_t op_charge_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= rd_ref_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_ref_valid) begin
      op_deciding_s1 <= rd_ref_op.multicast || rd_ref_op.discard;
      op_charge_s1   <= '{egress_queue: rd_ref_op.egress_queue, cells: rd_ref_op.cells};
    end
  end

  logic uncharge_deciding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_adm_uncharge_valid <= 1'b0;
      uncharge_deciding_q    <= 1'b0;
      ref_adm_uncharge       <= '0;
    end else begin
      ref_adm_uncharge_valid <= op_valid_s1;
      uncharge_deciding_q    <= op_valid_s1 && op_deciding_s1;
      if (op_valid_s1) begin
        ref_adm_uncharge <= op_charge_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decrement queue
  // ---------------------------------------------------------------------------
  // Only multicast copies and discards hold a credit and need a decision.
  logic       op_push;
  logic       op_valid;
  logic       op_pop;
  decrement_t op_entry;
  decrement_t op_head;
  // The reader's release credits bound the entries, so the push ready is
  // only looked at by the bound checker and the level not at all.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   op_ready;
  logic [$clog2(RELEASE_B_DEPTH + 1)-1:0] op_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign op_push  = rd_ref_valid && (rd_ref_op.multicast || rd_ref_op.discard);
  assign op_entry = '{head:      rd_ref_op.head,
                      cells:     rd_ref_op.cells,
                      multicast: rd_ref_op.multicast,
                      discard:   rd_ref_op.discard};

  arn_fifo #(
    .WIDTH ($bits(decrement_t)),
    .DEPTH (RELEASE_B_DEPTH)
  ) u_op_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_valid (op_push),
    .wr_ready (op_ready),
    .wr_data  (op_entry),
    .rd_valid (op_valid),
    .rd_ready (op_pop),
    .rd_data  (op_head),
    .level    (op_level)
  );

  // ---------------------------------------------------------------------------
  // Bank access
  // ---------------------------------------------------------------------------
  logic                        dec_valid_s1;
  logic                        dec_read_s1;
  release_req_t                dec_req_s1;
  logic                        dec_discard_s1;
  copy_count_t                 remaining;
  logic                        last_copy;
  count_write_t                back_now;
  count_write_t                back_pending_q;
  count_write_t                back;
  logic                        back_blocked;
  logic                        set_hit_back;
  logic                        read_needed;
  logic                        read_blocked;
  copy_count_t [NUM_BANKS-1:0] bank_rdata;

  // The write-back of the decrement read in the last cycle, or one held
  // back by a set on its bank. A read is only issued when no held write-back
  // is left over, so there is never more than one.
  always_comb begin
    back_now.valid = dec_valid_s1 && dec_read_s1 && !last_copy;
    back_now.head  = dec_req_s1.head;
    back_now.count = remaining - 1'b1;
    back = back_pending_q.valid ? back_pending_q : back_now;
  end

  assign set_hit_back = adm_ref_valid && (adm_ref_head.bank == back.head.bank);
  assign back_blocked = back.valid && set_hit_back;

  assign read_needed  = op_head.multicast;
  assign read_blocked = (adm_ref_valid && (adm_ref_head.bank == op_head.head.bank))
                     || (back.valid && (back.head.bank == op_head.head.bank))
                     || back_blocked;
  assign op_pop       = op_valid && !(read_needed && read_blocked);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic               set_hit;
    logic               back_hit;
    logic               read_hit;
    logic               en;
    logic               we;
    logic [BANK_AW-1:0] addr;
    copy_count_t        wdata;

    assign set_hit  = adm_ref_valid && (adm_ref_head.bank == BANK_W'(b));
    assign back_hit = back.valid && (back.head.bank == BANK_W'(b));
    assign read_hit = op_pop && read_needed && (op_head.head.bank == BANK_W'(b));

    always_comb begin
      en    = 1'b1;
      we    = 1'b1;
      addr  = op_head.head.index;
      wdata = '0;
      if (init_sweep_valid) begin
        en   = 1'b1;
        addr = init_sweep_index;
      end else if (set_hit) begin
        addr  = adm_ref_head.index;
        wdata = adm_ref_copies;
      end else if (back_hit) begin
        addr  = back.head.index;
        wdata = back.count;
      end else begin
        en = read_hit;
        we = 1'b0;
      end
    end

    arn_ram_1rw #(
      .WIDTH (COPY_W),
      .DEPTH (BANK_CELLS)
    ) u_count_ram (
      .clk   (clk),
      .en    (en),
      .we    (we),
      .addr  (addr),
      .wdata (wdata),
      .rdata (bank_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_pending_q <= '0;
      dec_valid_s1   <= 1'b0;
      dec_read_s1    <= 1'b0;
    end else begin
      back_pending_q <= back_blocked ? back : '0;
      dec_valid_s1   <= op_pop;
      dec_read_s1    <= op_pop && read_needed;
    end
  end

  always_ff @(posedge clk) begin
    if (op_pop) begin
      dec_req_s1     <= '{head: op_head.head, cells: op_head.cells};
      dec_discard_s1 <= op_head.discard;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  // A copy count of one or less at the read means this copy is the last. The
  // entry is then left as it is, because the next frame on this head sets it.
  assign remaining = bank_rdata[dec_req_s1.head.bank];
  assign last_copy = remaining <= copy_count_t'(1);

  logic release_s1;

  assign release_s1 = dec_read_s1 ? last_copy : dec_discard_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rel_valid        <= 1'b0;
      ref_rd_credit_return <= 1'b0;
      ref_rel_req          <= '0;
    end else begin
      ref_rel_valid        <= dec_valid_s1 && release_s1;
      ref_rd_credit_return <= dec_valid_s1 && !release_s1;
      if (dec_valid_s1) begin
        ref_rel_req <= dec_req_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cells awaiting the decision
  // ---------------------------------------------------------------------------
  // A copy's cells leave its queue's charge before the count decides whether
  // they go to release, so admission counts them as used in between. They
  // are added as the charge is returned and removed as the release engine
  // takes them, or as the count shows other copies still hold them.
  logic        decided;
  cell_count_t deciding_q;

  assign decided = ref_rel_valid || ref_rd_credit_return;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deciding_q <= '0;
    end else begin
      if (uncharge_deciding_q || decided) begin
        deciding_q <= deciding_q
                    + (uncharge_deciding_q ? ref_adm_uncharge.cells : '0)
                    - (decided ? ref_rel_req.cells : '0);
      end
    end
  end

  assign ref_adm_deciding     = deciding_q;
  assign ref_adm_deciding_add = uncharge_deciding_q;

endmodule
