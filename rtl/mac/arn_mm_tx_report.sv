// =============================================================================
// arn_mm_tx_report.sv : preemptable frame progress and fragment count
// =============================================================================

module arn_mm_tx_report
  import arn_pkg::*;
(
  input  logic        xgmii_clk,
  input  logic        port_rst_n,
  input  logic        core_clk,
  input  logic        core_rst_n,
  input  logic        joint_port_rst_n,
  input  logic        joint_core_rst_n,
  input  logic        fifo_wr_in_reset,

  input  logic [1:0]  cfg_add_frag_size,

  // sequencer events, two XGMII cycles ahead of the pins
  input  logic        tx_report_pmac_start,
  input  logic [3:0]  tx_report_pmac_bytes,
  input  logic        tx_report_pmac_done,
  input  logic        tx_report_frag_sent,

  output logic        mac_sch_pmac_busy,
  output frame_len_t  mac_sch_pmac_sent,
  output pmac_ended_t mac_sch_pmac_ended,
  output logic [1:0]  mac_sch_add_frag_size,
  output logic        mac_sch_pmac_flush,

  output logic [31:0] report_core_frag_gray
);

  // ---------------------------------------------------------------------------
  // Alignment to the pins
  // ---------------------------------------------------------------------------
  // A slice is on the pins two cycles after the sequencer takes it, and its
  // upper half one more for a lane 4 start, so events are counted three
  // cycles late and the count never runs ahead of the pins.
  localparam int DELAY = 3;

  logic [DELAY-1:0]      start_pipe_q;
  logic [DELAY-1:0]      done_pipe_q;
  logic [DELAY-1:0][3:0] bytes_pipe_q;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      start_pipe_q <= '0;
      done_pipe_q  <= '0;
      bytes_pipe_q <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[DELAY-2:0], tx_report_pmac_start};
      done_pipe_q  <= {done_pipe_q[DELAY-2:0], tx_report_pmac_done};
      bytes_pipe_q <= {bytes_pipe_q[DELAY-2:0], tx_report_pmac_bytes};
    end
  end

  // ---------------------------------------------------------------------------
  // Progress, port domain
  // ---------------------------------------------------------------------------
  // The progress and its handshake are reset with the joint reset of the
  // preemptable transmit FIFO, so the ended count restarts on both sides
  // together with the frames that the FIFO held.
  logic        busy_q;
  frame_len_t  sent_q;
  pmac_ended_t ended_q;

  always_ff @(posedge xgmii_clk or negedge joint_port_rst_n) begin
    if (!joint_port_rst_n) begin
      busy_q <= 1'b0;
      sent_q <= '0;
    end else if (start_pipe_q[DELAY-1]) begin
      busy_q <= 1'b1;
      sent_q <= '0;
    end else if (done_pipe_q[DELAY-1]) begin
      busy_q <= 1'b0;
      sent_q <= '0;
    end else if (busy_q) begin
      sent_q <= sent_q + frame_len_t'(bytes_pipe_q[DELAY-1]);
    end
  end

  always_ff @(posedge xgmii_clk or negedge joint_port_rst_n) begin
    if (!joint_port_rst_n) begin
      ended_q <= '0;
    end else if (done_pipe_q[DELAY-1] && busy_q && !start_pipe_q[DELAY-1]) begin
      ended_q <= ended_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake to the core
  // ---------------------------------------------------------------------------
  // The port side loads a snapshot and toggles the request once the previous
  // one has been acknowledged. The snapshot holds still until the core has
  // taken it, so busy, sent, the ended count and ADD_FRAG_SIZE always reach
  // the core from the same XGMII cycle.
  logic        request_q;
  logic        acknowledge_sync;
  logic        snapshot_busy_q;
  frame_len_t  snapshot_sent_q;
  pmac_ended_t snapshot_ended_q;
  logic [1:0]  snapshot_frag_size_q;
  logic        request_sync;
  logic        acknowledge_q;

  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_acknowledge_sync (
    .clk   (xgmii_clk),
    .rst_n (joint_port_rst_n),
    .d     (acknowledge_q),
    .q     (acknowledge_sync)
  );

  always_ff @(posedge xgmii_clk or negedge joint_port_rst_n) begin
    if (!joint_port_rst_n) begin
      request_q            <= 1'b0;
      snapshot_busy_q      <= 1'b0;
      snapshot_sent_q      <= '0;
      snapshot_ended_q     <= '0;
      snapshot_frag_size_q <= '0;
    end else if (acknowledge_sync == request_q) begin
      request_q            <= !request_q;
      snapshot_busy_q      <= busy_q;
      snapshot_sent_q      <= sent_q;
      snapshot_ended_q     <= ended_q;
      snapshot_frag_size_q <= cfg_add_frag_size;
    end
  end

  arn_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_request_sync (
    .clk   (core_clk),
    .rst_n (joint_core_rst_n),
    .d     (request_q),
    .q     (request_sync)
  );

  always_ff @(posedge core_clk or negedge joint_core_rst_n) begin
    if (!joint_core_rst_n) begin
      acknowledge_q         <= 1'b0;
      mac_sch_pmac_busy     <= 1'b0;
      mac_sch_pmac_sent     <= '0;
      mac_sch_pmac_ended    <= '0;
      mac_sch_add_frag_size <= '0;
    end else if (request_sync != acknowledge_q) begin
      acknowledge_q         <= request_sync;
      mac_sch_pmac_busy     <= snapshot_busy_q;
      mac_sch_pmac_sent     <= snapshot_sent_q;
      mac_sch_pmac_ended    <= snapshot_ended_q;
      mac_sch_add_frag_size <= snapshot_frag_size_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Flush to the scheduler
  // ---------------------------------------------------------------------------
  // Flush is high while the core side of the progress is held in the joint
  // reset, and three cycles longer because its reset synchronizer releases
  // two cycles after the FIFO does.
  localparam int FLUSH_TAIL = 3;

  logic [FLUSH_TAIL-1:0] flush_pipe_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flush_pipe_q <= '1;
    end else begin
      flush_pipe_q <= {flush_pipe_q[FLUSH_TAIL-2:0], fifo_wr_in_reset};
    end
  end

  assign mac_sch_pmac_flush = fifo_wr_in_reset || (flush_pipe_q != '0);

  // ---------------------------------------------------------------------------
  // Fragment count
  // ---------------------------------------------------------------------------
  logic [31:0] frag_count_q;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      frag_count_q          <= '0;
      report_core_frag_gray <= '0;
    end else begin
      if (tx_report_frag_sent) begin
        frag_count_q <= frag_count_q + 1'b1;
      end
      report_core_frag_gray <= frag_count_q ^ (frag_count_q >> 1);
    end
  end

endmodule
