module kc_upd_em_move_chk
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            move_event,
    // only the valid bits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_upd_em_move_t move_head_q,
    input kc_upd_em_move_t move_next_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            move_pop,
    input logic            compact_pend_q,
    input logic            compact_fire,
    input logic            compact_write_done,
    input logic            clr_defer_q,
    input logic            upd_hitmem_clr_valid,
    input logic            em_ctrl_apply_done
);

  // the first hit of an entry that a row write or a stash copy has just placed reaches the bit store five cycles
  // after the move event, so the move must have been handed over, and any guard armed, by then.
  localparam int HandoverCycles = 4;
  localparam int SinceW = 3;

  logic [SinceW-1:0] chk_since_q;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  logic chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // cycles since the last move event, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_q <= '1;
    end else if (move_event) begin
      chk_since_q <= SinceW'(1);
    end else if (chk_since_q != '1) begin
      chk_since_q <= chk_since_q + 1'b1;
    end
  end

  // the chain leaves the two-entry queue time to drain between its events
  a_move_room :
  assert property (@(posedge clk) disable iff (!chk_live)
    move_event |-> !move_head_q.valid || (move_pop && !move_next_q.valid));

  a_next_behind_head :
  assert property (@(posedge clk) disable iff (!chk_live) move_next_q.valid |-> move_head_q.valid);

  a_move_handover :
  assert property (@(posedge clk) disable iff (!chk_live)
    move_head_q.valid |->
      (chk_since_q < SinceW'(HandoverCycles))
      || ((chk_since_q == SinceW'(HandoverCycles)) && move_pop));

  // a compaction moves its bits in the cycle its row write is reported done, never before
  a_compact_after_write :
  assert property (@(posedge clk) disable iff (!chk_live)
    compact_pend_q |-> compact_fire == compact_write_done);

  a_compact_before_done :
  assert property (@(posedge clk) disable iff (!chk_live) em_ctrl_apply_done |-> !compact_pend_q);

  // a deferred clear leaves only after the compaction it waits for
  a_clear_after_moves :
  assert property (@(posedge clk) disable iff (!chk_live) upd_hitmem_clr_valid && $past(
      clr_defer_q
  ) |-> !move_head_q.valid);

  a_no_clear_while_pending :
  assert property (@(posedge clk) disable iff (!chk_live) compact_pend_q |-> !upd_hitmem_clr_valid);

endmodule
