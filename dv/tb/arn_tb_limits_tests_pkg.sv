// =============================================================================
// arn_tb_limits_tests_pkg.sv : buffer, gate and recovery tests at the limits
// =============================================================================

package arn_tb_limits_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_ref_buffer_pkg::*;
  import arn_ref_stream_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_stream_tests_pkg::*;
  import arn_tb_gate_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] LIMITS_ADMIN_GATE        = 24'h014;
  localparam logic [23:0] LIMITS_RCVY_INDEX        = 24'h08_0010;
  localparam logic [23:0] LIMITS_RCVY_CONFIG       = 24'h08_0014;
  localparam logic [23:0] LIMITS_RCVY_RESET_PERIOD = 24'h08_0018;
  localparam logic [23:0] LIMITS_LATENT_DIFFERENCE = 24'h08_001C;
  localparam logic [23:0] LIMITS_LATENT_PERIOD     = 24'h08_0020;
  localparam logic [23:0] LIMITS_LATENT_PATHS      = 24'h08_0024;
  localparam logic [23:0] LIMITS_LATENT_RESET      = 24'h08_0028;
  localparam logic [23:0] LIMITS_RCVY_COMMAND      = 24'h08_002C;
  localparam logic [23:0] LIMITS_LATENT_ACCUM      = 24'h08_003C;
  localparam logic [23:0] LIMITS_RTAG_STRIP        = 24'h08_0004;
  localparam int          LIMITS_IRQ_LATENT        = 3;
  localparam real         LIMITS_CORE_PS           = 2222.222;

  // ---------------------------------------------------------------------------
  // Buffer registers against the admission model
  // ---------------------------------------------------------------------------
  class arn_buffer_helper;
    arn_tb_env        env;
    arn_ref_admission account;

    // Added to the model's shared cells where they are compared, to show
    // that the comparison can fail. No listed run sets it.
    int               cell_skew;

    function new(arn_tb_env test_env);
      env     = test_env;
      account = new();
      if (!$value$plusargs("limits_cell_skew=%d", cell_skew)) cell_skew = 0;
    endfunction

    function void check(bit condition, string text);
      if (!condition) env.error(text);
    endfunction

    task set_gates(int port, logic [7:0] states);
      env.write(arn_tb_env_pkg::SCH_BASE + 24'(port) * PORT_STRIDE + LIMITS_ADMIN_GATE,
                32'(states));
    endtask

    task set_allowance(int channel, int cells);
      env.write(BM_CHANNEL_ALLOWANCE + 24'(4 * channel), cells);
      env.allowance[channel]     = cells;
      account.allowance[channel] = cells;
    endtask

    task set_reserve(int queue_index, int cells, int descriptors);
      env.settings.set_queue_reserve(queue_index, cells, descriptors);
      account.cell_reserve[queue_index] = cells;
      account.desc_reserve[queue_index] = descriptors;
    endtask

    task set_shift(int shift);
      env.write(BM_THRESHOLD_SHIFT, 32'(4'(shift)));
      account.threshold_shift = shift;
    endtask

    // Reset values of every reservation, allowance and the shift
    task restore();
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (account.allowance[c] != BM_RESET_ALLOWANCE) set_allowance(c, BM_RESET_ALLOWANCE);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (account.cell_reserve[q] != BM_RESET_CELL_RESERVE ||
            account.desc_reserve[q] != BM_RESET_DESC_RESERVE) begin
          set_reserve(q, BM_RESET_CELL_RESERVE, BM_RESET_DESC_RESERVE);
        end
      end
      set_shift(0);
    endtask

    task free_cells(output longint total);
      logic [31:0] value;
      total = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        env.read(BM_BANK_FREE + 24'(4 * b), value);
        total += value;
      end
    endtask

    // Waits until the stimulus is out and every record has been decided
    task settle(int cycles = 400);
      while (!env.ingress_idle()) env.wait_cycles(16);
      env.wait_cycles(cycles);
    endtask

    // The four use counters of a queue against the model
    task check_queue(int queue_index, string when);
      logic [31:0] value[4];
      longint      expected[4];
      string       names[4] = '{"CELL_RESERVED_USED", "CELL_SHARED_USED", "DESC_RESERVED_USED",
                                "DESC_SHARED_USED"};
      env.write(BM_QUEUE_INDEX, queue_index);
      env.read(BM_QUEUE_CELL_RES_USED, value[0]);
      env.read(BM_QUEUE_CELL_SHR_USED, value[1]);
      env.read(BM_QUEUE_DESC_RES_USED, value[2]);
      env.read(BM_QUEUE_DESC_SHR_USED, value[3]);
      expected[0] = account.reserved_used[queue_index];
      expected[1] = account.shared_used[queue_index] + cell_skew;
      expected[2] = account.desc_reserved_used[queue_index];
      expected[3] = account.desc_shared_used[queue_index];
      for (int k = 0; k < 4; k++) begin
        check(longint'(value[k]) == expected[k],
              $sformatf("%s: queue %0d QUEUE_%s is %0d, model %0d", when, queue_index, names[k],
                        value[k], expected[k]));
      end
    endtask

    // Pool sizes, pool use and free cells against the model
    task check_pools(string when);
      logic [31:0] value;
      longint      free;
      env.read(BM_SHARED_POOL, value);
      check(longint'($signed(value)) == account.shared_pool(),
            $sformatf("%s: SHARED_POOL %0d, model %0d", when, $signed(value), account.shared_pool()));
      env.read(BM_SHARED_USED, value);
      check(longint'(value) == account.shared_total() + cell_skew,
            $sformatf("%s: SHARED_USED %0d, model %0d", when, value,
                      account.shared_total() + cell_skew));
      env.read(BM_DESC_POOL, value);
      check(longint'($signed(value)) == account.desc_pool(),
            $sformatf("%s: DESC_POOL %0d, model %0d", when, $signed(value), account.desc_pool()));
      env.read(BM_DESC_SHARED_USED, value);
      check(longint'(value) == account.desc_shared_total(),
            $sformatf("%s: DESC_SHARED_USED %0d, model %0d", when, value,
                      account.desc_shared_total()));
      env.read(BM_RELEASE_PENDING, value);
      check(value == 0, $sformatf("%s: RELEASE_PENDING %0d with the buffer quiet", when, value));
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        env.read(BM_CHANNEL_INFLIGHT + 24'(4 * c), value);
        check(value == 0, $sformatf("%s: CHANNEL_INFLIGHT[%0d] %0d with the buffer quiet", when,
                                    c, value));
      end
      free_cells(free);
      check(free == account.free_cells(),
            $sformatf("%s: %0d free cells, model %0d", when, free, account.free_cells()));
    endtask

    // Frames dropped at receive or lookup on one port, and copies refused
    // on another
    task read_drops(int ingress, int egress, output longint total);
      longint value;
      total = 0;
      for (int id = STAT_RX_FCS; id <= STAT_RX_OVERFLOW; id++) begin
        env.read_counter(ingress, id, value);
        total += value;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.read_counter(egress, STAT_QUEUE_DROP + c, value);
        total += value;
      end
    endtask
  endclass

  // Unicast frame of a given length from a port to the station of another
  function automatic arn_frame unicast(int ingress, int egress, int wire_bytes);
    arn_frame item;
    item = build_frame({8'h02, 8'h10, 8'(egress), 8'h00, 8'h00, 8'h01},
                       {8'h02, 8'h10, 8'(ingress), 8'h00, 8'h00, 8'h01}, wire_bytes);
    item.ingress_port = ingress;
    item.ready_ps     = $time;
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // pool_last_cells: a jumbo and the next frame with the pool at its last cells
  // ---------------------------------------------------------------------------
  // With every allowance and cell reservation at 0 the shared pool is the
  // whole buffer, so held frames can take it down to the last cells. Odd
  // remainders are reached through a reservation, which admits a frame
  // whatever the pool holds. The event frames go to an open port.
  class arn_test_pool_last_cells extends arn_tb_traffic_test;
    localparam int EVENT_INGRESS  = 7;
    localparam int EVENT_EGRESS   = 4;
    localparam int TOP_UP_INGRESS = 6;
    localparam int TOP_UP_EGRESS  = 0;

    arn_buffer_helper buffer;
    int               events;
    int               cut_total;
    int               drop_skew;

    function new(arn_tb_env test_env);
      super.new(test_env, 2_500_000);
      buffer = new(test_env);
      if (!$value$plusargs("limits_drop_skew=%d", drop_skew)) drop_skew = 0;
    endfunction

    // Held unicast to a queue, decided by the model at once
    task send_held(int ingress, int egress, int cells, bit wait_settle);
      arn_frame item;
      int       queues[$];
      bit [NUM_QUEUES-1:0] admitted;
      item = unicast(ingress, egress, wire_bytes_of(cells));
      queues.push_back(8 * egress);
      admitted = buffer.account.admit(queues, cells);
      check(admitted != '0, $sformatf("model refuses a held frame of %0d cells to port %0d", cells,
                                      egress));
      env.send(item);
      if (wait_settle) buffer.settle();
    endtask

    // Free cells brought down to a target through the shared pool
    task top_up(int target);
      longint free;
      longint remaining;
      buffer.free_cells(free);
      remaining = free - target;
      check(remaining != 1 && remaining >= 0,
            $sformatf("%0d free cells cannot be brought to %0d", free, target));
      while (remaining >= 2) begin
        int cells;
        if (remaining <= MAX_FRAME_CELLS) cells = int'(remaining);
        else if (remaining - MAX_FRAME_CELLS >= 2) cells = MAX_FRAME_CELLS;
        else cells = MAX_FRAME_CELLS - 2;
        send_held(TOP_UP_INGRESS, TOP_UP_EGRESS, cells, 1);
        remaining -= cells;
      end
      buffer.check_pools($sformatf("%0d free cells", target));
    endtask

    // A jumbo and the next frame back to back on one port and channel. Each
    // either arrives intact or is counted as dropped.
    task last_cells_event(int free_target);
      arn_frame jumbo;
      arn_frame next;
      longint   drops_before;
      longint   drops_after;
      longint   sent_before;
      longint   delivered;
      longint   free;
      buffer.free_cells(free);
      check(free == free_target, $sformatf("%0d free cells before the event, expected %0d", free,
                                           free_target));
      buffer.read_drops(EVENT_INGRESS, EVENT_EGRESS, drops_before);
      sent_before = scoreboard.egress_frames[EVENT_EGRESS];
      scoreboard.lossy_port[EVENT_INGRESS] = 1;
      scoreboard.watch_item  = null;
      jumbo                  = unicast(EVENT_INGRESS, EVENT_EGRESS, MAX_FRAME);
      next                   = unicast(EVENT_INGRESS, EVENT_EGRESS, $urandom_range(64, 1518));
      scoreboard.watch_frame = jumbo;
      env.send(jumbo);
      env.send(next);
      env.drain(200_000, 3_000);
      scoreboard.lossy_port[EVENT_INGRESS] = 0;
      delivered = scoreboard.egress_frames[EVENT_EGRESS] - sent_before;
      buffer.read_drops(EVENT_INGRESS, EVENT_EGRESS, drops_after);
      $display("pool_last_cells: %0d free cells, jumbo and a %0d-byte frame, %0d delivered, %0d counted as dropped",
               free_target, next.data.size() + 4, delivered, drops_after - drops_before);
      check(delivered + (drops_after - drops_before) == 2 + drop_skew,
            $sformatf("%0d free cells: %0d of 2 frames delivered and %0d counted as dropped",
                      free_target, delivered, drops_after - drops_before));
      check(scoreboard.watch_item == null,
            $sformatf("the jumbo left although only %0d cells were free", free_target));
      cut_total += int'(2 - delivered);
      scoreboard.watch_frame = null;
      buffer.check_pools($sformatf("after the event at %0d free cells", free_target));
      events++;
    endtask

    virtual task run();
      int     fill_dest[8] = '{1, 2, 3, 0, 0, 1, 2, 3};
      longint free;
      longint bulk;
      int     jumbos;

      if (NUM_PORTS != 8) $fatal(1, "pool_last_cells runs on the eight-port build");
      env.wait_cycles(100);
      learn_stations();

      // whole buffer as shared pool, one queue may take all of it
      buffer.set_shift(7);
      for (int c = 0; c < NUM_CHANNELS; c++) buffer.set_allowance(c, 0);
      for (int q = 0; q < NUM_QUEUES; q++) buffer.set_reserve(q, 0, BM_RESET_DESC_RESERVE);
      foreach (fill_dest[p]) buffer.set_gates(fill_dest[p], 8'h00);
      buffer.set_gates(5, 8'h00);
      buffer.set_gates(6, 8'h00);
      buffer.check_pools("start");

      // bulk fill from every port, leaving about 1,300 cells
      buffer.free_cells(free);
      bulk   = free - 287 - 1000;
      jumbos = int'(bulk / MAX_FRAME_CELLS);
      for (int k = 0; k < jumbos; k++) begin
        int ingress = k % NUM_PORTS;
        send_held(ingress, fill_dest[ingress], MAX_FRAME_CELLS, 0);
      end
      env.drain(400_000, 3_000);
      buffer.settle();
      buffer.check_pools("after the bulk fill");

      // just under a jumbo
      top_up(287);
      last_cells_event(287);

      // a few
      top_up(3);
      last_cells_event(3);

      // one, through a reservation of two cells on port 6
      buffer.set_reserve(8 * 6, 2, BM_RESET_DESC_RESERVE);
      send_held(5, 6, 2, 1);
      buffer.check_pools("one free cell");
      last_cells_event(1);

      // none: the port 6 frame leaves, then a reservation of three cells on port 5
      buffer.set_gates(6, 8'hFF);
      env.drain(100_000, 2_000);
      buffer.account.leave(8 * 6, 2);
      buffer.set_gates(6, 8'h00);
      buffer.set_reserve(8 * 5, 3, BM_RESET_DESC_RESERVE);
      send_held(6, 5, 3, 1);
      buffer.check_pools("no free cell");
      last_cells_event(0);

      // every held frame leaves intact, the buffer returns to its reset counts
      foreach (fill_dest[p]) buffer.set_gates(fill_dest[p], 8'hFF);
      buffer.set_gates(5, 8'hFF);
      buffer.set_gates(6, 8'hFF);
      env.drain(1_500_000, 4_000);
      buffer.restore();
      env.check_buffer_idle();

      // traffic afterwards, a jumbo and the next frame back to back included
      queue_permutation(3, 1518);
      env.send(unicast(EVENT_INGRESS, EVENT_EGRESS, MAX_FRAME));
      env.send(unicast(EVENT_INGRESS, EVENT_EGRESS, $urandom_range(64, 1518)));
      env.drain();
      scoreboard.final_check();
      check(events == 4, $sformatf("%0d of 4 events run", events));
      $display("FIGURE pool_last_cells: %0d events at 287, 3, 1 and 0 free cells, %0d event frames cut or refused and counted (make top-default.pool_last_cells)",
               events, cut_total);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // reservation_lower: a queue's reservation lowered while it holds frames
  // ---------------------------------------------------------------------------
  // Buffer Manager section 7: charges made before the write stay where they
  // are, SHARED_POOL and DESC_POOL move by the difference, and later copies
  // are charged against the new reservation. Leaving copies take from the
  // shared charge first (section 3.4), so every count returns to zero.
  class arn_test_reservation_lower extends arn_tb_traffic_test;
    localparam int EGRESS  = 1;
    localparam int INGRESS = 0;

    arn_buffer_helper buffer;
    int               cells_sent[$];

    function new(arn_tb_env test_env);
      super.new(test_env, 800_000);
      buffer = new(test_env);
    endfunction

    task send_one(int wire_bytes);
      arn_frame            item;
      int                  queues[$];
      bit [NUM_QUEUES-1:0] admitted;
      int                  cells;
      item  = unicast(INGRESS, EGRESS, wire_bytes);
      cells = frame_cells(wire_bytes);
      queues.push_back(8 * EGRESS);
      admitted = buffer.account.admit(queues, cells);
      check(admitted != '0, $sformatf("model refuses a frame of %0d cells", cells));
      cells_sent.push_back(cells);
      env.send(item);
      buffer.settle();
      buffer.check_queue(8 * EGRESS, $sformatf("after frame %0d", cells_sent.size()));
    endtask

    virtual task run();
      int queue_index = 8 * EGRESS;
      env.wait_cycles(100);
      learn_stations();
      buffer.set_gates(EGRESS, 8'h00);

      // frames charged to a reservation of 100 cells and 10 descriptors
      buffer.set_reserve(queue_index, 100, 10);
      buffer.check_pools("reservation raised");
      for (int k = 0; k < 6; k++) send_one($urandom_range(600, 3000));
      buffer.check_pools("six frames stored");

      // lowered below the cells and descriptors in use
      buffer.set_reserve(queue_index, 20, 2);
      buffer.check_queue(queue_index, "reservation lowered");
      buffer.check_pools("reservation lowered");
      for (int k = 0; k < 3; k++) send_one($urandom_range(64, 1518));
      buffer.check_pools("three frames after the lowering");

      // lowered to nothing
      buffer.set_reserve(queue_index, 0, 0);
      buffer.check_queue(queue_index, "reservation removed");
      buffer.check_pools("reservation removed");
      send_one(1518);

      // every copy leaves, shared charge first
      buffer.set_gates(EGRESS, 8'hFF);
      env.drain();
      foreach (cells_sent[k]) buffer.account.leave(queue_index, cells_sent[k]);
      buffer.check_queue(queue_index, "drained");
      buffer.check_pools("drained");
      check(buffer.account.reserved_used[queue_index] == 0 && buffer.account.shared_used[queue_index] == 0,
            "model keeps charges after the drain");
      buffer.restore();
      buffer.check_pools("reservations restored");
      scoreboard.final_check();
      $display("reservation_lower: %0d frames, reservation 100 to 20 to 0 cells and 10 to 2 to 0 descriptors",
               cells_sent.size());
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // admission_refusals: copies refused by each admission test
  // ---------------------------------------------------------------------------
  // Each phase sends frames one at a time to one held queue, so every
  // decision is taken with the buffer quiet, and compares the refusals, the
  // queue counters and QUEUE_DROP with the admission model.
  class arn_test_admission_refusals extends arn_tb_traffic_test;
    localparam int EGRESS  = 2;
    localparam int INGRESS = 0;
    localparam int SPARE   = NUM_QUEUES - 1;

    arn_buffer_helper buffer;
    int               kinds_seen[refusal_e];
    int               refusal_skew;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
      buffer = new(test_env);
      if (!$value$plusargs("limits_refusal_skew=%d", refusal_skew)) refusal_skew = 0;
    endfunction

    task phase(string name, int sizes[$], refusal_e kind);
      int                  queue_index = 8 * EGRESS;
      int                  admitted_cells[$];
      int                  refused;
      longint              drops_before;
      longint              drops_after;
      longint              sent_before;
      longint              delivered;
      env.read_counter(EGRESS, STAT_QUEUE_DROP, drops_before);
      sent_before = scoreboard.egress_frames[EGRESS];
      scoreboard.lossy_port[INGRESS] = 1;
      refused = 0;
      foreach (sizes[i]) begin
        int                  queues[$];
        int                  cells;
        bit [NUM_QUEUES-1:0] admitted;
        cells = frame_cells(sizes[i]);
        queues.push_back(queue_index);
        admitted = buffer.account.admit(queues, cells);
        if (admitted != '0) admitted_cells.push_back(cells);
        else begin
          refused++;
          kinds_seen[buffer.account.last_refusal]++;
          check(buffer.account.last_refusal == kind,
                $sformatf("%s: frame %0d refused by test %s in the model", name, i,
                          buffer.account.last_refusal.name()));
        end
        env.send(unicast(INGRESS, EGRESS, sizes[i]));
        buffer.settle();
      end
      buffer.check_queue(queue_index, name);
      buffer.check_pools(name);
      env.read_counter(EGRESS, STAT_QUEUE_DROP, drops_after);
      check(drops_after - drops_before == refused + refusal_skew,
            $sformatf("%s: QUEUE_DROP moved by %0d, model refuses %0d", name,
                      drops_after - drops_before, refused));
      check(refused > 0, $sformatf("%s: the model refuses no frame", name));

      buffer.set_gates(EGRESS, 8'hFF);
      env.drain();
      scoreboard.retire_droppable();
      scoreboard.lossy_port[INGRESS] = 0;
      delivered = scoreboard.egress_frames[EGRESS] - sent_before;
      check(delivered == admitted_cells.size(),
            $sformatf("%s: %0d frames delivered, model admits %0d", name, delivered,
                      admitted_cells.size()));
      foreach (admitted_cells[k]) buffer.account.leave(queue_index, admitted_cells[k]);
      buffer.check_queue(queue_index, {name, " drained"});
      buffer.set_gates(EGRESS, 8'h00);
      $display("admission_refusals: %s, %0d of %0d frames refused, QUEUE_DROP %0d", name, refused,
               sizes.size(), drops_after - drops_before);
    endtask

    virtual task run();
      int queue_index = 8 * EGRESS;
      int sizes[$];

      env.wait_cycles(100);
      learn_stations();
      buffer.set_gates(EGRESS, 8'h00);

      // cells: a reservation of 200 cells with the shared pool closed
      buffer.set_reserve(queue_index, 200, BM_RESET_DESC_RESERVE);
      buffer.set_reserve(SPARE, BM_RESET_CELL_RESERVE + int'(buffer.account.shared_pool()),
                         BM_RESET_DESC_RESERVE);
      sizes = '{1518, 1518, 1518, 1518, 1518, 1518};
      phase("cell reservation", sizes, REFUSE_CELLS_RESERVED);
      buffer.restore();

      // descriptors: a reservation of 3 with the shared descriptors closed
      buffer.set_reserve(queue_index, 2000, 3);
      buffer.set_reserve(SPARE, BM_RESET_CELL_RESERVE,
                         BM_RESET_DESC_RESERVE + int'(buffer.account.desc_pool()));
      sizes = '{64, 64, 64, 64, 64, 64};
      phase("descriptor reservation", sizes, REFUSE_DESC_RESERVED);
      buffer.restore();

      // dynamic threshold at a shift of -8 with the pool nearly empty
      buffer.set_reserve(queue_index, 0, 0);
      buffer.set_shift(-8);
      sizes = '{1518, 1518, 1518, 1518, 1518, 1518};
      phase("dynamic threshold", sizes, REFUSE_CELLS_THRESHOLD);
      buffer.restore();

      // empty pool: 300 shared cells at a shift of +7, then a frame that fits
      buffer.set_reserve(queue_index, 0, 0);
      buffer.set_shift(7);
      buffer.set_reserve(SPARE, BM_RESET_CELL_RESERVE + int'(buffer.account.shared_pool()) - 300,
                         BM_RESET_DESC_RESERVE);
      sizes = '{1518, 1518, 1518, 1518, 1518, 1518, 1518, 1518, 64};
      phase("empty pool", sizes, REFUSE_CELLS_POOL);
      buffer.restore();

      scoreboard.final_check();
      check(kinds_seen.exists(REFUSE_CELLS_RESERVED) && kinds_seen.exists(REFUSE_DESC_RESERVED) &&
            kinds_seen.exists(REFUSE_CELLS_THRESHOLD) && kinds_seen.exists(REFUSE_CELLS_POOL),
            "a refusal kind was not reached");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // frer_outcomes: every recovery outcome, latent errors and latent resets
  // ---------------------------------------------------------------------------
  class arn_test_frer_outcomes extends arn_tb_stream_test;
    localparam int FUNCTION = 9;
    localparam int HISTORY  = 8;
    localparam int HANDLE   = 22;

    arn_recovery recovery;
    int          model_history;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
      if (!$value$plusargs("limits_history=%d", model_history)) model_history = HISTORY;
    endfunction

    task configure(bit take_no_sequence, bit latent_enable, longint reset_period,
                   int latent_difference, int latent_period, int latent_reset_period);
      env.write(LIMITS_RCVY_INDEX, FUNCTION);
      env.write(LIMITS_RCVY_CONFIG, (32'(HISTORY) << 8) | (32'(latent_enable) << 3) |
                                    (32'(take_no_sequence) << 2));
      env.write(LIMITS_RCVY_RESET_PERIOD, 32'(reset_period));
      env.write(LIMITS_LATENT_DIFFERENCE, 32'(latent_difference));
      env.write(LIMITS_LATENT_PERIOD, 32'(latent_period));
      env.write(LIMITS_LATENT_PATHS, 32'd2);
      env.write(LIMITS_LATENT_RESET, 32'(latent_reset_period));
      env.write(LIMITS_RCVY_COMMAND, 1);
      recovery.history_length   = model_history;
      recovery.take_no_sequence = take_no_sequence;
      recovery.reset_period     = reset_period;
      recovery.latent_enable    = latent_enable;
      recovery.latent_paths     = 2;
    endtask

    // Command 3: take any, history and timers cleared, nothing counted
    task reset_function();
      env.write(LIMITS_RCVY_INDEX, FUNCTION);
      env.write(LIMITS_RCVY_COMMAND, 3);
      recovery.take_any           = 1;
      recovery.history            = '0;
      recovery.armed              = 0;
      recovery.latent_accumulator = 0;
    endtask

    task check_accumulator(string when);
      logic [31:0] value;
      env.write(LIMITS_RCVY_INDEX, FUNCTION);
      env.write(LIMITS_RCVY_COMMAND, 2);
      env.read(LIMITS_LATENT_ACCUM, value);
      check(longint'($signed(value)) == recovery.latent_accumulator,
            $sformatf("%s: LATENT_ACCUMULATOR %0d, model %0d", when, $signed(value),
                      recovery.latent_accumulator));
    endtask

    task check_latent_irq(bit expected, string when);
      logic [31:0] value;
      env.read(MGMT_IRQ_STATUS, value);
      check(value[LIMITS_IRQ_LATENT] == expected,
            $sformatf("%s: FRER_LATENT_ERROR reads %0d, expected %0d", when,
                      value[LIMITS_IRQ_LATENT], expected));
    endtask

    function arn_frame numbered(int port, int number);
      arn_frame item;
      item          = rtag_stream_frame(port, station(6, 1), $urandom_range(100, 600), number);
      item.ready_ps = $time;
      return item;
    endfunction

    task one(int number);
      env.send(numbered(4, number));
      env.drain();
    endtask

    // One number on ports 4 and 5 at once, the same bytes on both
    task pair(int number);
      arn_frame first;
      arn_frame second;
      first               = numbered(4, number);
      second              = first.copy();
      second.ingress_port = 5;
      second.ready_ps     = first.ready_ps;
      env.send(first);
      env.send(second);
      env.drain();
    endtask

    task tagless();
      env.send(stream_frame(4, station(6, 1), $urandom_range(100, 600), 0, $time));
      env.drain();
    endtask

    virtual task run();
      bit [NUM_DEST-1:0] strip;
      string             names[8] = '{"OUT_OF_ORDER", "PASSED", "DISCARDED", "LOST", "TAGLESS",
                                      "RESETS", "LATENT_RESETS", "ROGUE"};
      longint            begin_cycle;
      longint            end_cycle;
      longint            value;

      if (NUM_PORTS < 7) $fatal(1, "frer_outcomes needs seven ports");
      recovery = streams.recoveries[FUNCTION];
      env.cpu_slave.ready_percent = 100;
      env.wait_cycles(100);
      learn_stations(1);
      static_stations(6, 1, 1);
      insert_stream(1, station(6, 1), HANDLE);
      set_filter(HANDLE, -1, -1, 0, 0, FUNCTION);
      commit_streams();
      strip    = '0;
      strip[6] = 1'b1;
      streams.rtag_strip = strip;
      env.write(LIMITS_RTAG_STRIP, 32'(strip));

      // passed, discarded, lost, out of order, rogue and tagless eliminated
      configure(0, 0, 0, 0, 0, 0);
      one(100);
      one(101);
      one(101);
      one(104);
      one(103);
      one(102);
      one(102);
      one(500);
      tagless();

      // tagless passed
      configure(1, 0, 0, 0, 0, 0);
      tagless();
      configure(0, 0, 0, 0, 0, 0);

      // latent accumulator: pairs keep it at 0, one path alone raises it
      configure(0, 1, 0, 0, 0, 0);
      reset_function();
      for (int n = 1; n <= 4; n++) pair(n);
      check_accumulator("two paths");
      for (int n = 5; n <= 10; n++) one(n);
      check_accumulator("one path");

      // latent test: no error within the difference, an error above it
      env.write(MGMT_IRQ_STATUS, 32'h1 << LIMITS_IRQ_LATENT);
      check_latent_irq(0, "cleared");
      configure(0, 1, 0, 10, 1, 0);
      env.wait_cycles(4000);
      check_latent_irq(recovery.latent_accumulator > 10 || recovery.latent_accumulator < -10,
                       "difference 10");
      configure(0, 1, 0, 3, 1, 0);
      env.wait_cycles(4000);
      check_latent_irq(recovery.latent_accumulator > 3 || recovery.latent_accumulator < -3,
                       "difference 3");
      configure(0, 1, 0, 3, 0, 0);

      // latent resets every 1,024 cycles for about 5,000 cycles
      begin_cycle = env.cycles();
      configure(0, 1, 0, 3, 0, 1);
      env.wait_cycles(5000);
      configure(0, 1, 0, 3, 0, 0);
      end_cycle = env.cycles();
      recovery.latent_accumulator = 0;
      check_accumulator("latent resets");
      read_frer(FUNCTION, FRER_LATENT_RESETS, value);
      check(value >= 1 && value <= (end_cycle - begin_cycle) / 1024 + 2,
            $sformatf("LATENT_RESETS %0d over %0d cycles of a 1,024-cycle period", value,
                      end_cycle - begin_cycle));
      recovery.counters[FRER_LATENT_RESETS] = value;

      // reset timeout of 3,000 cycles, applied by the sweep
      configure(0, 0, 3000, 0, 0, 0);
      one(11);
      env.wait_cycles(6000);
      recovery.expire(longint'(real'($time) / LIMITS_CORE_PS));
      configure(0, 0, 0, 0, 0, 0);
      one(900);

      scoreboard.final_check();
      check_stream_counters();
      compare_frer_counters(FUNCTION);
      for (int k = 0; k < 8; k++) begin
        check(recovery.counters[k] > 0, $sformatf("model counter %s not reached", names[k]));
      end
      $display("frer_outcomes: passed %0d, discarded %0d, out of order %0d, rogue %0d, lost %0d, tagless %0d, resets %0d, latent resets %0d",
               recovery.counters[FRER_PASSED], recovery.counters[FRER_DISCARDED],
               recovery.counters[FRER_OUT_OF_ORDER], recovery.counters[FRER_ROGUE],
               recovery.counters[FRER_LOST], recovery.counters[FRER_TAGLESS],
               recovery.counters[FRER_RESETS], recovery.counters[FRER_LATENT_RESETS]);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // gate_close_load: a class that closes while its frames wait, every port
  // loaded
  // ---------------------------------------------------------------------------
  // Class 5 from port 1 and class 2 from port 2 share egress port 0, each
  // offered the full line, under a list of 3 us for each and 1 us with both
  // closed in a 7-us cycle. Every other port sends back to back to another
  // port. Frames may be lost only where the statistics count them.
  class arn_test_gate_close_load extends arn_test_gate_guard_swap;
    localparam int     GATED_INGRESS = 1;
    localparam int     OTHER_INGRESS = 2;
    localparam int     GATED_CLASS   = 5;
    localparam int     OTHER_CLASS   = 2;
    localparam longint CYCLE_NS      = 7_000;
    localparam longint OPEN_NS       = 3_000;
    localparam longint TRAFFIC_PS    = 40_000_000;
    // LATENCY_SPREAD with a frame start wait of one 1,518-byte frame. This
    // is below the value that the frame start bound allows for frames of
    // that length, which leaves the 3-us windows no room for such a frame.
    localparam int     SPREAD_1518_NS = (NUM_PORTS == 11) ? 1_282 : 1_286;

    arn_frame last_gated;
    int       closed_more_ns;

    function new(arn_tb_env test_env);
      super.new(test_env);
      arn_tb_env::watchdog_cycles = 2_000_000 + 3 * NUM_CELLS;
    endfunction

    // Back-to-back frames from one port for a duration, returns the last
    function arn_frame load_port(int ingress, int first_dest, int second_dest);
      longint   wire_ps = 0;
      int       k       = 0;
      arn_frame item;
      while (wire_ps < TRAFFIC_PS) begin
        int size = $urandom_range(64, 1518);
        int dest = (k % 2 == 0) ? first_dest : second_dest;
        item              = build_frame(station(dest, 0), station(ingress, 0), size);
        item.ingress_port = ingress;
        item.ready_ps     = $time;
        env.send(item);
        wire_ps += longint'(size + 20) * 800;
        k++;
      end
      return item;
    endfunction

    task read_losses(output longint total);
      longint value;
      env.read_queue_drops(total);
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.read_counter(p, STAT_RX_OVERFLOW, value);
        total += value;
        env.read_counter(p, STAT_RX_OTHER_ERROR, value);
        total += value;
      end
    endtask

    virtual task run();
      arn_ref_gate_pkg::arn_gate_list list;
      longint losses_before;
      longint losses_after;
      longint refused_before;
      real    start_ns;
      real    last_ns;
      int     openings;
      int     resumed;

      if (NUM_PORTS < 4) $fatal(1, "gate_close_load needs four ports");
      port  = 0;
      block = arn_tb_gate_tests_pkg::SCH_BASE + SCH_PORT_STRIDE * 24'(port);
      env.wait_cycles(100);
      learn_stations();

      // No port sends a frame longer than 1,518 bytes, so the frame start
      // wait of eleven and twelve ports is lowered as software may do.
      if (NUM_PORTS > 10) write_sch(SCH_LATENCY_SPREAD, 32'(SPREAD_1518_NS));
      env.settings.set_port(GATED_INGRESS, 1, GATED_CLASS, 1);
      env.settings.set_port(OTHER_INGRESS, 1, OTHER_CLASS, 1);

      pins = new(env, port, scoreboard);
      pins.class_of_ingress[GATED_INGRESS] = GATED_CLASS;
      pins.class_of_ingress[OTHER_INGRESS] = OTHER_CLASS;
      env.monitors[port].listener          = pins;
      pins.listen_ingress(GATED_INGRESS);
      pins.listen_ingress(OTHER_INGRESS);
      pins.start();

      calibrate();
      list = new();
      list.add(8'h01 << GATED_CLASS, OPEN_NS);
      list.add(8'h01 << OTHER_CLASS, OPEN_NS);
      list.add(8'h00, CYCLE_NS - 2 * OPEN_NS);
      list.cycle_time = CYCLE_NS;
      list.extension  = 0;
      list.base_ns    = anchor_ns + 20_000;
      load_list(list);
      write_sch(SCH_GATE_ENABLED, 1);
      commit(list.base_ns);
      schedule.hold(0, 8'hFF);
      void'(schedule.run(list, list.base_ns, list.base_ns + 100 * CYCLE_NS));
      calibrate();
      anchor_pins();
      pins.schedule = schedule;
      if ($value$plusargs("limits_closed_more_ns=%d", closed_more_ns)) begin
        pins.guard_ns += real'(closed_more_ns);
      end

      read_losses(losses_before);
      refused_before  = scoreboard.refused;
      scoreboard.lossy = 1;
      env.wait_cycles(int'(cycle_of(real'(list.base_ns + CYCLE_NS)) - env.cycles()));
      start_ns = pins.ptp_of($time);

      // the gated port's two classes, then every other port back to back
      last_gated = load_port(GATED_INGRESS, port, port);
      void'(load_port(OTHER_INGRESS, port, port));
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p == GATED_INGRESS || p == OTHER_INGRESS) continue;
        if (p == port) void'(load_port(p, 3, 3));
        else if (p == NUM_PORTS - 1) void'(load_port(p, GATED_INGRESS, OTHER_INGRESS));
        else void'(load_port(p, p + 1, p + 1));
      end
      env.drain(1_500_000, 6_000);
      scoreboard.retire_droppable();
      check(real'(ptp_at(env.cycles())) < real'(list.base_ns + 100 * CYCLE_NS),
            "traffic outlasted the modelled schedule");

      // every copy missing is counted
      read_losses(losses_after);
      check(scoreboard.refused - refused_before == losses_after - losses_before,
            $sformatf("%0d copies missing, statistics count %0d", scoreboard.refused - refused_before,
                      losses_after - losses_before));

      // class 5 resumes in every opening while its frames still arrive
      last_ns  = pins.ptp_of(last_gated.last_byte_ps);
      openings = 0;
      resumed  = 0;
      for (longint open_ns = list.base_ns; open_ns < last_ns; open_ns += CYCLE_NS) begin
        bit seen = 0;
        if (real'(open_ns) < start_ns + real'(CYCLE_NS)) continue;
        openings++;
        foreach (pins.span_start_ns[s]) begin
          if (pins.span_class[s] == GATED_CLASS && pins.span_start_ns[s] >= real'(open_ns) &&
              pins.span_start_ns[s] < real'(open_ns + OPEN_NS)) seen = 1;
        end
        if (seen) resumed++;
        else env.error($sformatf("class %0d waited and sent nothing in its window at %0d ns",
                                 GATED_CLASS, open_ns));
      end
      check(openings >= 4, $sformatf("only %0d openings while class %0d waited", openings,
                                     GATED_CLASS));
      check(pins.frames[GATED_CLASS] > 0 && pins.frames[OTHER_CLASS] > 0,
            $sformatf("classes %0d and %0d sent %0d and %0d frames", GATED_CLASS, OTHER_CLASS,
                      pins.frames[GATED_CLASS], pins.frames[OTHER_CLASS]));
      pins.check_openings();
      $display("FIGURE gate_close_load: %0d ports loaded, class %0d resumed in %0d of %0d openings, %0d and %0d frames of classes %0d and %0d at the pins, %0d spans judged, least slack %0.1f ns before the close and %0.1f ns after the opening, %0d copies lost and counted (make top-large.gate_close_load)",
               NUM_PORTS, GATED_CLASS, resumed, openings, pins.frames[GATED_CLASS],
               pins.frames[OTHER_CLASS], GATED_CLASS, OTHER_CLASS, pins.spans_judged,
               pins.least_close_ns, pins.least_open_ns, losses_after - losses_before);
      write_sch(SCH_GATE_ENABLED, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // meter_colour_modes: colour-blind and colour-aware meters with untagged,
  // tagged and drop-eligible frames
  // ---------------------------------------------------------------------------
  // The rates are 0, so every colour follows from the burst sizes and the
  // frame lengths alone and the meter time does not matter.
  class arn_test_meter_colour_modes extends arn_tb_stream_test;
    localparam int FIRST_HANDLE = 30;
    localparam int FIRST_METER  = 40;
    localparam int MODES        = 3;
    localparam int FRAMES       = 30;

    // Entry kind of every frame sent: 0 untagged, 1 tagged, 2 tagged with DEI
    int kind_of[int unsigned];
    int meter_of[int unsigned];
    int burst_skew;

    function new(arn_tb_env test_env);
      super.new(test_env, 800_000);
      if (!$value$plusargs("limits_burst_skew=%d", burst_skew)) burst_skew = 0;
    endfunction

    virtual task run();
      string names[MODES] = '{"colour-blind", "colour-aware", "colour-aware, DropOnYellow"};
      int    outcome[MODES][3][4];

      env.wait_cycles(100);
      learn_stations(1);
      static_stations(1, 1, MODES);
      for (int m = 0; m < MODES; m++) begin
        insert_stream(1, station(1, m + 1), FIRST_HANDLE + m);
        set_filter(FIRST_HANDLE + m, -1, FIRST_METER + m, 0, 0);
      end
      commit_streams();
      for (int m = 0; m < MODES; m++) begin
        set_meter(FIRST_METER + m, 0, $urandom_range(2000, 3000), 0, $urandom_range(6000, 8000),
                  0, m > 0, m == 2, 0);
        streams.meters[FIRST_METER + m].cbs += burst_skew;
        streams.meters[FIRST_METER + m].load(env.cycles());
      end

      // every mode takes the three entry kinds in turn until its buckets run out
      for (int k = 0; k < FRAMES; k++) begin
        for (int m = 0; m < MODES; m++) begin
          arn_frame item;
          int       kind = k % 3;
          int       size = $urandom_range(200, 700);
          if (kind == 0) begin
            item = build_frame(station(1, m + 1), station(0, 0), size);
          end else begin
            item = build_frame(station(1, m + 1), station(0, 0), size, 1, 0);
            if (kind == 2) item.data[14] = item.data[14] | 8'h10;
          end
          item.ingress_port = 0;
          item.ready_ps     = $time;
          kind_of[item.id]  = kind;
          meter_of[item.id] = m;
          env.send(item);
        end
      end
      env.drain();
      scoreboard.final_check();
      check_stream_counters();

      // outcome of every entry kind in every mode: green, yellow, red or dropped yellow
      foreach (stream_board.stream_frames[handle]) begin
        foreach (stream_board.stream_frames[handle][i]) begin
          arn_frame item = stream_board.stream_frames[handle][i];
          int       m    = meter_of[item.id];
          int       kind = kind_of[item.id];
          if (stream_board.color_of.exists(item.id)) outcome[m][kind][int'(stream_board.color_of[item.id])]++;
          else outcome[m][kind][3]++;
        end
      end
      for (int m = 0; m < MODES; m++) begin
        $display("meter_colour_modes: %s, untagged %0d/%0d/%0d/%0d, tagged %0d/%0d/%0d/%0d, DEI %0d/%0d/%0d/%0d green/yellow/red/dropped",
                 names[m], outcome[m][0][0], outcome[m][0][1], outcome[m][0][2], outcome[m][0][3],
                 outcome[m][1][0], outcome[m][1][1], outcome[m][1][2], outcome[m][1][3],
                 outcome[m][2][0], outcome[m][2][1], outcome[m][2][2], outcome[m][2][3]);
        check(streams.color_count(FIRST_METER + m, METER_GREEN) > 0 &&
              streams.color_count(FIRST_METER + m, METER_YELLOW) > 0 &&
              streams.color_count(FIRST_METER + m, METER_RED) > 0,
              $sformatf("%s meter did not give all three colours", names[m]));
      end
      check(outcome[1][0][0] > 0 && outcome[1][0][1] > 0,
            "colour-aware meter gave no untagged frame both green and yellow");
      check(outcome[1][2][0] == 0 && outcome[2][2][0] == 0,
            "a drop-eligible frame left green from a colour-aware meter");
      check(outcome[0][2][0] > 0, "no drop-eligible frame left green from the colour-blind meter");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_limits_test(string name, arn_tb_env env);
    arn_test_pool_last_cells    pool_last_cells;
    arn_test_reservation_lower  reservation_lower;
    arn_test_admission_refusals admission_refusals;
    arn_test_frer_outcomes      frer_outcomes;
    arn_test_gate_close_load    gate_close_load;
    arn_test_meter_colour_modes meter_colour_modes;
    case (name)
      "pool_last_cells":    begin pool_last_cells = new(env);    return pool_last_cells;    end
      "reservation_lower":  begin reservation_lower = new(env);  return reservation_lower;  end
      "admission_refusals": begin admission_refusals = new(env); return admission_refusals; end
      "frer_outcomes":      begin frer_outcomes = new(env);      return frer_outcomes;      end
      "gate_close_load":    begin gate_close_load = new(env);    return gate_close_load;    end
      "meter_colour_modes": begin meter_colour_modes = new(env); return meter_colour_modes; end
      default:              return null;
    endcase
  endfunction

endpackage
