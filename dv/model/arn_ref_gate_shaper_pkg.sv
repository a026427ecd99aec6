// =============================================================================
// arn_ref_gate_shaper_pkg.sv : line shares of strict, CBS and DWRR classes
// =============================================================================

package arn_ref_gate_shaper_pkg;

  // ---------------------------------------------------------------------------
  // Line and credit arithmetic
  // ---------------------------------------------------------------------------
  // Rates are in bits per core cycle. A frame of head length h (after its
  // edit, FCS excluded) takes h + 24 bytes of the line: FCS 4, preamble 8 and
  // an average gap of 12.
  class arn_ref_shaper;
    static function real line_bits();
      return 10.0e9 / 450.0e6;
    endfunction

    static function real slope_bits(longint idle_slope);
      return real'(idle_slope) / 65536.0;
    endfunction

    static function real wire_bits(int head);
      return 8.0 * real'(head + 24);
    endfunction

    // Bits charged for a frame at its pick
    static function real charged_bits(int head, int wire_overhead);
      return 8.0 * real'(head + wire_overhead);
    endfunction

    // A backlogged credit-based class gains IDLE_SLOPE every cycle and pays
    // the charged bits of each frame, so over a long run it sends its idle
    // slope in charged bits. Its rate on the wire scales by wire over charged.
    static function real cbs_rate(longint idle_slope, int head, int wire_overhead);
      return slope_bits(idle_slope) * wire_bits(head) / charged_bits(head, wire_overhead);
    endfunction

    // The line model paces picks at LINE_RATE in charged bytes, so a
    // backlogged line carries wire over charged of its rate.
    static function real paced_share(int head, int wire_overhead);
      return wire_bits(head) / charged_bits(head, wire_overhead);
    endfunction

    // With loCredit below the charge, each frame leaves the credit at minus
    // loCredit and the class waits loCredit / IDLE_SLOPE cycles, plus up to
    // wait_cycles for the line, before its next pick. Returns the rates for
    // no wait and for the longest wait.
    static function void lo_rates(longint idle_slope, longint lo_credit, int head,
                                  real wait_cycles, output real fastest, output real slowest);
      real recovery = real'(lo_credit) / slope_bits(idle_slope);
      real frame    = wire_bits(head) / line_bits();
      if (recovery < frame) recovery = frame;
      fastest = wire_bits(head) / recovery;
      slowest = wire_bits(head) / (recovery + wait_cycles);
    endfunction

    // Frames sent back to back by a class whose credit stands at hiCredit
    // when a higher class stops blocking it. The credit is tested at each
    // pick, the charge taken, and IDLE_SLOPE added over the frame's line
    // time. margin is the smallest distance of a tested credit from 0.
    static function int hi_burst(longint idle_slope, longint hi_credit, longint lo_credit,
                                 int head, int wire_overhead, output real margin);
      real credit = real'(hi_credit);
      int  count  = 0;
      margin = 1.0e18;
      forever begin
        if ((credit < 0.0 ? -credit : credit) < margin) margin = credit < 0.0 ? -credit : credit;
        if (credit < 0.0 || count > 1000) break;
        count++;
        credit -= charged_bits(head, wire_overhead);
        if (credit < -real'(lo_credit)) credit = -real'(lo_credit);
        credit += slope_bits(idle_slope) * wire_bits(head) / line_bits();
        if (credit > real'(hi_credit)) credit = real'(hi_credit);
      end
      return count;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Order of picks on one port, cycle by cycle
  // ---------------------------------------------------------------------------
  // Every queue holds its frames from cycle 0, when the gates open, so the
  // order follows from the rules of selection, the line model, the credit
  // and the deficits alone. Cycle 0 is the first cycle in which a pick can
  // be made. Fixed-point values keep 16 fraction bits as the registers do.
  class arn_ref_shaper_sequence;
    localparam int CLASSES     = 8;
    localparam int STRICT      = 0;
    localparam int CREDIT      = 1;
    localparam int BEST_EFFORT = 2;

    // Settings of the port
    longint line_rate     = 64'h2C71C;
    longint select_lead   = 192;
    longint wire_overhead = 24;
    int     pick_spacing  = 7;
    int     mode[CLASSES];
    longint idle_slope[CLASSES];
    longint hi_credit[CLASSES];
    longint lo_credit[CLASSES];
    longint quantum[CLASSES];
    int     heads[CLASSES][$];

    // The DWRR pointer state at cycle 0 is not specified, so the first
    // best-effort class served is a setting, with its quantum added
    int     first_best_effort;

    // Credit of this class in every cycle, 16 fraction bits
    int     traced_class;
    longint credit_trace[$];

    // Picks and the least distance of a tested credit from 0, in cycles of
    // idle slope
    int     pick_class[$];
    longint pick_cycle[$];
    int     pick_head[$];
    real    least_margin;

    function new();
      foreach (mode[c]) begin
        mode[c]       = STRICT;
        idle_slope[c] = 0;
        hi_credit[c]  = 64'h7F_FFFF;
        lo_credit[c]  = 64'h7F_FFFF;
        quantum[c]    = 9216;
      end
      traced_class      = -1;
      first_best_effort = 0;
    endfunction

    function int next_best_effort(int from);
      for (int step = 1; step <= CLASSES; step++) begin
        int tclass;
        tclass = (from + step) % CLASSES;
        if (mode[tclass] == BEST_EFFORT && heads[tclass].size() > 0) return tclass;
      end
      return -1;
    endfunction

    function void run(longint cycle_limit);
      longint credit[CLASSES];
      longint deficit[CLASSES];
      longint owed;
      longint last_pick;
      int     pointer;
      int     waiting;

      foreach (credit[c]) begin
        credit[c]  = 0;
        deficit[c] = 0;
      end
      pointer          = first_best_effort;
      deficit[pointer] = quantum[pointer];
      owed             = 0;
      last_pick        = -longint'(pick_spacing);
      least_margin     = 1.0e18;
      waiting          = 0;
      foreach (heads[c]) waiting += heads[c].size();

      for (longint cycle = 0; cycle < cycle_limit && waiting > 0; cycle++) begin
        int pick;

        // credits
        foreach (credit[c]) begin
          if (mode[c] != CREDIT) continue;
          if (heads[c].size() > 0) begin
            credit[c] += idle_slope[c];
            if (credit[c] > hi_credit[c] << 16) credit[c] = hi_credit[c] << 16;
          end else if (credit[c] < 0) begin
            credit[c] += idle_slope[c];
            if (credit[c] > 0) credit[c] = 0;
          end else begin
            credit[c] = 0;
          end
        end
        if (traced_class >= 0) credit_trace.push_back(credit[traced_class]);

        // line model
        owed = owed > line_rate ? owed - line_rate : 0;
        if (owed > select_lead << 16 || cycle < last_pick + pick_spacing) continue;

        // strict and credit-based classes by priority
        pick = -1;
        for (int c = CLASSES - 1; c >= 0 && pick < 0; c--) begin
          if (mode[c] == BEST_EFFORT || heads[c].size() == 0) continue;
          if (mode[c] == CREDIT) begin
            real margin;
            margin = real'(credit[c] < 0 ? -credit[c] : credit[c]) / real'(idle_slope[c]);
            if (margin < least_margin) least_margin = margin;
            if (credit[c] < 0) continue;
          end
          pick = c;
        end

        // DWRR
        if (pick < 0 && next_best_effort(pointer) >= 0) begin
          if (mode[pointer] != BEST_EFFORT || heads[pointer].size() == 0) begin
            pointer = next_best_effort(pointer);
            deficit[pointer] += quantum[pointer];
          end
          while (deficit[pointer] < heads[pointer][0]) begin
            pointer = next_best_effort(pointer);
            deficit[pointer] += quantum[pointer];
          end
          pick = pointer;
        end
        if (pick < 0) continue;

        // charge the pick
        pick_class.push_back(pick);
        pick_cycle.push_back(cycle);
        pick_head.push_back(heads[pick][0]);
        owed += longint'(heads[pick][0] + wire_overhead) << 16;
        if (mode[pick] == CREDIT) begin
          credit[pick] -= (8 * (longint'(heads[pick][0]) + wire_overhead)) << 16;
          if (credit[pick] < -(lo_credit[pick] << 16)) credit[pick] = -(lo_credit[pick] << 16);
        end
        if (mode[pick] == BEST_EFFORT) deficit[pick] -= heads[pick][0];
        void'(heads[pick].pop_front());
        if (mode[pick] == BEST_EFFORT && heads[pick].size() == 0) deficit[pick] = 0;
        last_pick = cycle;
        waiting--;
      end
    endfunction

    // Least and greatest whole-bit credit of the traced class over a range of
    // cycles. Before cycle 0 the credit is held at 0 behind the closed gates.
    function void credit_range(longint first, longint last, output longint least,
                               output longint most);
      least = 64'h7FFF_FFFF_FFFF_FFFF;
      most  = -64'h7FFF_FFFF_FFFF_FFFF;
      if (first < 0) begin
        least = 0;
        most  = 0;
        first = 0;
      end
      if (last >= credit_trace.size()) last = credit_trace.size() - 1;
      for (longint cycle = first; cycle <= last; cycle++) begin
        longint bits;
        bits = credit_trace[cycle] >>> 16;
        if (bits < least) least = bits;
        if (bits > most) most = bits;
      end
    endfunction
  endclass

endpackage
