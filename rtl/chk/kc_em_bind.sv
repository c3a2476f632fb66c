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

bind kc_hitmem kc_hitmem_chk u_hitmem_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .em_res_s13          (em_res_s13),
    .em_hitmem_wide_s13  (em_hitmem_wide_s13),
    .upd_hitmem_clr_valid(upd_hitmem_clr_valid),
    .upd_hitmem_clr_loc  (upd_hitmem_clr_loc),
    .upd_hitmem_clr_wide (upd_hitmem_clr_wide),
    .hitmem_host_hit_drop(hitmem_host_hit_drop),
    .scan_hitmem_req     (scan_hitmem_req),
    .scan_hitmem_stash   (scan_hitmem_stash),
    .scan_hitmem_addr    (scan_hitmem_addr),
    .hitmem_scan_gnt     (hitmem_scan_gnt),
    .hitmem_scan_rvalid  (hitmem_scan_rvalid),
    .hitmem_scan_rdata   (hitmem_scan_rdata),
    .sram_re             (sram_re),
    .sram_we             (sram_we),
    .sram_waddr          (sram_waddr),
    .sram_wdata          (sram_wdata),
    .hit_mod_valid       (hit_mod_valid),
    .hit_mod_write       (hit_mod_write),
    .hit_mod_stash       (hit_mod_stash),
    .hit_mod_addr        (hit_mod_addr),
    .hit_mod_forward     (hit_mod_forward),
    .hit_mod_base        (hit_mod_base),
    .hit_wr_write        (hit_wr_write),
    .hit_wr_addr         (hit_wr_addr),
    .hit_wr_data         (hit_wr_data)
);

bind kc_resolve kc_resolve_chk u_resolve_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .keybld_res_meta_s4      (keybld_res_meta_s4),
    .keybld_res_init_s4      (keybld_res_init_s4),
    .keybld_res_enables_s4   (keybld_res_enables_s4),
    .keybld_res_range_hits_s4(keybld_res_range_hits_s4),
    .em_res_s13              (em_res_s13),
    .res_valid               (res_valid),
    .res_tag                 (res_tag),
    .res_record              (res_record),
    .res_host_lookup         (res_host_lookup),
    .res_host_em_hit         (res_host_em_hit),
    .res_host_stash_hit      (res_host_stash_hit)
);
