// =============================================================================
// arn_ref_stream_pkg.sv : stream identification and policing model
// =============================================================================

package arn_ref_stream_pkg;
  import arn_pkg::NUM_PORTS;
  import arn_pkg::NUM_DEST;
  import arn_pkg::CPU_PORT;
  import arn_ref_frame_pkg::*;

  localparam longint XGMII_WORD_PS = 6_400;

  // ---------------------------------------------------------------------------
  // Counters and verdicts
  // ---------------------------------------------------------------------------
  typedef enum int {
    STREAM_MATCHING        = 0,
    STREAM_PASSING         = 1,
    STREAM_NOT_PASSING     = 2,
    STREAM_PASSING_SDU     = 3,
    STREAM_NOT_PASSING_SDU = 4,
    STREAM_RED             = 5
  } stream_counter_e;

  typedef enum int {
    STREAM_NONE,
    STREAM_PASS,
    STREAM_DROP_SDU,
    STREAM_DROP_GATE,
    STREAM_DROP_METER
  } stream_verdict_e;

  typedef enum int {
    METER_GREEN,
    METER_YELLOW,
    METER_RED
  } meter_color_e;

  // ---------------------------------------------------------------------------
  // Stream filter
  // ---------------------------------------------------------------------------
  class arn_stream_filter;
    int                gate           = -1;
    int                meter          = -1;
    int                max_sdu;
    bit                block_oversize;
    int                recovery       = -1;
    bit                seqgen;
    bit [NUM_DEST-1:0] split_mask;
    bit [NUM_DEST-1:0] rtag_mask;
  endclass

  // ---------------------------------------------------------------------------
  // FRER recovery function, vector algorithm
  // ---------------------------------------------------------------------------
  typedef enum int {
    FRER_OUT_OF_ORDER  = 0,
    FRER_PASSED        = 1,
    FRER_DISCARDED     = 2,
    FRER_LOST          = 3,
    FRER_TAGLESS       = 4,
    FRER_RESETS        = 5,
    FRER_LATENT_RESETS = 6,
    FRER_ROGUE         = 7
  } frer_counter_e;

  class arn_recovery;
    int          history_length = 2;
    bit          take_no_sequence;
    bit          take_any       = 1;
    int          recov_seq;
    bit [63:0]   history;
    longint      counters[8];

    // Reset timeout in core cycles, 0 stopped. Decision cycles are known to
    // within slack cycles, so a frame that close to the deadline is counted
    // as a race.
    longint      reset_period;
    bit          armed;
    longint      deadline;
    longint      slack;
    int          races;

    // Latent-error accumulator, kept only while latent_enable is set
    bit          latent_enable;
    int          latent_paths;
    longint      latent_accumulator;

    // Timeout due at a decision cycle, applied before the frame
    function void expire(longint cycle);
      if (!armed) return;
      if (cycle > deadline - slack && cycle < deadline + slack) races++;
      if (cycle < deadline) return;
      take_any = 1;
      history  = '0;
      armed    = 0;
      counters[FRER_RESETS]++;
    endfunction

    function void restart(longint cycle);
      if (reset_period == 0) return;
      armed    = 1;
      deadline = cycle + reset_period;
    endfunction

    // Decision with the reset timeout, at the frame's decision cycle
    function bit decide_at(bit rtag_present, int number, longint cycle);
      bit passed;
      expire(cycle);
      passed = decide(rtag_present, number);
      if (passed && rtag_present) restart(cycle);
      return passed;
    endfunction

    // Returns 1 when the frame passes
    function bit decide(bit rtag_present, int number);
      int delta;
      if (!rtag_present) begin
        counters[FRER_TAGLESS]++;
        return take_no_sequence;
      end
      if (take_any) begin
        recov_seq = number;
        history   = 64'h1;
        take_any  = 0;
        counters[FRER_PASSED]++;
        if (latent_enable) latent_accumulator += latent_paths - 1;
        return 1;
      end
      delta = int'(16'(number - recov_seq));
      if (delta >= 32768) delta -= 65536;
      if (delta >= history_length || delta <= -history_length) begin
        counters[FRER_ROGUE]++;
        return 0;
      end
      if (delta <= 0) begin
        if (history[-delta]) begin
          counters[FRER_DISCARDED]++;
          if (latent_enable) latent_accumulator -= 1;
          return 0;
        end
        history[-delta] = 1'b1;
        counters[FRER_PASSED]++;
        counters[FRER_OUT_OF_ORDER]++;
        if (latent_enable) latent_accumulator += latent_paths - 1;
        return 1;
      end
      for (int k = history_length - delta; k < history_length; k++) begin
        if (!history[k]) counters[FRER_LOST]++;
      end
      history = history << delta;
      history[0] = 1'b1;
      for (int k = history_length; k < 64; k++) history[k] = 1'b0;
      recov_seq = number;
      counters[FRER_PASSED]++;
      if (latent_enable) latent_accumulator += latent_paths - 1;
      return 1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stream gate: administrative state, then the committed lists in order
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     open;
    bit     ipv_valid;
    int     ipv;
    longint interval_ns;
  } arn_gate_entry_t;

  typedef struct packed {
    bit       open;
    bit       ipv_valid;
    bit [2:0] ipv;
  } arn_gate_state_t;

  class arn_gate_list;
    longint          change_ns;
    longint          cycle_ns;
    longint          extension_ns;
    arn_gate_entry_t entries[$];
    arn_gate_state_t admin;

    // State at an offset into one cycle; a list of length 0 holds the
    // administrative state
    function arn_gate_state_t state_in_cycle(longint offset_ns);
      arn_gate_state_t state;
      longint          end_ns;
      state  = admin;
      end_ns = 0;
      foreach (entries[i]) begin
        state.open      = entries[i].open;
        state.ipv_valid = entries[i].ipv_valid;
        state.ipv       = entries[i].ipv;
        end_ns += entries[i].interval_ns;
        if (offset_ns < end_ns) break;
      end
      return state;
    endfunction

    // Start of the cycle that holds a time, on the list's grid in both
    // directions from its change time
    function longint cycle_start(longint time_ns);
      longint cycles;
      cycles = (time_ns - change_ns) / cycle_ns;
      if (change_ns + cycles * cycle_ns > time_ns) cycles--;
      return change_ns + cycles * cycle_ns;
    endfunction

    function longint grid_at_or_after(longint time_ns);
      longint start;
      start = cycle_start(time_ns);
      return start == time_ns ? start : start + cycle_ns;
    endfunction

    function arn_gate_state_t grid_state(longint stamp_ns);
      return state_in_cycle(stamp_ns - cycle_start(stamp_ns));
    endfunction
  endclass

  // Restart of a gate after a time step: closed without IPV before the
  // first grid start at or after the earliest search point, its list from
  // the restart bound, and either in between
  class arn_gate_restart;
    arn_gate_list list;
    bit           hold;
    longint       first_ns;
    longint       bound_ns;
  endclass

  class arn_stream_gate;
    bit           open = 1;
    bit           ipv_valid;
    int           ipv;
    bit           invalid_rx_enable;
    bit           closed_invalid_rx;
    arn_gate_list lists[$];

    // Restart rule of each time epoch after a step, for a gate with a list
    arn_gate_restart restarts[int];

    // State for a timestamp of a time epoch. undecided is set when the gate
    // may be closed for its restart or open on its list.
    function arn_gate_state_t state_in_epoch(longint stamp_ns, int epoch, output bit undecided);
      arn_gate_restart rule;
      arn_gate_state_t state;
      undecided = 0;
      if (!restarts.exists(epoch)) return state_at(stamp_ns);
      rule  = restarts[epoch];
      if (rule.hold) return rule.list.admin;
      state = '0;
      if (stamp_ns < rule.list.grid_at_or_after(rule.first_ns)) return state;
      state = rule.list.grid_state(stamp_ns);
      if (stamp_ns < rule.bound_ns && state.open) undecided = 1;
      if (stamp_ns < rule.bound_ns && !state.open) state = '0;
      return state;
    endfunction

    // List that runs at a time of an epoch, null for none
    function arn_gate_list running_list(longint time_ns, int epoch);
      arn_gate_list list;
      if (restarts.exists(epoch)) return restarts[epoch].list;
      list = null;
      foreach (lists[i]) if (lists[i].change_ns <= time_ns) list = lists[i];
      return list;
    endfunction

    function bit change_pending(longint time_ns);
      foreach (lists[i]) if (lists[i].change_ns > time_ns) return 1;
      return 0;
    endfunction

    // State for an ingress timestamp in ns. A cycle of a list that would
    // start within the running list's extension before the next change is
    // not started, as OperCycleTimeExtension in IEEE 802.1Q.
    function arn_gate_state_t state_at(longint stamp_ns);
      arn_gate_state_t state;
      int              k;
      longint          start_ns;
      state.open      = open;
      state.ipv_valid = ipv_valid;
      state.ipv       = ipv;
      k = -1;
      foreach (lists[i]) if (lists[i].change_ns <= stamp_ns) k = i;
      if (k < 0) return state;
      start_ns = lists[k].cycle_start(stamp_ns);
      if (k + 1 < lists.size() && start_ns > lists[k].change_ns &&
          start_ns >= lists[k+1].change_ns - lists[k].extension_ns) begin
        return lists[k].state_in_cycle(start_ns - 1 - lists[k].cycle_start(start_ns - 1));
      end
      return lists[k].state_in_cycle(stamp_ns - start_ns);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Two-rate three-colour meter, MEF 10.3 in the units of the policing unit
  // ---------------------------------------------------------------------------
  localparam longint METER_MAX_ELAPSED = (64'd1 << 26) - 1;

  class arn_stream_meter;
    longint cir;
    longint cbs;
    longint eir;
    longint ebs;
    bit     coupling;
    bit     color_aware;
    bit     drop_on_yellow;
    bit     mark_red_enable;

    // Bucket state in 2^-16 byte, as the lowest and highest level that the
    // frame times allow
    longint committed;
    longint committed_high;
    longint excess;
    longint excess_high;
    longint last_cycle;
    bit     mark_red;

    // Unknown elapsed time: the meter is charged only when its rates are 0
    bit     timed;

    // Each frame time is known to within this many cycles of its estimate.
    // A colour that depends on where in that range the frame fell is counted
    // as ambiguous and taken from the middle of the range.
    longint slack;
    int     ambiguous;

    function void load(longint cycle);
      committed      = cbs << 16;
      committed_high = committed;
      excess         = ebs << 16;
      excess_high    = excess;
      last_cycle     = cycle;
      mark_red       = 0;
    endfunction

    function arn_stream_meter clone();
      arn_stream_meter twin;
      twin                 = new();
      twin.cir             = cir;
      twin.cbs             = cbs;
      twin.eir             = eir;
      twin.ebs             = ebs;
      twin.coupling        = coupling;
      twin.color_aware     = color_aware;
      twin.drop_on_yellow  = drop_on_yellow;
      twin.mark_red_enable = mark_red_enable;
      twin.committed       = committed;
      twin.committed_high  = committed_high;
      twin.excess          = excess;
      twin.excess_high     = excess_high;
      twin.last_cycle      = last_cycle;
      twin.mark_red        = mark_red;
      twin.timed           = timed;
      twin.slack           = slack;
      return twin;
    endfunction

    // Refill of both buckets over an elapsed time
    function void refill(longint elapsed, longint c, longint e, output longint c1,
                         output longint e1);
      longint overflow;
      if (elapsed < 0) elapsed = 0;
      if (elapsed > METER_MAX_ELAPSED) elapsed = METER_MAX_ELAPSED;
      c1       = c + ((elapsed * cir) >>> 8);
      overflow = 0;
      if (c1 > (cbs << 16)) begin
        overflow = c1 - (cbs << 16);
        c1       = cbs << 16;
      end
      e1 = e + ((elapsed * eir) >>> 8) + (coupling ? overflow : 0);
      if (e1 > (ebs << 16)) e1 = ebs << 16;
    endfunction

    // Colour of a frame on bucket ranges, -1 when the ranges do not decide it
    function int decide(longint length, bit dei, longint c1_low, longint c1_high,
                        longint e1_low, longint e1_high);
      if (mark_red) return METER_RED;
      if (!(color_aware && dei)) begin
        if (length <= c1_low) return METER_GREEN;
        if (length <= c1_high) return -1;
      end
      if (length <= e1_low) return METER_YELLOW;
      if (length <= e1_high) return -1;
      return METER_RED;
    endfunction

    // Colour of a frame whose time lies between two cycles, state unchanged
    function int predict(int frame_bytes, bit dei, longint cycle_low, longint cycle_high);
      longint c1_low;
      longint c1_high;
      longint e1_low;
      longint e1_high;
      refill(cycle_low - last_cycle - 2 * slack, committed, excess, c1_low, e1_low);
      refill(cycle_high - last_cycle + 2 * slack, committed_high, excess_high, c1_high, e1_high);
      return decide(longint'(frame_bytes) << 16, dei, c1_low, c1_high, e1_low, e1_high);
    endfunction

    function meter_color_e charge(int frame_bytes, bit dei, longint cycle);
      longint       elapsed;
      longint       length;
      longint       c1_low;
      longint       c1_high;
      longint       e1_low;
      longint       e1_high;
      int           decided;
      meter_color_e color;
      elapsed    = cycle - last_cycle;
      last_cycle = cycle;
      refill(elapsed - 2 * slack, committed, excess, c1_low, e1_low);
      refill(elapsed + 2 * slack, committed_high, excess_high, c1_high, e1_high);

      length  = longint'(frame_bytes) << 16;
      decided = decide(length, dei, c1_low, c1_high, e1_low, e1_high);
      if (decided < 0) begin
        ambiguous++;
        decided = decide(length, dei, (c1_low + c1_high) / 2, (c1_low + c1_high) / 2,
                         (e1_low + e1_high) / 2, (e1_low + e1_high) / 2);
      end
      color = meter_color_e'(decided);

      committed      = c1_low;
      committed_high = c1_high;
      excess         = e1_low;
      excess_high    = e1_high;
      case (color)
        METER_GREEN: begin
          committed      -= length;
          committed_high -= length;
        end
        METER_YELLOW: begin
          excess      -= length;
          excess_high -= length;
        end
        default: if (!mark_red && mark_red_enable) mark_red = 1;
      endcase
      if (committed < 0) committed = 0;
      if (excess < 0) excess = 0;
      return color;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stream identification, filters and per-stream counters
  // ---------------------------------------------------------------------------
  class arn_ref_stream;
    int               handle_of[logic [59:0]];
    arn_stream_filter filters[int];
    arn_stream_gate   gates[256];
    arn_stream_meter  meters[512];
    bit               blocked[int];
    bit               counted[int];
    longint           counters[int];
    longint           rx_filter[NUM_DEST];
    longint           rx_sdu[NUM_DEST];
    longint           colors[int];
    arn_recovery      recoveries[256];
    int               generators[int];
    bit [NUM_DEST-1:0] rtag_strip;

    // Ingress timestamp of a frame less the time of its timestamp point at
    // the receive pins, in ps, as measured on trapped frames. Gate verdicts
    // whose state changes within this range are counted as ambiguous.
    longint           stamp_low_ps;
    longint           stamp_high_ps;
    int               gate_ambiguous;

    // Time epochs between steps of the PTP time: the point time from which
    // each applies and the shift of the stamps against epoch 0
    longint           epoch_from_ps[$] = '{0};
    longint           epoch_shift_ps[$] = '{0};

    // Frames that a gate may have dropped for its restart after a step
    arn_frame         gate_questions[$];
    int               gate_question_handles[$];

    // Colour of the last metered frame
    bit               last_metered;
    meter_color_e     last_color;

    function new();
      foreach (gates[g]) gates[g] = new();
      foreach (meters[m]) meters[m] = new();
      foreach (recoveries[r]) recoveries[r] = new();
    endfunction

    // R-tag of a frame: offset of its EtherType 0xF1C1 after any VLAN tag,
    // or -1
    function int rtag_offset(arn_frame item);
      int offset;
      offset = item.is_tagged() ? 16 : 12;
      if (item.get16(offset) == 16'hF1C1) return offset;
      return -1;
    endfunction

    // Next number of a generator
    function int take_sequence(int handle);
      int value;
      if (!generators.exists(handle)) generators[handle] = 0;
      value              = generators[handle];
      generators[handle] = (value + 1) % 65536;
      return value;
    endfunction

    function logic [59:0] key(int vid, logic [47:0] mac);
      return {12'(vid), mac};
    endfunction

    function void insert(int vid, logic [47:0] mac, int handle);
      handle_of[key(vid, mac)] = handle;
    endfunction

    function void remove(int vid, logic [47:0] mac);
      handle_of.delete(key(vid, mac));
    endfunction

    function arn_stream_filter filter(int handle);
      if (!filters.exists(handle)) filters[handle] = new();
      return filters[handle];
    endfunction

    function longint counter(int handle, stream_counter_e which);
      if (!counters.exists(handle * 8 + which)) return 0;
      return counters[handle * 8 + which];
    endfunction

    function void count(int handle, stream_counter_e which);
      int index;
      index = handle * 8 + which;
      counted[handle] = 1;
      if (!counters.exists(index)) counters[index] = 0;
      counters[index]++;
    endfunction

    function longint color_count(int meter, meter_color_e color);
      if (!colors.exists(meter * 4 + color)) return 0;
      return colors[meter * 4 + color];
    endfunction

    function void set_counter(int handle, stream_counter_e which, longint value);
      counted[handle]                = 1;
      counters[handle * 8 + which] = value;
    endfunction

    function void tally_color(int meter, meter_color_e color);
      int index;
      index = meter * 4 + color;
      if (!colors.exists(index)) colors[index] = 0;
      colors[index]++;
    endfunction

    // Stream of a frame, -1 for none. The VID is taken after the PVID
    // substitution, so the caller gives it.
    function int lookup(arn_frame item, int vid);
      logic [59:0] frame_key;
      if (item.ingress_port == CPU_PORT && item.directed) return -1;
      frame_key = key(vid, item.dest_mac());
      if (!handle_of.exists(frame_key)) return -1;
      return handle_of[frame_key];
    endfunction

    // Timestamp point: the first byte after the SFD at the pins, which
    // crosses 0.8 ns per lane after the edge that samples its word and so
    // lies one word after the start character. The driver puts the start
    // word on the pins at start_ps, half a period before that edge.
    function longint point_ps(arn_frame item);
      return item.start_ps + XGMII_WORD_PS / 2 + 800 * item.start_lane + XGMII_WORD_PS;
    endfunction

    function int epoch_of(longint time_ps);
      int epoch;
      epoch = 0;
      foreach (epoch_from_ps[e]) if (epoch_from_ps[e] <= time_ps) epoch = e;
      return epoch;
    endfunction

    // A step of the PTP time that took effect between two simulation times
    // (from_ps to until_ps), with the PTP time of the step's start in the
    // old epoch. Every gate with a running list restarts on its grid.
    function void step(longint shift_ps, longint from_ps, longint until_ps, longint old_low_ns,
                       longint old_high_ns, longint restart_cycles);
      int epoch;
      int previous;
      previous = epoch_from_ps.size() - 1;
      epoch_from_ps.push_back(until_ps);
      epoch_shift_ps.push_back(epoch_shift_ps[previous] + shift_ps);
      epoch = epoch_from_ps.size() - 1;
      foreach (gates[g]) begin
        arn_gate_list    list;
        arn_gate_restart rule;
        list = gates[g].running_list(old_high_ns, previous);
        if (gates[g].change_pending(old_high_ns) && !gates[g].restarts.exists(previous)) begin
          $fatal(1, "gate %0d has a change pending at a step, which the model does not follow", g);
        end
        if (list == null) continue;
        rule          = new();
        rule.list     = list;
        rule.hold     = list.entries.size() == 0 ||
                        (gates[g].restarts.exists(previous) && gates[g].restarts[previous].hold);
        rule.first_ns = old_low_ns + shift_ps / 1000 + 1024;
        rule.bound_ns = old_high_ns + shift_ps / 1000 + 1024 +
                        longint'(real'(restart_cycles) * 2.2222222) + list.cycle_ns;
        gates[g].restarts[epoch] = rule;
      end
    endfunction

    // Gate state at the frame's ingress timestamp
    function arn_gate_state_t gate_verdict(arn_stream_gate gate, arn_frame item,
                                           output bit undecided);
      arn_gate_state_t early;
      arn_gate_state_t late;
      longint          low_ns;
      longint          high_ns;
      longint          at_ps;
      int              epoch;
      bit              early_open;
      bit              late_open;
      at_ps   = point_ps(item);
      epoch   = epoch_of(at_ps);
      low_ns  = floor_ns(at_ps + stamp_low_ps + epoch_shift_ps[epoch]);
      high_ns = floor_ns(at_ps + stamp_high_ps + epoch_shift_ps[epoch]);
      early   = gate.state_in_epoch(low_ns, epoch, early_open);
      late    = gate.state_in_epoch(high_ns, epoch, late_open);
      if (early != late) gate_ambiguous++;
      undecided = early_open || late_open;
      return late;
    endfunction

    function longint floor_ns(longint time_ps);
      return time_ps >= 0 ? time_ps / 1000 : -((999 - time_ps) / 1000);
    endfunction

    // Checks of a frame with a stream, in the order of the specification.
    // cycle is the meter time of the frame; meters with a rate are charged
    // only when timed is set, and otherwise the frame is left undecided.
    function stream_verdict_e check(int handle, arn_frame item, bit dei, longint cycle,
                                    output bit ipv_valid, output int ipv,
                                    output bit undecided);
      arn_stream_filter settings;
      int               length;
      ipv_valid = 0;
      ipv          = 0;
      undecided    = 0;
      last_metered = 0;
      settings     = filter(handle);
      length       = item.data.size();
      count(handle, STREAM_MATCHING);

      if (blocked.exists(handle) && blocked[handle]) begin
        count(handle, STREAM_NOT_PASSING_SDU);
        rx_sdu[item.ingress_port]++;
        return STREAM_DROP_SDU;
      end
      if (settings.max_sdu != 0 && length > settings.max_sdu) begin
        if (settings.block_oversize) blocked[handle] = 1;
        count(handle, STREAM_NOT_PASSING_SDU);
        rx_sdu[item.ingress_port]++;
        return STREAM_DROP_SDU;
      end
      count(handle, STREAM_PASSING_SDU);

      if (settings.gate >= 0) begin
        arn_stream_gate  gate;
        arn_gate_state_t state;
        bit gate_undecided;
        gate  = gates[settings.gate];
        state = gate_verdict(gate, item, gate_undecided);
        if (gate_undecided && state.open && !gate.closed_invalid_rx) begin
          if (gate.invalid_rx_enable) begin
            $fatal(1, "gate %0d with INVALID_RX_ENABLE has an undecided verdict", settings.gate);
          end
          if (settings.meter >= 0) begin
            $fatal(1, "stream %0d with a meter has an undecided gate verdict", handle);
          end
          gate_questions.push_back(item);
          gate_question_handles.push_back(handle);
          ipv_valid = state.ipv_valid;
          ipv       = state.ipv;
          undecided = 1;
          return STREAM_PASS;
        end
        if (!state.open || gate.closed_invalid_rx) begin
          if (gate.invalid_rx_enable) gate.closed_invalid_rx = 1;
          count(handle, STREAM_NOT_PASSING);
          rx_filter[item.ingress_port]++;
          return STREAM_DROP_GATE;
        end
        ipv_valid = state.ipv_valid;
        ipv       = state.ipv;
      end
      count(handle, STREAM_PASSING);

      if (settings.meter >= 0) begin
        arn_stream_meter meter;
        meter_color_e          color;
        meter = meters[settings.meter];
        if (!meter.timed && (meter.cir != 0 || meter.eir != 0)) begin
          undecided = 1;
          return STREAM_PASS;
        end
        color        = meter.charge(length + 4, dei, cycle);
        last_metered = 1;
        last_color   = color;
        tally_color(settings.meter, color);
        if (color == METER_RED || (color == METER_YELLOW && meter.drop_on_yellow)) begin
          count(handle, STREAM_RED);
          rx_filter[item.ingress_port]++;
          return STREAM_DROP_METER;
        end
      end
      return STREAM_PASS;
    endfunction

    // Counts of a frame whose gate verdict was undecided, once it is known
    // whether the frame left
    function void settle_gate(int index, bit passed);
      arn_frame item;
      int       handle;
      item   = gate_questions[index];
      handle = gate_question_handles[index];
      if (passed) begin
        count(handle, STREAM_PASSING);
      end else begin
        count(handle, STREAM_NOT_PASSING);
        rx_filter[item.ingress_port]++;
      end
    endfunction
  endclass

endpackage
