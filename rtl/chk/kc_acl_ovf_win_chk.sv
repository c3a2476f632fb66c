module kc_acl_ovf_win_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            upd_ovf_we,
    input logic        [    RULE_ID_W-1:0] ovf_rule_id_q      [ACL_OVF_N],
    // only the hit flag and the rule id are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_acl_res_t                     ovf_acl_lkp_res_s10,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ACL_OVF_IDX_W-1:0] ovf_acl_lkp_idx_s10
);

  localparam int QuietCycles = 6;

  logic [QuietCycles-1:0] chk_write_seen;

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
      chk_live       <= 1'b0;
      chk_write_seen <= '1;
    end else begin
      chk_live       <= chk_reset_seen;
      chk_write_seen <= {chk_write_seen[QuietCycles-2:0], upd_ovf_we};
    end
  end

  // with no entry written while the lookup ran, the reported index holds the winning rule
  a_winner_index :
  assert property (@(posedge clk) disable iff (!chk_live)
    ovf_acl_lkp_res_s10.hit && (chk_write_seen == '0) && !upd_ovf_we |->
      ovf_rule_id_q[ovf_acl_lkp_idx_s10] == ovf_acl_lkp_res_s10.rule_id);

endmodule
