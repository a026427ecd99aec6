// =============================================================================
// arn_fdb_checker.sv : assertions bound into arn_fdb
// =============================================================================

module arn_fdb_checker
  import arn_fwd_pkg::*;
#(
  parameter int HOLD_AFTER = 4,
  parameter int MGMT_BOUND = 128
) (
  input logic       core_clk,
  input logic       core_rst_n,
  input logic [4:0] wait_q,
  input logic       slot_free,
  input logic       lkp_valid_s3,
  input logic       lkp_valid_s4,
  input logic       fdb_regs_busy,
  input logic       engine_write,
  input logic       fdb_learn_overflow,
  input logic [3:0] age_pending,
  input logic       age_due,
  input logic       age_taken,

  // table writes, for the shadow table
  input logic                 init_active,
  input logic                 way0_write,
  input logic                 way1_write,
  input fdb_bucket_t          way0_bucket,
  input fdb_bucket_t          way1_bucket,
  input logic [FDB_SLOTS-1:0] way0_slots,
  input logic [FDB_SLOTS-1:0] way1_slots,
  input fdb_row_t             way0_row,
  input fdb_row_t             way1_row
);

  localparam int AGE_WAIT_BOUND = 64;

  logic [7:0] mgmt_wait_q;
  logic [7:0] age_wait_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      age_wait_q <= '0;
    end else if (!age_due || age_taken) begin
      age_wait_q <= '0;
    end else if (!(&age_wait_q)) begin
      age_wait_q <= age_wait_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mgmt_wait_q <= '0;
    end else if (!fdb_regs_busy) begin
      mgmt_wait_q <= '0;
    end else if (!(&mgmt_wait_q)) begin
      mgmt_wait_q <= mgmt_wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow table
  // ---------------------------------------------------------------------------
  // The shadow follows every write to the slot RAMs. A valid entry written to
  // a slot must replace nothing or an entry of its own key, and its key must
  // not be valid in any other slot of its two buckets. This holds for learns
  // from a hint as well as from the engine's own read.
  fdb_row_t shadow [FDB_WAYS][FDB_BUCKETS];
  logic     shadow_ready_q;
  logic     write_replaces;
  logic     write_repeats;

  // Only the key and the valid bit of each entry are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(fdb_entry_t a, fdb_entry_t b);
    return a.valid && b.valid && a.vid == b.vid && a.mac == b.mac;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic                 write  [FDB_WAYS];
    fdb_bucket_t          bucket [FDB_WAYS];
    logic [FDB_SLOTS-1:0] slots  [FDB_WAYS];
    fdb_row_t             row    [FDB_WAYS];
    fdb_entry_t           old;
    fdb_entry_t           next;
    fdb_bucket_t          other;
    old            = '0;
    next           = '0;
    other          = '0;
    write          = '{way0_write, way1_write};
    bucket         = '{way0_bucket, way1_bucket};
    slots          = '{way0_slots, way1_slots};
    row            = '{way0_row, way1_row};
    write_replaces = 1'b0;
    write_repeats  = 1'b0;
    for (int w = 0; w < FDB_WAYS; w++) begin
      for (int s = 0; s < FDB_SLOTS; s++) begin
        if (shadow_ready_q && !init_active && write[w] && slots[w][s] && row[w][s].valid) begin
          old   = shadow[w][bucket[w]][s];
          other = fdb_hash('{vid: row[w][s].vid, mac: row[w][s].mac}, !w[0]);
          if (old.valid && !same_key(old, row[w][s])) begin
            write_replaces = 1'b1;
          end
          for (int t = 0; t < FDB_SLOTS; t++) begin
            next = (write[w] && slots[w][t]) ? row[w][t] : shadow[w][bucket[w]][t];
            if (t != s && same_key(next, row[w][s])) begin
              write_repeats = 1'b1;
            end
            next = (write[1 - w] && slots[1 - w][t] && bucket[1 - w] == other) ? row[1 - w][t]
                                                                      : shadow[1 - w][other][t];
            if (same_key(next, row[w][s])) begin
              write_repeats = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shadow_ready_q <= 1'b0;
    end else if (init_active) begin
      shadow_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (way0_write) begin
      for (int s = 0; s < FDB_SLOTS; s++) begin
        if (init_active || way0_slots[s]) begin
          shadow[0][way0_bucket][s] <= init_active ? '0 : way0_row[s];
        end
      end
    end
    if (way1_write) begin
      for (int s = 0; s < FDB_SLOTS; s++) begin
        if (init_active || way1_slots[s]) begin
          shadow[1][way1_bucket][s] <= init_active ? '0 : way1_row[s];
        end
      end
    end
  end

  // Every check is disabled by the asynchronous reset, taken as a level.
  // Lint reports that as a reset flopped both ways, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  a_slot_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    wait_q <= 5'(HOLD_AFTER + 4))
  else $error("table engine waited past its bound for a slot");

  a_lookup_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !(lkp_valid_s3 && lkp_valid_s4))
  else $error("two lookups one cycle apart");

  a_slot_exclusive :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    slot_free |-> !lkp_valid_s3 && !lkp_valid_s4);

  a_mgmt_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    mgmt_wait_q < 8'(MGMT_BOUND))
  else $error("management command took longer than its bound");

  a_aging_backlog :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    age_pending < 4'd8)
  else $error("aging sweep fell behind");

  a_aging_wait :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    age_wait_q < 8'(AGE_WAIT_BOUND))
  else $error("aging visit waited past its bound");

  a_write_slots :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    engine_write |-> (|way0_slots) || (|way1_slots))
  else $error("FDB engine write enables no slot");

  a_write_replaces :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !write_replaces)
  else $error("FDB write replaced an entry of another key");

  a_write_repeats :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !write_repeats)
  else $error("FDB write left a key in two slots");

  c_learn_overflow :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) fdb_learn_overflow);
  /* verilator lint_on SYNCASYNCNET */

endmodule
