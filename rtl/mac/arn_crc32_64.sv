// =============================================================================
// arn_crc32_64.sv : Ethernet CRC-32 over up to eight bytes
// =============================================================================

module arn_crc32_64 (
  input  logic [31:0] crc_in,
  input  logic [63:0] data,
  input  logic [ 3:0] bytes,
  output logic [31:0] crc_out
);

  localparam int          MAX_BYTES = 8;
  localparam int          STATE_W   = 32 + 64;
  localparam logic [31:0] POLY      = 32'hEDB8_8320;

  typedef logic [STATE_W-1:0]                mask_t;
  typedef logic [31:0][STATE_W-1:0]          mask_set_t;
  typedef logic [MAX_BYTES:0][31:0][STATE_W-1:0] mask_table_t;

  // ---------------------------------------------------------------------------
  // XOR masks, one set per byte count
  // ---------------------------------------------------------------------------
  // The reflected shift register is run symbolically over {data, crc_in}, so
  // every output bit becomes the parity of a constant mask of input bits.
  function automatic mask_table_t crc_mask_table();
    mask_table_t table_value;
    mask_set_t   state;
    mask_t       feedback;
    for (int j = 0; j < 32; j++) begin
      state[j] = mask_t'(1) << j;
    end
    table_value[0] = state;
    for (int n = 0; n < MAX_BYTES; n++) begin
      for (int b = 0; b < 8; b++) begin
        feedback = state[0] ^ (mask_t'(1) << (32 + 8 * n + b));
        for (int j = 0; j < 31; j++) begin
          state[j] = state[j+1] ^ (POLY[j] ? feedback : '0);
        end
        state[31] = POLY[31] ? feedback : '0;
      end
      table_value[n+1] = state;
    end
    return table_value;
  endfunction

  localparam mask_table_t CRC_MASKS = crc_mask_table();

  // ---------------------------------------------------------------------------
  // Selected byte count
  // ---------------------------------------------------------------------------
  // The mask set is chosen first and applied once, which needs fewer gates
  // than nine separate trees followed by a result multiplexer.
  mask_set_t masks;

  assign masks = (bytes > 4'(MAX_BYTES)) ? CRC_MASKS[0] : CRC_MASKS[bytes];

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      crc_out[j] = ^({data, crc_in} & masks[j]);
    end
  end

endmodule
