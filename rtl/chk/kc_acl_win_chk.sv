module kc_acl_win_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // only the rule ids of the rows are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_acl_row_t tmem_acl_lkp_row_s9[ACL_BANKS],
    input kc_acl_res_t acl_lane_res_s11[ACL_LANES],
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                      acl_hit_lane_valid_s11[ACL_LANES],
    input logic [ACL_BANK_IDX_W-1:0] acl_hit_lane_bank_s11 [ACL_LANES],
    input logic [ACL_SLOT_IDX_W-1:0] acl_hit_lane_slot_s11 [ACL_LANES]
);

  logic [RULE_ID_W-1:0] chk_rule_s10[ACL_BANKS][ACL_SLOTS];
  logic [RULE_ID_W-1:0] chk_rule_s11[ACL_BANKS][ACL_SLOTS];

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

  // rule ids of the rows read, two cycles on
  always_ff @(posedge clk) begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      for (int s = 0; s < ACL_SLOTS; s++) begin
        chk_rule_s10[b][s] <= tmem_acl_lkp_row_s9[b][s].rule_id;
        chk_rule_s11[b][s] <= chk_rule_s10[b][s];
      end
    end
  end

  // the reported winner location holds the winning rule
  for (genvar l = 0; l < ACL_LANES; l++) begin : g_lane
    a_winner_location :
    assert property (@(posedge clk) disable iff (!chk_live)
      acl_hit_lane_valid_s11[l] |->
        chk_rule_s11[acl_hit_lane_bank_s11[l]][acl_hit_lane_slot_s11[l]] == acl_lane_res_s11[l].rule_id);

    a_winner_is_hit :
    assert property (@(posedge clk) disable iff (!chk_live)
      acl_hit_lane_valid_s11[l] == acl_lane_res_s11[l].hit);
  end

endmodule
