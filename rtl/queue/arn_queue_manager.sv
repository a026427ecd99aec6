// =============================================================================
// arn_queue_manager.sv : descriptor queues, dequeue and job issue
// =============================================================================

module arn_queue_manager
  import arn_pkg::*;
  import arn_qm_pkg::*;
(
  input  logic                                        core_clk,
  input  logic                                        core_rst_n,
  output logic                                        qm_init_done,

  // admitted frames
  input  logic                                        frer_qm_frame_valid,
  input  frame_record_t                               frer_qm_frame,
  output class_mask_t [NUM_DEST-1:0]                  qm_bm_reserved_map,
  output class_mask_t [NUM_DEST-1:0]                  qm_bm_express_map,
  output logic        [NUM_COPY_FIFOS-1:0]            qm_bm_fifo_room,

  // head state and dequeue requests
  output logic        [NUM_DEST-1:0][NUM_CLASSES-1:0] qm_sch_head_valid,
  output frame_len_t  [NUM_DEST-1:0][NUM_CLASSES-1:0] qm_sch_head_len,
  input  logic        [NUM_DEST-1:0]                  sch_qm_deq_valid,
  input  tclass_t     [NUM_DEST-1:0]                  sch_qm_deq_class,
  input  logic        [NUM_DEST-1:0]                  sch_qm_deq_pmac,
  input  logic        [NUM_DEST-1:0]                  sch_qm_deq_discard,
  output logic        [NUM_DEST-1:0]                  qm_sch_deq_ready,
  input  class_mask_t [NUM_DEST-1:0]                  sch_qm_pmac_mask,

  // jobs to the reader
  output logic                                        qm_bm_job_valid,
  output egress_job_t                                 qm_bm_job,

  // CPU queue sideband
  output logic                                        qm_mgmt_cpu_meta_valid,
  output cpu_meta_t                                   qm_mgmt_cpu_meta,

  // register bus
  input  reg_req_t                                    mgmt_qm_req,
  output reg_rsp_t                                    qm_mgmt_rsp
);

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [REG_AW-1:0] REG_PRIORITY   = 16'h0000;
  localparam logic [REG_AW-1:0] REG_STATUS     = 16'h0004;
  localparam logic [REG_AW-1:0] REG_ERRORS     = 16'h0008;
  localparam logic [REG_AW-1:0] REG_FREE_DESC  = 16'h000C;
  localparam logic [REG_AW-1:0] REG_FIFO_LEVEL = 16'h0010;
  localparam logic [REG_AW-1:0] REG_FIFO_PEAK  = 16'h0014;
  localparam logic [REG_AW-1:0] REG_PARAMS     = 16'h0018;
  localparam logic [3:0]        WINDOW_COUNT   = 4'h1;         // 0x1000 + 4 x queue

  localparam int ERR_FIFO_OVERFLOW = 0;
  localparam int ERR_TS_LOST       = 1;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // configuration and status
  class_mask_t                                 priority_mask_q;
  logic        [1:0]                           errors_q;
  frame_level_t [NUM_COPY_FIFOS-1:0]           fifo_level;
  frame_level_t [NUM_COPY_FIFOS-1:0]           fifo_peak_q;
  logic                                        fifo_overflow;
  desc_count_t                                 free_count;

  // expansion and free list
  logic                                        copy_valid_e;
  qm_copy_t                                    copy_e;
  logic                                        free_avail;
  desc_addr_t                                  free_addr;
  logic                                        free_push;
  logic                                        enq_go;
  logic                                        enq_waited_q;

  // dequeue arbitration
  logic        [NUM_DEST-1:0]                  deq_request;
  logic        [NUM_DEST-1:0]                  deq_upper;
  logic        [NUM_DEST-1:0]                  deq_pool;
  logic        [NUM_DEST-1:0]                  deq_grant;
  logic                                        deq_go;
  logic                                        deq_allowed;
  port_t                                       deq_port;
  port_t                                       deq_pointer_q;

  // queue state
  desc_addr_t  [NUM_DEST-1:0][NUM_CLASSES-1:0] head_q;
  desc_addr_t  [NUM_DEST-1:0][NUM_CLASSES-1:0] tail_q;
  frame_len_t  [NUM_DEST-1:0][NUM_CLASSES-1:0] head_len_q;
  logic        [NUM_DEST-1:0][NUM_CLASSES-1:0] head_valid_q;
  desc_count_t [NUM_DEST-1:0][NUM_CLASSES-1:0] count_q;

  // access stage
  logic                                        enq_a_q;
  logic                                        deq_a_q;
  port_t                                       port_a_q;
  tclass_t                                     class_a_q;
  desc_addr_t                                  addr_a_q;
  descriptor_t                                 desc_a_q;
  frame_len_t                                  edited_len_a_q;
  timestamp_t                                  ts_a_q;
  logic                                        pmac_a_q;
  logic                                        discard_a_q;
  desc_addr_t                                  head_a;
  desc_addr_t                                  tail_a;
  desc_count_t                                 count_a;
  logic                                        cpu_a;
  logic                                        ts_full_a;
  chan_t                                       chan_a;

  // CPU timestamp FIFOs
  ts_ptr_t     [NUM_CLASSES-1:0]               ts_wr_ptr_q;
  ts_ptr_t     [NUM_CLASSES-1:0]               ts_rd_ptr_q;

  // read stage
  logic                                        deq_r_q;
  port_t                                       port_r_q;
  tclass_t                                     class_r_q;
  logic                                        reload_r_q;
  logic                                        cpu_r_q;
  chan_t                                       chan_r_q;
  logic                                        discard_r_q;

  // RAMs
  logic                                        desc_en;
  logic                                        desc_we;
  desc_addr_t                                  desc_addr;
  qm_desc_word_t                               desc_wdata;
  qm_desc_word_t                               desc_rdata;
  logic                                        link_en;
  logic                                        link_we;
  desc_addr_t                                  link_addr;
  qm_link_t                                    link_wdata;
  qm_link_t                                    link_rdata;
  logic                                        ts_en;
  logic                                        ts_we;
  logic        [TS_RAM_AW-1:0]                 ts_addr;
  timestamp_t                                  ts_rdata;

  // register bus
  logic                                        reg_accept;
  logic                                        reg_read;
  logic                                        reg_write;
  logic        [REG_AW-1:0]                    reg_addr;
  logic        [31:0]                          reg_rdata;
  logic                                        reg_error;
  logic                                        reg_window;
  port_t                                       reg_queue_port;
  tclass_t                                     reg_queue_class;

  // ---------------------------------------------------------------------------
  // Frame FIFOs and copy expansion
  // ---------------------------------------------------------------------------
  arn_qm_expand u_expand (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n),
    .frer_qm_frame_valid    (frer_qm_frame_valid),
    .frer_qm_frame          (frer_qm_frame),
    .qm_bm_reserved_map     (qm_bm_reserved_map),
    .qm_bm_express_map      (qm_bm_express_map),
    .qm_bm_fifo_room        (qm_bm_fifo_room),
    .regs_exp_priority_mask (priority_mask_q),
    .sch_qm_pmac_mask       (sch_qm_pmac_mask),
    .exp_regs_level         (fifo_level),
    .exp_regs_overflow      (fifo_overflow),
    .exp_link_copy_valid_e  (copy_valid_e),
    .exp_link_copy_e        (copy_e),
    .link_exp_copy_take     (enq_go)
  );

  // ---------------------------------------------------------------------------
  // Descriptor free list
  // ---------------------------------------------------------------------------
  arn_qm_free_list u_free_list (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .free_init_done  (qm_init_done),
    .free_link_avail (free_avail),
    .free_link_addr  (free_addr),
    .link_free_alloc (enq_go),
    .link_free_push  (free_push),
    .link_free_addr  (head_a),
    .free_regs_count (free_count)
  );

  // ---------------------------------------------------------------------------
  // Dequeue arbitration
  // ---------------------------------------------------------------------------
  // A request is granted only while its queue shows a head, so a request held
  // across its own dequeue waits for the next head.
  always_comb begin
    for (int p = 0; p < NUM_DEST; p++) begin
      deq_request[p] = sch_qm_deq_valid[p] && head_valid_q[p][sch_qm_deq_class[p]];
      deq_upper[p]   = deq_request[p] && (port_t'(p) >= deq_pointer_q);
    end
  end

  assign deq_pool    = (deq_upper != '0) ? deq_upper : deq_request;
  assign deq_allowed = !(copy_valid_e && free_avail && enq_waited_q);
  assign deq_go      = deq_allowed && (deq_request != '0);
  assign deq_grant   = deq_go ? (deq_pool & (~deq_pool + 1'b1)) : '0;

  always_comb begin
    deq_port = '0;
    for (int p = 0; p < NUM_DEST; p++) begin
      if (deq_grant[p]) begin
        deq_port = port_t'(p);
      end
    end
  end

  assign qm_sch_deq_ready = deq_grant;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      deq_pointer_q <= '0;
    end else if (deq_go) begin
      deq_pointer_q <= (deq_port == port_t'(NUM_DEST - 1)) ? '0 : deq_port + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Access slot
  // ---------------------------------------------------------------------------
  // Every RAM has one port, so one enqueue or one dequeue owns the access stage.
  // A dequeue wins, except that an enqueue which lost the previous cycle wins
  // the next one.
  assign enq_go = copy_valid_e && free_avail && !deq_go;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      enq_waited_q <= 1'b0;
      enq_a_q      <= 1'b0;
      deq_a_q      <= 1'b0;
    end else begin
      enq_waited_q <= copy_valid_e && free_avail && deq_go;
      enq_a_q      <= enq_go;
      deq_a_q      <= deq_go;
    end
  end

  always_ff @(posedge core_clk) begin
    if (enq_go) begin
      port_a_q       <= copy_e.port;
      class_a_q      <= copy_e.desc.tclass;
      addr_a_q       <= free_addr;
      desc_a_q       <= copy_e.desc;
      edited_len_a_q <= edited_length(copy_e.desc.length, copy_e.desc.edit.vlan_action,
                                      copy_e.desc.edit.rtag_action);
      ts_a_q         <= copy_e.timestamp;
    end else if (deq_go) begin
      port_a_q    <= deq_port;
      class_a_q   <= sch_qm_deq_class[deq_port];
      pmac_a_q    <= sch_qm_deq_pmac[deq_port];
      discard_a_q <= sch_qm_deq_discard[deq_port];
    end
  end

  assign head_a    = head_q[port_a_q][class_a_q];
  assign tail_a    = tail_q[port_a_q][class_a_q];
  assign count_a   = count_q[port_a_q][class_a_q];
  assign cpu_a     = (port_a_q == port_t'(CPU_PORT));
  assign ts_full_a = ((ts_wr_ptr_q[class_a_q] - ts_rd_ptr_q[class_a_q]) == ts_ptr_t'(TS_DEPTH));
  assign chan_a    = cpu_a ? chan_t'(CPU_CHANNEL) : chan_t'({port_a_q, pmac_a_q});
  assign free_push = deq_a_q;

  // ---------------------------------------------------------------------------
  // Descriptor, link and timestamp RAMs
  // ---------------------------------------------------------------------------
  assign desc_en             = enq_a_q || deq_a_q;
  assign desc_we             = enq_a_q;
  assign desc_addr           = enq_a_q ? addr_a_q : head_a;
  assign desc_wdata.desc     = desc_a_q;
  assign desc_wdata.ts_valid = cpu_a && !ts_full_a;

  assign link_en             = (enq_a_q && (count_a != '0)) || deq_a_q;
  assign link_we             = enq_a_q;
  assign link_addr           = enq_a_q ? tail_a : head_a;
  assign link_wdata.next     = addr_a_q;
  assign link_wdata.length   = edited_len_a_q;

  assign ts_en   = cpu_a && ((enq_a_q && !ts_full_a) || deq_a_q);
  assign ts_we   = enq_a_q;
  assign ts_addr = enq_a_q ? {class_a_q, ts_wr_ptr_q[class_a_q][TS_AW-1:0]}
                           : {class_a_q, ts_rd_ptr_q[class_a_q][TS_AW-1:0]};

  arn_ram_1rw #(
    .WIDTH ($bits(qm_desc_word_t)),
    .DEPTH (NUM_DESC)
  ) u_desc_ram (
    .clk   (core_clk),
    .en    (desc_en),
    .we    (desc_we),
    .addr  (desc_addr),
    .wdata (desc_wdata),
    .rdata (desc_rdata)
  );

  arn_ram_1rw #(
    .WIDTH ($bits(qm_link_t)),
    .DEPTH (NUM_DESC)
  ) u_link_ram (
    .clk   (core_clk),
    .en    (link_en),
    .we    (link_we),
    .addr  (link_addr),
    .wdata (link_wdata),
    .rdata (link_rdata)
  );

  arn_ram_1rw #(
    .WIDTH ($bits(timestamp_t)),
    .DEPTH (NUM_CLASSES * TS_DEPTH)
  ) u_ts_ram (
    .clk   (core_clk),
    .en    (ts_en),
    .we    (ts_we),
    .addr  (ts_addr),
    .wdata (ts_a_q),
    .rdata (ts_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      deq_r_q <= 1'b0;
    end else begin
      deq_r_q <= deq_a_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (deq_a_q) begin
      port_r_q    <= port_a_q;
      class_r_q   <= class_a_q;
      reload_r_q  <= (count_a > desc_count_t'(1));
      cpu_r_q     <= cpu_a;
      chan_r_q    <= chan_a;
      discard_r_q <= discard_a_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_valid_q <= '0;
      head_len_q   <= '0;
      count_q      <= '0;
    end else begin
      if (deq_go) begin
        head_valid_q[deq_port][sch_qm_deq_class[deq_port]] <= 1'b0;
      end
      if (enq_a_q && (count_a == '0)) begin
        head_valid_q[port_a_q][class_a_q] <= 1'b1;
      end
      if (deq_r_q && reload_r_q) begin
        head_valid_q[port_r_q][class_r_q] <= 1'b1;
      end
      if (enq_a_q) begin
        count_q[port_a_q][class_a_q] <= count_a + 1'b1;
      end else if (deq_a_q) begin
        count_q[port_a_q][class_a_q] <= count_a - 1'b1;
      end
      if (enq_a_q && (count_a == '0)) begin
        head_len_q[port_a_q][class_a_q] <= edited_len_a_q;
      end
      if (deq_r_q && reload_r_q) begin
        head_len_q[port_r_q][class_r_q] <= link_rdata.length;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (enq_a_q) begin
      tail_q[port_a_q][class_a_q] <= addr_a_q;
    end
    if (enq_a_q && (count_a == '0)) begin
      head_q[port_a_q][class_a_q] <= addr_a_q;
    end
    if (deq_r_q && reload_r_q) begin
      head_q[port_r_q][class_r_q] <= link_rdata.next;
    end
  end

  // Head lengths are taken after the copy's edit and padding, so the scheduler
  // charges the line and checks the maximum SDU with the bytes actually sent.
  assign qm_sch_head_valid = head_valid_q;
  assign qm_sch_head_len   = head_len_q;

  // ---------------------------------------------------------------------------
  // CPU timestamp FIFO pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ts_wr_ptr_q <= '0;
      ts_rd_ptr_q <= '0;
    end else begin
      if (enq_a_q && cpu_a && !ts_full_a) begin
        ts_wr_ptr_q[class_a_q] <= ts_wr_ptr_q[class_a_q] + 1'b1;
      end
      if (deq_r_q && cpu_r_q && desc_rdata.ts_valid) begin
        ts_rd_ptr_q[class_r_q] <= ts_rd_ptr_q[class_r_q] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job and CPU sideband
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qm_bm_job_valid        <= 1'b0;
      qm_mgmt_cpu_meta_valid <= 1'b0;
    end else begin
      qm_bm_job_valid        <= deq_r_q;
      qm_mgmt_cpu_meta_valid <= deq_r_q && cpu_r_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (deq_r_q) begin
      qm_bm_job.channel <= chan_r_q;
      qm_bm_job.discard <= discard_r_q;
      qm_bm_job.desc    <= desc_rdata.desc;
    end
    if (deq_r_q && cpu_r_q) begin
      qm_mgmt_cpu_meta.timestamp    <= desc_rdata.ts_valid ? ts_rdata : '0;
      qm_mgmt_cpu_meta.trap_reason  <= desc_rdata.desc.trap_reason;
      qm_mgmt_cpu_meta.ingress_port <= desc_rdata.desc.ingress_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  assign reg_accept = mgmt_qm_req.valid && !qm_mgmt_rsp.ready;
  assign reg_addr   = mgmt_qm_req.addr;
  assign reg_read   = reg_accept && !mgmt_qm_req.write;
  assign reg_write  = reg_accept && mgmt_qm_req.write;

  assign reg_queue_port  = port_t'(reg_addr[11:5]);
  assign reg_queue_class = reg_addr[4:2];
  assign reg_window      = (reg_addr[15:12] == WINDOW_COUNT) && (reg_addr[1:0] == 2'b00)
                           && ({4'h0, reg_addr[11:2]} < (REG_AW-2)'(NUM_QUEUES));

  always_comb begin
    reg_rdata = '0;
    reg_error = 1'b0;
    if (reg_window) begin
      reg_rdata = 32'(count_q[reg_queue_port][reg_queue_class]);
      reg_error = mgmt_qm_req.write;
    end else begin
      unique case (reg_addr)
        REG_PRIORITY: begin
          reg_rdata = 32'(priority_mask_q);
        end
        REG_STATUS: begin
          reg_rdata = 32'(qm_init_done);
          reg_error = mgmt_qm_req.write;
        end
        REG_ERRORS: begin
          reg_rdata = 32'(errors_q);
        end
        REG_FREE_DESC: begin
          reg_rdata = 32'(free_count);
          reg_error = mgmt_qm_req.write;
        end
        REG_FIFO_LEVEL: begin
          reg_rdata = {8'h0, 8'(fifo_level[COPY_EXPRESS]), 8'(fifo_level[COPY_BULK]),
                       8'(fifo_level[COPY_RESERVED])};
          reg_error = mgmt_qm_req.write;
        end
        REG_FIFO_PEAK: begin
          reg_rdata = {8'h0, 8'(fifo_peak_q[COPY_EXPRESS]), 8'(fifo_peak_q[COPY_BULK]),
                       8'(fifo_peak_q[COPY_RESERVED])};
        end
        REG_PARAMS: begin
          reg_rdata = {8'h0, 8'(NUM_QUEUES), 8'(TS_DEPTH), 8'(FRAME_FIFO_DEPTH)};
          reg_error = mgmt_qm_req.write;
        end
        default: begin
          reg_error = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      priority_mask_q <= PRIORITY_RESET;
      errors_q        <= '0;
      fifo_peak_q     <= '0;
      qm_mgmt_rsp     <= '0;
    end else begin
      if (reg_write && (reg_addr == REG_PRIORITY)) begin
        priority_mask_q <= mgmt_qm_req.wdata[7:0];
      end

      // sticky, write one to clear
      errors_q[ERR_FIFO_OVERFLOW] <= fifo_overflow
        || (errors_q[ERR_FIFO_OVERFLOW] && !(reg_write && (reg_addr == REG_ERRORS)
            && mgmt_qm_req.wdata[ERR_FIFO_OVERFLOW]));
      errors_q[ERR_TS_LOST] <= (enq_a_q && cpu_a && ts_full_a)
        || (errors_q[ERR_TS_LOST] && !(reg_write && (reg_addr == REG_ERRORS)
            && mgmt_qm_req.wdata[ERR_TS_LOST]));

      // peaks restart from the present level when written
      for (int f = 0; f < NUM_COPY_FIFOS; f++) begin
        if ((reg_write && (reg_addr == REG_FIFO_PEAK)) || (fifo_level[f] > fifo_peak_q[f])) begin
          fifo_peak_q[f] <= fifo_level[f];
        end
      end

      qm_mgmt_rsp.ready <= reg_accept;
      if (reg_accept) begin
        qm_mgmt_rsp.error <= reg_error;
        qm_mgmt_rsp.rdata <= reg_read ? reg_rdata : '0;
      end
    end
  end

endmodule
