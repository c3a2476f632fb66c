module kc_acl_hit_chk
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      acl_hit_lane_valid_s11[ACL_LANES],
    input logic [ACL_BANK_IDX_W-1:0] acl_hit_lane_bank_s11 [ACL_LANES],
    input logic [ACL_SLOT_IDX_W-1:0] acl_hit_lane_slot_s11 [ACL_LANES],

    input logic            upd_aclhit_clr_valid,
    input kc_upd_acl_loc_t upd_aclhit_clr_loc,

    input logic host_aclhit_rd_valid,
    input logic aclhit_host_rd_done
);

  localparam int LaneBanks = ACL_BANKS / ACL_LANES;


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

  // a lane winner lies in one of the lane's own banks
  for (genvar l = 0; l < ACL_LANES; l++) begin : g_lane
    a_lane_bank :
    assert property (@(posedge clk) disable iff (!chk_live)
      acl_hit_lane_valid_s11[l] |->
        int'(acl_hit_lane_bank_s11[l]) / LaneBanks == l);

    a_lane_known :
    assert property (@(posedge clk) disable iff (!chk_live)
      acl_hit_lane_valid_s11[l] |-> !$isunknown(
        {acl_hit_lane_bank_s11[l], acl_hit_lane_slot_s11[l]}
    ));
  end

  a_clear_known :
  assert property (@(posedge clk) disable iff (!chk_live) upd_aclhit_clr_valid |-> !$isunknown(
      upd_aclhit_clr_loc
  ));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    host_aclhit_rd_valid |=> ##1 aclhit_host_rd_done);

  a_read_only_asked :
  assert property (@(posedge clk) disable iff (!chk_live) aclhit_host_rd_done |-> $past(
      host_aclhit_rd_valid, 2
  ));

endmodule
