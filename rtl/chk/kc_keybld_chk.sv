module kc_keybld_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     pv_enable,
    input logic                     pv_valid,
    input logic [PROFILE_IDX_W-1:0] pv_profile,
    input logic [     PV_TAG_W-1:0] pv_tag,
    input logic [      EPOCH_W-1:0] upd_keybld_epoch,
    input logic                     tmem_keybld_init_done,

    input logic                     host_keybld_prof_we,
    input logic [PROFILE_IDX_W-1:0] host_keybld_prof_addr,

    // only the profile flags, vrf and range mask are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_profile_t keybld_profile_s2,
    /* verilator lint_on UNUSEDSIGNAL */

    input kc_lkp_meta_t               keybld_all_meta_s4,
    input logic                       keybld_all_init_s4,
    input kc_em_key_t                 keybld_em_key_s4,
    input kc_lpm_key_t                keybld_lpm_key_s4,
    input kc_acl_key_t                keybld_acl_key_s4,
    input logic         [RANGE_N-1:0] keybld_res_range_hits_s4,
    input logic         [        2:0] keybld_res_enables_s4,
    input logic                       keybld_res_em_first_s4,
    input logic                       keybld_res_em_fallback_s4
);

  localparam int PipeDepth = 5;

  logic [2:0] chk_age;
  logic       chk_full;

  // cycles since reset, so that $past reaches only out-of-reset inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= '0;
    end else if (!chk_full) begin
      chk_age <= chk_age + 3'd1;
    end
  end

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

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  assign chk_full = (chk_age == PipeDepth[2:0]);

  // control outputs known
  a_valid_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        keybld_all_meta_s4.valid,
        keybld_em_key_s4.valid,
        keybld_lpm_key_s4.valid,
        keybld_acl_key_s4.valid,
        keybld_res_enables_s4,
        host_keybld_prof_we
      }
  ));

  a_prof_write_known :
  assert property (@(posedge clk) disable iff (!chk_live) host_keybld_prof_we |-> !$isunknown(
      host_keybld_prof_addr
  ));

  // fixed latency from the parse vector
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> (keybld_all_meta_s4.valid == $past(
      pv_valid && pv_enable, PipeDepth
  )));

  a_meta_fields :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && keybld_all_meta_s4.valid |->
      keybld_all_meta_s4.tag == $past(
      pv_tag, PipeDepth
  ) && keybld_all_meta_s4.profile == $past(
      pv_profile, PipeDepth
  ) && keybld_all_meta_s4.epoch == $past(
      upd_keybld_epoch, PipeDepth
  ) && keybld_all_init_s4 == $past(
      tmem_keybld_init_done, PipeDepth
  ));

  // keys only with a lookup
  a_em_valid_meta :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_em_key_s4.valid |-> keybld_all_meta_s4.valid);

  a_lpm_valid_meta :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_lpm_key_s4.valid |-> keybld_all_meta_s4.valid);

  a_acl_valid_meta :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_acl_key_s4.valid |-> keybld_all_meta_s4.valid);

  a_enables_keys :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_res_enables_s4 == {keybld_em_key_s4.valid, keybld_lpm_key_s4.valid,
                              keybld_acl_key_s4.valid});

  // key flags follow the profile read two stages earlier
  a_key_flags_profile :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_all_meta_s4.valid |->
      keybld_em_key_s4.valid == $past(
      keybld_profile_s2.em_enable, 2
  ) && keybld_lpm_key_s4.valid == $past(
      keybld_profile_s2.lpm_enable, 2
  ) && keybld_acl_key_s4.valid == $past(
      keybld_profile_s2.acl_enable, 2
  ) && keybld_em_key_s4.wide == $past(
      keybld_profile_s2.em_wide, 2
  ) && keybld_lpm_key_s4.ipv6 == $past(
      keybld_profile_s2.lpm_ipv6, 2
  ) && keybld_acl_key_s4.wide == $past(
      keybld_profile_s2.acl_wide, 2
  ));

  a_lpm_vrf_profile :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_lpm_key_s4.valid |->
      (~keybld_lpm_key_s4.vrf & $past(
      keybld_profile_s2.lpm_vrf, 2
  )) == '0);

  a_range_hits_masked :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_all_meta_s4.valid |->
      (keybld_res_range_hits_s4 & ~$past(
      keybld_profile_s2.acl_range_mask, 2
  )) == '0);

  // narrow keys carry zero upper bits
  a_em_narrow_upper_zero :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_em_key_s4.valid && !keybld_em_key_s4.wide |->
      keybld_em_key_s4.key[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] == '0);

  a_lpm_v4_low_zero :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_lpm_key_s4.valid && !keybld_lpm_key_s4.ipv6 |->
      keybld_lpm_key_s4.addr[LPM_ADDR_W-LPM_V4_LEN_MAX-1:0] == '0);

  a_acl_narrow_upper_zero :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_acl_key_s4.valid && !keybld_acl_key_s4.wide |->
      keybld_acl_key_s4.key[ACL_KEY_WIDE_W-1:ACL_KEY_NARROW_W] == '0);

  a_merge_flags_profile :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_all_meta_s4.valid |->
      keybld_res_em_first_s4 == $past(
      keybld_profile_s2.res_em_first, 2
  ) && keybld_res_em_fallback_s4 == $past(
      keybld_profile_s2.res_em_fallback, 2
  ));

  a_merge_flags_known :
  assert property (@(posedge clk) disable iff (!chk_live) keybld_all_meta_s4.valid |-> !$isunknown(
      {keybld_res_em_first_s4, keybld_res_em_fallback_s4}
  ));

  a_acl_range_bits :
  assert property (@(posedge clk) disable iff (!chk_live)
    keybld_acl_key_s4.valid |-> keybld_acl_key_s4.key[RANGE_N-1:0] == keybld_res_range_hits_s4);

endmodule
