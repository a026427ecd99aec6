// =============================================================================
// arn_ref_gate_pkg.sv : gate control list schedule model
// =============================================================================

package arn_ref_gate_pkg;

  // PTP times are whole nanoseconds since the epoch of the time base
  typedef struct {
    longint          time_ns;
    logic      [7:0] gates;
  } gate_event_t;

  // ---------------------------------------------------------------------------
  // One gate control list
  // ---------------------------------------------------------------------------
  class arn_gate_list;
    logic   [7:0] gates[$];
    int           operation[$];
    longint       interval[$];
    longint       cycle_time;
    longint       extension;
    longint       base_ns;

    function int length();
      return gates.size();
    endfunction

    function void add(logic [7:0] states, longint interval_ns, int op = 0);
      gates.push_back(states);
      interval.push_back(interval_ns);
      operation.push_back(op);
    endfunction

    function longint total();
      longint sum = 0;
      foreach (interval[k]) sum += interval[k];
      return sum;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Schedule of one port
  // ---------------------------------------------------------------------------
  class arn_ref_gate;
    gate_event_t events[$];

    // Times of events placed only to within a register write, such as the
    // gates opening when GATE_ENABLED is cleared
    longint      loose_ns[$];

    // First cycle start at or after the search point
    static function longint first_start(longint base_ns, longint cycle_ns, longint point_ns);
      longint cycles;
      if (point_ns <= base_ns) return base_ns;
      cycles = (point_ns - base_ns + cycle_ns - 1) / cycle_ns;
      return base_ns + cycles * cycle_ns;
    endfunction

    function void clear();
      events.delete();
      loose_ns.delete();
    endfunction

    // Constant states from a time on
    function void hold(longint time_ns, logic [7:0] states);
      events.push_back('{time_ns: time_ns, gates: states});
    endfunction

    // Constant states from a time on, in place of the events after it
    function void stop(longint time_ns, logic [7:0] states, bit loose = 0);
      while (events.size() > 0 && events[events.size() - 1].time_ns >= time_ns) begin
        void'(events.pop_back());
      end
      events.push_back('{time_ns: time_ns, gates: states});
      if (loose) loose_ns.push_back(time_ns);
    endfunction

    function bit is_loose(longint time_ns);
      foreach (loose_ns[k]) if (loose_ns[k] == time_ns) return 1;
      return 0;
    endfunction

    // Start of the open period of a class that holds at an event, or the
    // time of the first event when the class is open from the start
    function longint opening_before(int index, int tclass);
      int k = index;
      while (k > 0 && events[k - 1].gates[tclass]) k--;
      return events[k].time_ns;
    endfunction

    // First event after an index that closes a class, -1 when none follows
    function longint close_after(int index, int tclass);
      for (int k = index + 1; k < events.size(); k++) begin
        if (!events[k].gates[tclass]) return events[k].time_ns;
      end
      return -1;
    endfunction

    // First event after an index that opens a class, -1 when none follows
    function longint opening_after(int index, int tclass);
      for (int k = index + 1; k < events.size(); k++) begin
        if (events[k].gates[tclass]) return events[k].time_ns;
      end
      return -1;
    endfunction

    // Cycles of a list from its start. The cycle in which the change time
    // falls, within the cycle time and its extension, ends at the change
    // time with its last started entry held. Without a change the cycles
    // run until stop_ns.
    function longint run(arn_gate_list list, longint start_ns, longint stop_ns,
                         longint change_ns = -1);
      longint cycle_start;
      bit     last;
      cycle_start = start_ns;
      forever begin
        longint offset = 0;
        last = change_ns >= 0 &&
               change_ns <= cycle_start + list.cycle_time + list.extension;
        for (int k = 0; k < list.length(); k++) begin
          if (offset >= list.cycle_time) break;
          if (last && cycle_start + offset >= change_ns) break;
          events.push_back('{time_ns: cycle_start + offset, gates: list.gates[k]});
          offset += list.interval[k];
        end
        if (last) return change_ns;
        cycle_start += list.cycle_time;
        if (change_ns < 0 && cycle_start >= stop_ns) return cycle_start;
      end
    endfunction

    // Index of the event in force at a time, -1 before the first
    function int index_at(real time_ns);
      int low  = 0;
      int high = events.size() - 1;
      if (events.size() == 0 || time_ns < real'(events[0].time_ns)) return -1;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (real'(events[middle].time_ns) <= time_ns) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    function logic [7:0] state_at(real time_ns);
      int index = index_at(time_ns);
      return index < 0 ? 8'hFF : events[index].gates;
    endfunction

    // Error of an observed state at a time: 0 when it is the scheduled one,
    // otherwise the signed distance to the nearest transition that explains
    // it (positive late, negative early), or a huge value when none within
    // the search reach does.
    function real explain(real time_ns, logic [7:0] seen, real reach_ns);
      int  index = index_at(time_ns);
      real best  = 1.0e18;
      if (state_at(time_ns) == seen) return 0.0;
      // late: an earlier event's predecessor still shown
      for (int k = index; k > 0; k--) begin
        real boundary = real'(events[k].time_ns);
        if (time_ns - boundary > reach_ns) break;
        if (events[k - 1].gates == seen && events[k].gates != seen) begin
          best = time_ns - boundary;
          break;
        end
      end
      // early: a later event already shown
      for (int k = index + 1; k < events.size(); k++) begin
        real boundary = real'(events[k].time_ns);
        if (boundary - time_ns > reach_ns) break;
        if (events[k].gates == seen) begin
          if (boundary - time_ns < (best < 0 ? -best : best)) best = -(boundary - time_ns);
          break;
        end
      end
      return best;
    endfunction
  endclass

endpackage
