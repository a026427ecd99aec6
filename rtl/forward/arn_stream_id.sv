// =============================================================================
// arn_stream_id.sv : stream identification table and stash
// =============================================================================

module arn_stream_id
  import arn_pkg::*;
  import arn_fwd_pkg::*;
  import arn_stream_pkg::*;
(
  input  logic           core_clk,
  input  logic           core_rst_n,
  output logic           sid_init_done,

  // lookup
  input  logic           prs_sid_valid_s2,
  input  fdb_key_t       prs_sid_key_s2,
  output logic           sid_lkp_hit_s4,
  output stream_handle_t sid_lkp_handle_s4,
  output logic           sid_lkp_bank_s4,

  // banks
  input  logic           regs_stream_commit,
  output logic           sid_bank,
  output logic           sid_copy_busy,

  // commands
  input  logic           regs_sid_cmd_valid,
  input  sid_cmd_t       regs_sid_cmd,
  input  fdb_key_t       regs_sid_key,
  input  stream_handle_t regs_sid_handle,
  output logic           sid_regs_busy,
  output logic           sid_regs_done,
  output logic           sid_regs_found,
  output logic           sid_regs_full,
  output stream_handle_t sid_regs_handle,
  output sid_index_t     sid_regs_index,
  output logic           sid_refused
);

  localparam int ROW_W    = $bits(sid_row_t);
  localparam int RAM_DEPTH = 2 * SID_BUCKETS;
  localparam int RAM_AW   = SID_BKT_W + 1;

  typedef logic [RAM_AW-1:0] ram_addr_t;

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_HASH,
    ST_READ,
    ST_MATCH,
    ST_APPLY
  } state_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_t                      state_q;
  logic                        bank_q;
  sid_stash_t [1:0]            stash_q;

  logic                        ram_rd_en;
  sid_row_t  [SID_WAYS-1:0]    ram_rd_data;
  logic      [SID_WAYS-1:0]    ram_wr_en;
  ram_addr_t [SID_WAYS-1:0]    ram_wr_addr;
  sid_row_t  [SID_WAYS-1:0]    ram_wr_data;

  sid_bucket_t                 init_index_q;
  logic                        init_bank_q;

  logic                        copy_active_q;
  sid_bucket_t                 copy_index_q;
  logic                        copy_rd_q;
  sid_bucket_t                 copy_wr_index_q;
  logic                        copy_read;

  sid_cmd_t                    cmd_q;
  fdb_key_t                    key_q;
  stream_handle_t              handle_q;
  sid_bucket_t [SID_WAYS-1:0]  bucket_q;
  sid_row_t    [SID_WAYS-1:0]  row_q;
  logic        [SID_SLOTS-1:0] hit0_q;
  logic        [SID_SLOTS-1:0] hit1_q;
  logic        [SID_STASH-1:0] hit_stash_q;
  logic        [SID_SLOTS-1:0] free0_q;
  logic        [SID_SLOTS-1:0] free1_q;
  logic        [SID_STASH-1:0] free_stash_q;
  logic                        engine_read;

  assign sid_bank      = bank_q;
  assign sid_init_done = state_q != ST_INIT;

  // ---------------------------------------------------------------------------
  // Way RAMs, both banks in one, bank in the upper address bit
  // ---------------------------------------------------------------------------
  // Lookups read the active bank in S2. Commands and the shadow copy use only
  // the cycles without a lookup read, which come at least every other cycle.
  assign engine_read = state_q == ST_READ && !prs_sid_valid_s2;
  assign copy_read   = copy_active_q && !prs_sid_valid_s2;
  assign ram_rd_en   = prs_sid_valid_s2 || engine_read || copy_read;

  for (genvar w = 0; w < SID_WAYS; w++) begin : g_way
    ram_addr_t way_rd_addr;

    always_comb begin
      way_rd_addr = {bank_q, sid_hash(prs_sid_key_s2, w[0])};
      if (engine_read) begin
        way_rd_addr = {!bank_q, bucket_q[w]};
      end else if (copy_read) begin
        way_rd_addr = {bank_q, copy_index_q};
      end
    end

    arn_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (RAM_DEPTH)
    ) u_ram (
      .clk     (core_clk),
      .rd_en   (ram_rd_en),
      .rd_addr (way_rd_addr),
      .rd_data (ram_rd_data[w]),
      .wr_en   (ram_wr_en[w]),
      .wr_addr (ram_wr_addr[w]),
      .wr_data (ram_wr_data[w])
    );
  end

  // ---------------------------------------------------------------------------
  // Lookup compare, S3
  // ---------------------------------------------------------------------------
  logic           lkp_valid_s3;
  fdb_key_t       lkp_key_s3;
  logic           lkp_bank_s3;
  logic           lkp_hit_s3;
  stream_handle_t lkp_handle_s3;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lkp_valid_s3 <= 1'b0;
    end else begin
      lkp_valid_s3 <= prs_sid_valid_s2;
    end
  end

  always_ff @(posedge core_clk) begin
    if (prs_sid_valid_s2) begin
      lkp_key_s3  <= prs_sid_key_s2;
      lkp_bank_s3 <= bank_q;
    end
  end

  // Keys are unique within a bank, so the order only settles the handle of a
  // table that software has left inconsistent.
  always_comb begin
    lkp_hit_s3    = 1'b0;
    lkp_handle_s3 = '0;
    for (int i = SID_STASH - 1; i >= 0; i--) begin
      if (stash_q[lkp_bank_s3][i].valid && stash_q[lkp_bank_s3][i].key == lkp_key_s3) begin
        lkp_hit_s3    = 1'b1;
        lkp_handle_s3 = stash_q[lkp_bank_s3][i].handle;
      end
    end
    for (int w = SID_WAYS - 1; w >= 0; w--) begin
      for (int s = SID_SLOTS - 1; s >= 0; s--) begin
        if (ram_rd_data[w][s].valid && ram_rd_data[w][s].key == lkp_key_s3) begin
          lkp_hit_s3    = 1'b1;
          lkp_handle_s3 = ram_rd_data[w][s].handle;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sid_lkp_hit_s4 <= 1'b0;
    end else begin
      sid_lkp_hit_s4 <= lkp_valid_s3 && lkp_hit_s3;
    end
  end

  always_ff @(posedge core_clk) begin
    if (lkp_valid_s3) begin
      sid_lkp_handle_s4 <= lkp_handle_s3;
      sid_lkp_bank_s4   <= lkp_bank_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Command decision
  // ---------------------------------------------------------------------------
  logic           found;
  logic           found_way;
  logic           found_stash;
  logic [1:0]     found_slot;
  sid_stash_index_t found_stash_index;
  logic [2:0]     count0;
  logic [2:0]     count1;
  logic           room0;
  logic           room1;
  logic           room_stash;
  logic           take_way;
  logic [1:0]     free_slot0;
  logic [1:0]     free_slot1;
  sid_stash_index_t free_stash_index;
  sid_entry_t     new_entry;

  always_comb begin
    found             = 1'b0;
    found_way         = 1'b0;
    found_stash       = 1'b0;
    found_slot        = '0;
    found_stash_index = '0;
    for (int i = SID_STASH - 1; i >= 0; i--) begin
      if (hit_stash_q[i]) begin
        found             = 1'b1;
        found_stash       = 1'b1;
        found_stash_index = SID_STASH_W'(i);
      end
    end
    for (int s = SID_SLOTS - 1; s >= 0; s--) begin
      if (hit1_q[s]) begin
        found       = 1'b1;
        found_stash = 1'b0;
        found_way   = 1'b1;
        found_slot  = 2'(s);
      end
    end
    for (int s = SID_SLOTS - 1; s >= 0; s--) begin
      if (hit0_q[s]) begin
        found       = 1'b1;
        found_stash = 1'b0;
        found_way   = 1'b0;
        found_slot  = 2'(s);
      end
    end

    count0     = '0;
    count1     = '0;
    free_slot0 = '0;
    free_slot1 = '0;
    for (int s = SID_SLOTS - 1; s >= 0; s--) begin
      count0 = count0 + 3'(!free0_q[s]);
      count1 = count1 + 3'(!free1_q[s]);
      if (free0_q[s]) begin
        free_slot0 = 2'(s);
      end
      if (free1_q[s]) begin
        free_slot1 = 2'(s);
      end
    end
    room0 = |free0_q;
    room1 = |free1_q;
    take_way = room1 && (!room0 || count1 < count0);

    room_stash       = |free_stash_q;
    free_stash_index = '0;
    for (int i = SID_STASH - 1; i >= 0; i--) begin
      if (free_stash_q[i]) begin
        free_stash_index = SID_STASH_W'(i);
      end
    end

    new_entry = '{valid: cmd_q == SID_CMD_INSERT, key: key_q, handle: handle_q};
  end

  // ---------------------------------------------------------------------------
  // Command engine and shadow copy
  // ---------------------------------------------------------------------------
  logic       apply_row;
  logic       apply_way;
  logic [1:0] apply_slot;
  logic       apply_stash;
  sid_stash_index_t apply_stash_index;
  logic       refuse;
  logic       index_stash;

  always_comb begin
    apply_row         = 1'b0;
    apply_way         = found_way;
    apply_slot        = found_slot;
    apply_stash       = 1'b0;
    apply_stash_index = found_stash_index;
    refuse            = 1'b0;
    if (state_q == ST_APPLY) begin
      if (found && cmd_q != SID_CMD_LOOKUP) begin
        apply_row   = !found_stash;
        apply_stash = found_stash;
      end else if (!found && cmd_q == SID_CMD_INSERT) begin
        if (room0 || room1) begin
          apply_row  = 1'b1;
          apply_way  = take_way;
          apply_slot = take_way ? free_slot1 : free_slot0;
        end else if (room_stash) begin
          apply_stash       = 1'b1;
          apply_stash_index = free_stash_index;
        end else begin
          refuse = 1'b1;
        end
      end
    end
  end

  // the entry found, in the stash for any command, or the stash entry taken
  assign index_stash = found ? found_stash : apply_stash;

  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      ram_wr_en[w]   = 1'b0;
      ram_wr_addr[w] = {!bank_q, copy_wr_index_q};
      ram_wr_data[w] = ram_rd_data[w];
      if (state_q == ST_INIT) begin
        ram_wr_en[w]   = 1'b1;
        ram_wr_addr[w] = {init_bank_q, init_index_q};
        ram_wr_data[w] = '0;
      end else if (apply_row && apply_way == w[0]) begin
        ram_wr_en[w]               = 1'b1;
        ram_wr_addr[w]             = {!bank_q, bucket_q[w]};
        ram_wr_data[w]             = row_q[w];
        ram_wr_data[w][apply_slot] = new_entry;
      end else if (copy_rd_q) begin
        ram_wr_en[w] = 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q         <= ST_INIT;
      bank_q          <= 1'b0;
      init_index_q    <= '0;
      init_bank_q     <= 1'b0;
      copy_active_q   <= 1'b0;
      copy_index_q    <= '0;
      copy_rd_q       <= 1'b0;
      copy_wr_index_q <= '0;
      stash_q         <= '0;
      cmd_q           <= SID_CMD_NONE;
      key_q           <= '0;
      handle_q        <= '0;
      sid_regs_done   <= 1'b0;
      sid_regs_found  <= 1'b0;
      sid_regs_full   <= 1'b0;
      sid_regs_handle <= '0;
      sid_regs_index  <= '0;
      sid_refused     <= 1'b0;
    end else begin
      sid_regs_done <= 1'b0;
      sid_refused   <= 1'b0;

      // initialisation sweep over both banks
      if (state_q == ST_INIT) begin
        init_index_q <= init_index_q + 1'b1;
        if (&init_index_q) begin
          init_bank_q <= 1'b1;
          if (init_bank_q) begin
            state_q <= ST_IDLE;
          end
        end
      end

      // The stash is copied in the cycle of the swap, the ways row by row.
      if (regs_stream_commit) begin
        bank_q          <= !bank_q;
        stash_q[bank_q] <= stash_q[!bank_q];
        copy_active_q   <= 1'b1;
        copy_index_q    <= '0;
      end
      copy_rd_q <= copy_read;
      if (copy_read) begin
        copy_wr_index_q <= copy_index_q;
        copy_index_q    <= copy_index_q + 1'b1;
        if (&copy_index_q) begin
          copy_active_q <= 1'b0;
        end
      end

      case (state_q)
        ST_IDLE: begin
          if (regs_sid_cmd_valid) begin
            cmd_q    <= regs_sid_cmd;
            key_q    <= regs_sid_key;
            handle_q <= regs_sid_handle;
            state_q  <= ST_HASH;
          end
        end
        ST_HASH: begin
          state_q <= ST_READ;
        end
        ST_READ: begin
          if (engine_read) begin
            state_q <= ST_MATCH;
          end
        end
        ST_MATCH: begin
          state_q <= ST_APPLY;
        end
        ST_APPLY: begin
          state_q         <= ST_IDLE;
          sid_regs_done   <= 1'b1;
          sid_regs_found  <= found;
          sid_regs_full   <= refuse;
          sid_refused     <= refuse;
          sid_regs_handle <= handle_q;
          sid_regs_index  <= '{stash:  index_stash,
                               way:    apply_way,
                               bucket: 10'(bucket_q[apply_way]),
                               slot:   apply_slot};
          if (index_stash) begin
            sid_regs_index.bucket <= 10'(apply_stash_index[2]);
            sid_regs_index.slot   <= apply_stash_index[1:0];
            sid_regs_index.way    <= 1'b0;
          end
          if (apply_stash) begin
            stash_q[!bank_q][apply_stash_index] <= new_entry;
          end
          if (found && cmd_q == SID_CMD_LOOKUP) begin
            sid_regs_handle <= found_stash ? stash_q[!bank_q][found_stash_index].handle
                                           : row_q[found_way][found_slot].handle;
          end
          if (refuse) begin
            sid_regs_index <= '0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // The bucket index comes from the command key one cycle after the command.
  always_ff @(posedge core_clk) begin
    if (state_q == ST_HASH) begin
      bucket_q[0] <= sid_hash(key_q, 1'b0);
      bucket_q[1] <= sid_hash(key_q, 1'b1);
    end
    if (state_q == ST_MATCH) begin
      row_q <= ram_rd_data;
      for (int s = 0; s < SID_SLOTS; s++) begin
        hit0_q[s]  <= ram_rd_data[0][s].valid && ram_rd_data[0][s].key == key_q;
        hit1_q[s]  <= ram_rd_data[1][s].valid && ram_rd_data[1][s].key == key_q;
        free0_q[s] <= !ram_rd_data[0][s].valid;
        free1_q[s] <= !ram_rd_data[1][s].valid;
      end
      for (int i = 0; i < SID_STASH; i++) begin
        hit_stash_q[i]  <= stash_q[!bank_q][i].valid && stash_q[!bank_q][i].key == key_q;
        free_stash_q[i] <= !stash_q[!bank_q][i].valid;
      end
    end
  end

  assign sid_regs_busy = state_q != ST_IDLE || sid_regs_done || copy_active_q || copy_rd_q;
  assign sid_copy_busy = copy_active_q || copy_rd_q;

endmodule
