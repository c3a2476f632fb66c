bind kc_acl_hit kc_acl_hit_chk u_acl_hit_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .acl_hit_lane_valid_s11(acl_hit_lane_valid_s11),
    .acl_hit_lane_bank_s11 (acl_hit_lane_bank_s11),
    .acl_hit_lane_slot_s11 (acl_hit_lane_slot_s11),
    .upd_aclhit_clr_valid  (upd_aclhit_clr_valid),
    .upd_aclhit_clr_loc    (upd_aclhit_clr_loc),
    .host_aclhit_rd_valid  (host_aclhit_rd_valid),
    .aclhit_host_rd_done   (aclhit_host_rd_done)
);

bind kc_acl_lkp kc_acl_win_chk u_acl_win_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .tmem_acl_lkp_row_s9   (tmem_acl_lkp_row_s9),
    .acl_lane_res_s11      (acl_lane_res_s11),
    .acl_hit_lane_valid_s11(acl_hit_lane_valid_s11),
    .acl_hit_lane_bank_s11 (acl_hit_lane_bank_s11),
    .acl_hit_lane_slot_s11 (acl_hit_lane_slot_s11)
);

bind kc_acl_ovf kc_acl_ovf_win_chk u_acl_ovf_win_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .upd_ovf_we         (upd_ovf_we),
    .ovf_rule_id_q      (ovf_rule_id_q),
    .ovf_acl_lkp_res_s10(ovf_acl_lkp_res_s10),
    .ovf_acl_lkp_idx_s10(ovf_acl_lkp_idx_s10)
);
