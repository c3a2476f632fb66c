bind kc_acl_lkp kc_acl_lkp_chk u_acl_lkp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .keybld_acl_key_s4   (keybld_acl_key_s4),
    .keybld_acl_meta_s4  (keybld_acl_meta_s4),
    .keybld_acl_init_s4  (keybld_acl_init_s4),
    .upd_acl_group_cfg   (upd_acl_group_cfg),
    .upd_acl_bank_cfg    (upd_acl_bank_cfg),
    .tmem_acl_lkp_row_s9 (tmem_acl_lkp_row_s9),
    .acl_tmem_lkp_valid  (acl_tmem_lkp_valid),
    .tmem_acl_lkp_err_s9 (tmem_acl_lkp_err_s9),
    .acl_read_s9         (acl_read_s9),
    .acl_bank_mask_q     (acl_bank_mask_q),
    .acl_ovf_lkp_valid_s5(acl_ovf_lkp_valid_s5),
    .ovf_acl_lkp_res_s10 (ovf_acl_lkp_res_s10),
    .acl_res_s19         (acl_res_s19)
);

bind kc_acl_ovf kc_acl_ovf_chk u_acl_ovf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .upd_ovf_we           (upd_ovf_we),
    .upd_ovf_idx          (upd_ovf_idx),
    .upd_ovf_entry        (upd_ovf_entry),
    .ctrl_all_txn_settle  (ctrl_all_txn_settle),
    .ctrl_all_txn_abort   (ctrl_all_txn_abort),
    .ovf_upd_entries      (ovf_upd_entries),
    .acl_ovf_lkp_valid_s5 (acl_ovf_lkp_valid_s5),
    .acl_ovf_lkp_wide_s5  (acl_ovf_lkp_wide_s5),
    .acl_ovf_lkp_parity_s5(acl_ovf_lkp_parity_s5),
    .acl_ovf_lkp_key_s5   (acl_ovf_lkp_key_s5),
    .ovf_acl_lkp_res_s10  (ovf_acl_lkp_res_s10)
);

bind kc_tmem_acl kc_tmem_acl_chk u_tmem_acl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .host_tmem_err_inj(host_tmem_err_inj),
    .inj_hold         (inj_hold),
    .inj_taken        (inj_taken),
    .bank_inj_taken   (bank_inj_taken),
    .ecc_fix_count    (ecc_fix_count),
    .ecc_err_count    (ecc_err_count),
    .ecc_fix_any      (ecc_fix_any),
    .ecc_err_any      (ecc_err_any),
    .ecc_event        (ecc_event)
);
