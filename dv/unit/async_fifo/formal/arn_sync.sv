// =============================================================================
// arn_sync.sv : synchronizer model with metastable capture, for proofs
// =============================================================================

// Replaces the synchronizer wrapper in the proof. A value that changed since
// the last edge may be captured as its old or its new value, so a crossing
// takes one edge longer at random. Handshake bits choose bit by bit. A Gray
// pointer (GRAY set by the harness) is captured as its old or its new value
// as a whole, because only its latest one-bit step can fall in the capture
// window. Its old value is the one at the last edge, which may lie several
// steps back when the other clock is faster, so a bitwise choice would
// invent pointers that were never sent.
module arn_sync #(
  parameter int               WIDTH       = 1,
  parameter int               STAGES      = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0,
  parameter bit               GRAY        = 1'b0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [WIDTH-1:0] d,
  output logic [WIDTH-1:0] q
);

  (* anyseq *) logic [WIDTH-1:0] late;

  logic [STAGES-1:0][WIDTH-1:0] stage_q;
  logic [WIDTH-1:0]             d_last_q;
  logic [WIDTH-1:0]             captured;

  if (!GRAY) begin : g_bits
    assign captured = d ^ ((d ^ d_last_q) & late);
  end else begin : g_bus
    assign captured = late[0] ? d_last_q : d;
  end

  always_ff @(posedge clk) begin
    d_last_q <= d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], captured};
    end
  end

  assign q = stage_q[STAGES-1];

endmodule
