// =============================================================================
// arn_bm_regs.sv : buffer manager register block
// =============================================================================

module arn_bm_regs
  import arn_pkg::*;
  import arn_bm_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  input  reg_req_t                               mgmt_bm_req,
  output reg_rsp_t                               bm_mgmt_rsp,

  // configuration
  output cell_count_t [NUM_QUEUES-1:0]           regs_adm_cell_reserve,
  output desc_count_t [NUM_QUEUES-1:0]           regs_adm_desc_reserve,
  output logic signed [SHIFT_W-1:0]              regs_adm_shift,
  output pool_t                                  regs_adm_pool,
  output dpool_t                                 regs_adm_desc_pool,
  output logic        [LIMIT_W-1:0]              regs_rd_frame_limit,

  // status
  input  logic                                   bm_init_done,
  input  logic                                   rel_regs_busy,
  input  cell_count_t                            rel_adm_pending,
  input  cell_count_t [NUM_BANKS-1:0]            stack_free_count,
  input  pool_t                                  adm_regs_shared_used,
  input  dpool_t                                 adm_regs_desc_shared_used,
  input  cell_count_t [NUM_QUEUES-1:0]           adm_regs_cell_reserved,
  input  cell_count_t [NUM_QUEUES-1:0]           adm_regs_cell_shared,
  input  desc_count_t [NUM_QUEUES-1:0]           adm_regs_desc_reserved,
  input  desc_count_t [NUM_QUEUES-1:0]           adm_regs_desc_shared,
  input  cell_count_t [NUM_CHANNELS-1:0]         adm_regs_inflight
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [REG_AW-1:0] ADDR_STATUS            = 16'h0000;
  localparam logic [REG_AW-1:0] ADDR_THRESHOLD_SHIFT   = 16'h0004;
  localparam logic [REG_AW-1:0] ADDR_SHARED_POOL       = 16'h0008;
  localparam logic [REG_AW-1:0] ADDR_SHARED_USED       = 16'h000C;
  localparam logic [REG_AW-1:0] ADDR_RELEASE_PENDING   = 16'h0010;
  localparam logic [REG_AW-1:0] ADDR_DESC_POOL         = 16'h0014;
  localparam logic [REG_AW-1:0] ADDR_DESC_SHARED_USED  = 16'h0018;
  localparam logic [REG_AW-1:0] ADDR_FRAME_PORT_LIMIT  = 16'h001C;
  localparam logic [REG_AW-1:0] ADDR_BANK_FREE         = 16'h0020;
  localparam logic [REG_AW-1:0] ADDR_QUEUE_INDEX       = 16'h0040;
  localparam logic [REG_AW-1:0] ADDR_QUEUE_CELL_RES    = 16'h0044;
  localparam logic [REG_AW-1:0] ADDR_QUEUE_DESC_RES    = 16'h0048;
  localparam logic [REG_AW-1:0] ADDR_QUEUE_CELL_RUSED  = 16'h004C;
  localparam logic [REG_AW-1:0] ADDR_QUEUE_CELL_SUSED  = 16'h0050;
  localparam logic [REG_AW-1:0] ADDR_QUEUE_DESC_RUSED  = 16'h0054;
  localparam logic [REG_AW-1:0] ADDR_QUEUE_DESC_SUSED  = 16'h0058;
  localparam logic [REG_AW-1:0] ADDR_ALLOWANCE         = 16'h0100;
  localparam logic [REG_AW-1:0] ADDR_INFLIGHT          = 16'h0200;

  localparam int CHAN_SPAN = 4 * 32;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  cell_count_t                cell_reserve_q [NUM_QUEUES];
  desc_count_t                desc_reserve_q [NUM_QUEUES];
  cell_count_t                allowance_q    [NUM_CHANNELS];
  logic signed [SHIFT_W-1:0]  shift_q;
  logic [LIMIT_W-1:0]         frame_limit_q;
  queue_t                     queue_index_q;
  pool_t                      pool_q;
  dpool_t                     desc_pool_q;
  logic                       answered_q;

  logic                       access;
  logic [REG_AW-1:0]          addr;
  logic [REG_AW-1:0]          channel_offset;
  chan_t                      channel;
  logic                       channel_ok;
  logic                       is_allowance;
  logic                       is_inflight;
  logic                       is_bank;
  logic [BANK_W-1:0]          bank;
  logic [31:0]                rdata;
  logic                       error;

  assign access         = mgmt_bm_req.valid && !answered_q;
  assign addr           = mgmt_bm_req.addr;
  assign is_allowance   = (addr >= ADDR_ALLOWANCE) && (addr < ADDR_ALLOWANCE + REG_AW'(CHAN_SPAN));
  assign is_inflight    = (addr >= ADDR_INFLIGHT) && (addr < ADDR_INFLIGHT + REG_AW'(CHAN_SPAN));
  assign is_bank        = (addr >= ADDR_BANK_FREE) && (addr < ADDR_BANK_FREE + REG_AW'(4 * NUM_BANKS));
  assign channel_offset = is_allowance ? addr - ADDR_ALLOWANCE : addr - ADDR_INFLIGHT;
  assign channel        = chan_t'(channel_offset[REG_AW-1:2]);
  assign channel_ok     = (channel_offset[1:0] == 2'b00)
                       && (channel_offset[REG_AW-1:2] < (REG_AW-2)'(NUM_CHANNELS));
  assign bank           = BANK_W'(addr[REG_AW-1:2] - ADDR_BANK_FREE[REG_AW-1:2]);

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    error = 1'b0;
    if (is_allowance || is_inflight) begin
      error = !channel_ok || (is_inflight && mgmt_bm_req.write);
      rdata = is_allowance ? 32'(allowance_q[channel]) : 32'(adm_regs_inflight[channel]);
    end else if (is_bank) begin
      error = (addr[1:0] != 2'b00) || mgmt_bm_req.write;
      rdata = 32'(stack_free_count[bank]);
    end else begin
      unique case (addr)
        ADDR_STATUS: begin
          rdata = {30'd0, rel_regs_busy, bm_init_done};
          error = mgmt_bm_req.write;
        end
        ADDR_THRESHOLD_SHIFT: begin
          rdata = 32'($unsigned(shift_q));
        end
        ADDR_SHARED_POOL: begin
          rdata = 32'(signed'(pool_q));
          error = mgmt_bm_req.write;
        end
        ADDR_SHARED_USED: begin
          rdata = 32'(signed'(adm_regs_shared_used));
          error = mgmt_bm_req.write;
        end
        ADDR_RELEASE_PENDING: begin
          rdata = 32'(rel_adm_pending);
          error = mgmt_bm_req.write;
        end
        ADDR_DESC_POOL: begin
          rdata = 32'(signed'(desc_pool_q));
          error = mgmt_bm_req.write;
        end
        ADDR_DESC_SHARED_USED: begin
          rdata = 32'(signed'(adm_regs_desc_shared_used));
          error = mgmt_bm_req.write;
        end
        ADDR_FRAME_PORT_LIMIT: begin
          rdata = 32'(frame_limit_q);
        end
        ADDR_QUEUE_INDEX: begin
          rdata = 32'(queue_index_q);
          error = mgmt_bm_req.write && (mgmt_bm_req.wdata >= 32'(NUM_QUEUES));
        end
        ADDR_QUEUE_CELL_RES: begin
          rdata = 32'(cell_reserve_q[queue_index_q]);
        end
        ADDR_QUEUE_DESC_RES: begin
          rdata = 32'(desc_reserve_q[queue_index_q]);
        end
        ADDR_QUEUE_CELL_RUSED: begin
          rdata = 32'(adm_regs_cell_reserved[queue_index_q]);
          error = mgmt_bm_req.write;
        end
        ADDR_QUEUE_CELL_SUSED: begin
          rdata = 32'(adm_regs_cell_shared[queue_index_q]);
          error = mgmt_bm_req.write;
        end
        ADDR_QUEUE_DESC_RUSED: begin
          rdata = 32'(adm_regs_desc_reserved[queue_index_q]);
          error = mgmt_bm_req.write;
        end
        ADDR_QUEUE_DESC_SUSED: begin
          rdata = 32'(adm_regs_desc_shared[queue_index_q]);
          error = mgmt_bm_req.write;
        end
        default: begin
          error = 1'b1;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  logic write_ok;
  logic write_shift;
  logic write_limit;
  logic write_index;
  logic write_cell_reserve;
  logic write_desc_reserve;
  logic write_allowance;

  // Frame port limit
  // The reads carry at most FRAME_LIMIT_MAX busy ports at line rate, so a
  // larger value is stored as FRAME_LIMIT_MAX.
  logic [LIMIT_W-1:0] limit_written;

  assign limit_written = (mgmt_bm_req.wdata[LIMIT_W-1:0] > LIMIT_W'(FRAME_LIMIT_MAX))
                       ? LIMIT_W'(FRAME_LIMIT_MAX) : mgmt_bm_req.wdata[LIMIT_W-1:0];

  assign write_ok           = access && mgmt_bm_req.write && !error;
  assign write_shift        = write_ok && (addr == ADDR_THRESHOLD_SHIFT);
  assign write_limit        = write_ok && (addr == ADDR_FRAME_PORT_LIMIT);
  assign write_index        = write_ok && (addr == ADDR_QUEUE_INDEX);
  assign write_cell_reserve = write_ok && (addr == ADDR_QUEUE_CELL_RES);
  assign write_desc_reserve = write_ok && (addr == ADDR_QUEUE_DESC_RES);
  assign write_allowance    = write_ok && is_allowance;

  // Every reservation and allowance written moves the shared pool by the
  // difference, so the pool needs no sum over the tables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q       <= SHIFT_W'(SHIFT_RESET);
      frame_limit_q <= LIMIT_W'(FRAME_LIMIT_RESET);
      queue_index_q <= '0;
      pool_q        <= pool_t'(POOL_RESET);
      desc_pool_q   <= dpool_t'(DPOOL_RESET);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cell_reserve_q[q] <= cell_count_t'(CELL_RESERVE_RESET);
        desc_reserve_q[q] <= desc_count_t'(DESC_RESERVE_RESET);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        allowance_q[c] <= cell_count_t'(ALLOWANCE_RESET);
      end
    end else begin
      if (write_shift) begin
        shift_q <= mgmt_bm_req.wdata[SHIFT_W-1:0];
      end
      if (write_limit) begin
        frame_limit_q <= limit_written;
      end
      if (write_index) begin
        queue_index_q <= queue_t'(mgmt_bm_req.wdata);
      end
      if (write_cell_reserve) begin
        cell_reserve_q[queue_index_q] <= cell_count_t'(mgmt_bm_req.wdata);
        pool_q <= pool_q + pool_t'(cell_reserve_q[queue_index_q])
                - pool_t'(cell_count_t'(mgmt_bm_req.wdata));
      end else if (write_allowance) begin
        allowance_q[channel] <= cell_count_t'(mgmt_bm_req.wdata);
        pool_q <= pool_q + pool_t'(allowance_q[channel])
                - pool_t'(cell_count_t'(mgmt_bm_req.wdata));
      end
      if (write_desc_reserve) begin
        desc_reserve_q[queue_index_q] <= desc_count_t'(mgmt_bm_req.wdata);
        desc_pool_q <= desc_pool_q + dpool_t'(desc_reserve_q[queue_index_q])
                     - dpool_t'(desc_count_t'(mgmt_bm_req.wdata));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response, one cycle after the request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q  <= 1'b0;
      bm_mgmt_rsp <= '0;
    end else begin
      answered_q        <= access;
      bm_mgmt_rsp.ready <= access;
      if (access) begin
        bm_mgmt_rsp.error <= error;
        bm_mgmt_rsp.rdata <= mgmt_bm_req.write ? 32'd0 : rdata;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_config
    assign regs_adm_cell_reserve[q] = cell_reserve_q[q];
    assign regs_adm_desc_reserve[q] = desc_reserve_q[q];
  end

  assign regs_adm_shift     = shift_q;
  assign regs_adm_pool      = pool_q;
  assign regs_adm_desc_pool = desc_pool_q;

  // A limit of zero would hold every frame start, so it acts as one.
  assign regs_rd_frame_limit = (frame_limit_q == '0) ? LIMIT_W'(1) : frame_limit_q;

endmodule
