// =============================================================================
// tb_ram_lane.sv : one arn_ram_1rw instance against an array model
// =============================================================================

// The model is updated with blocking assignments inside the clocked block.
/* verilator lint_off BLKSEQ */
module tb_ram_lane #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256,
  parameter int AW    = $clog2(DEPTH)
) (
  input  logic        clk,
  output int unsigned reads_checked
);

  logic             en;
  logic             we;
  logic [AW-1:0]    addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  arn_ram_1rw #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .clk   (clk),
    .en    (en),
    .we    (we),
    .addr  (addr),
    .wdata (wdata),
    .rdata (rdata)
  );

  logic [WIDTH-1:0] model [int];
  logic [WIDTH-1:0] expected;
  logic             expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    expected       = '0;
    expected_known = 1'b0;
    reads_checked  = 0;
  end

  // Read data of the last read, which holds through idle cycles. The first
  // and last addresses are chosen often to hit the tile edges.
  always @(posedge clk) begin
    if (expected_known) begin
      if (rdata !== expected) begin
        $fatal(1, "ram %0dx%0d: read %0h, expected %0h", WIDTH, DEPTH, rdata, expected);
      end
      reads_checked++;
    end
    if (en && we) begin
      model[int'(addr)] = wdata;
      expected_known    = 1'b0;
    end else if (en) begin
      expected_known = model.exists(int'(addr));
      expected       = expected_known ? model[int'(addr)] : '0;
    end
    en    <= ($urandom_range(9) < 7);
    we    <= ($urandom_range(1) == 0);
    wdata <= random_word();
    case ($urandom_range(3))
      0:       addr <= '0;
      1:       addr <= AW'(DEPTH - 1);
      default: addr <= AW'($urandom_range(DEPTH - 1));
    endcase
  end

endmodule
