// =============================================================================
// arn_tb_top.sv : top-level testbench of arn_switch
// =============================================================================

module arn_tb_top;
  import arn_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;

  localparam longint CORE_HALF_FS  = 1_111_111;
  localparam longint XGMII_HALF_FS = 3_200_000;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  logic                                core_clk;
  logic                [NUM_PORTS-1:0] xgmii_clk;
  int                                  clock_ppm       [NUM_PORTS];
  longint                              clock_phase_ps  [NUM_PORTS];

  // Half periods are kept in femtoseconds so that the core clock matches the
  // PTP increment of 2.2222 ns and the port offsets accumulate exactly.
  initial begin
    longint edge_fs;
    core_clk = 1'b0;
    edge_fs  = 0;
    forever begin
      edge_fs += CORE_HALF_FS;
      #(edge_fs / 1000 - $time) core_clk = ~core_clk;
    end
  end

  // Each port runs a few ppm off nominal with its own phase
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_clock
    initial begin
      longint half_fs;
      longint edge_fs;
      clock_ppm[p]      = $urandom_range(1, 10) * ($urandom_range(0, 1) ? 1 : -1);
      clock_phase_ps[p] = $urandom_range(0, 6399);
      half_fs           = XGMII_HALF_FS + clock_ppm[p] * 16 / 5;
      edge_fs           = clock_phase_ps[p] * 1000;
      xgmii_clk[p]      = 1'b0;
      forever begin
        edge_fs += half_fs;
        // A requested phase shift stretches one low half period, so the
        // clock never has a short pulse.
        if (!xgmii_clk[p] && arn_tb_env::clock_shift_ps[p] > 0) begin
          edge_fs += arn_tb_env::clock_shift_ps[p] * 1000;
          arn_tb_env::clock_shift_ps[p] = 0;
        end
        #(edge_fs / 1000 - $time) xgmii_clk[p] = ~xgmii_clk[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  arn_tb_axil_if u_axil_if (.clk(core_clk));
  arn_tb_core_if u_core_if (.clk(core_clk));

  logic                [NUM_PORTS-1:0]       xgmii_rst_n;
  logic                [NUM_PORTS-1:0][63:0] xgmii_rxd;
  logic                [NUM_PORTS-1:0][ 7:0] xgmii_rxc;
  logic                [NUM_PORTS-1:0][63:0] xgmii_txd;
  logic                [NUM_PORTS-1:0][ 7:0] xgmii_txc;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    arn_tb_xgmii_if u_xgmii_if (.clk(xgmii_clk[p]));

    assign xgmii_rst_n[p]       = u_xgmii_if.rst_n;
    assign xgmii_rxd[p]         = u_xgmii_if.rxd;
    assign xgmii_rxc[p]         = u_xgmii_if.rxc;
    assign u_xgmii_if.txd       = xgmii_txd[p];
    assign u_xgmii_if.txc       = xgmii_txc[p];

    initial begin
      u_xgmii_if.rst_n = 1'b0;
      u_xgmii_if.rxd   = {8{8'h07}};
      u_xgmii_if.rxc   = 8'hFF;
      arn_tb_env::xgmii_vif[p] = u_xgmii_if;
    end

    // Driver first, so that the receive monitor sees the word just driven
    always @(negedge xgmii_clk[p]) begin
      if (arn_tb_env::lines_running) begin
        arn_tb_env::active.drivers[p].step();
        arn_tb_env::active.monitors[p].step();
        arn_tb_env::active.rx_monitors[p].step();
      end
    end
  end

  // cycle count for the testbench, cleared by the initial block below
  always @(posedge core_clk) begin
    u_core_if.cycles <= u_core_if.cycles + 1;
  end

  // Flops start from random values and take their reset only at the first
  // reset edge or clock edge, so assertions are held off until every domain
  // has seen a few edges in reset.
  initial begin
    $assertoff;
    #100ns;
    $asserton;
  end

  initial begin
    u_core_if.cycles = 0;
    u_core_if.rst_n  = 1'b0;
    arn_tb_env::axil_vif = u_axil_if;
    arn_tb_env::core_vif = u_core_if;
  end

  // ---------------------------------------------------------------------------
  // Switch
  // ---------------------------------------------------------------------------
  arn_switch u_switch (
    .core_clk         (core_clk),
    .core_rst_n       (u_core_if.rst_n),
    .xgmii_clk        (xgmii_clk),
    .xgmii_rst_n      (xgmii_rst_n),
    .xgmii_rxd        (xgmii_rxd),
    .xgmii_rxc        (xgmii_rxc),
    .xgmii_txd        (xgmii_txd),
    .xgmii_txc        (xgmii_txc),
    .s_axil_awaddr    (u_axil_if.awaddr),
    .s_axil_awprot    (u_axil_if.awprot),
    .s_axil_awvalid   (u_axil_if.awvalid),
    .s_axil_awready   (u_axil_if.awready),
    .s_axil_wdata     (u_axil_if.wdata),
    .s_axil_wstrb     (u_axil_if.wstrb),
    .s_axil_wvalid    (u_axil_if.wvalid),
    .s_axil_wready    (u_axil_if.wready),
    .s_axil_bresp     (u_axil_if.bresp),
    .s_axil_bvalid    (u_axil_if.bvalid),
    .s_axil_bready    (u_axil_if.bready),
    .s_axil_araddr    (u_axil_if.araddr),
    .s_axil_arprot    (u_axil_if.arprot),
    .s_axil_arvalid   (u_axil_if.arvalid),
    .s_axil_arready   (u_axil_if.arready),
    .s_axil_rdata     (u_axil_if.rdata),
    .s_axil_rresp     (u_axil_if.rresp),
    .s_axil_rvalid    (u_axil_if.rvalid),
    .s_axil_rready    (u_axil_if.rready),
    .s_axis_cpu_tdata (u_core_if.s_tdata),
    .s_axis_cpu_tkeep (u_core_if.s_tkeep),
    .s_axis_cpu_tlast (u_core_if.s_tlast),
    .s_axis_cpu_tuser (u_core_if.s_tuser),
    .s_axis_cpu_tvalid(u_core_if.s_tvalid),
    .s_axis_cpu_tready(u_core_if.s_tready),
    .m_axis_cpu_tdata (u_core_if.m_tdata),
    .m_axis_cpu_tkeep (u_core_if.m_tkeep),
    .m_axis_cpu_tlast (u_core_if.m_tlast),
    .m_axis_cpu_tuser (u_core_if.m_tuser),
    .m_axis_cpu_tvalid(u_core_if.m_tvalid),
    .m_axis_cpu_tready(u_core_if.m_tready),
    .irq              (u_core_if.irq)
  );

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  arn_tb_cover u_cover (
    .core_clk    (core_clk),
    .core_rst_n  (u_core_if.rst_n),
    .xgmii_clk   (xgmii_clk),
    .xgmii_rst_n (xgmii_rst_n),
    .xgmii_rxc   (xgmii_rxc),
    .xgmii_txc   (xgmii_txc)
  );

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk) begin
    if (arn_tb_env::watchdog_cycles > 0 && u_core_if.cycles > arn_tb_env::watchdog_cycles) begin
      $fatal(1, "watchdog: test still running after %0d core cycles", u_core_if.cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    string       name;
    arn_tb_env   env;
    arn_tb_test  test;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");
    #1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d clock %0d ppm, phase %0d ps", p, clock_ppm[p], clock_phase_ps[p]);
    end
    env  = new(name);
    test = arn_tb_tests_pkg::create_test(name, env);
    if (test == null) test = arn_tb_stream_tests_pkg::create_stream_test(name, env);
    if (test == null) test = arn_tb_isolation_pkg::create_isolation_test(name, env);
    if (test == null) test = arn_tb_gate_tests_pkg::create_gate_test(name, env);
    if (test == null) test = arn_tb_preempt_tests_pkg::create_preempt_test(name, env);
    if (test == null) test = arn_tb_limits_tests_pkg::create_limits_test(name, env);
    if (test == null) test = arn_tb_cover_tests_pkg::create_cover_test(name, env);
    if (test == null) test = arn_tb_table_tests_pkg::create_table_test(name, env);
    if (test == null) test = arn_tb_reset_tests_pkg::create_reset_test(name, env);
    if (test == null) test = arn_tb_overload_tests_pkg::create_overload_test(name, env);
    if (test == null) test = arn_tb_read_tests_pkg::create_read_test(name, env);
    if (test == null) test = arn_tb_fifo_tests_pkg::create_fifo_test(name, env);
    if (test == null) test = arn_tb_residence_tests_pkg::create_residence_test(name, env);
    if (test == null) test = arn_tb_start_tests_pkg::create_start_test(name, env);
    if (test == null) test = arn_tb_start_limit_tests_pkg::create_start_limit_test(name, env);
    if (test == null) test = arn_tb_order_tests_pkg::create_order_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    env.start();
    test.run();
    env.check_buffer_idle();
    env.finish();
    $finish;
  end

endmodule
