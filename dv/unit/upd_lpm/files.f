--top-module kc_upd_lpm_tb
rtl/common/kc_pkg.sv
rtl/lpm/kc_lpm_pkg.sv
rtl/common/kc_sram_sp.sv
rtl/common/kc_secded_enc.sv
rtl/common/kc_secded_dec.sv
rtl/tmem/kc_tmem_bank.sv
rtl/tmem/kc_tmem_ecc_rpt.sv
rtl/tmem/kc_tmem_lpm.sv
rtl/lpm/kc_lpm_pick.sv
rtl/lpm/kc_lpm_l1.sv
rtl/lpm/kc_lpm_lkp.sv
rtl/upd/kc_upd_lpm_pkg.sv
rtl/upd/kc_upd_lpm_port.sv
rtl/upd/kc_upd_lpm_alloc.sv
rtl/upd/kc_upd_lpm_search.sv
rtl/upd/kc_upd_lpm_walk.sv
rtl/upd/kc_upd_lpm_heavy.sv
rtl/upd/kc_upd_lpm_split.sv
rtl/upd/kc_upd_lpm_image.sv
rtl/upd/kc_upd_lpm_clear.sv
rtl/upd/kc_upd_lpm_settle.sv
rtl/upd/kc_upd_lpm_evac_room.sv
rtl/upd/kc_upd_lpm_evac.sv
rtl/upd/kc_upd_lpm_esplit.sv
rtl/upd/kc_upd_lpm_l1def.sv
rtl/upd/kc_upd_lpm_emerge.sv
rtl/upd/kc_upd_lpm_plan.sv
rtl/upd/kc_upd_lpm.sv
rtl/chk/kc_upd_lpm_chk.sv
rtl/chk/kc_upd_lpm_alloc_chk.sv
rtl/chk/kc_upd_lpm_evac_chk.sv
rtl/chk/kc_upd_lpm_clear_chk.sv
rtl/chk/kc_upd_lpm_bind.sv
rtl/chk/kc_lpm_l1_chk.sv
rtl/chk/kc_lpm_lkp_chk.sv
rtl/chk/kc_lpm_tmem_chk.sv
rtl/chk/kc_lpm_bind.sv
dv/unit/upd_lpm/kc_upd_lpm_tb.sv
