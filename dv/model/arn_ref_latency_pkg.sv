// =============================================================================
// arn_ref_latency_pkg.sv : latency bounds of reserved streams
// =============================================================================

package arn_ref_latency_pkg;

  // ---------------------------------------------------------------------------
  // Terms of one egress port
  // ---------------------------------------------------------------------------
  // Times are in ns, sizes in bytes and rates in bits/ns. The values are the
  // register settings of the port, converted as the Egress Scheduler
  // document states them.
  class arn_latency_terms;
    real residence_ns;
    real byte_ns        = 52429.0 / 65536.0;
    real wire_overhead  = 24.0;
    real select_lead    = 192.0;
    real line_rate      = 10.0;
    real core_period_ns = 1000.0 / 450.0;
    real min_latency_ns = 80.0;
    real spread_ns      = 64.0;
    real open_lead_ns   = 16.0;
    real guard_band     = 0.0;

    // Cut of a preemptable frame: 124 bytes ahead of its next permitted cut
    real cut_bytes      = 124.0;

    function real wire_bytes(real head_length);
      return head_length + wire_overhead;
    endfunction

    function real slope_of(longint idle_slope);
      return real'(idle_slope) / 65536.0 / core_period_ns;
    endfunction

    // Largest interfering frame, from the MAX_SDU of the classes it is taken
    // over. With preemption, only lower express classes count in full.
    function real interference(real largest_sdu, bit preemption = 0,
                               real largest_express_sdu = 0.0);
      real cut;
      if (!preemption) return wire_bytes(largest_sdu);
      cut = wire_bytes(cut_bytes);
      return wire_bytes(largest_express_sdu) > cut ? wire_bytes(largest_express_sdu) : cut;
    endfunction

    // Highest strict class, its gate open throughout
    function real strict_bound(real interfering, real burst);
      return residence_ns + (select_lead + interfering + burst) * byte_ns;
    endfunction

    // hiCredit of IEEE 802.1Q Annex L for the interference of this port, in
    // bits: the highest credit-based class, or one below class h
    function real top_hi_credit(real slope, real interfering);
      return slope * (select_lead + interfering) * byte_ns;
    endfunction

    function real lower_hi_credit(real slope, real interfering, real higher_slope,
                                  real higher_sdu);
      return slope * ((select_lead + interfering) * 8.0 / (line_rate - higher_slope) +
                      wire_bytes(higher_sdu) * byte_ns);
    endfunction

    // Service time X of a credit-based class once the interference has passed
    function real credit_service_ns(real hi_credit, real burst, real slope);
      return (hi_credit + 8.0 * burst) / slope;
    endfunction

    // A closed time G of the class's own gate as the selection sees it. It
    // begins once the largest frame of the class no longer fits and ends
    // when the opening is shown. The 11 ns are the 3-ns bound on the core
    // period in the open time and the 8 ns by which an opening can be late.
    function real stretched_closed_ns(real closed_ns, real largest_sdu);
      return closed_ns + window_loss_ns() + (wire_bytes(largest_sdu) + guard_band) * byte_ns + 11.0;
    endfunction

    // Open time left between two stretched closed times, which must be
    // positive
    function real usable_open_ns(real closed_ns, real open_ns, real largest_sdu);
      return open_ns - (stretched_closed_ns(closed_ns, largest_sdu) - closed_ns);
    endfunction

    // Closed times that the service of a frame meets, none with the gate
    // open throughout
    function int closed_times_met(real hi_credit, real burst, real slope, real closed_ns,
                                  real open_ns, real largest_sdu);
      if (closed_ns <= 0.0) return 0;
      return 1 + int'($floor(credit_service_ns(hi_credit, burst, slope) /
                             usable_open_ns(closed_ns, open_ns, largest_sdu)));
    endfunction

    // closed_ns is the longest time the class's gate is closed in the list
    // and open_ns the shortest time it is open
    function real credit_bound(real hi_credit, real burst, real slope, real closed_ns = 0.0,
                               real open_ns = 0.0, real largest_sdu = 0.0);
      real service;
      int  met;
      service = credit_service_ns(hi_credit, burst, slope);
      met     = closed_times_met(hi_credit, burst, slope, closed_ns, open_ns, largest_sdu);
      if (met == 0) return residence_ns + service;
      return residence_ns + service + real'(met) * stretched_closed_ns(closed_ns, largest_sdu);
    endfunction

    // Scheduled class: window W in a cycle C, frame of head length L with
    // B bytes of its class ahead
    function real window_loss_ns();
      return min_latency_ns + spread_ns - open_lead_ns;
    endfunction

    function bit window_holds(real window_ns, real head_length, real burst);
      return (burst + wire_bytes(head_length) + guard_band) * byte_ns <= window_ns - window_loss_ns();
    endfunction

    function real scheduled_bound(real cycle_ns, real window_ns, real head_length, real burst);
      return residence_ns + (cycle_ns - window_ns) + window_loss_ns() +
             (wire_bytes(head_length) + guard_band + burst) * byte_ns + 8.0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Arrival curve of one class
  // ---------------------------------------------------------------------------
  // Arrivals conform to a burst and a rate when in every interval [t1, t2]
  // they bring at most burst + rate x (t2 - t1) / 8 bytes. The arrivals must
  // be added in time order.
  class arn_arrival_curve;
    real    rate;
    real    low_mark;
    real    total;
    real    worst_burst;
    longint count;

    function new(real bits_per_ns);
      rate        = bits_per_ns;
      low_mark    = 0.0;
      total       = 0.0;
      worst_burst = 0.0;
      count       = 0;
    endfunction

    // Smallest burst that the arrivals so far need
    function void add(real time_ns, real bytes);
      real prior;
      real later;
      prior = total - rate * time_ns / 8.0;
      if (count == 0 || prior < low_mark) low_mark = prior;
      total += bytes;
      later  = total - rate * time_ns / 8.0;
      if (later - low_mark > worst_burst) worst_burst = later - low_mark;
      count++;
    endfunction
  endclass

endpackage
