module kc_upd_lpm_alloc_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     lpm_alloc_l2_take,
    input logic [L2_BANK_IDX_W-1:0] lpm_alloc_l2_take_bank,
    input logic [     L2_ROW_W-1:0] lpm_alloc_l2_take_row,
    input logic                     lpm_alloc_l2_release,
    input logic [L2_BANK_IDX_W-1:0] lpm_alloc_l2_release_bank,
    input logic [     L2_ROW_W-1:0] lpm_alloc_l2_release_row,
    input logic                     lpm_alloc_l2_restore,
    input logic [L2_BANK_IDX_W-1:0] lpm_alloc_l2_restore_bank,
    input logic [     L2_ROW_W-1:0] lpm_alloc_l2_restore_row,
    input logic                     lpm_alloc_l3_take,
    input logic [     L3_BKT_W-1:0] lpm_alloc_l3_take_bkt,
    input logic                     lpm_alloc_l3_take_ipv6,
    input logic                     lpm_alloc_l3_release,
    input logic [     L3_BKT_W-1:0] lpm_alloc_l3_release_bkt,
    input logic                     ctrl_all_txn_settle,
    input logic                     ctrl_all_txn_abort,
    input logic                     lpm_alloc_split_we,
    input logic [     L3_ROW_W-1:0] lpm_alloc_split_target,

    input logic [L2_BANKS-1:0][L2_ROWS-1:0] l2_free_q,
    input logic [L2_BANKS-1:0][L2_ROWS-1:0] l2_release_q,
    input logic [ L3_ROWS-1:0]              l3_free_q   [L3_HALVES],
    input logic [L3_ROW_W-1:0]              split_q
);

  logic reset_active;
  logic l3_take_free;
  logic l3_take_side;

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

  assign l3_take_free = l3_free_q[lpm_alloc_l3_take_bkt[0]][lpm_alloc_l3_take_bkt[L3_BKT_W-1:1]] &&
      (!lpm_alloc_l3_take_ipv6 || l3_free_q[1][lpm_alloc_l3_take_bkt[L3_BKT_W-1:1]]);

  // ipv4 buckets below the split, ipv6 buckets at or above it and in half 0
  assign l3_take_side = lpm_alloc_l3_take_ipv6 ?
      ((lpm_alloc_l3_take_bkt[L3_BKT_W-1:1] >= split_q) && !lpm_alloc_l3_take_bkt[0]) :
      (lpm_alloc_l3_take_bkt[L3_BKT_W-1:1] < split_q);

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active); a_l2_take_free :
  assert property (lpm_alloc_l2_take |-> l2_free_q[lpm_alloc_l2_take_bank][lpm_alloc_l2_take_row]);
  a_l2_release_used :
  assert property (lpm_alloc_l2_release |->
      !l2_free_q[lpm_alloc_l2_release_bank][lpm_alloc_l2_release_row] &&
      !l2_release_q[lpm_alloc_l2_release_bank][lpm_alloc_l2_release_row]);
  a_l2_restore_released :
  assert property (lpm_alloc_l2_restore |->
      l2_release_q[lpm_alloc_l2_restore_bank][lpm_alloc_l2_restore_row]);
  a_l2_restore_alone :
  assert property (lpm_alloc_l2_restore |-> !lpm_alloc_l2_take && !lpm_alloc_l2_release);
  a_l2_take_release_apart :
  assert property (lpm_alloc_l2_take && lpm_alloc_l2_release |->
      lpm_alloc_l2_take_row != lpm_alloc_l2_release_row);
  a_l3_take_free :
  assert property (lpm_alloc_l3_take |-> l3_take_free);
  a_l3_release_used :
  assert property (lpm_alloc_l3_release |->
      !l3_free_q[lpm_alloc_l3_release_bkt[0]][lpm_alloc_l3_release_bkt[L3_BKT_W-1:1]]);
  a_l3_take_side :
  assert property (lpm_alloc_l3_take |-> l3_take_side);
  a_split_range :
  assert property (lpm_alloc_split_we |-> lpm_alloc_split_target <= L3_ROW_W'(L3_ROWS));
  a_no_take_at_end :
  assert property (ctrl_all_txn_settle || ctrl_all_txn_abort |->
      !lpm_alloc_l2_take && !lpm_alloc_l3_take && !lpm_alloc_l2_release && !lpm_alloc_l2_restore);

endmodule
