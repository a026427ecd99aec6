// =============================================================================
// arn_mm_tx_verify.sv : MAC merge verify and respond process
// =============================================================================

module arn_mm_tx_verify
  import arn_pkg::*;
#(
  parameter int MS_CYCLES = 156_250
) (
  input  logic       xgmii_clk,
  input  logic       port_rst_n,

  input  logic       cfg_preempt_enable,
  input  logic       cfg_disable_verify,
  input  logic [7:0] cfg_verify_time,
  input  logic [3:0] cfg_verify_limit,

  // receive side, one pulse per good mPacket
  input  logic       rx_tx_verify_seen,
  input  logic       rx_tx_respond_seen,

  // transmit sequencer
  input  logic       tx_verify_verify_taken,
  input  logic       tx_verify_verify_sent,
  input  logic       tx_verify_respond_taken,
  output logic       verify_tx_verify_pending,
  output logic       verify_tx_respond_pending,
  output logic       verify_tx_preempt_active,

  output logic [2:0] verify_status
);

  // ---------------------------------------------------------------------------
  // Status codes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    STATUS_UNKNOWN   = 3'd0,
    STATUS_INITIAL   = 3'd1,
    STATUS_VERIFYING = 3'd2,
    STATUS_SUCCEEDED = 3'd3,
    STATUS_FAILED    = 3'd4,
    STATUS_DISABLED  = 3'd5
  } status_t;

  localparam int PRESCALE_W = $clog2(MS_CYCLES);
  localparam int MAX_TIME   = 128;

  // ---------------------------------------------------------------------------
  // Verify timer
  // ---------------------------------------------------------------------------
  logic                  timer_run_q;
  logic [PRESCALE_W-1:0] prescale_q;
  logic [7:0]            elapsed_q;
  logic [7:0]            verify_time;
  logic                  ms_tick;
  logic                  timer_expired;

  always_comb begin
    verify_time = cfg_verify_time;
    if (verify_time == '0) begin
      verify_time = 8'd1;
    end else if (verify_time > 8'(MAX_TIME)) begin
      verify_time = 8'(MAX_TIME);
    end
  end

  assign ms_tick       = timer_run_q && (prescale_q == PRESCALE_W'(MS_CYCLES - 1));
  assign timer_expired = ms_tick && ((elapsed_q + 1'b1) == verify_time);

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      prescale_q <= '0;
      elapsed_q  <= '0;
    end else if (!timer_run_q || tx_verify_verify_sent) begin
      prescale_q <= '0;
      elapsed_q  <= '0;
    end else if (ms_tick) begin
      prescale_q <= '0;
      elapsed_q  <= elapsed_q + 1'b1;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Verify state
  // ---------------------------------------------------------------------------
  status_t    status_q;
  logic [3:0] count_q;
  logic       verify_pending_q;
  logic [3:0] verify_limit;
  logic       disable_seen_q;
  logic       active_q;

  assign verify_limit = (cfg_verify_limit == '0) ? 4'd1 : cfg_verify_limit;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      status_q         <= STATUS_INITIAL;
      count_q          <= '0;
      verify_pending_q <= 1'b0;
      timer_run_q      <= 1'b0;
      disable_seen_q   <= 1'b0;
      active_q         <= 1'b0;
    end else begin
      disable_seen_q <= cfg_disable_verify;
      if (cfg_disable_verify || !cfg_preempt_enable || disable_seen_q) begin
        status_q         <= cfg_disable_verify ? STATUS_DISABLED : STATUS_INITIAL;
        count_q          <= '0;
        verify_pending_q <= 1'b0;
        timer_run_q      <= 1'b0;
        active_q         <= cfg_disable_verify && cfg_preempt_enable;
      end else begin
        unique case (status_q)
          STATUS_INITIAL: begin
            status_q         <= STATUS_VERIFYING;
            count_q          <= 4'd1;
            verify_pending_q <= 1'b1;
          end
          STATUS_VERIFYING: begin
            if (tx_verify_verify_taken) begin
              verify_pending_q <= 1'b0;
            end
            if (tx_verify_verify_sent) begin
              timer_run_q <= 1'b1;
            end else if (timer_run_q && rx_tx_respond_seen) begin
              status_q    <= STATUS_SUCCEEDED;
              timer_run_q <= 1'b0;
              active_q    <= 1'b1;
            end else if (timer_expired) begin
              timer_run_q <= 1'b0;
              if (count_q < verify_limit) begin
                count_q          <= count_q + 1'b1;
                verify_pending_q <= 1'b1;
              end else begin
                status_q <= STATUS_FAILED;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Respond requests
  // ---------------------------------------------------------------------------
  // A verify that arrives before the pending respond is taken is answered by
  // that respond.
  logic respond_pending_q;

  always_ff @(posedge xgmii_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      respond_pending_q <= 1'b0;
    end else if (rx_tx_verify_seen) begin
      respond_pending_q <= 1'b1;
    end else if (tx_verify_respond_taken) begin
      respond_pending_q <= 1'b0;
    end
  end

  assign verify_tx_verify_pending  = verify_pending_q;
  assign verify_tx_respond_pending = respond_pending_q;
  // Preemption is active in SUCCEEDED and DISABLED. It is kept in its own
  // flop, set and cleared with the status, because it also crosses into the
  // core and a decode of several status bits could glitch there.
  assign verify_tx_preempt_active  = active_q;
  assign verify_status             = status_q;

endmodule
