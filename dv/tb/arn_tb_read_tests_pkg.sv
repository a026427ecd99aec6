// =============================================================================
// arn_tb_read_tests_pkg.sv : floods against the frame port limit
// =============================================================================

package arn_tb_read_tests_pkg;
  import arn_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_overload_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] BM_FRAME_PORT_LIMIT = BM_BASE + 24'h01C;
  localparam int          FRAME_PORT_MAX      = 10;

  // ---------------------------------------------------------------------------
  // Flood with a frame port limit and a frame size range
  // ---------------------------------------------------------------------------
  // The limit is written and read back before the flood of flood_preempt,
  // and a value above 10 must read back as 10. With least_copies set, every
  // port must have sent at least that many flood copies by the end.
  class arn_test_flood_read extends arn_test_flood_preempt;
    int limit;
    int least_copies;

    function new(arn_tb_env test_env, bit with_preemption, int frame_port_limit);
      super.new(test_env, with_preemption);
      limit        = frame_port_limit;
      least_copies = 0;
    endfunction

    task set_limit();
      logic [31:0] value;
      int          expected;
      expected = limit > FRAME_PORT_MAX ? FRAME_PORT_MAX : limit;
      env.write(BM_FRAME_PORT_LIMIT, 32'(limit));
      env.read(BM_FRAME_PORT_LIMIT, value);
      $display("FRAME_PORT_LIMIT written %0d, reads %0d", limit, value);
      check(value == 32'(expected), $sformatf(
            "FRAME_PORT_LIMIT written %0d reads %0d, expected %0d", limit, value, expected));
    endtask

    // Flood copies that each port sent
    function void check_starts();
      int sent[NUM_PORTS] = '{default: 0};
      foreach (flood[i]) begin
        longint id;
        id = longint'(flood[i].id);
        if (!ledger.delivered.exists(id)) continue;
        for (int p = 0; p < NUM_PORTS; p++) sent[p] += int'(ledger.delivered[id][p]);
      end
      $display("flood copies sent per port: %p", sent);
      foreach (sent[p]) begin
        check(sent[p] >= least_copies, $sformatf(
              "port %0d sent %0d flood copies, fewer than %0d", p, sent[p], least_copies));
      end
    endfunction

    virtual task run();
      if (limit > 0) set_limit();
      super.run();
      if (least_copies > 0) check_starts();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_read_test(string name, arn_tb_env env);
    arn_test_flood_read flood;
    case (name)
      "flood_limit_max": begin
        flood           = new(env, 0, 15);
        flood.pmac_zero = 1;
      end
      "flood_short", "flood_short_default": begin
        flood          = new(env, 1, name == "flood_short" ? 0 : 15);
        flood.smallest = 97;
        flood.largest  = 160;
      end
      "flood_limit_low": begin
        flood              = new(env, 1, 1);
        flood.least_copies = 4;
      end
      default: return null;
    endcase
    return flood;
  endfunction

endpackage
