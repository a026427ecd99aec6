// =============================================================================
// tb_bm.sv : buffer manager unit testbench
// =============================================================================

// Indices are passed as full integers and records are checked field by
// field, so unused upper bits are expected throughout the testbench.
/* verilator lint_off UNUSEDSIGNAL */
module tb_bm;

  import arn_pkg::*;
  import tb_bm_pkg::*;

  // ---------------------------------------------------------------------------
  // Figures from the register specification
  // ---------------------------------------------------------------------------
  localparam int CELL_RESERVE   = 16;
  localparam int DESC_RESERVE   = 4;
  localparam int ALLOWANCE      = 288;
  localparam int POOL_RESET     = NUM_CELLS - NUM_CHANNELS - NUM_CHANNELS * ALLOWANCE
                                  - NUM_QUEUES * CELL_RESERVE;
  localparam int DPOOL_RESET    = NUM_DESC - NUM_QUEUES * DESC_RESERVE;
  localparam int INIT_CYCLES    = BANK_CELLS + NUM_CHANNELS;
  localparam int EDIT_LATENCY   = 3;
  localparam int LATE_STEPS     = 4;
  localparam int ALLOC_MARGIN   = 2;
  localparam int DROP_STEPS     = 4;
  localparam int DECIDE_STEPS   = 3;
  localparam int WATCHDOG       = 2_000_000;
  localparam int CPU_SHARE      = 32;
  localparam int CPU_GAP_BOUND  = CPU_SHARE + 4;
  // tie turns case: least words of a port channel, in percent of the mean
  localparam int TURN_FLOOR     = 95;
  localparam int LIMIT_RESET    = 10;
  localparam int LIMIT_MAX      = 10;
  // overload case: every port line takes a word every LINE_PERIOD cycles
  // while it sends, which needs more reads than one a cycle, and the reader
  // may have frames in progress on OVERLOAD_LIMIT ports
  localparam int LINE_PERIOD    = 6;
  localparam int OVERLOAD_LIMIT = 5;
  localparam int START_WORDS    = 4;
  // line mix case: both channels of every port carry frames, every port line
  // takes a word every MIX_PERIOD cycles, and MIX_BROADCAST percent of the
  // frames go to every port and the CPU
  localparam int MIX_PERIOD     = 8;
  localparam int MIX_LIMIT      = 15;
  localparam int MIX_FRAMES     = 24;
  localparam int MIX_WINDOW     = 4000;
  localparam int MIX_BROADCAST  = 40;
  // start order case: ORDER_LIMIT ports keep frames of ORDER_BYTES on both
  // channels, and the start of the next port must come within two such
  // frames and the express budget on a line of MIX_PERIOD cycles a word
  // (Egress Scheduler, section 6.2.2), with ORDER_SLACK cycles for the reads
  // and the registered counts
  localparam int EXPRESS_WAIT   = 512;
  localparam int ORDER_LIMIT    = 5;
  localparam int ORDER_BYTES    = 1500;
  localparam int ORDER_FRAMES   = 24;
  localparam int ORDER_SLACK    = 100;
  // park cases: PARK_LIMIT ports busy with frames of PARK_BYTES, and the
  // MAC's stop crosses in STOP_SYNC cycles and its acknowledgement in
  // STOPPED_SYNC. A start that parking or an express request makes room for
  // must come within PARK_BOUND or EXPRESS_BOUND cycles of its job.
  localparam int PARK_LIMIT     = 5;
  localparam int PARK_BYTES     = 9000;
  localparam int STOP_SYNC      = 3;
  localparam int STOPPED_SYNC   = 2;
  localparam int PARK_BOUND     = 300;
  localparam int EXPRESS_BOUND  = 150;
  localparam int TX_OFF_BOUND   = 2000;
  // release engine closed-segment FIFO, held by admission one entry early
  localparam int CLOSED_DEPTH   = 32;

  localparam int ADDR_STATUS           = 'h000;
  localparam int ADDR_THRESHOLD_SHIFT  = 'h004;
  localparam int ADDR_SHARED_POOL      = 'h008;
  localparam int ADDR_SHARED_USED      = 'h00C;
  localparam int ADDR_RELEASE_PENDING  = 'h010;
  localparam int ADDR_DESC_POOL        = 'h014;
  localparam int ADDR_DESC_SHARED_USED = 'h018;
  localparam int ADDR_FRAME_PORT_LIMIT = 'h01C;
  localparam int ADDR_BANK_FREE        = 'h020;
  localparam int ADDR_QUEUE_INDEX      = 'h040;
  localparam int ADDR_QUEUE_CELL_RES   = 'h044;
  localparam int ADDR_QUEUE_DESC_RES   = 'h048;
  localparam int ADDR_QUEUE_CELL_RUSED = 'h04C;
  localparam int ADDR_QUEUE_CELL_SUSED = 'h050;
  localparam int ADDR_QUEUE_DESC_RUSED = 'h054;
  localparam int ADDR_QUEUE_DESC_SUSED = 'h058;
  localparam int ADDR_ALLOWANCE        = 'h100;
  localparam int ADDR_INFLIGHT         = 'h200;

  typedef enum int {
    MODE_RANDOM,
    MODE_DROP_MIN,
    MODE_DR2,
    MODE_BALANCE,
    MODE_LONG,
    MODE_OVERLOAD,
    MODE_DR9,
    MODE_CPU,
    MODE_TIGHT,
    MODE_EXHAUST,
    MODE_DROP_MIX,
    MODE_REFUND,
    MODE_ALTERNATE,
    MODE_LAST_CELLS,
    MODE_LOWER,
    MODE_MULTICAST_FULL,
    MODE_LINE_MIX,
    MODE_START_ORDER,
    MODE_PARK
  } mode_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                               clk;
  logic                               rst_n;
  logic                               bm_init_done;
  logic                               fwd_bm_wr_valid;
  chan_t                              fwd_bm_wr_chan;
  chan_word_t                         fwd_bm_wr_word;
  cell_addr_t                         bm_fwd_wr_cell;
  logic                               bm_fwd_wr_cut;
  logic                               psfp_bm_rec_valid;
  frame_record_t                      psfp_bm_rec;
  logic                               bm_frer_frame_valid;
  frame_record_t                      bm_frer_frame;
  logic                               frer_bm_refund_valid;
  frame_record_t                      frer_bm_refund;
  class_mask_t [NUM_DEST-1:0]         qm_bm_reserved_map;
  class_mask_t [NUM_DEST-1:0]         qm_bm_express_map;
  logic        [NUM_COPY_FIFOS-1:0]   qm_bm_fifo_room;
  queue_drop_stat_t                   bm_mgmt_drop_stat;
  logic                               qm_bm_job_valid;
  egress_job_t                        qm_bm_job;
  logic        [NUM_CHANNELS-1:0]     bm_sch_job_done;
  logic        [NUM_CHANNELS-1:0][5:0] tx_free;
  logic        [NUM_PORTS-1:0]        pmac_busy;
  logic        [NUM_PORTS-1:0]        pmac_reserve;
  logic        [NUM_PORTS-1:0]        sch_bm_hold;
  logic        [NUM_PORTS-1:0]        mac_bm_tx_enable;
  logic        [NUM_PORTS-1:0]        mac_bm_stopped;
  logic        [NUM_PORTS-1:0]        bm_mac_stop;
  logic        [NUM_CHANNELS-1:0]     edit_bm_tx_write;
  logic                               bm_edit_valid;
  egress_word_t                       bm_edit_word;
  reg_req_t                           mgmt_bm_req;
  reg_rsp_t                           bm_mgmt_rsp;

  arn_buffer_manager u_dut (
    .core_clk          (clk),
    .core_rst_n        (rst_n),
    .bm_init_done      (bm_init_done),
    .fwd_bm_wr_valid   (fwd_bm_wr_valid),
    .fwd_bm_wr_chan    (fwd_bm_wr_chan),
    .fwd_bm_wr_word    (fwd_bm_wr_word),
    .bm_fwd_wr_cell    (bm_fwd_wr_cell),
    .bm_fwd_wr_cut     (bm_fwd_wr_cut),
    .psfp_bm_rec_valid  (psfp_bm_rec_valid),
    .psfp_bm_rec        (psfp_bm_rec),
    .bm_frer_frame_valid (bm_frer_frame_valid),
    .bm_frer_frame       (bm_frer_frame),
    .frer_bm_refund_valid (frer_bm_refund_valid),
    .frer_bm_refund       (frer_bm_refund),
    .qm_bm_reserved_map (qm_bm_reserved_map),
    .qm_bm_express_map (qm_bm_express_map),
    .qm_bm_fifo_room   (qm_bm_fifo_room),
    .bm_mgmt_drop_stat (bm_mgmt_drop_stat),
    .qm_bm_job_valid   (qm_bm_job_valid),
    .qm_bm_job         (qm_bm_job),
    .bm_sch_job_done   (bm_sch_job_done),
    .tx_free           (tx_free),
    .mac_bm_pmac_busy  (pmac_busy),
    .mac_bm_pmac_reserve (pmac_reserve),
    .sch_bm_hold       (sch_bm_hold),
    .mac_bm_tx_enable  (mac_bm_tx_enable),
    .mac_bm_preempt_active ('1),
    .mac_bm_stopped    (mac_bm_stopped),
    .bm_mac_stop       (bm_mac_stop),
    .edit_bm_tx_write  (edit_bm_tx_write),
    .bm_edit_valid     (bm_edit_valid),
    .bm_edit_word      (bm_edit_word),
    .mgmt_bm_req       (mgmt_bm_req),
    .bm_mgmt_rsp       (bm_mgmt_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  int          step;
  int          next_frame_id;
  int          checks;

  // phase controls
  mode_t       mode;
  int          job_channel;                         // -1 any, -2 none, else only this one
  bit          writes_on;
  int          write_percent;
  bit          sched_on;
  int          job_percent;
  int          discard_percent;
  int          refund_percent;
  int          drain_percent [NUM_CHANNELS];
  bit          closed [NUM_QUEUES];
  class_mask_t [NUM_DEST-1:0] reserved_map;
  class_mask_t [NUM_DEST-1:0] express_map;
  logic [NUM_COPY_FIFOS-1:0]  fifo_room;
  int          record_burst;
  int          shift_model;
  int          shift_before;
  int          shift_change_step;
  int          cell_reserve_model [NUM_QUEUES];
  int          desc_reserve_model [NUM_QUEUES];
  int          pool_model;
  int          dpool_model;
  bit          balance_toggle;
  int          dr2_reserved_queue;
  int          dr2_flood_queue;
  int          dr2_reserved_sent;
  int          dr2_reserved_admitted;
  int          dr2_last_reserved_step;

  // ingress
  frame_c      active [NUM_CHANNELS];
  frame_c      last_write_frame;
  bit          last_write_start;
  frame_c      ready_records[$];
  frame_c      record_pipe[$];
  int          record_pipe_step[$];
  frame_c      owner [int];

  // queues and jobs
  copy_c       queue_copies [NUM_QUEUES][$];
  copy_c       channel_jobs [NUM_CHANNELS][$];
  int          outstanding [NUM_CHANNELS];

  // accounting models, departures seen early and late
  int          early_total [NUM_QUEUES];
  int          late_total  [NUM_QUEUES];
  int          early_desc  [NUM_QUEUES];
  int          late_desc   [NUM_QUEUES];
  int          late_step[$];
  int          late_queue[$];
  int          late_cells[$];
  int          late_descs[$];
  class_mask_t [NUM_DEST-1:0] room_history [8];
  class_mask_t [NUM_DEST-1:0] reserved_history [8];
  class_mask_t [NUM_DEST-1:0] express_history [8];

  // transmit FIFOs and editor
  int          occupancy [NUM_CHANNELS];
  int          drained_recent [NUM_CHANNELS][2];
  int          tx_write_before [NUM_CHANNELS];
  int          tx_schedule [int];

  // port lines of the overload case
  int          line_frames [NUM_CHANNELS][$];
  bit          line_sending [NUM_PORTS];
  int          line_left [NUM_PORTS];
  int          line_next [NUM_PORTS];
  int          line_started [NUM_PORTS];
  int          line_words;
  int          line_channel [NUM_PORTS];
  int          line_held [NUM_PORTS];
  int          line_sent [NUM_PORTS];
  int          line_cuts;
  bit          mix_preempt;
  bit          order_idle_port;

  // park cases: planned frames, blocked job channels and the MAC's stop
  int          plan_port[$];
  int          plan_class[$];
  int          plan_length[$];
  bit          job_block [NUM_CHANNELS];
  bit [STOP_SYNC-1:0]    stop_pipe    [NUM_PORTS];
  bit [STOPPED_SYNC-1:0] stopped_pipe [NUM_PORTS];

  // statistics
  int          words_written;
  int          words_read;
  int          release_pushes;

  // cells handed to release, counted once they are surely in the unit's
  // release count, less every release free seen
  int          handed_step[$];
  int          handed_cells[$];
  longint      handed_old;
  longint      released_total;
  int          max_release_pending;
  int          frames_refused;
  int          count_set_meets;
  int          frees_this_step;
  int          frees_last_step;
  int          next_record_step;
  bit          cpu_watch;
  bit          turn_watch;
  int          turn_steps;
  int          turn_words [NUM_CHANNELS];
  int          turn_held [NUM_CHANNELS];
  int          cpu_gap;
  int          cpu_gap_max;
  int          cpu_words;
  int          port_words;
  int          refunds;
  bit          pair_second;
  int          last_check_step;
  int          refund_forwards;
  int          last_refund_step;
  int          last_refund_cells;
  int          last_refund_tclass;
  int          last_refund_mask;
  int          drop_mix_count [NUM_CHANNELS];

  // segments waiting at the release engine and its closed FIFO
  bit          segment_model [NUM_CHANNELS];
  int          closed_model;
  int          closed_model_max;
  int          close_holds;

  // frames cut for lack of a cell
  int          last_cells_frames;
  bit          last_cells_fill;
  int          cut_frames;
  int          cut_words;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic word_data_t random_word();
    word_data_t word;
    for (int i = 0; i < WORD_W / 32; i++) begin
      word[32*i +: 32] = $urandom;
    end
    return word;
  endfunction

  // Copy FIFO by the class maps, reserved before express
  function automatic copy_fifo_t fifo_of(class_mask_t [NUM_DEST-1:0] reserved,
                                         class_mask_t [NUM_DEST-1:0] express, int port, int tclass);
    if (reserved[port][tclass]) return COPY_RESERVED;
    if (express[port][tclass]) return COPY_EXPRESS;
    return COPY_BULK;
  endfunction

  function automatic class_mask_t [NUM_DEST-1:0] room_of(class_mask_t [NUM_DEST-1:0] reserved,
                                                         class_mask_t [NUM_DEST-1:0] express,
                                                         logic [NUM_COPY_FIFOS-1:0] room);
    class_mask_t [NUM_DEST-1:0] result;
    for (int d = 0; d < NUM_DEST; d++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        result[d][c] = room[fifo_of(reserved, express, d, c)];
      end
    end
    return result;
  endfunction

  function automatic int queue_of(int port, int tclass);
    return port * NUM_CLASSES + tclass;
  endfunction

  function automatic int port_of_channel(int channel);
    return (channel == CPU_CHANNEL) ? CPU_PORT : channel / 2;
  endfunction

  function automatic longint shifted_by(longint free_space, int shift);
    if (free_space <= 0) return 0;
    if (shift >= 0) return free_space << shift;
    return free_space >> (-shift);
  endfunction

  // The unit registers its threshold a cycle ahead, so a shift write takes
  // one more decision to apply. The larger threshold is allowed meanwhile.
  function automatic longint threshold(longint free_space);
    longint current;
    longint earlier;
    current = shifted_by(free_space, shift_model);
    if (step > shift_change_step + 4) return current;
    earlier = shifted_by(free_space, shift_before);
    return (earlier > current) ? earlier : current;
  endfunction

  function automatic longint shared_of(int total, int reserve);
    return (total > reserve) ? longint'(total) - longint'(reserve) : 64'sd0;
  endfunction

  function automatic void fail(string message);
    $display("FAIL step %0d: %s", step, message);
    $fatal(1, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Frame generation
  // ---------------------------------------------------------------------------
  function automatic int random_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 65) return $urandom_range(256, 60);
    if (pick < 92) return $urandom_range(1518, 257);
    return $urandom_range(9000, 1519);
  endfunction

  function automatic frame_c new_frame(int channel);
    frame_c frame;
    int     pick;
    frame             = new();
    frame.id          = next_frame_id++;
    frame.channel     = channel;
    frame.drop        = 1'b0;
    frame.tclass      = $urandom_range(NUM_CLASSES - 1);
    case (mode)
      MODE_DROP_MIN: begin
        frame.length    = 60;
        frame.drop      = 1'b1;
        frame.dest_mask = 1 << $urandom_range(NUM_DEST - 1);
      end
      MODE_DROP_MIX: begin
        // every sixteenth frame of a channel is long, and one frame in five
        // is kept, so segments both grow and close
        drop_mix_count[channel]++;
        frame.length    = (drop_mix_count[channel] % 16 == 0) ? 1518 : 60;
        frame.drop      = (drop_mix_count[channel] % 5 != 0);
        frame.dest_mask = 1 << ((port_of_channel(channel) + 1) % NUM_DEST);
      end
      MODE_ALTERNATE: begin
        // a long dropped frame, then kept and dropped short frames in turn,
        // so long chains hold the slots while segments keep closing
        drop_mix_count[channel]++;
        frame.drop      = (drop_mix_count[channel] % 2 == 1);
        frame.length    = (drop_mix_count[channel] % 32 == 1) ? 9000 : 60;
        frame.dest_mask = 1 << ((port_of_channel(channel) + 1) % NUM_DEST);
      end
      MODE_LAST_CELLS: begin
        // a jumbo frame to a queue, then at once a short one
        frame.length    = (last_cells_frames == 0) ? 9000 : 60;
        frame.dest_mask = 1 << 1;
        frame.tclass    = 5;
        last_cells_frames++;
      end
      MODE_LINE_MIX: begin
        frame.length    = $urandom_range(1500, 60);
        frame.dest_mask = ($urandom_range(99) < MIX_BROADCAST) ? ((1 << NUM_DEST) - 1)
                                                              : (1 << $urandom_range(NUM_PORTS - 1));
      end
      MODE_PARK: begin
        frame.dest_mask = 1 << plan_port.pop_front();
        frame.tclass    = plan_class.pop_front();
        frame.length    = plan_length.pop_front();
      end
      MODE_START_ORDER: begin
        frame.length    = ORDER_BYTES;
        frame.dest_mask = order_idle_port ? (1 << ORDER_LIMIT) : (1 << (frame.id % ORDER_LIMIT));
      end
      MODE_MULTICAST_FULL: begin
        frame.length    = $urandom_range(1518, 60);
        frame.dest_mask = (1 << 1) | (1 << 2);
        frame.tclass    = 4;
      end
      MODE_LOWER: begin
        frame.length    = $urandom_range(200, 60);
        frame.dest_mask = 1 << 3;
        frame.tclass    = 6;
      end
      MODE_REFUND: begin
        frame.length    = 60;
        frame.dest_mask = 1 << 1;
        frame.tclass    = 7;
      end
      MODE_DR2: begin
        if (channel == 0) begin
          frame.length    = 60;
          frame.dest_mask = 1 << (dr2_reserved_queue / NUM_CLASSES);
          frame.tclass    = dr2_reserved_queue % NUM_CLASSES;
        end else if (channel == 2) begin
          // metered stream, red at ten times its rate, same queue
          frame.length    = 9000;
          frame.drop      = 1'b1;
          frame.dest_mask = 1 << (dr2_reserved_queue / NUM_CLASSES);
          frame.tclass    = dr2_reserved_queue % NUM_CLASSES;
        end else begin
          frame.length    = $urandom_range(1518, 60);
          frame.dest_mask = 1 << (dr2_flood_queue / NUM_CLASSES);
          frame.tclass    = dr2_flood_queue % NUM_CLASSES;
        end
      end
      MODE_BALANCE: begin
        balance_toggle  = !balance_toggle;
        frame.length    = balance_toggle ? 96 : 160;
        frame.dest_mask = balance_toggle ? (1 << 1) : (1 << 2);
        frame.tclass    = balance_toggle ? 1 : 2;
      end
      MODE_OVERLOAD: begin
        frame.length    = (channel % 4 == 0) ? 1514 : 4000;
        frame.dest_mask = 1 << ((channel / 2 + 1) % NUM_PORTS);
        frame.tclass    = 3;
      end
      MODE_LONG: begin
        frame.length    = 4000;
        frame.dest_mask = 1 << ((channel / 2 + 1) % NUM_PORTS);
        frame.tclass    = 3;
      end
      MODE_EXHAUST: begin
        frame.length    = random_length();
        frame.drop      = 1'b1;
        frame.dest_mask = 1 << $urandom_range(NUM_DEST - 1);
      end
      MODE_TIGHT: begin
        int first;
        frame.length    = $urandom_range(224, 60);
        first           = $urandom_range(NUM_PORTS - 1);
        frame.dest_mask = (1 << first) | (1 << ((first + 1 + $urandom_range(NUM_PORTS - 2))
                                                % NUM_PORTS));
      end
      MODE_CPU: begin
        frame.length    = 4000;
        frame.dest_mask = (1 << NUM_DEST) - 1;
      end
      MODE_DR9: begin
        frame.length    = 60;
        frame.dest_mask = ($urandom_range(1) == 0) ? ((1 << NUM_PORTS) - 1)
                                                   : (1 << $urandom_range(NUM_PORTS - 1));
      end
      default: begin
        frame.length = random_length();
        pick = $urandom_range(99);
        if (pick < 60) begin
          frame.dest_mask = 1 << $urandom_range(NUM_DEST - 1);
        end else if (pick < 90) begin
          frame.dest_mask = $urandom_range((1 << NUM_DEST) - 1);
        end else begin
          frame.dest_mask = (1 << NUM_DEST) - 1;
        end
        if (frame.dest_mask == 0) begin
          frame.drop = 1'b1;
        end
        if ($urandom_range(99) < 10) begin
          frame.drop = 1'b1;
        end
      end
    endcase
    frame.ncells = cells_for(frame.length);
    for (int i = 0; i < frame.ncells; i++) begin
      frame.data.push_back(random_word());
    end
    return frame;
  endfunction

  function automatic bit channel_writes(int channel);
    case (mode)
      MODE_BALANCE: return channel == 0;
      MODE_LAST_CELLS: return (channel == 0) && (last_cells_frames < 2);
      MODE_EXHAUST: return !(last_cells_fill && channel == 0);
      MODE_LOWER:   return channel == 0;
      MODE_LONG:    return (channel % 2 == 0) && (channel / 2 < 4) && (channel < CPU_CHANNEL);
      MODE_OVERLOAD: return (channel % 2 == 0) && (channel < CPU_CHANNEL);
      MODE_PARK:    return plan_port.size() != 0;
      MODE_DR2: begin
        if (channel == 0) return (step - dr2_last_reserved_step) > 60;
        return 1'b1;
      end
      default:      return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Ingress writes
  // ---------------------------------------------------------------------------
  task automatic drive_write();
    int     candidates[$];
    int     channel;
    frame_c frame;
    fwd_bm_wr_valid = 1'b0;
    fwd_bm_wr_chan  = '0;
    fwd_bm_wr_word  = '0;
    last_write_frame = null;
    // frames already started always finish, new ones only while writes_on
    if ($urandom_range(99) >= write_percent) begin
      last_write_start = 1'b0;
      return;
    end
    // in the exhaustion case, writes go on while any cell is free, and a cell
    // freed in one cycle can be allocated from the cycle after next
    if (mode == MODE_EXHAUST
        && owner.num() + frees_this_step + frees_last_step >= NUM_CELLS - NUM_CHANNELS) begin
      last_write_start = 1'b0;
      return;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      // the two frames of the last cells case run back to back on channel 0
      if (mode == MODE_LAST_CELLS && writes_on && c != 0) continue;
      if (active[c] != null) begin
        candidates.push_back(c);
      end else if (writes_on && channel_writes(c)
                   && (!last_write_start || mode == MODE_LAST_CELLS)) begin
        candidates.push_back(c);
      end
    end
    if (candidates.size() == 0) begin
      last_write_start = 1'b0;
      return;
    end
    channel = candidates[$urandom_range(candidates.size() - 1)];
    if (active[channel] == null) begin
      active[channel] = new_frame(channel);
      if (mode == MODE_DR2 && channel == 0) begin
        dr2_last_reserved_step = step;
        dr2_reserved_sent++;
      end
    end
    frame = active[channel];
    fwd_bm_wr_valid      = 1'b1;
    fwd_bm_wr_chan       = chan_t'(channel);
    fwd_bm_wr_word.start = (frame.written == 0);
    fwd_bm_wr_word.last  = (frame.written == frame.ncells - 1);
    fwd_bm_wr_word.bytes = word_bytes_t'((frame.written == frame.ncells - 1)
                           ? frame.length - WORD_BYTES * (frame.ncells - 1) : WORD_BYTES);
    fwd_bm_wr_word.error = RX_OK;
    fwd_bm_wr_word.data  = frame.data[frame.written];
    last_write_start     = (frame.written == 0);
    last_write_frame     = frame;
    // with no cell freed, a write is cut once every cell is taken, and so
    // is the rest of its frame
    frame.expect_cut.push_back((mode == MODE_LAST_CELLS || mode == MODE_MULTICAST_FULL)
                               && (owner.num() >= NUM_CELLS - NUM_CHANNELS
                                   || (frame.written > 0 && frame.expect_cut[$])));
    frame.written++;
    words_written++;
    if (frame.written == frame.ncells) begin
      active[channel] = null;
    end
  endtask

  // The cell of the previous write, one cycle after it
  task automatic capture_cell(frame_c frame);
    int cell_index;
    bit expect_cut;
    cell_index = int'(bm_fwd_wr_cell);
    expect_cut = frame.expect_cut[frame.captured];
    if (frame.captured == 0) frame.head = cell_index;
    frame.captured++;
    if (bm_fwd_wr_cut != expect_cut) begin
      fail($sformatf("frame %0d (channel %0d, %0d bytes, mode %s) word %0d cut %0d, expected %0d",
                     frame.id, frame.channel, frame.length, mode.name(), frame.captured - 1,
                     bm_fwd_wr_cut, expect_cut));
    end
    // a cut word takes no cell, and the frame is dropped at its record
    if (bm_fwd_wr_cut) begin
      if (!frame.cut) cut_frames++;
      cut_words++;
      frame.cut  = 1'b1;
      frame.drop = 1'b1;
      if (frame.captured == frame.ncells) ready_records.push_back(frame);
      return;
    end
    if (owner.exists(cell_index)) begin
      fail($sformatf("cell %0h written while it belongs to frame %0d", cell_index, owner[cell_index].id));
    end
    owner[cell_index] = frame;
    frame.cells.push_back(cell_index);
    if (frame.captured == frame.ncells) begin
      ready_records.push_back(frame);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------
  task automatic drive_record();
    frame_c frame;
    psfp_bm_rec_valid = 1'b0;
    psfp_bm_rec       = '0;
    if (ready_records.size() == 0) return;
    // the refund case sends its records in pairs on consecutive cycles
    if (mode == MODE_REFUND) begin
      if (!pair_second && ready_records.size() < 2) return;
      pair_second = !pair_second;
    end else if ((record_burst > 0) && (ready_records.size() < record_burst) && writes_on) return;
    if ((record_burst == 0) && ($urandom_range(99) < 30)) return;
    // held records follow at the pace their frames were written, as
    // completion does
    if (mode == MODE_EXHAUST && step < next_record_step) return;
    // no cell is freed while the last cells case still writes, so that
    // every cut can be predicted
    if ((mode == MODE_LAST_CELLS || mode == MODE_MULTICAST_FULL)
        && (!writes_idle() || last_write_frame != null)) return;
    frame = ready_records.pop_front();
    next_record_step = step + frame.cells.size();
    frame.recorded = 1'b1;
    psfp_bm_rec_valid                = 1'b1;
    psfp_bm_rec.channel              = chan_t'(frame.channel);
    psfp_bm_rec.ingress_port         = port_t'(port_of_channel(frame.channel));
    psfp_bm_rec.head                 = cell_addr_t'(frame.head);
    psfp_bm_rec.length               = frame_len_t'(frame.length);
    psfp_bm_rec.cells                = cell_count_t'(frame.cells.size());
    psfp_bm_rec.timestamp            = timestamp_t'({$urandom, $urandom, $urandom});
    psfp_bm_rec.drop                 = frame.drop;
    psfp_bm_rec.lookup.dest_mask     = frame.cut ? '0 : port_mask_t'(frame.dest_mask);
    psfp_bm_rec.lookup.tclass        = tclass_t'(frame.tclass);
    psfp_bm_rec.lookup.vid           = 12'($urandom);
    psfp_bm_rec.lookup.drop_reason   = frame.cut ? DROP_QUEUE_FULL
                                     : frame.drop ? DROP_FILTER : DROP_NONE;
    psfp_bm_rec.ts_tag               = 8'($urandom);
    record_pipe.push_back(frame);
    record_pipe_step.push_back(step + 2);
  endtask

  // Admission outcome of the record issued two cycles earlier
  task automatic check_admission();
    frame_c frame;
    int     admit;
    int     refused;
    longint shared_sum;
    longint desc_shared_sum;
    longint free_up;
    longint desc_free_up;
    class_mask_t [NUM_DEST-1:0] room;
    bit     refunded;
    bit     pair_first;
    if (record_pipe.size() == 0 || record_pipe_step[0] != step) begin
      if (bm_frer_frame_valid || bm_mgmt_drop_stat.valid) begin
        fail("admission output with no record");
      end
      return;
    end
    frame = record_pipe.pop_front();
    void'(record_pipe_step.pop_front());
    pair_first      = (last_check_step != step - 1);
    last_check_step = step;
    room  = room_history[(step - 1) % 8];
    admit = bm_frer_frame_valid ? int'(bm_frer_frame.admit_mask) : 0;
    if (bm_frer_frame_valid) begin
      if (bm_frer_frame.head != cell_addr_t'(frame.cells[0])
          || bm_frer_frame.length != frame_len_t'(frame.length)
          || bm_frer_frame.channel != chan_t'(frame.channel)
          || bm_frer_frame.cells != cell_count_t'(frame.ncells)
          || bm_frer_frame.lookup.dest_mask != port_mask_t'(frame.dest_mask)) begin
        fail($sformatf("frame %0d record changed through admission", frame.id));
      end
      if (admit == 0) fail("frame passed with an empty admit mask");
    end
    // FRER eliminates the frame in the cycle it leaves admission
    refunded = 1'b0;
    if (mode == MODE_REFUND) begin
      // the first frame of each pair is the duplicate
      if (bm_frer_frame_valid && pair_first) begin
        refunded             = 1'b1;
        frer_bm_refund_valid = 1'b1;
        frer_bm_refund       = bm_frer_frame;
        refunds++;
      end
    end else if (bm_frer_frame_valid && (refund_percent > 0)
                 && ($urandom_range(99) < refund_percent)) begin
      refunded             = 1'b1;
      frer_bm_refund_valid = 1'b1;
      frer_bm_refund       = bm_frer_frame;
      refunds++;
    end
    if (frame.close_hold && admit != 0) begin
      fail($sformatf("frame %0d admitted while the closed FIFO had one entry left", frame.id));
    end
    if ((admit & ~frame.dest_mask) != 0) fail("copy admitted outside the destination mask");
    if (frame.drop && admit != 0) fail("dropped frame admitted");
    refused = frame.drop ? 0 : (frame.dest_mask & ~admit);
    // the statistic is checked here as it stood before the refund, and at
    // the clock edge for its removal
    if (bm_mgmt_drop_stat.valid != (refused != 0)
        || (refused != 0 && (int'(bm_mgmt_drop_stat.drop_mask) != refused
                             || bm_mgmt_drop_stat.bytes != frame_len_t'(frame.length)
                             || bm_mgmt_drop_stat.tclass != tclass_t'(frame.tclass)))) begin
      fail($sformatf("frame %0d drop statistic wrong", frame.id));
    end

    // pool use seen early, so every bound below is an upper bound
    shared_sum      = 0;
    desc_shared_sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      shared_sum      += shared_of(early_total[q], cell_reserve_model[q]);
      desc_shared_sum += shared_of(early_desc[q], desc_reserve_model[q]);
    end
    free_up      = longint'(pool_model) - shared_sum - release_lower() - ALLOC_MARGIN;
    desc_free_up = longint'(dpool_model) - desc_shared_sum;

    for (int d = 0; d < NUM_DEST; d++) begin
      int  q;
      bit  admitted;
      bit  fits;
      if (((frame.dest_mask >> d) & 1) == 0 || frame.drop) continue;
      q        = queue_of(d, frame.tclass);
      admitted = ((admit >> d) & 1) != 0;
      fits     = (late_total[q] + frame.ncells <= cell_reserve_model[q])
              && (late_desc[q] + 1 <= desc_reserve_model[q]);
      checks++;
      if (bm_frer_frame_valid
          && ((bm_frer_frame.reserved_mask[d] != (admitted && fifo_of(reserved_history[(step - 1) % 8],
                  express_history[(step - 1) % 8], d, frame.tclass) == COPY_RESERVED))
              || (bm_frer_frame.express_mask[d] != (admitted && fifo_of(reserved_history[(step - 1) % 8],
                  express_history[(step - 1) % 8], d, frame.tclass) == COPY_EXPRESS)))) begin
        fail($sformatf("frame %0d copy to port %0d placed in the wrong frame FIFO", frame.id, d));
      end
      if (!room[d][frame.tclass]) begin
        if (admitted) fail("copy admitted while it had no room");
        continue;
      end
      if (fits && !admitted && !frame.close_hold) begin
        fail($sformatf("frame %0d copy to queue %0d refused within its reservation", frame.id, q));
      end
      if (admitted && (early_total[q] + frame.ncells > cell_reserve_model[q])) begin
        if (!(shared_of(early_total[q], cell_reserve_model[q]) < threshold(free_up))
            || (longint'(frame.ncells) * longint'(popcount(frame.dest_mask)) > free_up)) begin
          fail($sformatf("frame %0d copy to queue %0d admitted over the threshold", frame.id, q));
        end
      end
      if (admitted && (early_desc[q] + 1 > desc_reserve_model[q])) begin
        if (!(shared_of(early_desc[q], desc_reserve_model[q]) < threshold(desc_free_up))
            || (longint'(popcount(frame.dest_mask)) > desc_free_up)) begin
          fail($sformatf("frame %0d copy to queue %0d admitted over the descriptor threshold",
                         frame.id, q));
        end
      end
      // a copy that fits only because the frame before was refunded in
      // this cycle shows the refund forward
      if (admitted && (last_refund_step == step - 1) && (last_refund_tclass == frame.tclass)
          && (((last_refund_mask >> d) & 1) != 0)
          && (late_total[q] + frame.ncells + last_refund_cells > cell_reserve_model[q])) begin
        refund_forwards++;
      end
      if (admitted && !refunded) begin
        copy_c copy;
        early_total[q] += frame.ncells;
        late_total[q]  += frame.ncells;
        early_desc[q]  += 1;
        late_desc[q]   += 1;
        copy           = new();
        copy.frame     = frame;
        copy.port      = d;
        copy.queue     = q;
        copy.multicast = popcount(admit) > 1;
        queue_copies[q].push_back(copy);
      end
    end
    if (mode == MODE_DR2 && frame.channel == 0) begin
      dr2_reserved_admitted += (admit != 0);
      if (admit == 0) begin
        $display("reserved frame %0d refused: drop %0d dest %0h room %b late %0d desc %0d",
                 frame.id, frame.drop, frame.dest_mask, room,
                 late_total[dr2_reserved_queue], late_desc[dr2_reserved_queue]);
      end
    end
    if (!frame.drop && admit != frame.dest_mask) frames_refused++;
    if (admit == 0 || refunded) hand_to_release(frame.cells.size(), DROP_STEPS);
    // a released frame joins its channel's segment, a kept one closes it
    if (admit == 0 || refunded) begin
      if (frame.cells.size() != 0) segment_model[frame.channel] = 1'b1;
    end else begin
      if (segment_model[frame.channel]) closed_model++;
      segment_model[frame.channel] = 1'b0;
    end
    if (refunded) begin
      last_refund_step   = step;
      last_refund_cells  = frame.ncells;
      last_refund_tclass = frame.tclass;
      last_refund_mask   = admit;
      admit              = 0;
    end
    frame.admit_mask  = admit;
    frame.copies_left = popcount(admit);
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler model
  // ---------------------------------------------------------------------------
  task automatic drive_job();
    int    start;
    qm_bm_job_valid = 1'b0;
    qm_bm_job       = '0;
    if (!sched_on || ($urandom_range(99) >= job_percent)) return;
    start = $urandom_range(NUM_CHANNELS - 1);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      int channel;
      int port;
      int class_start;
      channel = (start + k) % NUM_CHANNELS;
      if (outstanding[channel] >= 2) continue;
      if (job_channel == -2 || (job_channel >= 0 && channel != job_channel)) continue;
      if (job_block[channel]) continue;
      if ((mode == MODE_LONG || mode == MODE_OVERLOAD) && (channel % 2 == 1)
          && channel != job_channel) continue;
      port        = port_of_channel(channel);
      class_start = $urandom_range(NUM_CLASSES - 1);
      for (int j = 0; j < NUM_CLASSES; j++) begin
        int    q;
        copy_c copy;
        q = queue_of(port, (class_start + j) % NUM_CLASSES);
        if (closed[q] || queue_copies[q].size() == 0) continue;
        copy         = queue_copies[q].pop_front();
        copy.channel = channel;
        copy.discard = $urandom_range(99) < discard_percent;
        copy.edit    = edit_t'({$urandom, $urandom});
        copy.out_words = edited_words(copy.frame.length, copy.edit);
        copy.delta     = edit_delta(copy.edit);
        if ((mode == MODE_OVERLOAD || line_mode()) && !copy.discard) begin
          line_frames[channel].push_back(copy.out_words);
        end
        channel_jobs[channel].push_back(copy);
        outstanding[channel]++;
        qm_bm_job_valid                  = 1'b1;
        qm_bm_job.channel                = chan_t'(channel);
        qm_bm_job.discard                = copy.discard;
        qm_bm_job.desc.head              = cell_addr_t'(copy.frame.cells[0]);
        qm_bm_job.desc.length            = frame_len_t'(copy.frame.length);
        qm_bm_job.desc.tclass            = tclass_t'(copy.frame.tclass);
        qm_bm_job.desc.multicast         = copy.multicast;
        qm_bm_job.desc.ingress_port      = port_t'(port_of_channel(copy.frame.channel));
        qm_bm_job.desc.trap_reason       = trap_reason_t'($urandom_range(3));
        qm_bm_job.desc.edit              = copy.edit;
        // the descriptor goes back when the job reaches the reader
        early_desc[q]--;
        late_step.push_back(step + LATE_STEPS);
        late_queue.push_back(q);
        late_cells.push_back(0);
        late_descs.push_back(1);
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reader output, job completion and frees
  // ---------------------------------------------------------------------------
  function automatic copy_c word_target(int channel);
    foreach (channel_jobs[channel][i]) begin
      copy_c copy;
      copy = channel_jobs[channel][i];
      if (!copy.discard && copy.words_seen < copy.frame.ncells) return copy;
    end
    return null;
  endfunction

  task automatic schedule_tx(int at_step, int channel);
    if (tx_schedule.exists(at_step)) begin
      fail($sformatf("editor bus taken twice at step %0d (no idle cycle kept for a tail word)",
                     at_step));
    end
    tx_schedule[at_step] = channel;
  endtask

  task automatic check_word();
    copy_c copy;
    int    channel;
    int    index;
    int    expect_bytes;
    if (!bm_edit_valid) return;
    channel = int'(bm_edit_word.channel);
    copy    = word_target(channel);
    if (copy == null) fail($sformatf("word on channel %0d with no job", channel));
    index        = copy.words_seen;
    expect_bytes = (index == copy.frame.ncells - 1)
                 ? copy.frame.length - WORD_BYTES * index : WORD_BYTES;
    if (bm_edit_word.data != copy.frame.data[index]) begin
      fail($sformatf("frame %0d word %0d on channel %0d: data mismatch", copy.frame.id, index,
                     channel));
    end
    if (bm_edit_word.start != (index == 0) || bm_edit_word.last != (index == copy.frame.ncells - 1)
        || int'(bm_edit_word.bytes) != expect_bytes) begin
      fail($sformatf("frame %0d word %0d framing wrong", copy.frame.id, index));
    end
    if (index == 0) begin
      if (bm_edit_word.desc.head != cell_addr_t'(copy.frame.cells[0])
          || bm_edit_word.desc.length != frame_len_t'(copy.frame.length)
          || bm_edit_word.desc.edit != copy.edit) begin
        fail($sformatf("frame %0d descriptor wrong on its start word", copy.frame.id));
      end
    end
    copy.words_seen++;
    words_read++;
    // editor: one word out per word in. A frame that loses bytes runs one
    // word behind, so its first word writes nothing and, if it keeps its word
    // count, a tail word follows the last. A frame that gains a word writes
    // it in the cycle after the last.
    if (copy.delta >= 0 || index > 0) schedule_tx(step + EDIT_LATENCY, channel);
    if (index == copy.frame.ncells - 1) begin
      if ((copy.delta > 0 && copy.out_words > copy.frame.ncells)
          || (copy.delta < 0 && copy.out_words == copy.frame.ncells)) begin
        schedule_tx(step + EDIT_LATENCY + 1, channel);
      end
    end
  endtask

  // Gap between CPU words while a CPU job waits in the reader
  task automatic watch_cpu();
    if (!cpu_watch) return;
    if (bm_edit_valid && int'(bm_edit_word.channel) == CPU_CHANNEL) begin
      cpu_words++;
      cpu_gap = 0;
    end else if (word_target(CPU_CHANNEL) != null) begin
      cpu_gap++;
      if (cpu_gap > cpu_gap_max) cpu_gap_max = cpu_gap;
      if (cpu_gap > CPU_GAP_BOUND) begin
        fail($sformatf("CPU channel without a word for %0d cycles under port load", cpu_gap));
      end
    end else begin
      cpu_gap = 0;
    end
    if (bm_edit_valid && int'(bm_edit_word.channel) != CPU_CHANNEL) port_words++;
  endtask

  // Words per channel, and cycles in which the channel held a job
  task automatic watch_turns();
    if (!turn_watch) return;
    turn_steps++;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (u_dut.u_reader.job_valid[c]) turn_held[c]++;
    end
    if (bm_edit_valid) turn_words[int'(bm_edit_word.channel)]++;
  endtask

  task automatic check_done();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      copy_c copy;
      if (!bm_sch_job_done[c]) continue;
      if (channel_jobs[c].size() == 0) fail($sformatf("job done on idle channel %0d", c));
      copy = channel_jobs[c].pop_front();
      if (!copy.discard && copy.words_seen != copy.frame.ncells) begin
        fail($sformatf("job done on channel %0d before its last word", c));
      end
      if (copy.discard && copy.words_seen != 0) fail("discard job produced words");
      outstanding[c]--;
      if ((copy.multicast && copy.frame.copies_left == 1) || (copy.discard && !copy.multicast)) begin
        hand_to_release(copy.frame.ncells, DECIDE_STEPS);
      end
      early_total[copy.queue] -= copy.frame.ncells;
      late_step.push_back(step + LATE_STEPS);
      late_queue.push_back(copy.queue);
      late_cells.push_back(copy.frame.ncells);
      late_descs.push_back(0);
      copy.frame.copies_left--;
    end
  endtask

  // A dropped frame is counted from its release, a departed copy from the
  // return of its queue charge
  function automatic void hand_to_release(int cells, int delay);
    handed_step.push_back(step + delay);
    handed_cells.push_back(cells);
  endfunction

  // Lower bound of the cells the unit counts as awaiting release
  function automatic longint release_lower();
    return (handed_old > released_total) ? handed_old - released_total : 64'sd0;
  endfunction

  task automatic apply_late();
    for (int i = handed_step.size() - 1; i >= 0; i--) begin
      if (handed_step[i] <= step) begin
        handed_old += handed_cells[i];
        handed_step.delete(i);
        handed_cells.delete(i);
      end
    end
    while (late_step.size() > 0 && late_step[0] <= step) begin
      int q;
      void'(late_step.pop_front());
      q = late_queue.pop_front();
      late_total[q] -= late_cells.pop_front();
      late_desc[q]  -= late_descs.pop_front();
    end
  endtask

  // A cell may leave only when no copy will still read it
  task automatic check_free(cell_addr_t cell_addr, bit from_reader);
    int     cell_index;
    frame_c frame;
    int     position;
    cell_index = int'(cell_addr);
    if (!owner.exists(cell_index)) fail($sformatf("cell %0h freed but not written", cell_index));
    frame = owner[cell_index];
    owner.delete(cell_index);
    position = -1;
    foreach (frame.cells[i]) begin
      if (frame.cells[i] == cell_index) position = i;
    end
    if (!frame.recorded) fail($sformatf("cell of frame %0d freed before its record", frame.id));
    if (from_reader) begin
      copy_c copy;
      copy = word_target(int'(bm_edit_word.channel));
      if (!bm_edit_valid || copy == null || copy.frame != frame || copy.multicast || copy.words_seen != position) begin
        fail($sformatf("reader freed cell %0h of frame %0d out of turn", cell_index, frame.id));
      end
    end else if (frame.admit_mask != 0 && frame.copies_left != 0) begin
      fail($sformatf("cell %0h of frame %0d released with copies left", cell_index, frame.id));
    end
    release_pushes += !from_reader;
    released_total += !from_reader;
    frees_this_step++;
  endtask

  // ---------------------------------------------------------------------------
  // Transmit FIFOs
  // ---------------------------------------------------------------------------
  function automatic int tx_depth(int channel);
    return (channel == CPU_CHANNEL) ? CPU_TX_FIFO_DEPTH : PORT_TX_FIFO_DEPTH;
  endfunction

  task automatic drive_tx();
    int channel;
    int written [NUM_CHANNELS];
    edit_bm_tx_write = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) written[c] = 0;
    if (tx_schedule.exists(step)) begin
      channel = tx_schedule[step];
      tx_schedule.delete(step);
      edit_bm_tx_write[channel] = 1'b1;
      occupancy[channel]++;
      written[channel] = 1;
      if (occupancy[channel] > tx_depth(channel)) fail($sformatf("transmit FIFO %0d overflow", channel));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drained_recent[c][1] = drained_recent[c][0];
      drained_recent[c][0] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (mode == MODE_OVERLOAD && c < CPU_CHANNEL) begin
        if (c % 2 == 0) drive_line(c);
      end else if (line_mode() && c < CPU_CHANNEL) begin
        if (c % 2 == 0) drive_port_line(c / 2);
      end else if (occupancy[c] > 0 && $urandom_range(99) < drain_percent[c]) begin
        occupancy[c]--;
        drained_recent[c][0] = 1;
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      // the room counts a write one cycle after the reader has seen it
      // reported, and a drain two cycles late
      tx_free[c] = 6'(tx_depth(c) - occupancy[c] + written[c] + tx_write_before[c]
                      - drained_recent[c][0] - drained_recent[c][1]);
      tx_write_before[c] = written[c];
    end
    // The port's report is busy while a preemptable frame is on the line or
    // preempted. Where the bench has no such frames, every preemptable
    // channel that drains is taken as busy.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (line_mode()) begin
        pmac_busy[p] = (line_sending[p] && line_channel[p] == 2 * p + 1) || (line_held[p] > 0);
      end else begin
        pmac_busy[p] = 1'b1;
      end
    end

    // No merge queue here, so the reserve is low while a frame is open,
    // except in the park cases, whose victims need five words in hand.
    for (int p = 0; p < NUM_PORTS; p++) begin
      pmac_reserve[p] = !pmac_busy[p] || (mode == MODE_PARK && occupancy[2*p+1] >= 5);
    end

    // The MAC sees the stop STOP_SYNC cycles late and reports stopped once
    // its line sends no frame, STOPPED_SYNC cycles later. Without a port
    // line the stop takes effect at once.
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit stopped_now;
      stopped_now       = stop_seen(p) && !(line_mode() && line_sending[p]);
      stopped_pipe[p]   = {stopped_pipe[p][STOPPED_SYNC-2:0], stopped_now};
      stop_pipe[p]      = {stop_pipe[p][STOP_SYNC-2:0], bm_mac_stop[p]};
      mac_bm_stopped[p] = stopped_pipe[p][STOPPED_SYNC-1];
    end
  endtask

  function automatic bit stop_seen(int port);
    return stop_pipe[port][STOP_SYNC-1];
  endfunction

  function automatic bit line_mode();
    return mode == MODE_LINE_MIX || mode == MODE_START_ORDER || mode == MODE_PARK;
  endfunction

  // A port line starts a frame when its first START_WORDS words, or all of
  // them, are in the FIFO, and then takes a word every LINE_PERIOD cycles. A
  // word that is due and not there is an underrun.
  task automatic drive_line(int channel);
    int port;
    port = channel / 2;
    if (!line_sending[port]) begin
      if (line_frames[channel].size() == 0 || step < line_next[port]) return;
      if (occupancy[channel] < START_WORDS && occupancy[channel] < line_frames[channel][0]) return;
      line_sending[port] = 1'b1;
      line_left[port]    = line_frames[channel].pop_front();
      line_next[port]    = step;
      line_started[port]++;
    end
    if (step < line_next[port]) return;
    if (occupancy[channel] == 0) begin
      fail($sformatf("port %0d underrun with %0d words of its frame left", port,
                     line_left[port]));
    end
    occupancy[channel]--;
    drained_recent[channel][0] = 1;
    line_words++;
    line_left[port]--;
    line_next[port] = step + LINE_PERIOD;
    if (line_left[port] == 0) line_sending[port] = 1'b0;
  endtask

  // A port line of the line mix case sends the frames of both its channels,
  // a word every MIX_PERIOD cycles and a gap of one period between frames. A
  // channel's frame starts under the same rule as in the overload case.
  // Without preemption the channels take turns when both are ready. With
  // preemption the express channel goes first, and a ready express frame cuts
  // in on a preemptable frame that has sent and still holds two words, which
  // resumes after it. A word that is due and not there is an underrun.
  function automatic bit line_ready(int channel);
    if (line_frames[channel].size() == 0) return 1'b0;
    return occupancy[channel] >= START_WORDS || occupancy[channel] >= line_frames[channel][0];
  endfunction

  task automatic line_start(int port, int channel);
    line_sending[port] = 1'b1;
    line_channel[port] = channel;
    line_left[port]    = line_frames[channel].pop_front();
    line_sent[port]    = 0;
    line_started[port]++;
  endtask

  task automatic drive_port_line(int port);
    int express;
    int pmac;
    int channel;
    bit start_off;
    bit pmac_off;
    bit express_go;
    express    = 2 * port;
    pmac       = 2 * port + 1;
    start_off  = stop_seen(port) || !mac_bm_tx_enable[port];
    pmac_off   = start_off || sch_bm_hold[port];
    express_go = !start_off && line_ready(express);
    if (step < line_next[port]) return;

    // preemption, and the cut that a stop or a hold asks for
    if (line_sending[port] && line_channel[port] == pmac && line_sent[port] >= 2
        && line_left[port] >= 2
        && ((mix_preempt && express_go) || stop_seen(port) || sch_bm_hold[port])) begin
      line_held[port]    = line_left[port];
      line_sending[port] = 1'b0;
      line_cuts++;
    end

    // next frame, and a resume with START_WORDS in hand or the rest
    if (!line_sending[port]) begin
      if (line_held[port] > 0 && !express_go && !pmac_off
          && (occupancy[pmac] >= START_WORDS || occupancy[pmac] >= line_held[port])) begin
        line_sending[port] = 1'b1;
        line_channel[port] = pmac;
        line_left[port]    = line_held[port];
        line_sent[port]    = 2;
        line_held[port]    = 0;
      end else if (express_go && (mix_preempt || line_channel[port] != express
                                  || !line_ready(pmac) || pmac_off)) begin
        line_start(port, express);
      end else if (line_held[port] == 0 && !pmac_off && line_ready(pmac)) begin
        line_start(port, pmac);
      end else begin
        return;
      end
    end

    channel = line_channel[port];
    if (occupancy[channel] == 0) begin
      fail($sformatf("line mix: channel %0d ran empty with %0d words of its frame left",
                     channel, line_left[port]));
    end
    occupancy[channel]--;
    drained_recent[channel][0] = 1;
    line_words++;
    line_sent[port]++;
    line_left[port]--;
    line_next[port] = step + MIX_PERIOD;
    if (line_left[port] == 0) begin
      line_sending[port] = 1'b0;
      line_next[port]    = step + MIX_PERIOD;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Closed FIFO model
  // ---------------------------------------------------------------------------
  // The pushes come from the model's own segments. Segment loads and FIFO
  // pops are timed by the engine's slots, so they are taken from the unit.
  task automatic predict_close_hold();
    frame_c deciding;
    frame_c decided;
    if (closed_model != int'(u_dut.u_release.closed_fifo_level)) begin
      fail($sformatf("closed FIFO holds %0d segments, model %0d",
                     u_dut.u_release.closed_fifo_level, closed_model));
    end
    if (closed_model > closed_model_max) closed_model_max = closed_model;
    if (closed_model > CLOSED_DEPTH) fail("closed FIFO model past its depth");
    deciding = null;
    decided  = null;
    foreach (record_pipe[i]) begin
      if (record_pipe_step[i] == step + 1) deciding = record_pipe[i];
      if (record_pipe_step[i] == step) decided = record_pipe[i];
    end
    if (deciding == null) return;
    deciding.close_hold = (closed_model >= CLOSED_DEPTH - 1)
                       && (segment_model[deciding.channel]
                           || (decided != null && decided.channel == deciding.channel));
    close_holds += deciding.close_hold;
  endtask

  task automatic watch_release_loads();
    if (u_dut.u_release.load_segment) segment_model[int'(u_dut.u_release.seg_pick)] = 1'b0;
    if (u_dut.u_release.closed_fifo_pop) closed_model--;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the model, between clock edges
  // ---------------------------------------------------------------------------
  bit traffic_on;

  initial forever begin
    @(negedge clk);
    if (rst_n && traffic_on) begin
      step++;
      if (step > WATCHDOG) fail("cycle watchdog expired");
      apply_late();
      frees_last_step = frees_this_step;
      frees_this_step = 0;
      if (last_write_frame != null) capture_cell(last_write_frame);
      predict_close_hold();
      check_admission();
      watch_release_loads();
      // a sole copy frees its cell in the cycle its word reaches the editor
      if (u_dut.rd_stack_push) check_free(u_dut.rd_stack_cell, 1'b1);
      check_word();
      watch_cpu();
      watch_turns();
      check_done();
      // a count set and a decrement on one reference count bank
      if (u_dut.u_refcount.adm_ref_valid && u_dut.u_refcount.op_valid
          && u_dut.u_refcount.op_head.multicast
          && u_dut.u_refcount.adm_ref_head.bank == u_dut.u_refcount.op_head.head.bank) begin
        count_set_meets++;
      end
      if (u_dut.rel_stack_push[0]) check_free(u_dut.rel_stack_cell0, 1'b0);
      if (u_dut.rel_stack_push[1]) check_free(u_dut.rel_stack_cell1, 1'b0);
      if (int'(u_dut.rel_adm_pending) > max_release_pending) begin
        max_release_pending = int'(u_dut.rel_adm_pending);
      end
      drive_write();
      drive_record();
      drive_job();
      drive_tx();
      qm_bm_reserved_map        = reserved_map;
      qm_bm_express_map         = express_map;
      qm_bm_fifo_room           = fifo_room;
      room_history[step % 8]    = room_of(reserved_map, express_map, fifo_room);
      reserved_history[step % 8] = reserved_map;
      express_history[step % 8]  = express_map;
    end
  end

  // A refunded frame reports no refused copy. The refund lasts one cycle,
  // so it is cleared after the edge, before the model reads the outputs.
  always @(posedge clk) begin
    if (rst_n && frer_bm_refund_valid && bm_mgmt_drop_stat.valid) begin
      fail("refused copies of a refunded frame reported");
    end
    frer_bm_refund_valid <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_access(input bit write, input int addr, input int wdata,
                            output int rdata, output bit error);
    int wait_cycles;
    @(negedge clk);
    mgmt_bm_req.valid = 1'b1;
    mgmt_bm_req.write = write;
    mgmt_bm_req.addr  = REG_AW'(addr);
    mgmt_bm_req.wdata = wdata;
    wait_cycles = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 16) fail("register bus answer timed out");
    end while (!bm_mgmt_rsp.ready);
    rdata = int'(bm_mgmt_rsp.rdata);
    error = bm_mgmt_rsp.error;
    mgmt_bm_req = '0;
  endtask

  task automatic reg_write(int addr, int wdata);
    int rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("write to %0h answered error", addr));
  endtask

  task automatic reg_read(int addr, output int rdata);
    bit error;
    reg_access(1'b0, addr, 0, rdata, error);
    if (error) fail($sformatf("read of %0h answered error", addr));
  endtask

  task automatic expect_reg(int addr, int value, string name);
    int rdata;
    reg_read(addr, rdata);
    if (rdata != value) fail($sformatf("%s reads %0d, expected %0d", name, rdata, value));
  endtask

  task automatic set_reservation(int q, int cells, int descs);
    reg_write(ADDR_QUEUE_INDEX, q);
    reg_write(ADDR_QUEUE_CELL_RES, cells);
    reg_write(ADDR_QUEUE_DESC_RES, descs);
    pool_model  += cell_reserve_model[q] - cells;
    dpool_model += desc_reserve_model[q] - descs;
    cell_reserve_model[q] = cells;
    desc_reserve_model[q] = descs;
  endtask

  task automatic set_shift(int shift);
    reg_write(ADDR_THRESHOLD_SHIFT, shift & 'hf);
    shift_before      = shift_model;
    shift_change_step = step;
    shift_model       = shift;
  endtask

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------
  task automatic run_steps(int count);
    int target;
    target = step + count;
    while (step < target) @(negedge clk);
  endtask

  function automatic bit all_idle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c] != null || channel_jobs[c].size() != 0 || occupancy[c] != 0) return 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (queue_copies[q].size() != 0) return 0;
    end
    return ready_records.size() == 0 && record_pipe.size() == 0 && late_step.size() == 0
        && tx_schedule.num() == 0 && u_dut.rel_adm_pending == '0 && !u_dut.rd_ref_valid
        && !u_dut.ref_adm_uncharge_valid && !u_dut.u_refcount.op_valid_s1
        && !u_dut.u_refcount.op_valid && !u_dut.u_refcount.dec_valid_s1
        && u_dut.u_refcount.deciding_q == '0;
  endfunction

  // Stop writing, open every queue and wait until everything has left
  task automatic drain(string phase);
    int limit;
    writes_on = 1'b0;
    write_percent = 100;
    sched_on  = 1'b1;
    job_percent = 100;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = 100;
    for (int c = 0; c < NUM_CHANNELS; c++) job_block[c] = 1'b0;
    fifo_room = '1;
    limit = step + 400_000;
    while (!all_idle()) begin
      @(negedge clk);
      if (step > limit) fail($sformatf("%s: traffic did not drain", phase));
    end
    run_steps(8);
  endtask

  // Every counter back at its reset value and every cell back on a stack
  task automatic check_quiet(string phase);
    int free_sum;
    int rdata;
    if (owner.num() != 0) fail($sformatf("%s: %0d cells never freed", phase, owner.num()));
    if (handed_step.size() != 0 || handed_old != released_total) begin
      fail($sformatf("%s: %0d cells handed to release, %0d released", phase, handed_old,
                     released_total));
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (early_total[q] != 0 || late_total[q] != 0 || early_desc[q] != 0 || late_desc[q] != 0)
        fail($sformatf("%s: model queue %0d not empty", phase, q));
    end
    expect_reg(ADDR_STATUS, 1, "STATUS");
    expect_reg(ADDR_SHARED_USED, 0, "SHARED_USED");
    expect_reg(ADDR_DESC_SHARED_USED, 0, "DESC_SHARED_USED");
    expect_reg(ADDR_RELEASE_PENDING, 0, "RELEASE_PENDING");
    expect_reg(ADDR_SHARED_POOL, pool_model, "SHARED_POOL");
    expect_reg(ADDR_DESC_POOL, dpool_model, "DESC_POOL");
    free_sum = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      reg_read(ADDR_BANK_FREE + 4 * b, rdata);
      free_sum += rdata;
    end
    if (free_sum != NUM_CELLS - NUM_CHANNELS) begin
      fail($sformatf("%s: %0d free cells, expected %0d", phase, free_sum,
                     NUM_CELLS - NUM_CHANNELS));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_reg(ADDR_INFLIGHT + 4 * c, 0, "CHANNEL_INFLIGHT");
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      reg_write(ADDR_QUEUE_INDEX, q);
      expect_reg(ADDR_QUEUE_CELL_RUSED, 0, "QUEUE_CELL_RESERVED_USED");
      expect_reg(ADDR_QUEUE_CELL_SUSED, 0, "QUEUE_CELL_SHARED_USED");
      expect_reg(ADDR_QUEUE_DESC_RUSED, 0, "QUEUE_DESC_RESERVED_USED");
      expect_reg(ADDR_QUEUE_DESC_SUSED, 0, "QUEUE_DESC_SHARED_USED");
    end
    $display("%s: quiet, %0d free cells, %0d words written, %0d read, %0d admission checks",
             phase, free_sum, words_written, words_read, checks);
  endtask

  // Writes stay off until the phase has written its registers
  function automatic void default_controls();
    writes_on       = 1'b0;
    write_percent   = 100;
    sched_on        = 1'b1;
    job_percent     = 70;
    discard_percent = 5;
    record_burst    = 0;
    refund_percent  = 0;
    job_channel     = -1;
    fifo_room       = '1;
    // a third of the channels drain slowly, so their FIFOs run full
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drain_percent[c] = (c % 3 == 1) ? $urandom_range(10, 2) : $urandom_range(100, 20);
    end
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) job_block[c] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int init_count;
    int rdata;
    bit error;
    int traffic_seed;

    // fixed traffic seed, which +traffic_seed= can change for exploration
    traffic_seed = 20261220;
    void'($value$plusargs("traffic_seed=%d", traffic_seed));
    void'($urandom(traffic_seed));
    rst_n            = 1'b0;
    traffic_on       = 1'b0;
    fwd_bm_wr_valid  = 1'b0;
    fwd_bm_wr_chan   = '0;
    fwd_bm_wr_word   = '0;
    psfp_bm_rec_valid = 1'b0;
    psfp_bm_rec       = '0;
    frer_bm_refund_valid = 1'b0;
    frer_bm_refund       = '0;
    last_refund_step     = -10;
    qm_bm_reserved_map = '0;
    qm_bm_express_map  = '0;
    qm_bm_fifo_room    = '1;
    reserved_map       = '0;
    express_map        = '0;
    qm_bm_job_valid  = 1'b0;
    qm_bm_job        = '0;
    edit_bm_tx_write = '0;
    mgmt_bm_req      = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) tx_free[c] = 6'(tx_depth(c));
    pmac_busy = '1;
    pmac_reserve     = '0;
    sch_bm_hold      = '0;
    mac_bm_tx_enable = '1;
    mac_bm_stopped   = '0;
    step          = 0;
    next_frame_id = 0;
    shift_model   = 0;
    pool_model    = POOL_RESET;
    dpool_model   = DPOOL_RESET;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cell_reserve_model[q] = CELL_RESERVE;
      desc_reserve_model[q] = DESC_RESERVE;
    end
    for (int i = 0; i < 8; i++) begin
      room_history[i]     = '1;
      reserved_history[i] = '0;
      express_history[i]  = '0;
    end
    mode = MODE_RANDOM;
    default_controls();
    writes_on = 1'b0;
    sched_on  = 1'b0;

    // reset and init sweep length
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    init_count = 0;
    // rising edges after the reset release, counted between edges
    while (!bm_init_done) begin
      @(negedge clk);
      init_count++;
      if (init_count > 2 * INIT_CYCLES) fail("init sweep did not end");
    end
    if (init_count != INIT_CYCLES) begin
      fail($sformatf("init took %0d cycles, expected %0d", init_count, INIT_CYCLES));
    end
    $display("init: done after %0d cycles", init_count);

    // register block
    expect_reg(ADDR_SHARED_POOL, POOL_RESET, "SHARED_POOL");
    expect_reg(ADDR_DESC_POOL, DPOOL_RESET, "DESC_POOL");
    expect_reg(ADDR_ALLOWANCE, ALLOWANCE, "CHANNEL_ALLOWANCE");
    reg_access(1'b0, 'h030, 0, rdata, error);
    if (!error) fail("unknown offset answered without error");
    reg_access(1'b1, ADDR_STATUS, 0, rdata, error);
    if (!error) fail("write to a status register answered without error");
    reg_write(ADDR_ALLOWANCE + 4, 300);
    expect_reg(ADDR_SHARED_POOL, POOL_RESET - 12, "SHARED_POOL after an allowance write");
    reg_write(ADDR_ALLOWANCE + 4, ALLOWANCE);

    traffic_on = 1'b1;

    // the other channel of a busy port at the frame port limit
    run_busy_port();
    check_quiet("busy port");

    // random traffic: multicast, drops, discards, FRER refunds, copy room
    // and backpressure
    mode = MODE_RANDOM;
    default_controls();
    refund_percent = 10;
    writes_on = 1'b1;
    for (int burst = 0; burst < 8; burst++) begin
      run_steps(4000);
      reserved_map = {NUM_DEST{class_mask_t'($urandom)}};
      for (int d = 0; d < NUM_DEST; d++) begin
        express_map[d] = (d == CPU_PORT) ? '0 : class_mask_t'($urandom) & ~reserved_map[d];
      end
      fifo_room = NUM_COPY_FIFOS'($urandom_range(6));
      run_steps(200);
      fifo_room = '1;
    end
    drain("random");
    check_quiet("random");

    // DR-5: minimum frames all dropped at full write rate
    mode = MODE_DROP_MIN;
    default_controls();
    sched_on = 1'b0;
    max_release_pending = 0;
    release_pushes = 0;
    writes_on = 1'b1;
    run_steps(12000);
    drain("release");
    $display("release: %0d cells released, most waiting %0d", release_pushes,
             max_release_pending);
    if (max_release_pending > 48) fail("release fell behind the write rate");
    check_quiet("release");

    // dropped frames of every length at the full write rate, some kept
    run_drop_mix();
    check_quiet("drop mix");

    // many channels alternating dropped and kept frames behind long chains
    run_closed_limit();
    check_quiet("closed limit");

    // FRER refunds of back-to-back frames to a queue with room for one
    run_refund();
    check_quiet("refund");

    // DR-2: flood and policed frames beside a reserved stream
    mode = MODE_DR2;
    default_controls();
    discard_percent = 0;
    dr2_reserved_queue = queue_of(1, 7);
    dr2_flood_queue    = queue_of(2, 0);
    set_reservation(dr2_reserved_queue, 64, 16);
    closed[dr2_flood_queue] = 1'b1;
    dr2_reserved_sent     = 0;
    dr2_reserved_admitted = 0;
    frames_refused        = 0;
    writes_on             = 1'b1;
    // flood until the shared pool refuses for a while
    run_steps(20000);
    while (frames_refused < 400) begin
      run_steps(2000);
      if (step > WATCHDOG / 2) fail("flood never filled the shared pool");
    end
    $display("isolation: reserved stream %0d of %0d admitted, %0d frames refused",
             dr2_reserved_admitted, dr2_reserved_sent, frames_refused);
    // with the flood still waiting, every counter must match the model
    writes_on = 1'b0;
    while (!settled()) run_steps(1);
    check_counters("isolation");
    writes_on = 1'b1;
    drain("isolation");
    if (dr2_reserved_admitted != dr2_reserved_sent) fail("reserved stream lost frames");
    set_reservation(dr2_reserved_queue, CELL_RESERVE, DESC_RESERVE);
    check_quiet("isolation");

    // DR-9: back-to-back records, multicast floods and unicast
    mode = MODE_DR9;
    default_controls();
    record_burst = 8;
    discard_percent = 0;
    job_percent = 100;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = 100;
    write_percent = 15;
    frames_refused = 0;
    writes_on = 1'b1;
    run_steps(15000);
    drain("completion");
    if (frames_refused != 0) fail("copies refused with the pool empty");
    check_quiet("completion");

    // discard bursts: queues fill while closed, then every job discards
    mode = MODE_RANDOM;
    default_controls();
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;
    writes_on = 1'b1;
    run_steps(8000);
    writes_on = 1'b0;
    while (!writes_idle()) run_steps(1);
    discard_percent = 100;
    drain("discard");
    check_quiet("discard");

    // bank balance under waiting frames, then long frames
    run_bank_balance();
    check_quiet("balance");

    // core reset in the middle of traffic, then traffic again
    run_reset_in_traffic();
    check_quiet("reset");

    // CPU share with every port channel saturated
    run_cpu_share();
    check_quiet("cpu share");

    // multicast copies leaving while the shared pool is full
    run_tight_pool();
    check_quiet("tight pool");

    // every cell taken by frames whose records are held back
    run_exhaustion();
    check_quiet("exhaustion");

    // reservations lowered below the charges of a waiting queue
    run_reservation_lower();
    check_quiet("reservation lower");
    set_reservation(queue_of(3, 6), CELL_RESERVE, DESC_RESERVE);

    // a jumbo frame and the next frame of its channel at the last cells
    run_last_cells();
    check_quiet("last cells");

    // multicast copies waiting while writes meet the last cell, then discards
    run_multicast_full();
    check_quiet("multicast full");

    // port lines that need more reads than the reader has
    run_overload();
    check_quiet("overload");

    // frames at the pins while the other channel of every port fills
    run_line_mix(1'b0);
    check_quiet("line mix");
    run_line_mix(1'b1);
    check_quiet("line mix preempt");

    // an idle port's start while the busy ports chain frames on both channels
    run_start_order();
    check_quiet("start order");

    // ports whose lines cannot drain, and express frames at the limit
    run_park_hold();
    check_quiet("park hold");
    run_park_tx_off();
    check_quiet("park transmit off");
    run_park_express();
    check_quiet("park express");

    // port channels of equal room taking turns, run only with +tie_turns as
    // a check of its own
    if ($test$plusargs("tie_turns")) begin
      run_tie_turns();
      check_quiet("tie turns");
    end

    $display("reference counts: a set met a waiting decrement on its bank %0d times",
             count_set_meets);
    if (count_set_meets == 0) fail("no count set met a decrement on one bank");
    $display("PASS");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Bank balance
  // ---------------------------------------------------------------------------
  task automatic run_bank_balance();
    int free_count [NUM_BANKS];
    int most;
    int least;
    int refused_before;
    int written_before;
    int read_before;
    int start_step;
    mode = MODE_BALANCE;
    default_controls();
    set_shift(3);
    discard_percent = 0;
    job_percent     = 100;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = 100;
    closed[queue_of(1, 1)] = 1'b1;
    balance_toggle = 1'b0;
    frames_refused = 0;
    writes_on      = 1'b1;
    // fill until the waiting frames have been refused for a while
    while (frames_refused < 200) begin
      run_steps(1000);
      if (step > WATCHDOG / 2) fail("waiting frames never reached the threshold");
    end
    writes_on = 1'b0;
    while (!settled()) run_steps(1);
    check_counters("balance");
    most  = 0;
    least = NUM_CELLS;
    for (int b = 0; b < NUM_BANKS; b++) begin
      reg_read(ADDR_BANK_FREE + 4 * b, free_count[b]);
      if (free_count[b] > most) most = free_count[b];
      if (free_count[b] < least) least = free_count[b];
    end
    $display("balance: %0d cells waiting, bank free %0d %0d %0d %0d", queue_total(queue_of(1, 1)),
             free_count[0], free_count[1], free_count[2], free_count[3]);
    // the allocation bound of three cells, the pre-allocated cells and the
    // frees of the last frames that left after the final writes
    if (most - least > 16) fail("banks out of balance under waiting frames");

    // long frames from four channels at the eight-port line rate, read at once
    mode = MODE_LONG;
    writes_on      = 1'b1;
    write_percent  = 70;
    refused_before = frames_refused;
    written_before = words_written;
    read_before    = words_read;
    start_step     = step;
    run_steps(20000);
    writes_on = 1'b0;
    while (!writes_idle()) run_steps(1);
    run_steps(600);
    $display("long frames: %0d words written, %0d read in %0d cycles",
             words_written - written_before, words_read - read_before, step - start_step);
    if (frames_refused != refused_before) fail("long frames refused");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (channel_jobs[c].size() != 0 || ready_records.size() != 0) begin
        $display("channel %0d jobs %0d words seen %0d, records waiting %0d, occupancy %0d",
                 c, channel_jobs[c].size(), channel_jobs[c][0].words_seen, ready_records.size(),
                 occupancy[c]);
        $display("dut: started %b waiting %b pending %0d tx_free %0d job_valid %b eligible %b",
                 u_dut.u_reader.started_q[c], u_dut.u_reader.waiting_q[c],
                 u_dut.u_reader.pending_q[c], tx_free[c], u_dut.u_reader.job_valid[c],
                 u_dut.u_reader.eligible[c]);
        fail("reads did not keep up with long frames");
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (queue_copies[queue_of(p, 3)].size() != 0) fail("long frames left waiting");
    end
    set_shift(0);
    drain("balance");
  endtask

  // ---------------------------------------------------------------------------
  // Overload
  // ---------------------------------------------------------------------------
  // Long frames wait on closed queues for every port, then all open at once.
  // The port lines drain faster than the reads can fill them, so the reader
  // must hold frame starts at the port limit, and no started frame may run
  // dry. The reads must still carry the drain of the ports at the limit.
  task automatic run_overload();
    int start_step;
    int read_before;
    int backlog;
    int window;
    int limit;
    int read_floor;
    mode = MODE_OVERLOAD;
    default_controls();
    discard_percent = 0;
    job_percent     = 100;
    limit           = OVERLOAD_LIMIT;
    void'($value$plusargs("overload_limit=%d", limit));
    expect_reg(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET, "FRAME_PORT_LIMIT");
    reg_write(ADDR_FRAME_PORT_LIMIT, limit);
    expect_reg(ADDR_FRAME_PORT_LIMIT, limit, "FRAME_PORT_LIMIT");
    for (int p = 0; p < NUM_PORTS; p++) begin
      line_sending[p] = 1'b0;
      line_next[p]    = 0;
      line_started[p] = 0;
    end
    line_words = 0;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;
    frames_refused = 0;
    writes_on = 1'b1;
    while (frames_refused == 0 && step < WATCHDOG / 2) run_steps(100);
    writes_on = 1'b0;
    while (!writes_idle() || ready_records.size() != 0 || record_pipe.size() != 0) run_steps(1);
    backlog = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      foreach (queue_copies[q][i]) backlog += queue_copies[q][i].frame.ncells;
    end
    // the reads at the limit last for the window while most ports have work
    window      = (backlog / 2 < 20000) ? backlog / 2 : 20000;
    read_before = words_read;
    start_step  = step;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b0;
    run_steps(window);
    $display("overload: limit %0d, %0d words read and %0d sent in %0d cycles, frames started %p",
             limit, words_read - read_before, line_words, step - start_step, line_started);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (line_started[p] == 0) fail($sformatf("port %0d started no frame under overload", p));
    end
    // the busy ports drain limit / LINE_PERIOD words a cycle, less the CPU
    // share and the start of each frame
    read_floor = (step - start_step) * limit * 9 / (LINE_PERIOD * 10);
    if (words_read - read_before < read_floor) fail("reads fell below the drain at the limit");
    drain("overload");
    reg_write(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // Line mix
  // ---------------------------------------------------------------------------
  // Frames of 60 to 1,500 bytes to every port wait on closed queues, then all
  // open at once with FRAME_PORT_LIMIT at MIX_LIMIT. Both channels of every
  // port take jobs, so while one channel's frame is at the pins the other
  // fills behind it, and each channel fills its next frame ahead of its start.
  // No frame at the pins may run dry.
  task automatic run_line_mix(bit preempt);
    int start_step;
    int read_before;
    int queued;
    string name;
    name = preempt ? "line mix preempt" : "line mix";
    mode = MODE_LINE_MIX;
    default_controls();
    discard_percent = 0;
    job_percent     = 100;
    mix_preempt     = preempt;
    reg_write(ADDR_FRAME_PORT_LIMIT, MIX_LIMIT);
    expect_reg(ADDR_FRAME_PORT_LIMIT, LIMIT_MAX, "FRAME_PORT_LIMIT");
    for (int p = 0; p < NUM_PORTS; p++) begin
      line_sending[p] = 1'b0;
      line_channel[p] = 2 * p + 1;
      line_held[p]    = 0;
      line_next[p]    = 0;
      line_started[p] = 0;
    end
    line_words = 0;
    line_cuts  = 0;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;
    writes_on = 1'b1;
    queued    = 0;
    while (queued < MIX_FRAMES * NUM_PORTS) begin
      run_steps(100);
      queued = 0;
      for (int q = 0; q < NUM_QUEUES; q++) queued += queue_copies[q].size();
      if (step > WATCHDOG / 2) fail($sformatf("%s: frames never queued", name));
    end
    read_before = words_read;
    start_step  = step;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b0;
    run_steps(MIX_WINDOW);
    drain(name);
    $display("%s: %0d words read and %0d sent in %0d cycles, %0d cuts, frames started %p",
             name, words_read - read_before, line_words, step - start_step, line_cuts,
             line_started);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (line_started[p] == 0) fail($sformatf("%s: port %0d started no frame", name, p));
    end
    if (preempt && line_cuts == 0) fail("line mix preempt: no frame was cut");
    reg_write(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // Start order
  // ---------------------------------------------------------------------------
  // Ports 0 to ORDER_LIMIT - 1 hold a backlog of long frames on both channels
  // with FRAME_PORT_LIMIT at ORDER_LIMIT, so every one of them is busy and
  // has a next frame ready on its other channel whenever one ends. Then one
  // frame for port ORDER_LIMIT, which is idle, reaches the reader. Its first
  // read must come within the line time of two frames of the busy ports and
  // the express budget.
  task automatic run_start_order();
    int    idle_port;
    int    queued;
    int    busy;
    int    job_step;
    int    bound;
    int    words;
    copy_c waiting;
    idle_port = ORDER_LIMIT;
    words     = (ORDER_BYTES + 10 + WORD_BYTES - 1) / WORD_BYTES;
    bound     = (2 * (words + 1) + EXPRESS_WAIT / WORD_BYTES) * MIX_PERIOD + ORDER_SLACK;
    mode = MODE_START_ORDER;
    default_controls();
    discard_percent = 0;
    job_percent     = 100;
    mix_preempt     = 1'b1;
    order_idle_port = 1'b0;
    reg_write(ADDR_FRAME_PORT_LIMIT, ORDER_LIMIT);
    expect_reg(ADDR_FRAME_PORT_LIMIT, ORDER_LIMIT, "FRAME_PORT_LIMIT");
    for (int p = 0; p < NUM_PORTS; p++) begin
      line_sending[p] = 1'b0;
      line_channel[p] = 2 * p + 1;
      line_held[p]    = 0;
      line_next[p]    = 0;
      line_started[p] = 0;
    end
    line_words = 0;
    line_cuts  = 0;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;

    // backlog of the busy ports, then one frame for the idle port
    writes_on = 1'b1;
    queued    = 0;
    while (queued < ORDER_FRAMES * ORDER_LIMIT) begin
      run_steps(100);
      queued = 0;
      for (int q = 0; q < NUM_QUEUES; q++) queued += queue_copies[q].size();
      if (step > WATCHDOG / 2) fail("start order: frames never queued");
    end
    order_idle_port = 1'b1;
    queued = 0;
    while (queued == 0) begin
      run_steps(1);
      queued = 0;
      for (int k = 0; k < NUM_CLASSES; k++) queued += queue_copies[queue_of(idle_port, k)].size();
      if (step > WATCHDOG / 2) fail("start order: frame for the idle port never queued");
    end
    writes_on = 1'b0;
    while (!writes_idle() || ready_records.size() != 0 || record_pipe.size() != 0) run_steps(1);

    // the busy ports run until both channels of each have started frames
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = (q / NUM_CLASSES >= ORDER_LIMIT);
    run_steps(6 * words * MIX_PERIOD);
    busy = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      busy += u_dut.u_reader.started_q[2*p] || u_dut.u_reader.started_q[2*p+1];
    end
    if (busy != ORDER_LIMIT) fail($sformatf("start order: %0d ports busy before the idle port's job", busy));
    if (line_cuts == 0) fail("start order: no express frame cut in on a preemptable one");

    // the idle port's job and its first read
    for (int k = 0; k < NUM_CLASSES; k++) closed[queue_of(idle_port, k)] = 1'b0;
    waiting  = null;
    job_step = 0;
    while (waiting == null) begin
      run_steps(1);
      for (int c = 2 * idle_port; c <= 2 * idle_port + 1; c++) begin
        if (waiting == null && channel_jobs[c].size() != 0) begin
          waiting  = channel_jobs[c][0];
          job_step = step;
        end
      end
      if (step > WATCHDOG / 2) fail("start order: the idle port never took a job");
    end
    while (waiting.words_seen == 0) begin
      run_steps(1);
      if (step - job_step > bound) begin
        fail($sformatf("start order: the idle port's frame waited more than %0d cycles", bound));
      end
    end
    $display("start order: the idle port's first word came %0d cycles after its job, bound %0d, %0d cuts",
             step - job_step, bound, line_cuts);
    drain("start order");
    for (int p = 0; p <= ORDER_LIMIT; p++) begin
      if (line_started[p] == 0) fail($sformatf("start order: port %0d started no frame", p));
    end
    reg_write(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // Ports whose lines cannot drain
  // ---------------------------------------------------------------------------
  // FRAME_PORT_LIMIT is PARK_LIMIT and ports 0 to PARK_LIMIT - 1 are busy
  // with long preemptable frames. Their lines then stop draining, by a hold
  // or a clear TX_ENABLE, or an express frame needs a start while they are
  // busy. Frames of the other ports must start within the bounds.
  task automatic park_setup();
    mode = MODE_PARK;
    default_controls();
    discard_percent = 0;
    job_percent     = 100;
    mix_preempt     = 1'b1;
    reg_write(ADDR_FRAME_PORT_LIMIT, PARK_LIMIT);
    for (int p = 0; p < NUM_PORTS; p++) begin
      line_sending[p] = 1'b0;
      line_channel[p] = 2 * p + 1;
      line_held[p]    = 0;
      line_next[p]    = 0;
      line_started[p] = 0;
      job_block[2*p]  = 1'b1;
    end
    line_words = 0;
    line_cuts  = 0;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;
  endtask

  task automatic plan_frames(int port, int tclass, int length, int count);
    for (int i = 0; i < count; i++) begin
      plan_port.push_back(port);
      plan_class.push_back(tclass);
      plan_length.push_back(length);
    end
  endtask

  // Writes every planned frame and waits until each copy is queued
  task automatic write_plan(string name, int copies);
    int queued;
    writes_on = 1'b1;
    queued    = 0;
    while (queued < copies) begin
      run_steps(100);
      queued = 0;
      for (int q = 0; q < NUM_QUEUES; q++) queued += queue_copies[q].size();
      if (step > WATCHDOG / 2) fail($sformatf("%s: frames never queued", name));
    end
    writes_on = 1'b0;
  endtask

  function automatic int busy_ports();
    int busy;
    busy = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      busy += u_dut.u_reader.started_q[2*p] || u_dut.u_reader.started_q[2*p+1];
    end
    return busy;
  endfunction

  function automatic int parked_ports();
    int parked;
    parked = 0;
    for (int p = 0; p < NUM_PORTS; p++) parked += u_dut.u_reader.parked_q[p];
    return parked;
  endfunction

  // Opens a queue and returns the cycles from the job of its next copy to
  // the first word of that copy, failing beyond the bound
  task automatic first_word(string name, int port, int tclass, int channel, int bound,
                            output int cycles);
    copy_c waiting;
    int    job_step;
    int    jobs_before;
    jobs_before = channel_jobs[channel].size();
    closed[queue_of(port, tclass)] = 1'b0;
    job_block[channel]             = 1'b0;
    waiting  = null;
    job_step = 0;
    while (waiting == null) begin
      run_steps(1);
      if (channel_jobs[channel].size() > jobs_before) begin
        waiting  = channel_jobs[channel][$];
        job_step = step;
      end
      if (step > WATCHDOG / 2) fail($sformatf("%s: port %0d never took a job", name, port));
    end
    while (waiting.words_seen == 0) begin
      run_steps(1);
      if (step - job_step > bound) begin
        fail($sformatf("%s: the frame of port %0d waited more than %0d cycles", name, port,
                       bound));
      end
    end
    cycles = step - job_step;
  endtask

  // Ports 0 to PARK_LIMIT - 1 are held in mid-frame, and port PARK_LIMIT,
  // idle, takes a frame while they stay held.
  task automatic run_park_hold();
    int cycles;
    park_setup();
    for (int p = 0; p < PARK_LIMIT; p++) plan_frames(p, 1, PARK_BYTES, 2);
    plan_frames(PARK_LIMIT, 1, 1500, 1);
    write_plan("park hold", 2 * PARK_LIMIT + 1);
    for (int p = 0; p < PARK_LIMIT; p++) closed[queue_of(p, 1)] = 1'b0;
    run_steps(1000);
    if (busy_ports() != PARK_LIMIT) fail($sformatf("park hold: %0d ports busy", busy_ports()));
    for (int p = 0; p < PARK_LIMIT; p++) sch_bm_hold[p] = 1'b1;
    run_steps(200);
    first_word("park hold", PARK_LIMIT, 1, 2 * PARK_LIMIT + 1, PARK_BOUND, cycles);
    if (parked_ports() != PARK_LIMIT) fail($sformatf("park hold: %0d held ports parked", parked_ports()));
    $display("park hold: the idle port's first word came %0d cycles after its job, bound %0d",
             cycles, PARK_BOUND);
    while (channel_jobs[2 * PARK_LIMIT + 1].size() != 0) run_steps(10);
    sch_bm_hold = '0;
    drain("park hold");
    for (int p = 0; p <= PARK_LIMIT; p++) begin
      if (line_started[p] == 0) fail($sformatf("park hold: port %0d started no frame", p));
    end
    reg_write(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET);
  endtask

  // TX_ENABLE is cleared on ports 0 to PARK_LIMIT - 1 in mid-frame, with a
  // second frame behind each. Ports PARK_LIMIT and PARK_LIMIT + 1 then send
  // three frames each, and port PARK_LIMIT + 2, whose TX_ENABLE was clear
  // throughout, must not start its frame.
  task automatic run_park_tx_off();
    int start_step;
    int off_port;
    park_setup();
    off_port = PARK_LIMIT + 2;
    for (int p = 0; p < PARK_LIMIT; p++) plan_frames(p, 1, PARK_BYTES, 2);
    plan_frames(PARK_LIMIT, 1, 1000, 3);
    plan_frames(PARK_LIMIT + 1, 1, 1000, 3);
    plan_frames(off_port, 1, 1500, 1);
    write_plan("park transmit off", 2 * PARK_LIMIT + 7);
    mac_bm_tx_enable[off_port] = 1'b0;
    for (int p = 0; p < PARK_LIMIT; p++) closed[queue_of(p, 1)] = 1'b0;
    run_steps(1000);
    if (busy_ports() != PARK_LIMIT) fail($sformatf("park transmit off: %0d ports busy", busy_ports()));
    for (int p = 0; p < PARK_LIMIT; p++) mac_bm_tx_enable[p] = 1'b0;
    run_steps(200);
    start_step = step;
    for (int p = PARK_LIMIT; p <= off_port; p++) closed[queue_of(p, 1)] = 1'b0;
    while (channel_jobs[2 * PARK_LIMIT + 1].size() != 0 || channel_jobs[2 * PARK_LIMIT + 3].size() != 0
           || queue_copies[queue_of(PARK_LIMIT, 1)].size() != 0
           || queue_copies[queue_of(PARK_LIMIT + 1, 1)].size() != 0) begin
      run_steps(1);
      if (step - start_step > TX_OFF_BOUND) begin
        fail($sformatf("park transmit off: enabled ports not done within %0d cycles", TX_OFF_BOUND));
      end
    end
    $display("park transmit off: six frames of the enabled ports read in %0d cycles, bound %0d",
             step - start_step, TX_OFF_BOUND);
    if (parked_ports() != PARK_LIMIT) begin
      fail($sformatf("park transmit off: %0d disabled ports parked", parked_ports()));
    end
    if (line_started[off_port] != 0 || channel_jobs[2 * off_port + 1].size() == 0
        || channel_jobs[2 * off_port + 1][0].words_seen != 0) begin
      fail("park transmit off: the disabled idle port started its frame");
    end
    mac_bm_tx_enable = '1;
    drain("park transmit off");
    for (int p = 0; p <= off_port; p++) begin
      if (line_started[p] == 0) fail($sformatf("park transmit off: port %0d started no frame", p));
    end
    reg_write(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET);
  endtask

  // Port PARK_LIMIT waits at the limit with a long preemptable frame when a
  // 64-byte express frame for it arrives. Then busy port PARK_LIMIT - 1 sends
  // a 1,000-byte express frame, which spends its budget, and a 64-byte one
  // once the first has left its line.
  task automatic run_park_express();
    int cycles;
    int budget_port;
    int cuts;
    park_setup();
    budget_port = PARK_LIMIT - 1;
    for (int p = 0; p <= PARK_LIMIT; p++) plan_frames(p, 1, PARK_BYTES, 2);
    plan_frames(PARK_LIMIT, 5, 64, 1);
    plan_frames(budget_port, 5, 1000, 1);
    plan_frames(budget_port, 6, 64, 1);
    write_plan("park express", 2 * PARK_LIMIT + 5);
    for (int p = 0; p < PARK_LIMIT; p++) closed[queue_of(p, 1)] = 1'b0;
    run_steps(1000);
    if (busy_ports() != PARK_LIMIT) fail($sformatf("park express: %0d ports busy", busy_ports()));
    closed[queue_of(PARK_LIMIT, 1)] = 1'b0;
    run_steps(200);
    if (!u_dut.u_reader.wait_q[PARK_LIMIT]) fail("park express: the idle port does not wait");

    first_word("park express", PARK_LIMIT, 5, 2 * PARK_LIMIT, EXPRESS_BOUND, cycles);
    $display("park express: the waiting port's express frame came %0d cycles after its job, bound %0d",
             cycles, EXPRESS_BOUND);

    cuts = line_cuts;
    first_word("park express", budget_port, 5, 2 * budget_port, EXPRESS_BOUND, cycles);
    while (channel_jobs[2 * budget_port].size() != 0 || occupancy[2 * budget_port] != 0
           || (line_sending[budget_port] && line_channel[budget_port] == 2 * budget_port)) begin
      run_steps(1);
    end
    run_steps(20);
    first_word("park express", budget_port, 6, 2 * budget_port, EXPRESS_BOUND, cycles);
    $display("park express: the express frame after the budget came %0d cycles after its job, bound %0d",
             cycles, EXPRESS_BOUND);
    drain("park express");
    for (int p = 0; p <= PARK_LIMIT; p++) begin
      if (line_started[p] == 0) fail($sformatf("park express: port %0d started no frame", p));
    end
    if (line_cuts == cuts) fail("park express: no preemptable frame was cut");
    reg_write(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // Busy port at the frame port limit
  // ---------------------------------------------------------------------------
  // With FRAME_PORT_LIMIT at 1 and one port busy on its preemptable channel,
  // the express channel of that port still starts its frame, because both
  // channels share one line (Buffer Manager, section 5.1).
  task automatic run_busy_port();
    int    queue;
    int    waited;
    copy_c long_copy;
    mode = MODE_LONG;
    default_controls();
    discard_percent = 0;
    job_percent     = 100;
    job_channel     = -2;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = 100;
    drain_percent[3] = 5;
    reg_write(ADDR_FRAME_PORT_LIMIT, 1);
    expect_reg(ADDR_FRAME_PORT_LIMIT, 1, "FRAME_PORT_LIMIT");
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;

    // two long frames for port 1, written by channel 0
    queue = queue_of(1, 3);
    writes_on = 1'b1;
    while (queue_copies[queue].size() < 2) begin
      run_steps(10);
      if (step > WATCHDOG / 2) fail("busy port: frames never queued");
    end
    writes_on = 1'b0;
    while (!writes_idle() || ready_records.size() != 0 || record_pipe.size() != 0) run_steps(1);
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = (q != queue);

    // the preemptable channel takes the first and starts it
    job_channel = 3;
    while (channel_jobs[3].size() == 0) run_steps(1);
    job_channel = -2;
    long_copy = channel_jobs[3][0];
    waited = 0;
    while (long_copy.words_seen == 0) begin
      run_steps(1);
      if (++waited > 2000) fail("busy port: preemptable frame never started");
    end

    // the express channel starts while the preemptable frame is read
    job_channel = 2;
    waited = 0;
    while (channel_jobs[2].size() == 0 || channel_jobs[2][0].words_seen == 0) begin
      run_steps(1);
      if (long_copy.words_seen == long_copy.frame.ncells) begin
        fail("busy port: the express frame waited for the end of the preemptable frame");
      end
      if (++waited > 20000) fail("busy port: express frame never started");
    end
    $display("busy port: express frame started after %0d of %0d words of the preemptable frame",
             long_copy.words_seen, long_copy.frame.ncells);
    job_channel = -1;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b0;
    drain("busy port");
    reg_write(ADDR_FRAME_PORT_LIMIT, LIMIT_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // Tie turns
  // ---------------------------------------------------------------------------
  // Long frames to every port wait on closed queues, then all open at once.
  // The transmit FIFOs drain a word a cycle, so the port channels show the
  // same room whenever their own reads have reached the editor, and the
  // reader breaks the ties by its turn (Buffer Manager, section 5). The
  // random edits remove bytes from three frames in eight, whose first
  // word the editor holds until the next read of the channel. Every
  // port channel that held a job in all but one percent of the window must
  // get at least TURN_FLOOR percent of the mean words of those channels.
  task automatic run_tie_turns();
    int start_step;
    int port_backlog;
    int window;
    int busy;
    int total;
    int least;
    int most;
    mode = MODE_CPU;
    default_controls();
    discard_percent = 0;
    job_percent     = 100;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = 100;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;
    frames_refused = 0;
    writes_on = 1'b1;
    while (cpu_copies_waiting() < 16 && !(frames_refused > 0 && cpu_copies_waiting() >= 4)) begin
      run_steps(100);
      if (step > WATCHDOG / 2) fail("tie turns: frames never admitted");
    end
    writes_on = 1'b0;
    while (!writes_idle() || ready_records.size() != 0 || record_pipe.size() != 0) run_steps(1);
    port_backlog = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q / NUM_CLASSES == CPU_PORT) continue;
      foreach (queue_copies[q][i]) port_backlog += queue_copies[q][i].frame.ncells;
    end
    window = (port_backlog / 2 < 10000) ? port_backlog / 2 : 10000;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      turn_words[c] = 0;
      turn_held[c]  = 0;
    end
    turn_steps = 0;
    turn_watch = 1'b1;
    start_step = step;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b0;
    run_steps(window);
    turn_watch = 1'b0;
    busy  = 0;
    total = 0;
    least = -1;
    most  = 0;
    for (int c = 0; c < CPU_CHANNEL; c++) begin
      if (turn_held[c] * 100 < turn_steps * 99) continue;
      busy++;
      total += turn_words[c];
      if (least < 0 || turn_words[c] < least) least = turn_words[c];
      if (turn_words[c] > most) most = turn_words[c];
    end
    $display("tie turns: %0d port channels held jobs throughout and read %0d words in %0d cycles, %0d to %0d each",
             busy, total, step - start_step, least, most);
    $display("tie turns: words %p, cycles with a job %p", turn_words, turn_held);
    if (busy < NUM_PORTS) fail("tie turns: fewer port channels than ports held jobs throughout");
    if (least * busy * 100 < total * TURN_FLOOR) begin
      fail($sformatf("tie turns: a port channel got %0d words, below %0d%% of the mean",
                     least, TURN_FLOOR));
    end
    drain("tie turns");
  endtask

  // ---------------------------------------------------------------------------
  // CPU share
  // ---------------------------------------------------------------------------
  // Long frames to every destination wait on closed queues, then all open at
  // once, so every port channel has work and room while the CPU channel has
  // its own jobs.
  task automatic run_cpu_share();
    int start_step;
    int port_backlog;
    int window;
    mode = MODE_CPU;
    default_controls();
    discard_percent = 0;
    job_percent     = 100;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = 100;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b1;
    frames_refused = 0;
    writes_on = 1'b1;
    // until 16 frames wait, or fewer when the shared pool is full
    while (cpu_copies_waiting() < 16 && !(frames_refused > 0 && cpu_copies_waiting() >= 4)) begin
      run_steps(100);
      if (step > WATCHDOG / 2) fail("CPU share frames never admitted");
    end
    writes_on = 1'b0;
    while (!writes_idle() || ready_records.size() != 0 || record_pipe.size() != 0) run_steps(1);
    // the port channels stay saturated while at least half their backlog is left
    port_backlog = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q / NUM_CLASSES == CPU_PORT) continue;
      foreach (queue_copies[q][i]) port_backlog += queue_copies[q][i].frame.ncells;
    end
    window = (port_backlog / 2 < 10000) ? port_backlog / 2 : 10000;
    cpu_gap     = 0;
    cpu_gap_max = 0;
    cpu_words   = 0;
    port_words  = 0;
    cpu_watch   = 1'b1;
    start_step  = step;
    for (int q = 0; q < NUM_QUEUES; q++) closed[q] = 1'b0;
    run_steps(window);
    $display("cpu share: %0d port words and %0d CPU words in %0d cycles, longest CPU gap %0d",
             port_words, cpu_words, step - start_step, cpu_gap_max);
    if (port_words + cpu_words < (step - start_step) * 95 / 100) begin
      fail("port channels not saturated in the CPU share case");
    end
    if (cpu_words < (step - start_step) / CPU_GAP_BOUND) fail("CPU channel starved under port load");
    drain("cpu share");
    cpu_watch = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Drop mix
  // ---------------------------------------------------------------------------
  // Long dropped frames among short ones on every channel, which hold the
  // engine's slots for long while short frames keep arriving.
  task automatic run_drop_mix();
    mode = MODE_DROP_MIX;
    default_controls();
    job_percent     = 100;
    discard_percent = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drain_percent[c]  = 100;
      drop_mix_count[c] = 0;
    end
    max_release_pending = 0;
    release_pushes      = 0;
    writes_on           = 1'b1;
    run_steps(30000);
    drain("drop mix");
    $display("drop mix: %0d cells released, most waiting %0d", release_pushes,
             max_release_pending);
    if (max_release_pending > NUM_CHANNELS * 48) fail("release fell behind with long frames");
  endtask

  // ---------------------------------------------------------------------------
  // Closed FIFO at its limit
  // ---------------------------------------------------------------------------
  // Every channel alternates dropped and kept frames, each starting with a
  // long dropped frame, so long chains hold the engine's slots while closed
  // segments arrive at the full write rate. Admission must hold the FIFO
  // one entry short of full by refusing the frames that could close one.
  task automatic run_closed_limit();
    mode = MODE_ALTERNATE;
    default_controls();
    job_percent     = 100;
    discard_percent = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drain_percent[c]  = 100;
      drop_mix_count[c] = 0;
    end
    close_holds      = 0;
    closed_model_max = 0;
    writes_on        = 1'b1;
    run_steps(30000);
    drain("closed limit");
    $display("closed limit: %0d frames held, most closed segments waiting %0d", close_holds,
             closed_model_max);
    if (close_holds == 0) fail("closed FIFO never reached its limit");
  endtask

  // ---------------------------------------------------------------------------
  // Refund
  // ---------------------------------------------------------------------------
  // The shared pool is closed by large allowances and one queue reserves
  // one frame. Half the frames are refunded, and the frame after a refunded
  // one must find the reservation free (FRER-E).
  task automatic run_refund();
    int q;
    int allowance;
    mode = MODE_REFUND;
    default_controls();
    q         = queue_of(1, 7);
    allowance = NUM_CELLS / NUM_CHANNELS + 64;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reg_write(ADDR_ALLOWANCE + 4 * c, allowance);
      pool_model -= allowance - ALLOWANCE;
    end
    set_reservation(q, 2, 1);
    expect_reg(ADDR_SHARED_POOL, pool_model, "SHARED_POOL with the pool closed");
    discard_percent = 0;
    job_percent     = 100;
    record_burst    = 2;
    refund_percent  = 50;
    refunds         = 0;
    refund_forwards = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = 100;
    writes_on = 1'b1;
    run_steps(20000);
    drain("refund");
    $display("refund: %0d frames refunded, %0d next frames admitted on the refund", refunds,
             refund_forwards);
    if (refund_forwards == 0) fail("no frame met the refund of the frame before it");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reg_write(ADDR_ALLOWANCE + 4 * c, ALLOWANCE);
      pool_model += allowance - ALLOWANCE;
    end
    set_reservation(q, CELL_RESERVE, DESC_RESERVE);
  endtask

  // ---------------------------------------------------------------------------
  // Tight pool
  // ---------------------------------------------------------------------------
  // Short two-copy frames arrive at the full rate while every channel drains
  // slowly, so the shared pool stays full and each admission is decided
  // against the cells of copies that have just left.
  task automatic run_tight_pool();
    mode = MODE_TIGHT;
    default_controls();
    set_shift(7);
    discard_percent = 0;
    job_percent     = 100;
    for (int c = 0; c < NUM_CHANNELS; c++) drain_percent[c] = $urandom_range(5, 2);
    frames_refused = 0;
    writes_on      = 1'b1;
    run_steps(40000);
    $display("tight pool: %0d frames with a refused copy", frames_refused);
    if (frames_refused == 0) fail("tight pool case never filled the shared pool");
    set_shift(0);
    drain("tight pool");
  endtask

  // ---------------------------------------------------------------------------
  // Exhaustion
  // ---------------------------------------------------------------------------
  // Back-to-back writes take the buffer down to its last free cell, so each
  // bank is allocated down to its last cached cell. The owner check and the
  // stack checker catch a write that finds no pre-allocated cell.
  task automatic run_exhaustion();
    int free_count [NUM_BANKS];
    int free_sum;
    int start_step;
    mode = MODE_EXHAUST;
    default_controls();
    sched_on     = 1'b0;
    record_burst = NUM_CELLS;
    writes_on    = 1'b1;
    start_step   = step;
    while (owner.num() < NUM_CELLS - NUM_CHANNELS) begin
      run_steps(100);
      if (step - start_step > 4 * NUM_CELLS) fail("exhaustion case never used every cell");
    end
    run_steps(100);
    free_sum = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      reg_read(ADDR_BANK_FREE + 4 * b, free_count[b]);
      free_sum += free_count[b];
    end
    $display("exhaustion: %0d cells written in %0d cycles, bank free %0d %0d %0d %0d",
             owner.num(), step - start_step, free_count[0], free_count[1], free_count[2],
             free_count[3]);
    if (free_sum != 0) fail("free cells left after the exhaustion writes");
    // the held records drop their frames, and the open frames then finish
    drain("exhaustion");
  endtask

  // ---------------------------------------------------------------------------
  // Reservation lowered under traffic
  // ---------------------------------------------------------------------------
  // A closed queue holds copies charged to a reservation of 64 cells and 32
  // descriptors. Both reservations are then lowered below the charges. The
  // charges stay where they were made while the pool grows at once, and
  // every count returns to zero as the queue drains.
  task automatic run_reservation_lower();
    int q;
    int total;
    int descs;
    mode = MODE_LOWER;
    default_controls();
    q = queue_of(3, 6);
    set_reservation(q, 64, 32);
    closed[q]       = 1'b1;
    discard_percent = 0;
    writes_on       = 1'b1;
    while (early_total[q] < 32) run_steps(1);
    writes_on = 1'b0;
    while (!writes_idle() || last_write_frame != null) run_steps(1);
    run_steps(2);
    while (!settled()) run_steps(1);
    total = early_total[q];
    descs = early_desc[q];
    if (total > 64 || descs > 32) fail("reservation case charged the shared pool");
    check_counters("reservation held");

    // lower both reservations below the charges
    reg_write(ADDR_QUEUE_INDEX, q);
    reg_write(ADDR_QUEUE_CELL_RES, 8);
    reg_write(ADDR_QUEUE_DESC_RES, 2);
    pool_model  += 64 - 8;
    dpool_model += 32 - 2;
    expect_reg(ADDR_QUEUE_CELL_RUSED, total, "QUEUE_CELL_RESERVED_USED after the lowering");
    expect_reg(ADDR_QUEUE_CELL_SUSED, 0, "QUEUE_CELL_SHARED_USED after the lowering");
    expect_reg(ADDR_QUEUE_DESC_RUSED, descs, "QUEUE_DESC_RESERVED_USED after the lowering");
    expect_reg(ADDR_QUEUE_DESC_SUSED, 0, "QUEUE_DESC_SHARED_USED after the lowering");
    expect_reg(ADDR_SHARED_USED, 0, "SHARED_USED after the lowering");
    expect_reg(ADDR_SHARED_POOL, pool_model, "SHARED_POOL after the lowering");
    expect_reg(ADDR_DESC_POOL, dpool_model, "DESC_POOL after the lowering");
    $display("reservation lower: %0d cells and %0d descriptors stay reserved over 8 and 2",
             total, descs);

    // the queue drains with the lowered reservation
    drain("reservation lower");
    cell_reserve_model[q] = 8;
    desc_reserve_model[q] = 2;
  endtask

  // ---------------------------------------------------------------------------
  // Last cells
  // ---------------------------------------------------------------------------
  // Frames with held records take the buffer down to fewer cells than a
  // jumbo frame needs. Channel 0 then writes a jumbo frame and at once a
  // short frame. The jumbo frame is cut where the cells run out, the short
  // one at its first word, and both are dropped at their records.
  task automatic run_last_cells();
    int     start_step;
    frame_c jumbo;
    frame_c next;
    mode = MODE_EXHAUST;
    default_controls();
    sched_on     = 1'b0;
    record_burst = NUM_CELLS;
    // channel 0 stays idle, so no frame of its own is in flight when the
    // jumbo frame starts
    last_cells_fill = 1'b1;
    writes_on    = 1'b1;
    start_step   = step;
    while (owner.num() < NUM_CELLS - NUM_CHANNELS - 100) begin
      run_steps(1);
      if (step - start_step > 4 * NUM_CELLS) fail("last cells case never filled the buffer");
    end
    last_cells_fill   = 1'b0;
    cut_frames        = 0;
    cut_words         = 0;
    last_cells_frames = 0;
    jumbo             = null;
    next              = null;
    mode              = MODE_LAST_CELLS;
    while (last_cells_frames < 2 || active[0] != null) begin
      run_steps(1);
      if (last_cells_frames >= 1 && jumbo == null) jumbo = active[0];
      if (last_cells_frames == 2 && next == null) next = active[0];
      if (step - start_step > 8 * NUM_CELLS) fail("last cells frames never ended");
    end
    writes_on = 1'b0;
    while (!writes_idle()) run_steps(1);
    run_steps(4);
    $display("last cells: %0d frames cut, %0d words cut, jumbo frame kept %0d of %0d cells",
             cut_frames, cut_words, jumbo.cells.size(), jumbo.ncells);
    if (!jumbo.cut || jumbo.cells.size() == 0) fail("jumbo frame not cut at the last cell");
    if (!next.cut || next.cells.size() != 0) fail("next frame not cut at its first word");
    if (next.head == jumbo.head) fail("next frame has the jumbo frame's head");
    drain("last cells");
    if (!jumbo.recorded || !next.recorded) fail("cut frames never recorded");
  endtask

  // ---------------------------------------------------------------------------
  // Multicast copies at the last cell
  // ---------------------------------------------------------------------------
  // Two closed queues reserve more cells than the buffer holds, and every
  // frame is a copy to both. Writes with held records take the buffer to its
  // last cell, the records then admit both copies of every whole frame, and
  // a second burst of writes is cut while those copies wait. The queues then
  // drain with half the jobs discarded, so copies are dropped while other
  // copies of their frames are read.
  task automatic run_multicast_full();
    int q1;
    int q2;
    int copies_waiting;
    int start_step;
    mode = MODE_MULTICAST_FULL;
    default_controls();
    q1 = queue_of(1, 4);
    q2 = queue_of(2, 4);
    set_reservation(q1, NUM_CELLS, NUM_DESC);
    set_reservation(q2, NUM_CELLS, NUM_DESC);
    closed[q1]      = 1'b1;
    closed[q2]      = 1'b1;
    discard_percent = 0;
    record_burst    = NUM_CELLS;
    cut_frames      = 0;
    cut_words       = 0;
    start_step      = step;
    for (int burst = 0; burst < 2; burst++) begin
      int cut_before;
      cut_before = cut_frames;
      writes_on  = 1'b1;
      while (cut_frames < cut_before + 4) begin
        run_steps(1);
        if (step - start_step > 8 * NUM_CELLS) fail("multicast case never reached the last cell");
      end
      writes_on = 1'b0;
      while (!writes_idle() || last_write_frame != null) run_steps(1);
      while (!settled()) run_steps(1);
      copies_waiting = queue_copies[q1].size() + queue_copies[q2].size();
      $display("multicast full: burst %0d, %0d frames cut, %0d copies waiting, %0d cells taken",
               burst, cut_frames, copies_waiting, owner.num());
    end
    if (copies_waiting == 0) fail("no multicast copy waited at the last cell");
    discard_percent = 50;
    drain("multicast full");
    set_reservation(q1, CELL_RESERVE, DESC_RESERVE);
    set_reservation(q2, CELL_RESERVE, DESC_RESERVE);
  endtask

  // Nothing moving except frames parked on closed queues
  function automatic bit settled();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c] != null || channel_jobs[c].size() != 0) return 1'b0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!closed[q] && queue_copies[q].size() != 0) return 1'b0;
    end
    return ready_records.size() == 0 && record_pipe.size() == 0 && late_step.size() == 0
        && u_dut.rel_adm_pending == '0 && !u_dut.rd_ref_valid
        && !u_dut.ref_adm_uncharge_valid && !u_dut.u_refcount.op_valid_s1
        && !u_dut.u_refcount.op_valid && !u_dut.u_refcount.dec_valid_s1
        && u_dut.u_refcount.deciding_q == '0;
  endfunction

  // Queue counters split as the specification says, and the pool sums
  task automatic check_counters(string phase);
    longint shared_sum;
    longint desc_shared_sum;
    shared_sum      = 0;
    desc_shared_sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int reserve;
      int desc_reserve;
      reserve      = cell_reserve_model[q];
      desc_reserve = desc_reserve_model[q];
      shared_sum      += shared_of(early_total[q], reserve);
      desc_shared_sum += shared_of(early_desc[q], desc_reserve);
      if (early_total[q] != 0 || early_desc[q] != 0) begin
        reg_write(ADDR_QUEUE_INDEX, q);
        expect_reg(ADDR_QUEUE_CELL_RUSED, early_total[q] - int'(shared_of(early_total[q], reserve)),
                   "QUEUE_CELL_RESERVED_USED");
        expect_reg(ADDR_QUEUE_CELL_SUSED, int'(shared_of(early_total[q], reserve)),
                   "QUEUE_CELL_SHARED_USED");
        expect_reg(ADDR_QUEUE_DESC_RUSED,
                   early_desc[q] - int'(shared_of(early_desc[q], desc_reserve)),
                   "QUEUE_DESC_RESERVED_USED");
        expect_reg(ADDR_QUEUE_DESC_SUSED, int'(shared_of(early_desc[q], desc_reserve)),
                   "QUEUE_DESC_SHARED_USED");
      end
    end
    expect_reg(ADDR_SHARED_USED, int'(shared_sum), "SHARED_USED");
    expect_reg(ADDR_DESC_SHARED_USED, int'(desc_shared_sum), "DESC_SHARED_USED");
    $display("%s: counters match, %0d cells and %0d descriptors in the shared pool", phase,
             shared_sum, desc_shared_sum);
  endtask

  // Back to the state after reset, as the unit is
  function automatic void reset_model();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      active[c]            = null;
      outstanding[c]       = 0;
      occupancy[c]         = 0;
      drained_recent[c][0] = 0;
      drained_recent[c][1] = 0;
      tx_write_before[c]   = 0;
      channel_jobs[c].delete();
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_copies[q].delete();
      early_total[q]        = 0;
      late_total[q]         = 0;
      early_desc[q]         = 0;
      late_desc[q]          = 0;
      cell_reserve_model[q] = CELL_RESERVE;
      desc_reserve_model[q] = DESC_RESERVE;
    end
    last_write_frame = null;
    last_write_start = 1'b0;
    handed_step.delete();
    handed_cells.delete();
    handed_old     = 0;
    released_total = 0;
    ready_records.delete();
    record_pipe.delete();
    record_pipe_step.delete();
    owner.delete();
    late_step.delete();
    late_queue.delete();
    late_cells.delete();
    late_descs.delete();
    tx_schedule.delete();
    shift_model = 0;
    pool_model  = POOL_RESET;
    dpool_model = DPOOL_RESET;
    for (int c = 0; c < NUM_CHANNELS; c++) segment_model[c] = 1'b0;
    closed_model = 0;
  endfunction

  task automatic run_reset_in_traffic();
    int init_count;
    mode = MODE_RANDOM;
    default_controls();
    writes_on = 1'b1;
    run_steps(3000);

    // reset with frames arriving, queued and being read
    traffic_on = 1'b0;
    @(negedge clk);
    rst_n            = 1'b0;
    fwd_bm_wr_valid  = 1'b0;
    psfp_bm_rec_valid = 1'b0;
    qm_bm_job_valid  = 1'b0;
    edit_bm_tx_write = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) tx_free[c] = 6'(tx_depth(c));
    pmac_busy = '1;
    reset_model();
    repeat (3) @(negedge clk);

    // a register read in the first cycle after the reset
    rst_n             = 1'b1;
    mgmt_bm_req.valid = 1'b1;
    mgmt_bm_req.write = 1'b0;
    mgmt_bm_req.addr  = REG_AW'(ADDR_SHARED_POOL);
    @(negedge clk);
    init_count = 1;
    if (!bm_mgmt_rsp.ready || bm_mgmt_rsp.error || int'(bm_mgmt_rsp.rdata) != POOL_RESET) begin
      fail("register read in the first cycle after reset not answered");
    end
    mgmt_bm_req = '0;
    while (!bm_init_done) begin
      @(negedge clk);
      init_count++;
      if (init_count > 2 * INIT_CYCLES) fail("init sweep after reset did not end");
    end
    if (init_count != INIT_CYCLES) begin
      fail($sformatf("init after reset took %0d cycles, expected %0d", init_count, INIT_CYCLES));
    end

    traffic_on = 1'b1;
    default_controls();
    writes_on = 1'b1;
    run_steps(5000);
    drain("reset");
  endtask

  function automatic bit writes_idle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int cpu_copies_waiting();
    int count;
    count = 0;
    for (int t = 0; t < NUM_CLASSES; t++) count += queue_copies[queue_of(CPU_PORT, t)].size();
    return count;
  endfunction

  function automatic int queue_total(int q);
    return early_total[q];
  endfunction

endmodule
/* verilator lint_on UNUSEDSIGNAL */
