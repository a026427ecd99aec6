// =============================================================================
// tb_bm_pkg.sv : buffer manager testbench model types
// =============================================================================

package tb_bm_pkg;

  import arn_pkg::*;

  // Class members are used through handles, which lint does not follow, and
  // the classes live in the package rather than in files of their own.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  // ---------------------------------------------------------------------------
  // Frame as written by the ingress model
  // ---------------------------------------------------------------------------
  class frame_c;
    int          id;
    int          channel;
    int          length;
    int          ncells;
    word_data_t  data[$];
    int          cells[$];
    int          written;
    int          dest_mask;
    int          tclass;
    bit          drop;
    int          admit_mask;
    int          copies_left;
    bit          recorded;
    bit          close_hold;
    int          captured;
    int          head;
    bit          cut;
    bit          expect_cut [$];
  endclass

  // ---------------------------------------------------------------------------
  // One copy on an egress queue, and later its job
  // ---------------------------------------------------------------------------
  class copy_c;
    frame_c      frame;
    int          port;
    int          queue;
    int          channel;
    bit          discard;
    bit          multicast;
    edit_t       edit;
    int          words_seen;
    int          out_words;
    int          delta;
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  // Cells of a frame of the given length, as the specification rounds
  function automatic int cells_for(int length);
    return (length + WORD_BYTES - 1) / WORD_BYTES;
  endfunction

  // Length change of a copy's edit, and the words the editor writes for it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int edit_delta(edit_t edit);
    int delta;
    delta = 0;
    if (edit.vlan_action == VLAN_ADD) delta += 4;
    if (edit.vlan_action == VLAN_STRIP) delta -= 4;
    if (edit.rtag_action == RTAG_INSERT) delta += 6;
    if (edit.rtag_action == RTAG_STRIP) delta -= 6;
    return delta;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int edited_words(int length, edit_t edit);
    int out_length;
    out_length = length + edit_delta(edit);
    if (out_length < 60) out_length = 60;
    return cells_for(out_length);
  endfunction

  function automatic int popcount(int value);
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) begin
      count += (value >> i) & 1;
    end
    return count;
  endfunction

endpackage
