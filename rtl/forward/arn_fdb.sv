// =============================================================================
// arn_fdb.sv : two-way hashed FDB with lookup and table engine
// =============================================================================

module arn_fdb
  import arn_pkg::*;
  import arn_fwd_pkg::*;
#(
  parameter int HOLD_AFTER  = 4,
  parameter int LEARN_DEPTH = 32,
  parameter int SWEEP_PAD   = 128,
  parameter int HINT_DEPTH  = 16
) (
  input  logic        core_clk,
  input  logic        core_rst_n,
  output logic        fdb_init_done,

  // lookup, keys at S2, results at S5
  input  logic        prs_fdb_valid_s2,
  input  vid_t        prs_fdb_vid_s2,
  input  mac_t        prs_fdb_da_s2,
  input  mac_t        prs_fdb_sa_s2,
  output logic        fdb_lkp_da_hit_s5,
  output port_t       fdb_lkp_da_port_s5,
  output logic        fdb_lkp_sa_hit_s5,
  output logic        fdb_lkp_sa_static_s5,
  output logic        fdb_lkp_sa_age_s5,
  output port_t       fdb_lkp_sa_port_s5,

  // learning requests from completion
  input  logic        cmp_fdb_learn_valid,
  input  learn_req_t  cmp_fdb_learn,

  // management window
  input  logic [23:0] regs_age_period,
  input  logic        regs_fdb_cmd_valid,
  input  fdb_cmd_t    regs_fdb_cmd,
  input  fdb_key_t    regs_fdb_key,
  input  port_t       regs_fdb_port,
  input  logic        regs_fdb_static,
  input  fdb_index_t  regs_fdb_index,
  output logic        fdb_regs_busy,
  output logic        fdb_regs_done,
  output logic        fdb_regs_found,
  output logic        fdb_regs_full,
  output fdb_entry_t  fdb_regs_entry,
  output fdb_index_t  fdb_regs_index,

  // events and start hold
  output logic        fdb_learn_full,
  output logic        fdb_learn_overflow,
  output logic        fdb_arb_hold
);

  localparam int ENTRY_W = $bits(fdb_entry_t);
  localparam int WAIT_W  = 5;
  localparam int HINT_W  = $clog2(HINT_DEPTH);

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_READ,
    ENG_CALC,
    ENG_WRITE
  } eng_state_t;

  typedef enum logic [1:0] {
    OP_LEARN,
    OP_AGE,
    OP_MGMT
  } eng_op_t;

  // match of one key against both rows
  typedef struct packed {
    logic       hit;
    logic       way;
    fdb_slot_t  slot;
    fdb_entry_t entry;
  } row_match_t;

  // free slot for a new key, in the emptier way
  typedef struct packed {
    logic      room;
    logic      way;
    fdb_slot_t slot;
  } free_slot_t;

  // where a key sits, or where an insert would put it, as read
  typedef struct packed {
    fdb_bucket_t bucket0;
    fdb_bucket_t bucket1;
    logic        hit;
    logic        static_entry;
    logic        way;
    fdb_slot_t   slot;
    logic        room;
  } hint_place_t;

  // outcome of a lookup's SA read, kept for a single-write learn
  typedef struct packed {
    fdb_key_t    key;
    hint_place_t place;
  } learn_hint_t;

  function automatic free_slot_t free_slot(fdb_row_t row0, fdb_row_t row1);
    free_slot_t result;
    logic [2:0] count [FDB_WAYS];
    fdb_row_t   row;
    for (int w = 0; w < FDB_WAYS; w++) begin
      count[w] = '0;
      for (int s = 0; s < FDB_SLOTS; s++) begin
        count[w] = count[w] + 3'((w == 0) ? row0[s].valid : row1[s].valid);
      end
    end
    result.way  = count[1] < count[0];
    result.room = count[result.way] < 3'(FDB_SLOTS);
    result.slot = '0;
    row         = result.way ? row1 : row0;
    for (int s = FDB_SLOTS - 1; s >= 0; s--) begin
      if (!row[s].valid) begin
        result.slot = fdb_slot_t'(s);
      end
    end
    return result;
  endfunction

  function automatic row_match_t match_rows(fdb_row_t row0, fdb_row_t row1, fdb_key_t key);
    row_match_t result;
    result = '0;
    for (int w = FDB_WAYS - 1; w >= 0; w--) begin
      for (int s = FDB_SLOTS - 1; s >= 0; s--) begin
        fdb_entry_t entry;
        entry = (w == 0) ? row0[s] : row1[s];
        if (entry.valid && entry.vid == key.vid && entry.mac == key.mac) begin
          result.hit   = 1'b1;
          result.way   = w[0];
          result.slot  = fdb_slot_t'(s);
          result.entry = entry;
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Initialisation sweep
  // ---------------------------------------------------------------------------
  logic        init_active_q;
  fdb_bucket_t init_bucket_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      init_active_q <= 1'b1;
      init_bucket_q <= '0;
    end else if (init_active_q) begin
      init_bucket_q <= init_bucket_q + 1'b1;
      if (init_bucket_q == fdb_bucket_t'(FDB_BUCKETS - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign fdb_init_done = !init_active_q;

  // ---------------------------------------------------------------------------
  // Lookup pipeline
  // ---------------------------------------------------------------------------
  fdb_key_t    lkp_da_key_s2;
  fdb_key_t    lkp_sa_key_s2;
  logic        lkp_valid_s3;
  logic        lkp_valid_s4;
  logic        lkp_valid_s5;
  fdb_key_t    lkp_da_key_s3;
  fdb_key_t    lkp_sa_key_s3;
  fdb_key_t    lkp_da_key_s4;
  fdb_key_t    lkp_sa_key_s4;
  fdb_key_t    lkp_sa_key_s5;
  fdb_bucket_t lkp_da_bucket_s3 [FDB_WAYS];
  fdb_bucket_t lkp_sa_bucket_s3 [FDB_WAYS];
  fdb_bucket_t lkp_sa_bucket_s4 [FDB_WAYS];
  fdb_bucket_t lkp_sa_bucket_s5 [FDB_WAYS];
  fdb_row_t    ram_row [FDB_WAYS];
  // A lookup needs neither the location nor every field of the entry.
  /* verilator lint_off UNUSEDSIGNAL */
  row_match_t  lkp_da_match_s4;
  row_match_t  lkp_sa_match_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lkp_da_key_s2 = '{vid: prs_fdb_vid_s2, mac: prs_fdb_da_s2};
  assign lkp_sa_key_s2 = '{vid: prs_fdb_vid_s2, mac: prs_fdb_sa_s2};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lkp_valid_s3 <= 1'b0;
      lkp_valid_s4 <= 1'b0;
      lkp_valid_s5 <= 1'b0;
    end else begin
      lkp_valid_s3 <= prs_fdb_valid_s2;
      lkp_valid_s4 <= lkp_valid_s3;
      lkp_valid_s5 <= lkp_valid_s4;
    end
  end

  always_ff @(posedge core_clk) begin
    if (prs_fdb_valid_s2) begin
      lkp_da_key_s3 <= lkp_da_key_s2;
      lkp_sa_key_s3 <= lkp_sa_key_s2;
      for (int w = 0; w < FDB_WAYS; w++) begin
        lkp_da_bucket_s3[w] <= fdb_hash(lkp_da_key_s2, w[0]);
        lkp_sa_bucket_s3[w] <= fdb_hash(lkp_sa_key_s2, w[0]);
      end
    end
    if (lkp_valid_s3) begin
      lkp_da_key_s4    <= lkp_da_key_s3;
      lkp_sa_key_s4    <= lkp_sa_key_s3;
      lkp_sa_bucket_s4 <= lkp_sa_bucket_s3;
    end
    if (lkp_valid_s4) begin
      lkp_sa_key_s5      <= lkp_sa_key_s4;
      lkp_sa_bucket_s5   <= lkp_sa_bucket_s4;
      fdb_lkp_da_hit_s5  <= lkp_da_match_s4.hit;
      fdb_lkp_da_port_s5 <= lkp_da_match_s4.entry.port;
    end
  end

  assign lkp_da_match_s4     = match_rows(ram_row[0], ram_row[1], lkp_da_key_s4);
  assign lkp_sa_match_s5     = match_rows(ram_row[0], ram_row[1], lkp_sa_key_s5);
  assign fdb_lkp_sa_hit_s5    = lkp_sa_match_s5.hit;
  assign fdb_lkp_sa_static_s5 = lkp_sa_match_s5.entry.static_entry;
  assign fdb_lkp_sa_age_s5    = lkp_sa_match_s5.entry.age;
  assign fdb_lkp_sa_port_s5   = lkp_sa_match_s5.entry.port;

  // ---------------------------------------------------------------------------
  // Learn hints
  // ---------------------------------------------------------------------------
  // Every SA read leaves a hint: where the key sits, or the free slot it
  // would take. A learn whose hint is still current is done with one write.
  // A hint is dropped by any write to either of its buckets, including a
  // write in the cycle it is taken, because that write came after its read.
  logic              way_write    [FDB_WAYS];
  fdb_bucket_t       way_bucket   [FDB_WAYS];
  free_slot_t        lkp_sa_free_s5;
  learn_hint_t       lkp_hint_s5;
  learn_hint_t       hint_q       [HINT_DEPTH];
  logic              hint_valid_q [HINT_DEPTH];
  logic [HINT_W-1:0] hint_ptr_q;

  function automatic logic hint_written(fdb_bucket_t bucket0, fdb_bucket_t bucket1);
    return (way_write[0] && bucket0 == way_bucket[0]) || (way_write[1] && bucket1 == way_bucket[1]);
  endfunction

  assign lkp_sa_free_s5 = free_slot(ram_row[0], ram_row[1]);

  always_comb begin
    lkp_hint_s5.key                = lkp_sa_key_s5;
    lkp_hint_s5.place.bucket0      = lkp_sa_bucket_s5[0];
    lkp_hint_s5.place.bucket1      = lkp_sa_bucket_s5[1];
    lkp_hint_s5.place.hit          = lkp_sa_match_s5.hit;
    lkp_hint_s5.place.static_entry = lkp_sa_match_s5.entry.static_entry;
    lkp_hint_s5.place.way          = lkp_sa_match_s5.hit ? lkp_sa_match_s5.way
                                                         : lkp_sa_free_s5.way;
    lkp_hint_s5.place.slot         = lkp_sa_match_s5.hit ? lkp_sa_match_s5.slot
                                                         : lkp_sa_free_s5.slot;
    lkp_hint_s5.place.room         = lkp_sa_free_s5.room;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hint_ptr_q   <= '0;
      hint_valid_q <= '{default: 1'b0};
    end else begin
      for (int i = 0; i < HINT_DEPTH; i++) begin
        if (hint_written(hint_q[i].place.bucket0, hint_q[i].place.bucket1)) begin
          hint_valid_q[i] <= 1'b0;
        end
      end
      if (lkp_valid_s5) begin
        hint_ptr_q               <= (hint_ptr_q == HINT_W'(HINT_DEPTH - 1)) ? '0 : hint_ptr_q + 1'b1;
        hint_valid_q[hint_ptr_q] <= !init_active_q
            && !hint_written(lkp_hint_s5.place.bucket0, lkp_hint_s5.place.bucket1);
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (lkp_valid_s5) begin
      hint_q[hint_ptr_q] <= lkp_hint_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Hint search for a queued learn
  // ---------------------------------------------------------------------------
  // Hints of one key that are all still current were read from the same rows,
  // so they agree and an OR of the matching ones needs no priority.
  function automatic hint_place_t find_hint(fdb_key_t key, output logic found);
    hint_place_t result;
    logic        hit;
    result = '0;
    found  = 1'b0;
    for (int i = 0; i < HINT_DEPTH; i++) begin
      hit    = hint_valid_q[i] && hint_q[i].key == key
            && !hint_written(hint_q[i].place.bucket0, hint_q[i].place.bucket1);
      result = result | (hit ? hint_q[i].place : '0);
      found  = found | hit;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Learn queue
  // ---------------------------------------------------------------------------
  // Each request takes the current hint of its key as it is queued, and keeps
  // it while no write touches either bucket. A learn then finds its hint
  // however long it waits behind the backlog, because the hint table itself
  // only covers the last HINT_DEPTH lookups.
  localparam int QUEUE_PW = $clog2(LEARN_DEPTH);
  localparam int QUEUE_LW = $clog2(LEARN_DEPTH + 1);

  learn_req_t             queue_req_q        [LEARN_DEPTH];
  hint_place_t            queue_place_q      [LEARN_DEPTH];
  logic [LEARN_DEPTH-1:0] queue_place_valid_q;
  logic [QUEUE_PW-1:0]    queue_wr_ptr_q;
  logic [QUEUE_PW-1:0]    queue_rd_ptr_q;
  logic [QUEUE_LW-1:0]    learn_level;
  logic                   learn_push_ready;
  logic                   learn_push;
  logic                   learn_pop_valid;
  logic                   learn_pop;
  learn_req_t             learn_head;
  fdb_key_t               push_key;
  hint_place_t            push_hint;
  logic                   push_hint_found;

  assign learn_push_ready   = learn_level != QUEUE_LW'(LEARN_DEPTH);
  assign learn_push         = cmp_fdb_learn_valid && learn_push_ready;
  assign learn_pop_valid    = learn_level != '0;
  assign learn_head         = queue_req_q[queue_rd_ptr_q];
  assign fdb_learn_overflow = cmp_fdb_learn_valid && !learn_push_ready;

  assign push_key = '{vid: cmp_fdb_learn.vid, mac: cmp_fdb_learn.mac};

  always_comb begin
    push_hint = find_hint(push_key, push_hint_found);
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      queue_wr_ptr_q      <= '0;
      queue_rd_ptr_q      <= '0;
      learn_level         <= '0;
      queue_place_valid_q <= '0;
    end else begin
      if (learn_push) begin
        queue_wr_ptr_q <= (queue_wr_ptr_q == QUEUE_PW'(LEARN_DEPTH - 1)) ? '0
                                                                          : queue_wr_ptr_q + 1'b1;
      end
      if (learn_pop) begin
        queue_rd_ptr_q <= (queue_rd_ptr_q == QUEUE_PW'(LEARN_DEPTH - 1)) ? '0
                                                                          : queue_rd_ptr_q + 1'b1;
      end
      if (learn_push != learn_pop) begin
        learn_level <= learn_push ? learn_level + 1'b1 : learn_level - 1'b1;
      end
      for (int i = 0; i < LEARN_DEPTH; i++) begin
        if (hint_written(queue_place_q[i].bucket0, queue_place_q[i].bucket1)) begin
          queue_place_valid_q[i] <= 1'b0;
        end
      end
      if (learn_push) begin
        queue_place_valid_q[queue_wr_ptr_q] <= push_hint_found;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (learn_push) begin
      queue_req_q[queue_wr_ptr_q]   <= cmp_fdb_learn;
      queue_place_q[queue_wr_ptr_q] <= push_hint;
    end
  end

  // ---------------------------------------------------------------------------
  // Hint for the learn at the head
  // ---------------------------------------------------------------------------
  // The queued hint comes first. A lookup of the same key after the request
  // was queued may have left a hint in the table instead.
  // A learn from a hint writes one slot, so the buckets of the chosen hint
  // are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  hint_place_t head_hint;
  /* verilator lint_on UNUSEDSIGNAL */
  fdb_key_t    head_key;
  hint_place_t head_table_hint;
  logic        head_table_found;
  logic        head_queued_found;
  logic        head_hint_found;

  assign head_key          = '{vid: learn_head.vid, mac: learn_head.mac};
  assign head_queued_found = queue_place_valid_q[queue_rd_ptr_q]
                          && !hint_written(queue_place_q[queue_rd_ptr_q].bucket0,
                                        queue_place_q[queue_rd_ptr_q].bucket1);

  always_comb begin
    head_table_hint = find_hint(head_key, head_table_found);
  end

  assign head_hint       = head_queued_found ? queue_place_q[queue_rd_ptr_q]
                                             : head_table_hint;
  assign head_hint_found = head_queued_found || head_table_found;

  // ---------------------------------------------------------------------------
  // Aging pacing
  // ---------------------------------------------------------------------------
  logic        age_due;
  fdb_bucket_t age_bucket;
  logic        age_taken;

  arn_fdb_aging #(
    .SWEEP_PAD (SWEEP_PAD)
  ) u_aging (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .fdb_init_done   (fdb_init_done),
    .regs_age_period (regs_age_period),
    .age_eng_due     (age_due),
    .age_eng_bucket  (age_bucket),
    .eng_age_taken   (age_taken)
  );

  // ---------------------------------------------------------------------------
  // Engine selection: aging first, learning and management in turn
  // ---------------------------------------------------------------------------
  eng_state_t  state_q;
  eng_op_t     op_q;
  fdb_cmd_t    cmd_q;
  fdb_key_t    key_q;
  port_t       port_q;
  logic        static_q;
  fdb_index_t  index_q;
  fdb_key_t    mgmt_key_q;
  port_t       mgmt_port_q;
  fdb_bucket_t bucket_q [FDB_WAYS];
  fdb_row_t    new_row_q [FDB_WAYS];
  logic [FDB_SLOTS-1:0] write_slot_q [FDB_WAYS];
  logic        mgmt_pending_q;
  logic        mgmt_last_q;
  logic        pick_age;
  logic        pick_learn;
  logic        pick_mgmt;
  logic        eng_done;
  logic        eng_free;
  logic        mgmt_waiting;
  logic        fast_learn;
  logic        fast_write;
  logic        fast_full;
  eng_state_t  pick_state;

  // The next operation is taken in the cycle the last one ends, so the
  // engine goes straight from one write to the next read.
  assign eng_free     = (state_q == ENG_IDLE) || eng_done;
  assign mgmt_waiting = mgmt_pending_q && !(eng_done && op_q == OP_MGMT);

  always_comb begin
    pick_age   = 1'b0;
    pick_learn = 1'b0;
    pick_mgmt  = 1'b0;
    if (eng_free && fdb_init_done) begin
      if (age_due) begin
        pick_age = 1'b1;
      end else if (mgmt_waiting && (mgmt_last_q == 1'b0 || !learn_pop_valid)) begin
        pick_mgmt = 1'b1;
      end else if (learn_pop_valid) begin
        pick_learn = 1'b1;
      end
    end
  end

  assign age_taken = pick_age;
  assign learn_pop = pick_learn;

  // single-write learn from a current hint, or no write at all
  assign fast_learn = pick_learn && head_hint_found;
  assign fast_write = fast_learn && (head_hint.hit ? !head_hint.static_entry : head_hint.room);
  assign fast_full  = fast_learn && !head_hint.hit && !head_hint.room;

  always_comb begin
    if (fast_write) begin
      pick_state = ENG_WRITE;
    end else if (fast_learn) begin
      pick_state = ENG_IDLE;
    end else if (pick_age || pick_learn || pick_mgmt) begin
      pick_state = ENG_READ;
    end else begin
      pick_state = ENG_IDLE;
    end
  end

  // ---------------------------------------------------------------------------
  // Table slot: a cycle with no lookup read
  // ---------------------------------------------------------------------------
  logic              slot_free;
  logic              eng_wants;
  logic              eng_go;
  logic [WAIT_W-1:0] wait_q;

  assign slot_free = !lkp_valid_s3 && !lkp_valid_s4 && !init_active_q;
  assign eng_wants = state_q == ENG_READ || state_q == ENG_WRITE;
  assign eng_go    = eng_wants && slot_free;

  // Stop start words for two cycles once the engine has waited too long. Two
  // cycles without a start free the RAM four cycles later, and holding any
  // longer only takes start words from the ports.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wait_q       <= '0;
      fdb_arb_hold <= 1'b0;
    end else begin
      if (!eng_wants || eng_go) begin
        wait_q <= '0;
      end else if (!(&wait_q)) begin
        wait_q <= wait_q + 1'b1;
      end
      fdb_arb_hold <= eng_wants && !eng_go
                   && (wait_q == WAIT_W'(HOLD_AFTER - 1) || wait_q == WAIT_W'(HOLD_AFTER));
    end
  end

  // ---------------------------------------------------------------------------
  // Row update
  // ---------------------------------------------------------------------------
  row_match_t  calc_match;
  free_slot_t  calc_free;
  logic        calc_insert_way;
  fdb_slot_t   calc_free_slot;
  logic        calc_room;
  fdb_entry_t  calc_new_entry;
  fdb_row_t    calc_row [FDB_WAYS];
  logic        calc_write [FDB_WAYS];
  logic        calc_found;
  logic        calc_full;
  fdb_entry_t  calc_entry;
  fdb_index_t  calc_index;

  // The rows are taken straight from the RAMs in the cycle after the read.
  assign calc_match = match_rows(ram_row[0], ram_row[1], key_q);

  assign calc_free       = free_slot(ram_row[0], ram_row[1]);
  assign calc_insert_way = calc_free.way;
  assign calc_room       = calc_free.room;
  assign calc_free_slot  = calc_free.slot;

  always_comb begin
    calc_row       = ram_row;
    calc_write     = '{default: 1'b0};
    calc_found     = calc_match.hit;
    calc_full      = 1'b0;
    calc_entry     = calc_match.entry;
    calc_index     = '{way: calc_match.way, bucket: bucket_q[calc_match.way], slot: calc_match.slot};
    calc_new_entry = '{valid: 1'b1, static_entry: 1'b0, age: 1'b1,
                       vid: key_q.vid, mac: key_q.mac, port: port_q};
    case (op_q)
      OP_AGE: begin
        for (int w = 0; w < FDB_WAYS; w++) begin
          for (int s = 0; s < FDB_SLOTS; s++) begin
            if (ram_row[w][s].valid && !ram_row[w][s].static_entry) begin
              calc_write[w] = 1'b1;
              if (ram_row[w][s].age) begin
                calc_row[w][s].age = 1'b0;
              end else begin
                calc_row[w][s].valid = 1'b0;
              end
            end
          end
        end
      end
      OP_LEARN: begin
        if (calc_match.hit) begin
          if (!calc_match.entry.static_entry) begin
            calc_row[calc_match.way][calc_match.slot].port = port_q;
            calc_row[calc_match.way][calc_match.slot].age  = 1'b1;
            calc_write[calc_match.way]                     = 1'b1;
          end
        end else if (calc_room) begin
          calc_row[calc_insert_way][calc_free_slot] = calc_new_entry;
          calc_write[calc_insert_way]               = 1'b1;
        end else begin
          calc_full = 1'b1;
        end
      end
      default: begin
        case (cmd_q)
          FDB_CMD_INSERT: begin
            calc_new_entry.static_entry = static_q;
            if (calc_match.hit) begin
              calc_row[calc_match.way][calc_match.slot] = calc_new_entry;
              calc_write[calc_match.way]                = 1'b1;
              calc_entry                                = calc_new_entry;
            end else if (calc_room) begin
              calc_row[calc_insert_way][calc_free_slot] = calc_new_entry;
              calc_write[calc_insert_way]               = 1'b1;
              calc_entry                                = calc_new_entry;
              calc_index = '{way: calc_insert_way, bucket: bucket_q[calc_insert_way],
                             slot: calc_free_slot};
            end else begin
              calc_full = 1'b1;
            end
          end
          FDB_CMD_DELETE: begin
            if (calc_match.hit) begin
              calc_row[calc_match.way][calc_match.slot].valid = 1'b0;
              calc_write[calc_match.way]                      = 1'b1;
            end
          end
          FDB_CMD_READ: begin
            calc_entry = ram_row[index_q.way][index_q.slot];
            calc_found = calc_entry.valid;
            calc_index = index_q;
          end
          default: begin
          end
        endcase
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Engine sequence
  // ---------------------------------------------------------------------------
  assign eng_done      = (state_q == ENG_CALC && !(calc_write[0] || calc_write[1]))
                         || (state_q == ENG_WRITE && eng_go);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q        <= ENG_IDLE;
      op_q           <= OP_LEARN;
      mgmt_pending_q <= 1'b0;
      mgmt_last_q    <= 1'b0;
      fdb_regs_done  <= 1'b0;
      fdb_learn_full <= 1'b0;
    end else begin
      fdb_regs_done  <= eng_done && op_q == OP_MGMT;
      fdb_learn_full <= (state_q == ENG_CALC && op_q == OP_LEARN && calc_full) || fast_full;
      if (regs_fdb_cmd_valid && !mgmt_pending_q) begin
        mgmt_pending_q <= 1'b1;
      end else if (eng_done && op_q == OP_MGMT) begin
        mgmt_pending_q <= 1'b0;
      end
      unique case (state_q)
        ENG_IDLE: begin
          state_q <= pick_state;
        end
        ENG_READ: begin
          if (eng_go) begin
            state_q <= ENG_CALC;
          end
        end
        ENG_CALC: begin
          if (calc_write[0] || calc_write[1]) begin
            state_q <= ENG_WRITE;
          end else begin
            state_q <= pick_state;
          end
        end
        ENG_WRITE: begin
          if (eng_go) begin
            state_q <= pick_state;
          end
        end
        default: begin
          state_q <= ENG_IDLE;
        end
      endcase
      if (pick_age) begin
        op_q <= OP_AGE;
      end else if (pick_mgmt) begin
        op_q        <= OP_MGMT;
        mgmt_last_q <= 1'b1;
      end else if (pick_learn) begin
        op_q        <= OP_LEARN;
        mgmt_last_q <= 1'b0;
      end
    end
  end

  // management command, held until done
  always_ff @(posedge core_clk) begin
    if (regs_fdb_cmd_valid && !mgmt_pending_q) begin
      cmd_q       <= regs_fdb_cmd;
      static_q    <= regs_fdb_static;
      index_q     <= regs_fdb_index;
      mgmt_key_q  <= regs_fdb_key;
      mgmt_port_q <= regs_fdb_port;
    end
  end

  // operation key and bucket addresses, worked out as the operation is taken
  always_ff @(posedge core_clk) begin
    if (pick_learn) begin
      key_q  <= '{vid: learn_head.vid, mac: learn_head.mac};
      port_q <= learn_head.port;
      for (int w = 0; w < FDB_WAYS; w++) begin
        bucket_q[w] <= fdb_hash('{vid: learn_head.vid, mac: learn_head.mac}, w[0]);
      end
    end else if (pick_mgmt) begin
      key_q  <= mgmt_key_q;
      port_q <= mgmt_port_q;
      for (int w = 0; w < FDB_WAYS; w++) begin
        bucket_q[w] <= (cmd_q == FDB_CMD_READ) ? index_q.bucket : fdb_hash(mgmt_key_q, w[0]);
      end
    end else if (pick_age) begin
      for (int w = 0; w < FDB_WAYS; w++) begin
        bucket_q[w] <= age_bucket;
      end
    end
  end

  // Rows to write, one slot from a hint or whole ways from the engine. A hint
  // write goes first because it can be taken in the cycle an operation ends
  // in ENG_CALC without a write.
  always_ff @(posedge core_clk) begin
    if (fast_write) begin
      new_row_q[head_hint.way][head_hint.slot] <= '{valid: 1'b1, static_entry: 1'b0, age: 1'b1,
                                                    vid: learn_head.vid, mac: learn_head.mac,
                                                    port: learn_head.port};
      for (int w = 0; w < FDB_WAYS; w++) begin
        write_slot_q[w] <= (w[0] == head_hint.way) ? FDB_SLOTS'(1) << head_hint.slot : '0;
      end
    end else if (state_q == ENG_CALC) begin
      new_row_q <= calc_row;
      for (int w = 0; w < FDB_WAYS; w++) begin
        write_slot_q[w] <= {FDB_SLOTS{calc_write[w]}};
      end
    end
  end

  // management results
  always_ff @(posedge core_clk) begin
    if (state_q == ENG_CALC && op_q == OP_MGMT) begin
      fdb_regs_found <= calc_found;
      fdb_regs_full  <= calc_full;
      fdb_regs_entry <= calc_entry;
      fdb_regs_index <= calc_index;
    end
  end

  // Busy covers the done cycle, so the window shows busy until its done flag
  // and result registers are loaded.
  assign fdb_regs_busy = mgmt_pending_q || fdb_regs_done;

  // ---------------------------------------------------------------------------
  // Slot RAMs
  // ---------------------------------------------------------------------------
  // Each slot of a way has its own RAM, because the macros have no write mask
  // and a learn from a hint writes one slot without reading the row.
  for (genvar w = 0; w < FDB_WAYS; w++) begin : g_way
    logic                 ram_en;
    logic                 ram_we;
    logic [FDB_SLOTS-1:0] ram_slot_en;
    fdb_bucket_t          ram_addr;
    fdb_row_t             ram_wdata;

    always_comb begin
      ram_en      = 1'b0;
      ram_we      = 1'b0;
      ram_slot_en = '1;
      ram_addr    = bucket_q[w];
      ram_wdata   = new_row_q[w];
      if (init_active_q) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = init_bucket_q;
        ram_wdata = '0;
      end else if (lkp_valid_s3) begin
        ram_en   = 1'b1;
        ram_addr = lkp_da_bucket_s3[w];
      end else if (lkp_valid_s4) begin
        ram_en   = 1'b1;
        ram_addr = lkp_sa_bucket_s4[w];
      end else if (eng_go && state_q == ENG_READ) begin
        ram_en = 1'b1;
      end else if (eng_go && state_q == ENG_WRITE) begin
        ram_en      = |write_slot_q[w];
        ram_we      = 1'b1;
        ram_slot_en = write_slot_q[w];
      end
    end

    assign way_write[w]  = ram_en && ram_we;
    assign way_bucket[w] = ram_addr;

    for (genvar s = 0; s < FDB_SLOTS; s++) begin : g_slot
      arn_ram_1rw #(
        .WIDTH (ENTRY_W),
        .DEPTH (FDB_BUCKETS)
      ) u_slot_ram (
        .clk   (core_clk),
        .en    (ram_en && ram_slot_en[s]),
        .we    (ram_we),
        .addr  (ram_addr),
        .wdata (ram_wdata[s]),
        .rdata (ram_row[w][s])
      );
    end
  end

endmodule
