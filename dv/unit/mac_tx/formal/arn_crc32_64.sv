// =============================================================================
// arn_crc32_64.sv : CRC held at its start value, proof only
// =============================================================================

// Stands in for the CRC of the transmit path in the fragment order proof.
// The CRC keeps its initial value, so every FCS on the line reads 0x00000000
// and every mCRC 0x0000FFFF in the order sent, and the proof tells the two
// apart by their last two bytes. The CRC arithmetic and its run across
// fragments are checked by the unit testbenches.
module arn_crc32_64 (
  input  logic [31:0] crc_in,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [63:0] data,
  input  logic [ 3:0] bytes,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [31:0] crc_out
);

  assign crc_out = crc_in;

endmodule
