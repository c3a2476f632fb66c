rtl/common/kc_pkg.sv
rtl/lpm/kc_lpm_pkg.sv
rtl/acl/kc_acl_pkg.sv
rtl/common/kc_rst_sync.sv
rtl/common/kc_sram_sp.sv
rtl/common/kc_sram_1r1w.sv
rtl/common/kc_secded_enc.sv
rtl/common/kc_secded_dec.sv
rtl/common/kc_fifo.sv
rtl/tmem/kc_tmem_bank.sv
rtl/tmem/kc_tmem_ecc_rpt.sv
rtl/tmem/kc_tmem.sv
rtl/tmem/kc_tmem_lpm.sv
rtl/tmem/kc_tmem_acl.sv
rtl/keybld/kc_range_chk.sv
rtl/keybld/kc_keybld.sv
rtl/em/kc_em_crc.sv
rtl/em/kc_em_hash.sv
rtl/em/kc_em_stash.sv
rtl/em/kc_em_lkp.sv
rtl/em/kc_hitmem.sv
rtl/lpm/kc_lpm_pick.sv
rtl/lpm/kc_lpm_l1.sv
rtl/lpm/kc_lpm_lkp.sv
rtl/acl/kc_acl_crc.sv
rtl/acl/kc_acl_hash.sv
rtl/acl/kc_acl_lane.sv
rtl/acl/kc_acl_merge.sv
rtl/acl/kc_acl_ovf_cmp.sv
rtl/acl/kc_acl_ovf.sv
rtl/acl/kc_acl_lkp.sv
rtl/resolve/kc_resolve.sv
rtl/upd/kc_upd_em_pkg.sv
rtl/upd/kc_upd_cmd_pkg.sv
rtl/upd/kc_upd_lpm_pkg.sv
rtl/upd/kc_upd_acl_pkg.sv
rtl/upd/kc_upd_cuckoo.sv
rtl/upd/kc_upd_em_seq.sv
rtl/upd/kc_upd_em_plan.sv
rtl/upd/kc_upd_em_lanes.sv
rtl/upd/kc_upd_em.sv
rtl/upd/kc_upd_rehash_fit.sv
rtl/upd/kc_upd_rehash_bits.sv
rtl/upd/kc_upd_rehash.sv
rtl/upd/kc_upd_cmd.sv
rtl/upd/kc_upd_txn.sv
rtl/upd/kc_upd_aged.sv
rtl/upd/kc_upd_ctrl_turn.sv
rtl/upd/kc_upd_ctrl_disp.sv
rtl/upd/kc_upd_ctrl_rcpt.sv
rtl/upd/kc_upd_ctrl_em.sv
rtl/upd/kc_upd_ctrl.sv
rtl/upd/kc_upd_lpm_port.sv
rtl/upd/kc_upd_lpm_alloc.sv
rtl/upd/kc_upd_lpm_search.sv
rtl/upd/kc_upd_lpm_walk.sv
rtl/upd/kc_upd_lpm_heavy.sv
rtl/upd/kc_upd_lpm_split.sv
rtl/upd/kc_upd_lpm_image.sv
rtl/upd/kc_upd_lpm_esplit.sv
rtl/upd/kc_upd_lpm_l1def.sv
rtl/upd/kc_upd_lpm_emerge.sv
rtl/upd/kc_upd_lpm_plan.sv
rtl/upd/kc_upd_lpm_clear.sv
rtl/upd/kc_upd_lpm_settle.sv
rtl/upd/kc_upd_lpm_evac_room.sv
rtl/upd/kc_upd_lpm_evac.sv
rtl/upd/kc_upd_lpm.sv
rtl/upd/kc_upd_acl_cfg.sv
rtl/upd/kc_upd_acl_find.sv
rtl/upd/kc_upd_acl_eval.sv
rtl/upd/kc_upd_acl_rows.sv
rtl/upd/kc_upd_acl_settle.sv
rtl/upd/kc_upd_acl.sv
rtl/upd/kc_upd_audit_pkg.sv
rtl/upd/kc_upd_audit_crc.sv
rtl/upd/kc_upd_audit_digest.sv
rtl/upd/kc_upd_audit.sv
rtl/upd/kc_upd_audit_mux_bank.sv
rtl/upd/kc_upd_audit_mux.sv
rtl/acl/kc_acl_hit.sv
rtl/upd/kc_upd_scan.sv
rtl/host/kc_host_cmd.sv
rtl/host/kc_host_regs_cnt.sv
rtl/host/kc_host_regs.sv
rtl/top/kc_alpm.sv
