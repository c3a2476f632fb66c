bind kc_em_lkp kc_em_lkp_chk u_em_lkp_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .keybld_em_key_s4     (keybld_em_key_s4),
    .keybld_em_meta_s4    (keybld_em_meta_s4),
    .keybld_em_init_s4    (keybld_em_init_s4),
    .em_tmem_lkp_valid    (em_tmem_lkp_valid),
    .em_tmem_lkp_row      (em_tmem_lkp_row),
    .em_stash_lkp_valid_s8(em_stash_lkp_valid_s8),
    .stash_em_lkp_hit_s10 (stash_em_lkp_hit_s10),
    .em_res_s13           (em_res_s13),
    .em_hitmem_wide_s13   (em_hitmem_wide_s13)
);

bind kc_em_stash kc_em_stash_chk u_em_stash_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .upd_stash_we           (upd_stash_we),
    .upd_stash_idx          (upd_stash_idx),
    .upd_stash_entry        (upd_stash_entry),
    .upd_stash_settle       (upd_stash_settle),
    .upd_stash_abort        (upd_stash_abort),
    .stash_upd_entries      (stash_upd_entries),
    .em_stash_lkp_valid_s8  (em_stash_lkp_valid_s8),
    .em_stash_lkp_wide_s8   (em_stash_lkp_wide_s8),
    .em_stash_lkp_parity_s8 (em_stash_lkp_parity_s8),
    .em_stash_lkp_key_s8    (em_stash_lkp_key_s8),
    .stash_match_s9         (stash_match_s9),
    .stash_em_lkp_hit_s10   (stash_em_lkp_hit_s10),
    .stash_em_lkp_idx_s10   (stash_em_lkp_idx_s10),
    .stash_em_lkp_result_s10(stash_em_lkp_result_s10)
);

bind kc_resolve kc_resolve_chk u_resolve_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .keybld_res_meta_s4       (keybld_res_meta_s4),
    .keybld_res_init_s4       (keybld_res_init_s4),
    .keybld_res_enables_s4    (keybld_res_enables_s4),
    .keybld_res_range_hits_s4 (keybld_res_range_hits_s4),
    .keybld_res_em_first_s4   (keybld_res_em_first_s4),
    .keybld_res_em_fallback_s4(keybld_res_em_fallback_s4),
    .em_res_s13               (em_res_s13),
    .lpm_res_s19              (lpm_res_s19),
    .acl_res_s19              (acl_res_s19),
    .res_valid                (res_valid),
    .res_tag                  (res_tag),
    .res_record               (res_record),
    .res_host_lookup          (res_host_lookup),
    .res_host_em_hit          (res_host_em_hit),
    .res_host_stash_hit       (res_host_stash_hit),
    .res_host_lpm_hit         (res_host_lpm_hit),
    .res_host_acl_hit         (res_host_acl_hit)
);
