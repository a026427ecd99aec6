// =============================================================================
// arn_qm_expand_checker.sv : assertions bound into arn_qm_expand
// =============================================================================

module arn_qm_expand_checker
  import arn_pkg::*;
  import arn_qm_pkg::*;
#(
  parameter int ENTRY_W = $clog2(FRAME_FIFO_DEPTH)
) (
  input logic                                                         core_clk,
  input logic                                                         core_rst_n,
  input logic         [NUM_COPY_FIFOS-1:0]                            fifo_wr_valid,
  input logic         [NUM_COPY_FIFOS-1:0]                            fifo_wr_ready,
  input logic         [NUM_COPY_FIFOS-1:0]                            fifo_push,
  input logic         [NUM_COPY_FIFOS-1:0]                            fifo_pop,
  input logic         [NUM_COPY_FIFOS-1:0][ENTRY_W-1:0]               wr_ptr_q,
  input logic         [NUM_COPY_FIFOS-1:0][ENTRY_W-1:0]               rd_ptr_q,
  input frame_level_t [NUM_COPY_FIFOS-1:0]                            level_q,
  input port_mask_t   [NUM_COPY_FIFOS-1:0][FRAME_FIFO_DEPTH-1:0]      copy_mask_q,
  input tclass_t      [NUM_COPY_FIFOS-1:0][FRAME_FIFO_DEPTH-1:0]      entry_class_q,
  input class_mask_t  [NUM_DEST-1:0]                                  preempt_map_q,
  input logic                                                         reserved_first,
  input logic                                                         pick_go,
  input port_t                                                        pick_port,
  input copy_fifo_t                                                   pick_fifo,
  input logic         [ENTRY_W-1:0]                                   pick_entry,
  input logic                                                         pick_valid_q,
  input copy_fifo_t                                                   pick_fifo_q,
  input logic         [ENTRY_W-1:0]                                   pick_entry_q
);

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // Ages are counted from the read pointer here, apart from the design's
  // thermometer search. A copy's rank at its port is its group and then its
  // class, which bulk copies do not use. Reserved copies of an express class
  // come first, then express copies, then reserved copies of a preemptable
  // class, and bulk copies last. While the reserved FIFO is filling, the
  // preemptable reserved copies go ahead of the express copies for one pick
  // after an express pick, or CROWDED_RUN picks while two express copies or
  // more wait, which the run model below keeps from the picks.
  int   age      [NUM_COPY_FIFOS][FRAME_FIFO_DEPTH];
  logic held     [NUM_COPY_FIFOS][FRAME_FIFO_DEPTH];
  logic free_has_copy;
  logic pick_has_copy;
  logic pick_oldest;
  logic pick_rank_first;
  logic pick_early_first;
  logic early_waiting;
  logic pick_q_held;

  // The queue was chosen a cycle before, with the reserved FIFO level and
  // the PMAC_MASK of that cycle.
  logic                        reserved_first_q;
  class_mask_t  [NUM_DEST-1:0] preempt_prev;

  always_ff @(posedge core_clk) begin
    reserved_first_q <= reserved_first;
    preempt_prev     <= preempt_map_q;
  end

  // run model
  int                          reserved_run [NUM_DEST];
  int                          express_passed [NUM_DEST];
  int                          reserved_passed [NUM_DEST];
  logic                        pick_preempted;
  logic                        pick_express;
  logic                        express_waiting;
  logic                        express_crowded;
  logic                        preempted_waiting;
  int                          run_limit;

  function automatic int rank(int fifo, int entry);
    if (fifo == int'(COPY_RESERVED)) begin
      if (!preempt_prev[pick_port][entry_class_q[fifo][entry]]) begin
        return 24 + int'(entry_class_q[fifo][entry]);
      end
      return ((reserved_first_q && (reserved_run[pick_port] < run_limit)) ? 16 : 0)
             + int'(entry_class_q[fifo][entry]);
    end
    return (fifo == int'(COPY_EXPRESS)) ? 8 + int'(entry_class_q[fifo][entry]) : -8;
  endfunction

  always_comb begin
    free_has_copy    = 1'b0;
    early_waiting    = 1'b0;
    for (int f = 0; f < NUM_COPY_FIFOS; f++) begin
      for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
        age[f][e]  = (e >= int'(rd_ptr_q[f])) ? e - int'(rd_ptr_q[f])
                                              : e + FRAME_FIFO_DEPTH - int'(rd_ptr_q[f]);
        held[f][e] = (age[f][e] < int'(level_q[f]));
        if (!held[f][e] && (copy_mask_q[f][e] != '0)) begin
          free_has_copy = 1'b1;
        end
        if ((f != int'(COPY_BULK)) && (copy_mask_q[f][e] != '0)) begin
          early_waiting = 1'b1;
        end
      end
    end

    pick_has_copy   = copy_mask_q[pick_fifo][pick_entry][pick_port];
    pick_oldest     = 1'b1;
    pick_rank_first = 1'b1;
    for (int f = 0; f < NUM_COPY_FIFOS; f++) begin
      for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
        if (copy_mask_q[f][e][pick_port]) begin
          if (rank(f, e) > rank(int'(pick_fifo), int'(pick_entry))) begin
            pick_rank_first = 1'b0;
          end
          if ((f == int'(pick_fifo)) && (rank(f, e) == rank(f, int'(pick_entry)))
              && (age[f][e] < age[f][pick_entry])) begin
            pick_oldest = 1'b0;
          end
        end
      end
    end
    pick_early_first = (pick_fifo != COPY_BULK) || !early_waiting;
    pick_q_held      = held[pick_fifo_q][pick_entry_q];
  end

  // copies waiting at the picked port
  always_comb begin
    pick_express      = (pick_fifo == COPY_EXPRESS);
    pick_preempted    = (pick_fifo == COPY_RESERVED)
                        && preempt_prev[pick_port][entry_class_q[COPY_RESERVED][pick_entry]];
    express_waiting   = 1'b0;
    express_crowded   = 1'b0;
    preempted_waiting = 1'b0;
    for (int e = 0; e < FRAME_FIFO_DEPTH; e++) begin
      if (copy_mask_q[COPY_EXPRESS][e][pick_port]) begin
        express_crowded = express_crowded || express_waiting;
        express_waiting = 1'b1;
      end
      if (copy_mask_q[COPY_RESERVED][e][pick_port] && preempt_prev[pick_port][entry_class_q[COPY_RESERVED][e]]) begin
        preempted_waiting = 1'b1;
      end
    end
    run_limit = express_crowded ? CROWDED_RUN : 1;
  end

  // The run is the number of group-3 picks since the port's last express
  // pick, up to CROWDED_RUN. The passed counts are the picks of one of the
  // two groups since the last pick of the other, made while a copy of the
  // other waited.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int p = 0; p < NUM_DEST; p++) begin
        reserved_run[p]    <= 0;
        express_passed[p]  <= 0;
        reserved_passed[p] <= 0;
      end
    end else if (pick_go && pick_express) begin
      reserved_run[pick_port]    <= 0;
      express_passed[pick_port]  <= 0;
      reserved_passed[pick_port] <= reserved_passed[pick_port] + int'(preempted_waiting);
    end else if (pick_go && pick_preempted) begin
      reserved_run[pick_port]    <= (reserved_run[pick_port] < CROWDED_RUN) ? reserved_run[pick_port] + 1
                                                                             : CROWDED_RUN;
      express_passed[pick_port]  <= express_passed[pick_port] + int'(express_waiting);
      reserved_passed[pick_port] <= 0;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Every check is disabled by the asynchronous reset, taken as a level.

  // ---------------------------------------------------------------------------
  // Frame FIFO occupancy
  // ---------------------------------------------------------------------------
  for (genvar f = 0; f < NUM_COPY_FIFOS; f++) begin : g_fifo
    a_no_overflow :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      fifo_wr_valid[f] |-> fifo_wr_ready[f])
    else $error("frame FIFO %0d written while full", f);

    a_no_underflow :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      fifo_pop[f] |-> level_q[f] != '0);

    a_level_bound :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      level_q[f] <= FRAME_LEVEL_W'(FRAME_FIFO_DEPTH));

    a_level_tracks :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      1'b1 |=> level_q[f] == $past(level_q[f]) + FRAME_LEVEL_W'($past(fifo_push[f]))
                             - FRAME_LEVEL_W'($past(fifo_pop[f])))
    else $error("frame FIFO %0d level lost track of pushes and pops", f);

    a_level_matches_pointers :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      (level_q[f] == FRAME_LEVEL_W'(FRAME_FIFO_DEPTH)) ? (wr_ptr_q[f] == rd_ptr_q[f])
        : (int'(level_q[f]) == ((int'(wr_ptr_q[f]) - int'(rd_ptr_q[f]) + FRAME_FIFO_DEPTH)
                                % FRAME_FIFO_DEPTH)))
    else $error("frame FIFO %0d level disagrees with its pointers", f);

    a_pop_when_done :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      fifo_pop[f] |-> copy_mask_q[f][rd_ptr_q[f]] == '0)
    else $error("frame FIFO %0d head left with copies to pick", f);
  end

  a_free_entry_empty :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    !free_has_copy)
  else $error("frame FIFO entry outside the held range has copies to pick");

  // ---------------------------------------------------------------------------
  // Copy pick
  // ---------------------------------------------------------------------------
  a_pick_has_copy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go |-> pick_has_copy)
  else $error("pick of a copy already taken");

  // The queue was chosen a cycle before, under the PMAC_MASK of that cycle.
  a_pick_oldest :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go && $stable(preempt_map_q) |-> pick_oldest)
  else $error("pick passed an older copy of the same rank to the same port");

  a_pick_rank_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go && $stable(preempt_map_q) |-> pick_rank_first)
  else $error("pick passed a copy of a higher group or class to the same port");

  // An express copy waits for at most one preemptable reserved copy of its
  // port, or CROWDED_RUN while more express copies to the port wait, and
  // while the reserved FIFO is filling such a copy waits for at most one
  // express copy.
  a_express_passed_limit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go && pick_preempted && express_waiting |-> express_passed[pick_port] < run_limit)
  else $error("port %0d passed an express copy for more preemptable reserved copies than allowed", pick_port);

  a_reserved_passed_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go && pick_express && preempted_waiting && reserved_first_q |-> reserved_passed[pick_port] == 0)
  else $error("port %0d passed a preemptable reserved copy twice while the reserved FIFO filled", pick_port);

  c_turn_to_express :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go && pick_express && preempted_waiting && reserved_first_q);

  c_turn_to_reserved :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go && pick_preempted && express_waiting && reserved_first_q);

  a_pick_bulk_last :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go |-> pick_early_first)
  else $error("bulk copy picked while reserved or express copies wait");

  a_picked_entry_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_valid_q |-> pick_q_held)
  else $error("picked entry left its FIFO before it was read");

  c_pick_behind_head :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
    pick_go && (pick_entry != rd_ptr_q[pick_fifo]));

  /* verilator lint_on SYNCASYNCNET */

endmodule
