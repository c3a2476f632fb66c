rtl/chk/kc_fifo_chk.sv
rtl/chk/kc_tmem_bank_chk.sv
rtl/chk/kc_tmem_bind.sv
rtl/chk/kc_keybld_chk.sv
rtl/chk/kc_keybld_bind.sv
rtl/chk/kc_em_lkp_chk.sv
rtl/chk/kc_em_stash_chk.sv
rtl/chk/kc_hitmem_chk.sv
rtl/chk/kc_resolve_chk.sv
rtl/chk/kc_em_bind.sv
rtl/chk/kc_hitmem_bind.sv
rtl/chk/kc_upd_ctrl_chk.sv
rtl/chk/kc_upd_em_chk.sv
rtl/chk/kc_upd_em_move_chk.sv
rtl/chk/kc_upd_em_rb_chk.sv
rtl/chk/kc_upd_rehash_chk.sv
rtl/chk/kc_upd_txn_chk.sv
rtl/chk/kc_upd_turn_chk.sv
rtl/chk/kc_upd_bind.sv
rtl/chk/kc_upd_lpm_chk.sv
rtl/chk/kc_upd_lpm_alloc_chk.sv
rtl/chk/kc_upd_lpm_evac_chk.sv
rtl/chk/kc_upd_lpm_clear_chk.sv
rtl/chk/kc_upd_lpm_bind.sv
rtl/chk/kc_upd_acl_chk.sv
rtl/chk/kc_upd_acl_bind.sv
rtl/chk/kc_upd_audit_chk.sv
rtl/chk/kc_upd_audit_mux_chk.sv
rtl/chk/kc_upd_audit_bind.sv
rtl/chk/kc_host_regs_chk.sv
rtl/chk/kc_host_cmd_chk.sv
rtl/chk/kc_host_bind.sv
rtl/chk/kc_upd_scan_chk.sv
rtl/chk/kc_upd_scan_bind.sv
rtl/chk/kc_lpm_l1_chk.sv
rtl/chk/kc_lpm_lkp_chk.sv
rtl/chk/kc_lpm_tmem_chk.sv
rtl/chk/kc_lpm_bind.sv
rtl/chk/kc_acl_lkp_chk.sv
rtl/chk/kc_acl_ovf_chk.sv
rtl/chk/kc_tmem_acl_chk.sv
rtl/chk/kc_acl_bind.sv
rtl/chk/kc_acl_hit_chk.sv
rtl/chk/kc_acl_win_chk.sv
rtl/chk/kc_acl_ovf_win_chk.sv
rtl/chk/kc_hit_bind.sv
rtl/chk/kc_alpm_chk.sv
rtl/chk/kc_alpm_bind.sv
rtl/chk/kc_cover.sv
rtl/chk/kc_cover_bind.sv
rtl/chk/kc_secded_chk.sv
rtl/chk/kc_acl_lane_chk.sv
rtl/chk/kc_acl_merge_chk.sv
rtl/chk/kc_lpm_l2_chk.sv
rtl/chk/kc_range_hits_chk.sv
rtl/chk/kc_reference_bind.sv
