module kc_upd_lpm_clear_chk #(
    parameter  int ROWS  = kc_pkg::L3_ROWS,
    localparam int ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic             alloc_clear_event,
    input logic [ ROWS-1:0] alloc_clear_free_q,
    input logic             clear_port_issue,
    input logic [ROW_W-1:0] clear_port_row,
    input logic             clear_settle_busy,
    input logic             clear_settle_empty,
    input logic [ ROWS-1:0] dirty_q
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

  // a row in use is never cleared
  a_dirty_free :
  assert property ((dirty_q & ~alloc_clear_free_q) == '0);
  a_issue_dirty :
  assert property (clear_port_issue |-> dirty_q[clear_port_row] && alloc_clear_free_q[clear_port_row] &&
      !alloc_clear_event);
  a_issue_one :
  assert property (clear_port_issue |-> !clear_settle_busy);
  a_empty_clean :
  assert property (clear_settle_empty |-> (dirty_q == '0));

  c_clear :
  cover property (clear_port_issue);

endmodule
