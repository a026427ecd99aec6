// =============================================================================
// arn_ram_2clk.sv : two-clock register file wrapper
// =============================================================================

// Writes on wr_clk, reads on rd_clk. Read data is registered and valid in the
// read cycle after the read. It is undefined after a read cycle without a read
// and while the read address is being written. Callers that read one address
// on both clocks must keep the read result unused until the write is known to
// have happened, as a clock-crossing FIFO does through its pointers.
module arn_ram_2clk #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 16,
  parameter int AW    = $clog2(DEPTH)
) (
  input  logic             wr_clk,
  input  logic             wr_en,
  input  logic [AW-1:0]    wr_addr,
  input  logic [WIDTH-1:0] wr_data,
  input  logic             rd_clk,
  input  logic             rd_en,
  input  logic [AW-1:0]    rd_addr,
  output logic [WIDTH-1:0] rd_data
);

`ifdef ARN_ASAP7

  // ---------------------------------------------------------------------------
  // ASAP7 macro choice
  // ---------------------------------------------------------------------------
  // Arrays above MIN_MACRO_BITS that fit one macro row go to the register file
  // kind that covers the word in the least area. Deeper and smaller arrays
  // stay in flops.
  localparam int MIN_MACRO_BITS = 1024;
  localparam int NUM_KINDS      = 3;

  // macro depth, width and Liberty area in 0.001 um2, in the order of the case below
  localparam int KIND_DEPTH [NUM_KINDS] = '{128, 64, 32};
  localparam int KIND_WIDTH [NUM_KINDS] = '{64, 64, 46};
  localparam int KIND_AREA  [NUM_KINDS] = '{275188, 229324, 82413};

  typedef logic [1:0] kind_t;

  function automatic int row_area(kind_t kind);
    return ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]) * KIND_AREA[kind];
  endfunction

  function automatic kind_t best_kind();
    kind_t best;
    best = '0;
    for (int kind = 1; kind < NUM_KINDS; kind++) begin
      if (DEPTH <= KIND_DEPTH[kind] && row_area(kind_t'(kind)) < row_area(best)) begin
        best = kind_t'(kind);
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = (WIDTH * DEPTH > MIN_MACRO_BITS) && (DEPTH <= KIND_DEPTH[0]);

`else

  localparam bit USE_MACROS = 1'b0;

`endif

  if (USE_MACROS) begin : g_macro
`ifdef ARN_ASAP7
    localparam kind_t KIND = best_kind();
    localparam int    MD   = KIND_DEPTH[KIND];
    localparam int    MW   = KIND_WIDTH[KIND];
    localparam int    MAW  = $clog2(MD);
    localparam int    COLS = (WIDTH + MW - 1) / MW;

    logic [COLS*MW-1:0] wr_data_wide;
    logic [COLS*MW-1:0] rd_data_wide;
    logic [MAW-1:0]     macro_rd_addr;
    logic [MAW-1:0]     macro_wr_addr;

    assign wr_data_wide  = (COLS * MW)'(wr_data);
    assign macro_rd_addr = MAW'(rd_addr);
    assign macro_wr_addr = MAW'(wr_addr);

    for (genvar c = 0; c < COLS; c++) begin : g_cols
      logic [MW-1:0] macro_wr_data;
      logic [MW-1:0] macro_rd_data;

      assign macro_wr_data             = wr_data_wide[c*MW +: MW];
      assign rd_data_wide[c*MW +: MW] = macro_rd_data;

      case (KIND)
        0: begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk      (rd_clk),
            .ren_in    (rd_en),
            .raddr_in  (macro_rd_addr),
            .rdata_out (macro_rd_data),
            .wclk      (wr_clk),
            .wen_in    (wr_en),
            .waddr_in  (macro_wr_addr),
            .wdata_in  (macro_wr_data),
            .wmask_in  ('1)
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk      (rd_clk),
            .ren_in    (rd_en),
            .raddr_in  (macro_rd_addr),
            .rdata_out (macro_rd_data),
            .wclk      (wr_clk),
            .wen_in    (wr_en),
            .waddr_in  (macro_wr_addr),
            .wdata_in  (macro_wr_data),
            .wmask_in  ('1)
          );
        end
        default: begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk      (rd_clk),
            .ren_in    (rd_en),
            .raddr_in  (macro_rd_addr),
            .rdata_out (macro_rd_data),
            .wclk      (wr_clk),
            .wen_in    (wr_en),
            .waddr_in  (macro_wr_addr),
            .wdata_in  (macro_wr_data),
            .wmask_in  ('1)
          );
        end
      endcase
    end

    assign rd_data = rd_data_wide[WIDTH-1:0];
`endif

  end else begin : g_flops

    logic [WIDTH-1:0] flop_rd_data;

    arn_flop_array #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .AW    (AW)
    ) u_flops (
      .wr_clk  (wr_clk),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_addr (rd_addr),
      .rd_data (flop_rd_data)
    );

    // data only, so no reset
    always_ff @(posedge rd_clk) begin
      if (rd_en) begin
        rd_data <= flop_rd_data;
      end
    end

  end

endmodule
