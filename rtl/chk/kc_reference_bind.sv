bind kc_acl_lane kc_acl_lane_chk u_acl_lane_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_active_s9   (lane_active_s9),
    .lane_parity_s9   (lane_parity_s9),
    .lane_key_s9      (lane_key_s9),
    .lane_read_s9     (lane_read_s9),
    .lane_mask        (lane_mask),
    .lane_row_s9      (lane_row_s9),
    .lane_err_s9      (lane_err_s9),
    .lane_err_s10     (lane_err_s10),
    .lane_res_s11     (lane_res_s11),
    .lane_win_bank_s11(lane_win_bank_s11),
    .lane_win_slot_s11(lane_win_slot_s11)
);

bind kc_acl_merge kc_acl_merge_chk u_acl_merge_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .merge_active_s10  (merge_active_s10),
    .merge_lane_err_s10(merge_lane_err_s10),
    .merge_ovf_res_s10 (merge_ovf_res_s10),
    .merge_lane_res_s11(merge_lane_res_s11),
    .merge_res_s19     (merge_res_s19)
);

bind kc_lpm_lkp kc_lpm_l2_chk u_lpm_l2_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .lpm_active_s12           (lpm_active_s12),
    .lpm_l2_read_s12          (lpm_l2_read_s12),
    .lpm_key_s12              (lpm_line_s12.key),
    .tmem_lpm_l2_lkp_row_s12  (tmem_lpm_l2_lkp_row_s12),
    .tmem_lpm_l2_lkp_err_s12  (tmem_lpm_l2_lkp_err_s12),
    .lpm_pivot_hit_c14        (lpm_pivot_hit_c14),
    .lpm_pivot_len_c14        (lpm_pivot_len_c14),
    .lpm_pivot_bkt_valid_c14  (lpm_pivot_cand_c14.bkt_valid),
    .lpm_pivot_bkt_c14        (lpm_pivot_cand_c14.bkt),
    .lpm_pivot_def_valid_c14  (lpm_pivot_cand_c14.def.valid),
    .lpm_pivot_def_nexthop_c14(lpm_pivot_cand_c14.def.nexthop)
);

bind kc_keybld kc_range_hits_chk u_range_hits_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .keybld_range_valid_s2  (keybld_meta_s2.valid),
    .keybld_range_valid_s3  (keybld_meta_s3.valid),
    .keybld_range_pv_data_s2(keybld_pv_data_s2),
    .keybld_range_mask_s2   (keybld_profile_s2.acl_range_mask),
    .host_keybld_range_cfg  (host_keybld_range_cfg),
    .range_keybld_hits_s4   (range_keybld_hits_s4)
);

bind kc_tmem_bank kc_secded_chk #(
    .SLOT_W(SLOT_W),
    .SLOTS (SLOTS)
) u_secded_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lkp_valid_d2(lkp_valid_d2),
    .lkp_cw_c3   (lkp_cw_c3),
    .lkp_data_c3 (lkp_data_c3),
    .lkp_fix_c3  (lkp_fix_c3),
    .lkp_err_c3  (lkp_err_c3),
    .mnt_valid_d2(mnt_valid_d2),
    .mnt_cw_c3   (mnt_cw_c3),
    .mnt_data_c3 (mnt_data_c3),
    .mnt_fix_c3  (mnt_fix_c3),
    .mnt_err_c3  (mnt_err_c3),
    .mnt_merge_d3(mnt_merge_d3),
    .merge_data  (merge_data),
    .merge_enc   (merge_enc)
);
