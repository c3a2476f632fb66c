module kc_upd_turn_chk (
    input logic clk,
    input logic rst_n,

    input logic ctrl_turn_open,
    input logic scan_ctrl_due,
    input logic scan_ctrl_busy,
    input logic turn_ctrl_hold,
    input logic ctrl_scan_idle,

    input logic turn_q,
    input logic turn_end,
    input logic turn_expired,
    input logic share_q
);

  logic reset_active;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  assign reset_active = !rst_n || !chk_reset_seen;

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // the scan reads, offers and sees the controller idle only inside its turn
  a_idle_in_turn :
  assert property (ctrl_scan_idle |-> turn_q);
  a_busy_in_turn :
  assert property (scan_ctrl_busy |-> turn_q);
  a_hold_in_turn :
  assert property (turn_q |-> turn_ctrl_hold);

  // an owed step stops new work outside a transaction
  a_owed_hold :
  assert property (scan_ctrl_due && share_q && !ctrl_turn_open |-> turn_ctrl_hold);

  // a turn never ends with the step in flight
  a_end_not_busy :
  assert property (turn_end |-> !scan_ctrl_busy);

  c_turn_owed :
  cover property (share_q && scan_ctrl_due ##[1:$] turn_q);
  c_turn_expired :
  cover property (turn_q && turn_expired);

endmodule
