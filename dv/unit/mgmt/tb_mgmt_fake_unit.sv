// =============================================================================
// tb_mgmt_fake_unit.sv : register bus responder for the management testbench
// =============================================================================

// Offsets below 0x100 are read-write registers, 0x100 to 0x1FC answer with the
// error flag, and 0x200 is never answered.
module tb_mgmt_fake_unit
  import arn_pkg::*;
#(
  parameter int UNIT = 0
) (
  input  logic     clk,
  input  logic     rst_n,
  input  reg_req_t req,
  output reg_rsp_t rsp
);

  localparam logic [REG_AW-1:0] SILENT_OFFSET = 16'h0200;

  logic [31:0] regs [64];
  logic        busy;
  int          countdown;
  reg_req_t    held;
  int          accesses;
  int          silent_count;
  int          silent_cycles;

  initial begin
    for (int i = 0; i < 64; i++) regs[i] = {8'(UNIT), 16'h00A0, 8'(4 * i)};
    busy          = 1'b0;
    accesses      = 0;
    silent_cycles = 0;
    rsp      = '0;
  end

  always @(posedge clk) begin
    rsp.ready <= 1'b0;
    if (rst_n) begin
      if (busy) begin
        if (req !== held) begin
          if (held.addr == SILENT_OFFSET && !req.valid) begin
            busy          = 1'b0;
            silent_cycles = silent_count;
          end else begin
            $fatal(1, "unit %0d request changed before ready", UNIT);
          end
        end else if (held.addr == SILENT_OFFSET) begin
          silent_count++;
        end else begin
          if (countdown == 0) begin
            rsp.ready <= 1'b1;
            rsp.error <= (held.addr >= 16'h0100);
            rsp.rdata <= (held.write || held.addr >= 16'h0100) ? 32'h0 : regs[held.addr[7:2]];
            if (held.write && held.addr < 16'h0100) regs[held.addr[7:2]] = held.wdata;
            busy = 1'b0;
          end else begin
            countdown--;
          end
        end
      end else if (req.valid && !rsp.ready) begin
        busy         = 1'b1;
        held         = req;
        silent_count = 1;
        countdown = $urandom_range(0, 12);
        accesses++;
        if (req.addr[1:0] != 2'b00) $fatal(1, "unit %0d unaligned address", UNIT);
      end
    end
  end

endmodule
