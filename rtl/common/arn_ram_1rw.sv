// =============================================================================
// arn_ram_1rw.sv : one-port RAM wrapper
// =============================================================================

// Behaves as the one-port RAM macros do: one access a cycle, no write mask,
// read data registered and valid in the cycle after the read. Read data is
// undefined after a write and holds after an idle cycle.
module arn_ram_1rw #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256,
  parameter int AW    = $clog2(DEPTH)
) (
  input  logic             clk,
  input  logic             en,
  input  logic             we,
  input  logic [AW-1:0]    addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

`ifdef ARN_ASAP7

  // ---------------------------------------------------------------------------
  // ASAP7 macro tiling
  // ---------------------------------------------------------------------------
  // The flow refuses arrays above 4,096 bits, so those are built from the
  // fakeram7 macro that covers the array in the least area. Smaller arrays
  // stay in flops.
  localparam int MAX_FLOP_BITS = 4096;
  localparam int NUM_KINDS     = 5;

  // macro depth, width and area in 0.01 um2, in the order of the case below
  localparam int KIND_DEPTH [NUM_KINDS] = '{256, 64, 2048, 256, 128};
  localparam int KIND_WIDTH [NUM_KINDS] = '{256, 256, 39, 32, 64};
  localparam int KIND_AREA  [NUM_KINDS] = '{279300, 155610, 338698, 35112, 36115};

  typedef logic [2:0] kind_t;

  function automatic int tiled_area(kind_t kind);
    return ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]) *
           ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) * KIND_AREA[kind];
  endfunction

  function automatic kind_t best_kind();
    kind_t best;
    best = '0;
    for (int kind = 1; kind < NUM_KINDS; kind++) begin
      if (tiled_area(kind_t'(kind)) < tiled_area(best)) begin
        best = kind_t'(kind);
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = WIDTH * DEPTH > MAX_FLOP_BITS;

`else

  localparam bit USE_MACROS = 1'b0;

`endif

  if (USE_MACROS) begin : g_macro
`ifdef ARN_ASAP7
    localparam kind_t KIND   = best_kind();
    localparam int MD        = KIND_DEPTH[KIND];
    localparam int MW        = KIND_WIDTH[KIND];
    localparam int MAW       = $clog2(MD);
    localparam int COLS      = (WIDTH + MW - 1) / MW;
    localparam int ROWS      = (DEPTH + MD - 1) / MD;
    localparam int ROW_W     = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int MACRO_AW  = (AW < MAW) ? AW : MAW;

    logic [COLS*MW-1:0] wdata_wide;
    logic [COLS*MW-1:0] row_rdata [ROWS];
    logic [MAW-1:0]     macro_addr;
    logic [ROW_W-1:0]   row;
    logic [ROW_W-1:0]   row_q;

    assign wdata_wide = (COLS * MW)'(wdata);
    assign macro_addr = MAW'(addr[MACRO_AW-1:0]);

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(addr >> MAW);
    end else begin : g_single_row
      assign row = '0;
    end

    // row of the last access, selects the read data
    always_ff @(posedge clk) begin
      if (en) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_en;

      assign row_en = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_cols
        logic [MW-1:0] macro_wdata;
        logic [MW-1:0] macro_rdata;

        assign macro_wdata = wdata_wide[c*MW +: MW];
        assign row_rdata[r][c*MW +: MW] = macro_rdata;

        case (KIND)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (macro_wdata),
              .rd_out  (macro_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (macro_wdata),
              .rd_out  (macro_rdata)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (macro_wdata),
              .rd_out  (macro_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (macro_wdata),
              .rd_out  (macro_rdata)
            );
          end
          default: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (macro_wdata),
              .rd_out  (macro_rdata)
            );
          end
        endcase
      end
    end

    assign rdata = row_rdata[row_q][WIDTH-1:0];
`endif

  end else begin : g_flops

    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
          rdata     <= 'x;
        end else begin
          rdata     <= mem[addr];
        end
      end
    end

  end

endmodule
