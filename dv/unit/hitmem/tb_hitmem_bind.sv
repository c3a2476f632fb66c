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
