// =============================================================================
// tb_ram_2clk_lane.sv : one arn_ram_2clk instance against an array model
// =============================================================================

// The model is updated with blocking assignments inside the clocked blocks.
/* verilator lint_off BLKSEQ */
module tb_ram_2clk_lane #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 16,
  parameter int AW    = $clog2(DEPTH)
) (
  input  logic        clk,
  output int unsigned reads_checked
);

  localparam int POOL = 12;

  logic             rd_clk;
  logic             rd_en;
  logic [AW-1:0]    rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [AW-1:0]    wr_addr;
  logic [WIDTH-1:0] wr_data;

  arn_ram_2clk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .wr_clk  (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .wr_data (wr_data),
    .rd_clk  (rd_clk),
    .rd_en   (rd_en),
    .rd_addr (rd_addr),
    .rd_data (rd_data)
  );

  logic [WIDTH-1:0] model [int];
  realtime          written_at [int];
  logic [WIDTH-1:0] expected;
  logic             expected_known;
  logic [AW-1:0]    pool [POOL];
  int unsigned      recent_reads;
  int unsigned      same_edge_reads;

  // read clock of 3.236 ns, unrelated to the 2 ns write clock
  initial begin
    rd_clk = 1'b0;
    #(0.37);
    forever #(1.618) rd_clk = !rd_clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [AW-1:0] random_address();
    if ($urandom_range(7) == 0) begin
      return AW'($urandom_range(DEPTH - 1));
    end
    return pool[$urandom_range(POOL - 1)];
  endfunction

  initial begin
    rd_en           = 1'b0;
    rd_addr         = '0;
    wr_en           = 1'b0;
    wr_addr         = '0;
    wr_data         = '0;
    expected        = '0;
    expected_known  = 1'b0;
    reads_checked   = 0;
    recent_reads    = 0;
    same_edge_reads = 0;
    pool[0]         = '0;
    pool[1]         = AW'(DEPTH - 1);
    for (int i = 2; i < POOL; i++) begin
      pool[i] = AW'($urandom_range(DEPTH - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (wr_en) begin
      model[int'(wr_addr)]      = wr_data;
      written_at[int'(wr_addr)] = $realtime;
    end
    wr_en   <= ($urandom_range(1) == 0);
    wr_addr <= random_address();
    wr_data <= random_word();
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  // A read at the same instant as a write of its address is undefined and is
  // not checked. Every other read returns the last word written before it.
  always @(posedge rd_clk) begin
    if (expected_known) begin
      if (rd_data !== expected) begin
        $fatal(1, "ram 2clk %0dx%0d: read %0h, expected %0h", WIDTH, DEPTH, rd_data, expected);
      end
      reads_checked++;
    end
    expected_known = 1'b0;
    if (rd_en && model.exists(int'(rd_addr))) begin
      if (written_at[int'(rd_addr)] == $realtime) begin
        same_edge_reads++;
      end else begin
        expected_known = 1'b1;
        expected       = model[int'(rd_addr)];
        if ($realtime - written_at[int'(rd_addr)] < 2.0) begin
          recent_reads++;
        end
      end
    end
    rd_en   <= ($urandom_range(9) < 7);
    rd_addr <= random_address();
  end

  // ---------------------------------------------------------------------------
  // Macro kind of the ASAP7 build
  // ---------------------------------------------------------------------------
`ifdef ARN_ASAP7
  if (WIDTH * DEPTH > 1024 && DEPTH <= 128) begin : g_kind_check
    // macros of the Common Wrappers specification, section 2.3
    localparam int  NUM_MACROS               = 3;
    localparam int  MACRO_WORDS [NUM_MACROS] = '{128, 64, 32};
    localparam int  MACRO_BITS  [NUM_MACROS] = '{64, 64, 46};
    localparam real MACRO_AREA  [NUM_MACROS] = '{275.188, 229.324, 82.413};     // um2

    initial begin
      real area;
      real least;
      int  words;
      int  bits;
      least = 0.0;
      words = 0;
      bits  = 0;
      for (int m = 0; m < NUM_MACROS; m++) begin
        if (DEPTH <= MACRO_WORDS[m]) begin
          area = $ceil(real'(WIDTH) / real'(MACRO_BITS[m])) * MACRO_AREA[m];
          if (words == 0 || area < least) begin
            least = area;
            words = MACRO_WORDS[m];
            bits  = MACRO_BITS[m];
          end
        end
      end
      if (u_dut.g_macro.MD != words || u_dut.g_macro.MW != bits) begin
        $fatal(1, "ram 2clk %0dx%0d: built on %0dx%0d macros, least area is %0dx%0d", WIDTH,
               DEPTH, u_dut.g_macro.MD, u_dut.g_macro.MW, words, bits);
      end
    end
  end
`endif

  final begin
    if (recent_reads < 100) begin
      $fatal(1, "ram 2clk %0dx%0d: only %0d reads within one write cycle of a write", WIDTH,
             DEPTH, recent_reads);
    end
  end

endmodule
