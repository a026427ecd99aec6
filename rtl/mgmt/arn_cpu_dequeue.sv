// =============================================================================
// arn_cpu_dequeue.sv : strict priority dequeue of the CPU port queues
// =============================================================================

module arn_cpu_dequeue
  import arn_pkg::*;
#(
  parameter int META_DEPTH = 8,
  parameter int META_LW    = $clog2(META_DEPTH + 1)
) (
  input  logic                   core_clk,
  input  logic                   core_rst_n,
  input  logic [NUM_CLASSES-1:0] qm_cpu_head_valid,
  output logic                   mgmt_qm_deq_valid,
  output tclass_t                mgmt_qm_deq_class,
  input  logic                   qm_mgmt_deq_ready,
  input  logic                   bm_mgmt_job_done,
  input  logic                   qm_mgmt_cpu_meta_valid,
  input  logic [META_LW-1:0]     tx_dequeue_meta_level
);

  localparam int MAX_JOBS = 2;
  localparam int JOBS_W   = 2;

  logic               valid_q;
  tclass_t            class_q;
  logic               settle_q;
  logic [JOBS_W-1:0]  jobs_q;
  logic [META_LW-1:0] meta_owed_q;
  logic               taken;
  logic               any_head;
  tclass_t            top_class;
  logic               meta_room;

  assign taken = valid_q && qm_mgmt_deq_ready;

  // highest class first
  always_comb begin
    any_head  = 1'b0;
    top_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (qm_cpu_head_valid[c]) begin
        any_head  = 1'b1;
        top_class = tclass_t'(c);
      end
    end
  end

  // room for the metadata of every frame dequeued so far
  assign meta_room = (32'(tx_dequeue_meta_level) + 32'(meta_owed_q)) < META_DEPTH;

  // Wait one cycle after each dequeue, so a head flag that drops in the cycle
  // after the handshake is never taken for a new frame.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_q  <= 1'b0;
      class_q  <= '0;
      settle_q <= 1'b0;
    end else begin
      settle_q <= taken;
      if (taken) begin
        valid_q <= 1'b0;
      end else if (!valid_q && !settle_q && any_head && jobs_q < JOBS_W'(MAX_JOBS) && meta_room) begin
        valid_q <= 1'b1;
        class_q <= top_class;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      jobs_q      <= '0;
      meta_owed_q <= '0;
    end else begin
      if (taken != bm_mgmt_job_done) begin
        jobs_q <= taken ? jobs_q + 1'b1 : jobs_q - 1'b1;
      end
      if (taken != qm_mgmt_cpu_meta_valid) begin
        meta_owed_q <= taken ? meta_owed_q + 1'b1 : meta_owed_q - 1'b1;
      end
    end
  end

  assign mgmt_qm_deq_valid = valid_q;
  assign mgmt_qm_deq_class = class_q;

endmodule
