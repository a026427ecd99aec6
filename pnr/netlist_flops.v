// =============================================================================
// netlist_flops.v : ASAP7 flop cells for netlist flattening
// =============================================================================

// The platform models these cells with user-defined primitives, which Yosys
// does not read. Each model follows the primitive of its cell for known
// inputs. With both asynchronous inputs low, DFFASRHQNx1 drives QN low, as
// its altos_dff_sr_0 primitive does.

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    QN <= !D;
  end

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
