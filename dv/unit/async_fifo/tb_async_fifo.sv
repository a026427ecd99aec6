// =============================================================================
// tb_async_fifo.sv : async FIFO traffic and one-sided reset test
// =============================================================================

// The model is updated with blocking assignments, in order, inside each
// clocked block. Random delays may be zero.
/* verilator lint_off BLKSEQ */
/* verilator lint_off ZERODLY */
module tb_async_fifo;

  localparam int NUM_LANES     = 7;
  localparam int WATCHDOG      = 2_000_000;
  localparam int PHASE_CYCLES  = 20_000;
  localparam int DRAIN_CYCLES  = 400;

  logic        wr_clk;
  logic        rd_clk;
  logic        wr_rst_n;
  logic        rd_rst_n;
  logic        write_enable;
  int unsigned write_percent;
  int unsigned read_percent;
  int unsigned wr_half_ps;
  int unsigned rd_half_ps;
  int unsigned model_size [NUM_LANES];
  int unsigned wr_resets;
  int unsigned rd_resets;
  int unsigned both_resets;
  int unsigned wr_cycles;
  longint      longest_reset;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  tb_async_fifo_lane #(
    .DEPTH (4),
    .WIDTH (32)
  ) u_lane_4 (
    .wr_clk        (wr_clk),
    .wr_rst_n      (wr_rst_n),
    .rd_clk        (rd_clk),
    .rd_rst_n      (rd_rst_n),
    .write_enable  (write_enable),
    .write_percent (write_percent),
    .read_percent  (read_percent),
    .model_size    (model_size[0])
  );

  tb_async_fifo_lane #(
    .DEPTH (16),
    .WIDTH (32)
  ) u_lane_16 (
    .wr_clk        (wr_clk),
    .wr_rst_n      (wr_rst_n),
    .rd_clk        (rd_clk),
    .rd_rst_n      (rd_rst_n),
    .write_enable  (write_enable),
    .write_percent (write_percent),
    .read_percent  (read_percent),
    .model_size    (model_size[1])
  );

  tb_async_fifo_lane #(
    .DEPTH (64),
    .WIDTH (32)
  ) u_lane_64 (
    .wr_clk        (wr_clk),
    .wr_rst_n      (wr_rst_n),
    .rd_clk        (rd_clk),
    .rd_rst_n      (rd_rst_n),
    .write_enable  (write_enable),
    .write_percent (write_percent),
    .read_percent  (read_percent),
    .model_size    (model_size[2])
  );

  // wide words, six 32x46 register files in the ASAP7 build
  tb_async_fifo_lane #(
    .DEPTH (32),
    .WIDTH (273)
  ) u_lane_wide (
    .wr_clk        (wr_clk),
    .wr_rst_n      (wr_rst_n),
    .rd_clk        (rd_clk),
    .rd_rst_n      (rd_rst_n),
    .write_enable  (write_enable),
    .write_percent (write_percent),
    .read_percent  (read_percent),
    .model_size    (model_size[5])
  );

  // close to the receive FIFO of a port MAC
  tb_async_fifo_lane #(
    .DEPTH (16),
    .WIDTH (266)
  ) u_lane_mac (
    .wr_clk        (wr_clk),
    .wr_rst_n      (wr_rst_n),
    .rd_clk        (rd_clk),
    .rd_rst_n      (rd_rst_n),
    .write_enable  (write_enable),
    .write_percent (write_percent),
    .read_percent  (read_percent),
    .model_size    (model_size[6])
  );

  // synchronous FIFOs on the write clock, checked by the same drain
  tb_fifo_lane #(
    .DEPTH (1),
    .WIDTH (16)
  ) u_sync_lane_1 (
    .clk           (wr_clk),
    .rst_n         (wr_rst_n),
    .write_enable  (write_enable),
    .write_percent (write_percent),
    .read_percent  (read_percent),
    .model_size    (model_size[3])
  );

  tb_fifo_lane #(
    .DEPTH (5),
    .WIDTH (16)
  ) u_sync_lane_5 (
    .clk           (wr_clk),
    .rst_n         (wr_rst_n),
    .write_enable  (write_enable),
    .write_percent (write_percent),
    .read_percent  (read_percent),
    .model_size    (model_size[4])
  );

  // ---------------------------------------------------------------------------
  // Clocks and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    wr_clk = 1'b0;
    #(100);
    forever #(wr_half_ps) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #(477);
    forever #(rd_half_ps) rd_clk = !rd_clk;
  end

  always @(posedge wr_clk) begin
    wr_cycles++;
    if (wr_cycles > WATCHDOG) begin
      $fatal(1, "watchdog: no progress after %0d write cycles", WATCHDOG);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset pulses
  // ---------------------------------------------------------------------------
  // Asserted at a random instant, released on a clock edge of its own side.
  task automatic pulse_wr_reset(int unsigned cycles);
    #($urandom_range(wr_half_ps * 2 - 1));
    wr_rst_n = 1'b0;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    wr_resets++;
  endtask

  task automatic pulse_rd_reset(int unsigned cycles);
    #($urandom_range(rd_half_ps * 2 - 1));
    rd_rst_n = 1'b0;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    rd_resets++;
  endtask

  // Called once both resets are released. One round of the joint reset takes
  // at most 9 write and 8 read cycles from there, and a read reset or a reset
  // that lands during the handshake can add a second round.
  task automatic wait_out_of_reset();
    longint start;
    longint elapsed;
    longint bound;
    start = $time;
    bound = 2 * (9 * 2 * longint'(wr_half_ps) + 8 * 2 * longint'(rd_half_ps)) +
            2 * longint'(wr_half_ps);
    while (u_lane_4.wr_in_reset || u_lane_4.rd_in_reset || u_lane_16.wr_in_reset ||
           u_lane_16.rd_in_reset || u_lane_64.wr_in_reset || u_lane_64.rd_in_reset) begin
      @(posedge wr_clk);
      if ($time - start > bound) begin
        $fatal(1, "joint reset still running %0d ps after release", $time - start);
      end
    end
    elapsed = $time - start;
    if (elapsed > longest_reset) begin
      longest_reset = elapsed;
    end
  endtask

  // Traffic with resets of one side, the other or both, at random times.
  task automatic run_phase(string name, int unsigned wr_half, int unsigned rd_half,
                           int unsigned write_pct, int unsigned read_pct);
    int unsigned choice;
    wr_half_ps    = wr_half;
    rd_half_ps    = rd_half;
    write_percent = write_pct;
    read_percent  = read_pct;
    write_enable  = 1'b1;
    repeat (PHASE_CYCLES / 20) begin
      repeat ($urandom_range(40, 5)) @(posedge wr_clk);
      choice = $urandom_range(9);
      if (choice < 4) begin
        pulse_wr_reset($urandom_range(6, 1));
      end else if (choice < 8) begin
        pulse_rd_reset($urandom_range(6, 1));
      end else if (choice == 8) begin
        fork
          pulse_wr_reset($urandom_range(6, 1));
          pulse_rd_reset($urandom_range(6, 1));
        join
        both_resets++;
      end
      wait_out_of_reset();
    end
    drain(name);
  endtask

  // Every word written since the last reset must come out.
  task automatic drain(string name);
    int unsigned waited;
    write_enable = 1'b0;
    read_percent = 100;
    waited = 0;
    while (model_size[0] != 0 || model_size[1] != 0 || model_size[2] != 0 ||
           model_size[3] != 0 || model_size[4] != 0 || model_size[5] != 0 ||
           model_size[6] != 0 || u_lane_mac.wr_valid || u_lane_wide.wr_valid ||
           u_lane_4.wr_valid ||
           u_lane_16.wr_valid || u_lane_64.wr_valid || u_sync_lane_1.wr_valid ||
           u_sync_lane_5.wr_valid) begin
      @(posedge rd_clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        $fatal(1, "%s: words left after drain (%0d %0d %0d)", name, model_size[0],
               model_size[1], model_size[2]);
      end
    end
    repeat (8) @(posedge wr_clk);
    if (u_lane_4.wr_free != 4 || u_lane_16.wr_free != 16 || u_lane_64.wr_free != 64 ||
        u_lane_wide.wr_free != 32 || u_lane_mac.wr_free != 16 || u_lane_mac.rd_valid ||
        u_lane_4.rd_valid || u_lane_16.rd_valid ||
        u_lane_64.rd_valid || u_lane_wide.rd_valid) begin
      $fatal(1, "%s: FIFO not empty after drain", name);
    end
    $display("%s: longest joint reset %0d ps after release", name, longest_reset);
    longest_reset = 0;
    $display("%s: pushes %0d/%0d/%0d pops %0d/%0d/%0d flushed %0d/%0d/%0d", name,
             u_lane_4.pushes, u_lane_16.pushes, u_lane_64.pushes, u_lane_4.pops,
             u_lane_16.pops, u_lane_64.pops, u_lane_4.flushed, u_lane_16.flushed,
             u_lane_64.flushed);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    wr_half_ps    = 1111;
    rd_half_ps    = 1111;
    write_enable  = 1'b0;
    write_percent = 0;
    read_percent  = 0;
    wr_resets     = 0;
    rd_resets     = 0;
    both_resets   = 0;
    wr_cycles     = 0;
    longest_reset = 0;

    // power-on reset of both sides, from a known level so the edge is seen
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #(10);
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (4) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    wait_out_of_reset();

    run_phase("equal clocks", 1111, 1111, 80, 80);
    run_phase("core to xgmii", 1111, 3200, 90, 95);
    run_phase("xgmii to core", 3200, 1111, 95, 60);
    run_phase("fast write", 500, 3500, 100, 100);
    run_phase("fast read", 3500, 500, 50, 100);
    run_phase("near equal", 1500, 1537, 70, 70);
    run_phase("full fast", 1111, 1111, 100, 100);

    if (wr_resets < 100 || rd_resets < 100 || both_resets < 10 || u_lane_4.pops < 10000 ||
        u_sync_lane_1.pops < 10000 || u_sync_lane_5.pops < 10000 ||
        u_lane_wide.pops < 10000 || u_lane_wide.flushed == 0 ||
        u_lane_mac.pops < 10000 || u_lane_mac.flushed == 0 ||
        u_lane_64.flushed == 0 || u_lane_4.first_cycle_pushes < 10) begin
      $fatal(1, "too little exercised: %0d %0d %0d %0d %0d", wr_resets, rd_resets, both_resets,
             u_lane_4.pops, u_lane_64.flushed);
    end
    $display("resets: write %0d read %0d both %0d, first-cycle pushes %0d", wr_resets,
             rd_resets, both_resets, u_lane_4.first_cycle_pushes);
    $display("wide lane: %0d words, %0d flushed", u_lane_wide.pops, u_lane_wide.flushed);
    $display("MAC lane: %0d words, %0d flushed", u_lane_mac.pops, u_lane_mac.flushed);
    $display("PASS");
    $finish;
  end

endmodule
