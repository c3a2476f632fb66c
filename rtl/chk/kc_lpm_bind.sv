bind kc_lpm_l1 kc_lpm_l1_chk u_lpm_l1_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .upd_l1_we           (upd_l1_we),
    .upd_l1_idx          (upd_l1_idx),
    .upd_l1_entry        (upd_l1_entry),
    .ctrl_all_txn_settle (ctrl_all_txn_settle),
    .ctrl_all_txn_abort  (ctrl_all_txn_abort),
    .l1_upd_entries      (l1_upd_entries),
    .lpm_l1_lkp_valid_s5 (lpm_l1_lkp_valid_s5),
    .lpm_l1_lkp_parity_s5(lpm_l1_lkp_parity_s5),
    .lpm_l1_lkp_ipv6_s5  (lpm_l1_lkp_ipv6_s5),
    .lpm_l1_lkp_key_s5   (lpm_l1_lkp_key_s5),
    .l1_lpm_hit_s9       (l1_lpm_hit_s9),
    .l1_lpm_idx_s9       (l1_lpm_idx_s9),
    .l1_lpm_len_s9       (l1_lpm_len_s9),
    .l1_lpm_ver_s9       (l1_lpm_ver_s9)
);

bind kc_lpm_lkp kc_lpm_lkp_chk u_lpm_lkp_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .keybld_lpm_key_s4     (keybld_lpm_key_s4),
    .keybld_lpm_meta_s4    (keybld_lpm_meta_s4),
    .keybld_lpm_init_s4    (keybld_lpm_init_s4),
    .lpm_l1_lkp_valid_s5   (lpm_l1_lkp_valid_s5),
    .lpm_tmem_l2_lkp_valid (lpm_tmem_l2_lkp_valid),
    .lpm_tmem_l3_lkp_valid (lpm_tmem_l3_lkp_valid),
    .lpm_tmem_l3_lkp_row   (lpm_tmem_l3_lkp_row),
    .lpm_tmem_vrf_lkp_valid(lpm_tmem_vrf_lkp_valid),
    .lpm_tmem_vrf_lkp_row  (lpm_tmem_vrf_lkp_row),
    .lpm_res_s19           (lpm_res_s19)
);

bind kc_tmem_lpm kc_lpm_tmem_chk u_lpm_tmem_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_busy             (init_busy),
    .lpm_tmem_l2_lkp_valid (lpm_tmem_l2_lkp_valid),
    .lpm_tmem_l3_lkp_valid (lpm_tmem_l3_lkp_valid),
    .lpm_tmem_vrf_lkp_valid(lpm_tmem_vrf_lkp_valid),
    .host_tmem_err_inj     (host_tmem_err_inj),
    .inj_hold              (inj_hold),
    .inj_taken             (inj_taken),
    .l2_inj_valid          (l2_inj_valid),
    .l3_inj_valid          (l3_inj_valid),
    .vrf_inj_valid         (vrf_inj_valid),
    .ecc_fix_count         (ecc_fix_count),
    .ecc_err_count         (ecc_err_count),
    .ecc_fix_any           (ecc_fix_any),
    .ecc_err_any           (ecc_err_any),
    .ecc_event             (ecc_event),
    .mnt_stall             (mnt_stall)
);
