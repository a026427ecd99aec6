// =============================================================================
// tb_fdb.sv : FDB learning rate at the 64-byte line rate
// =============================================================================

module tb_fdb;

  tb_fwd #(
    .LEARN_RATE_ONLY (1'b1),
    .WATCHDOG        (3_000_000)
  ) u_tb ();

endmodule
