// =============================================================================
// arn_ref_preempt_pkg.sv : mPacket codes, cut rule and gate windows
// =============================================================================

package arn_ref_preempt_pkg;
  import arn_ref_gate_pkg::*;

  // ---------------------------------------------------------------------------
  // mPacket codes
  // ---------------------------------------------------------------------------
  localparam logic [7:0] MM_PREAMBLE      = 8'h55;
  localparam logic [7:0] MM_SMD_E         = 8'hD5;
  localparam logic [7:0] MM_SMD_V         = 8'h07;
  localparam logic [7:0] MM_SMD_R         = 8'h19;
  localparam logic [7:0] MM_SMD_S[4]      = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam logic [7:0] MM_SMD_C[4]      = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam logic [7:0] MM_FRAGMENT[4]   = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam int         MM_VERIFY_BYTES  = 60;
  localparam int         MM_CUT_ALIGN     = 8;

  typedef enum int {
    MM_KIND_EXPRESS,
    MM_KIND_INITIAL,
    MM_KIND_CONTINUATION,
    MM_KIND_VERIFY,
    MM_KIND_RESPOND,
    MM_KIND_UNKNOWN
  } mm_kind_e;

  function automatic int mm_code_of(logic [7:0] value, logic [7:0] codes[4]);
    for (int i = 0; i < 4; i++) if (codes[i] == value) return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC-32 of IEEE 802.3, least significant byte first on the wire
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mm_crc_update(logic [31:0] state, byte unsigned value);
    logic [31:0] next = state ^ 32'(value);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? (next >> 1) ^ 32'hEDB8_8320 : next >> 1;
    end
    return next;
  endfunction

  function automatic logic [31:0] mm_fcs_of(logic [31:0] state);
    return ~state;
  endfunction

  // The last two check bytes of an mCRC are those of the FCS, complemented
  function automatic logic [31:0] mm_mcrc_of(logic [31:0] state);
    return ~state ^ 32'hFFFF_0000;
  endfunction

  // ---------------------------------------------------------------------------
  // Cut rule
  // ---------------------------------------------------------------------------
  function automatic int mm_min_fragment(int add_frag_size);
    return 64 * (1 + add_frag_size) - 4;
  endfunction

  // A fragment that began with byte s of a frame of L bytes may end before
  // byte n
  function automatic bit mm_cut_permitted(int length, int fragment_start, int cut, int minimum);
    return cut % MM_CUT_ALIGN == 0 && cut - fragment_start >= minimum && length - cut >= minimum;
  endfunction

  // ---------------------------------------------------------------------------
  // Open windows of one class
  // ---------------------------------------------------------------------------
  // A byte of the class at PTP time t is accepted when the gate is open at
  // some time in [t - spread, t]. With a guard band of g ns the end of that
  // range moves to t + g on the close side only.
  class arn_ref_gate_windows;
    real open_ns[$];
    real close_ns[$];

    function new(arn_ref_gate schedule, int tclass);
      bit  was_open = 0;
      real from_ns  = 0.0;
      foreach (schedule.events[k]) begin
        bit now_open = schedule.events[k].gates[tclass];
        if (now_open && !was_open) from_ns = real'(schedule.events[k].time_ns);
        if (!now_open && was_open) begin
          open_ns.push_back(from_ns);
          close_ns.push_back(real'(schedule.events[k].time_ns));
        end
        was_open = now_open;
      end
      if (was_open) begin
        open_ns.push_back(from_ns);
        close_ns.push_back(1.0e18);
      end
    endfunction

    // Index of the last window that opens at or before a time, -1 if none
    function int window_at(real time_ns);
      int low  = 0;
      int high = open_ns.size() - 1;
      if (open_ns.size() == 0 || time_ns < open_ns[0]) return -1;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (open_ns[middle] <= time_ns) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    // Least margin of a span of bytes inside one window: the first byte
    // after the opening, the last before the close plus the spread less
    // the guard band. Negative when a byte crosses.
    function real margin(real first_ns, real last_ns, real spread_ns, real guard_ns,
                         output real open_margin, output real close_margin);
      int index = window_at(first_ns);
      if (index < 0) begin
        open_margin  = open_ns.size() > 0 ? first_ns - open_ns[0] : -1.0e18;
        close_margin = 1.0e18;
        return open_margin;
      end
      // windows closer than the spread act as one
      open_margin = first_ns - open_ns[index];
      while (index + 1 < open_ns.size() && open_ns[index + 1] <= close_ns[index] + spread_ns) begin
        index++;
      end
      close_margin = close_ns[index] + spread_ns - guard_ns - last_ns;
      return open_margin < close_margin ? open_margin : close_margin;
    endfunction
  endclass

endpackage
