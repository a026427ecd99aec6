// =============================================================================
// arn_tb_cover_tests_pkg.sv : tests for cover points no other test reaches
// =============================================================================

package arn_tb_cover_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_stream_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] FRER_LATENT_DIFFERENCE   = FRER_BASE + 24'h01C;
  localparam logic [23:0] FRER_LATENT_PERIOD       = FRER_BASE + 24'h020;
  localparam logic [23:0] FRER_LATENT_PATHS        = FRER_BASE + 24'h024;
  localparam logic [23:0] FRER_LATENT_RESET_PERIOD = FRER_BASE + 24'h028;
  localparam int          IRQ_FRER_LATENT_ERROR    = 3;
  localparam int          LATENT_UNIT_CYCLES       = 1024;

  // ---------------------------------------------------------------------------
  // size_pairs: every frame size class through every port pair
  // ---------------------------------------------------------------------------
  class arn_test_size_pairs extends arn_tb_traffic_test;
    localparam int NUM_SIZE_CLASSES = 7;

    // wire sizes, FCS included, of each class
    localparam int SIZE_LOW  [NUM_SIZE_CLASSES] = '{64, 65, 128, 256, 512, 1024, 1519};
    localparam int SIZE_HIGH [NUM_SIZE_CLASSES] = '{64, 127, 255, 511, 1023, 1518, MAX_FRAME};

    function new(arn_tb_env test_env);
      super.new(test_env, 1_500_000);
    endfunction

    // One round of a rotation: every port sends one frame to the port
    // shift places on, so no egress port is oversubscribed.
    function void queue_rotation(int shift, int size);
      for (int p = 0; p < NUM_PORTS; p++) begin
        arn_frame item;
        int       dest;
        dest              = (p + shift) % NUM_PORTS;
        item              = build_frame(station(dest, 0), station(p, 0), size);
        item.ingress_port = p;
        item.ready_ps     = $time;
        env.send(item);
      end
    endfunction

    virtual task run();
      int sent;
      env.wait_cycles(100);
      learn_stations();
      sent = 0;
      for (int size_class = 0; size_class < NUM_SIZE_CLASSES; size_class++) begin
        for (int shift = 1; shift < NUM_PORTS; shift++) begin
          queue_rotation(shift, $urandom_range(SIZE_LOW[size_class], SIZE_HIGH[size_class]));
          sent += NUM_PORTS;
        end
        env.drain();
      end
      env.check_counters();
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(scoreboard.egress_frames[p] >= (NUM_PORTS - 1) * NUM_SIZE_CLASSES,
              $sformatf("port %0d sent %0d frames, fewer than the %0d unicast copies", p,
                        scoreboard.egress_frames[p], (NUM_PORTS - 1) * NUM_SIZE_CLASSES));
      end
      $display("size_pairs: %0d frames in %0d size classes through %0d port pairs", sent,
               NUM_SIZE_CLASSES, NUM_PORTS * (NUM_PORTS - 1));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // frer_latent: tagless frames taken without a sequence number, and a latent
  // error from a two-path function that only ever sees one path
  // ---------------------------------------------------------------------------
  class arn_test_frer_latent extends arn_tb_stream_test;
    localparam int FUNCTION       = 11;
    localparam int HISTORY        = 8;
    localparam int HANDLE         = 30;
    localparam int PATHS          = 2;
    localparam int DIFFERENCE     = 3;
    localparam int PERIOD_UNITS   = 2;
    localparam int TAGLESS_FRAMES = 4;
    localparam int TAGGED_FRAMES  = 10;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
    endfunction

    task read_latent_error(output bit value);
      logic [31:0] status;
      env.read(MGMT_IRQ_STATUS, status);
      value = status[IRQ_FRER_LATENT_ERROR];
    endtask

    virtual task run();
      bit                latent_error;
      bit [NUM_DEST-1:0] strip;
      int                waited;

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
      env.write(FRER_RTAG_STRIP, 32'(strip));

      // vector algorithm, TAKE_NO_SEQUENCE and LATENT_ENABLE
      env.write(FRER_RCVY_INDEX, FUNCTION);
      env.write(FRER_RCVY_CONFIG, (32'(HISTORY) << 8) | 32'h4 | 32'h8);
      env.write(FRER_RCVY_RESET_PERIOD, 0);
      env.write(FRER_LATENT_DIFFERENCE, DIFFERENCE);
      env.write(FRER_LATENT_PERIOD, PERIOD_UNITS);
      env.write(FRER_LATENT_PATHS, PATHS);
      env.write(FRER_LATENT_RESET_PERIOD, 0);
      env.write(FRER_RCVY_COMMAND, 1);
      streams.recoveries[FUNCTION].history_length   = HISTORY;
      streams.recoveries[FUNCTION].take_no_sequence = 1;

      // no frame yet, so the tests find A at 0
      env.wait_cycles(3 * PERIOD_UNITS * LATENT_UNIT_CYCLES);
      env.write(MGMT_IRQ_STATUS, 32'h1 << IRQ_FRER_LATENT_ERROR);
      env.wait_cycles(3 * PERIOD_UNITS * LATENT_UNIT_CYCLES);
      read_latent_error(latent_error);
      check(!latent_error, "latent error raised with no frame received");

      // tagless frames pass and leave A alone
      for (int i = 0; i < TAGLESS_FRAMES; i++) begin
        env.send(stream_frame(4, station(6, 1), $urandom_range(100, 600), 0, $time));
      end
      env.drain();
      env.wait_cycles(3 * PERIOD_UNITS * LATENT_UNIT_CYCLES);
      read_latent_error(latent_error);
      check(!latent_error, "latent error raised by tagless frames");

      // each frame of the one live path adds PATHS - 1 to A
      for (int n = 0; n < TAGGED_FRAMES; n++) begin
        arn_frame item;
        item          = rtag_stream_frame(4, station(6, 1), $urandom_range(100, 600), n);
        item.ready_ps = $time;
        env.send(item);
        env.drain();
      end
      waited = 0;
      do begin
        env.wait_cycles(LATENT_UNIT_CYCLES);
        waited += LATENT_UNIT_CYCLES;
        read_latent_error(latent_error);
      end while (!latent_error && waited < 4 * PERIOD_UNITS * LATENT_UNIT_CYCLES);
      check(latent_error, $sformatf("no latent error with A at %0d and LATENT_DIFFERENCE %0d",
                                    TAGGED_FRAMES * (PATHS - 1), DIFFERENCE));

      scoreboard.final_check();
      check_stream_counters();
      compare_frer_counters(FUNCTION);
      $display("frer_latent: %0d tagless and %0d tagged frames, latent error %0d after %0d cycles",
               TAGLESS_FRAMES, TAGGED_FRAMES, latent_error, waited);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mm_frag_count: one long preemptable frame preempted many times, so its
  // continuations carry every fragment count
  // ---------------------------------------------------------------------------
  class arn_test_mm_frag_count extends arn_tb_mm_test;
    localparam int     EGRESS        = 0;
    localparam int     BULK_PORT     = 1;
    localparam int     EXPRESS_FRAMES = 12;
    localparam longint WIRE_PS_BYTE  = 800;
    localparam longint SPACING_PS    = 500_000;

    function new(arn_tb_env test_env);
      super.new(test_env, 1_000_000);
    endfunction

    virtual task run();
      longint start_ps;
      int     previous;
      int     sent;
      env.wait_cycles(100);
      learn_stations();
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.settings.set_pmac_mask(p, 8'h7F);
        env.settings.set_preemption(p, 1, 1);
      end
      env.wait_cycles(500);
      previous = env.monitors[EGRESS].continuations_sent;

      // The bulk frame leaves after its last byte is in, so the express
      // frames are placed in its egress time, one every 500 ns from ports
      // taken in turn.
      start_ps = $time;
      env.send(bulk(BULK_PORT, EGRESS, MAX_FRAME));
      for (int i = 0; i < EXPRESS_FRAMES; i++) begin
        arn_frame item;
        int       port;
        port          = 2 + i % (NUM_PORTS - 2);
        item          = express(port, EGRESS, 64);
        item.ready_ps = start_ps + longint'(MAX_FRAME) * WIRE_PS_BYTE + 1_000_000
                        + longint'(i) * SPACING_PS;
        env.send(item);
      end
      env.drain();
      sent = env.monitors[EGRESS].continuations_sent - previous;
      $display("mm_frag_count: %0d continuations of one %0d-byte frame", sent, MAX_FRAME);
      check(sent >= 4, $sformatf("only %0d continuations, fewer than the four fragment counts",
                                 sent));
      check_merge_tx();
      env.check_counters(0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_cover_test(string name, arn_tb_env env);
    arn_test_size_pairs  size_pairs;
    arn_test_frer_latent frer_latent;
    arn_test_mm_frag_count mm_frag_count;
    case (name)
      "size_pairs":  begin size_pairs = new(env);  return size_pairs;  end
      "frer_latent": begin frer_latent = new(env); return frer_latent; end
      "mm_frag_count": begin mm_frag_count = new(env); return mm_frag_count; end
      default:       return null;
    endcase
  endfunction

endpackage
