--top-module kc_upd_acl_tb
rtl/common/kc_pkg.sv
rtl/acl/kc_acl_pkg.sv
rtl/common/kc_sram_sp.sv
rtl/common/kc_secded_enc.sv
rtl/common/kc_secded_dec.sv
rtl/tmem/kc_tmem_bank.sv
rtl/tmem/kc_tmem_ecc_rpt.sv
rtl/tmem/kc_tmem_acl.sv
rtl/acl/kc_acl_crc.sv
rtl/acl/kc_acl_ovf_cmp.sv
rtl/acl/kc_acl_ovf.sv
rtl/upd/kc_upd_acl_pkg.sv
rtl/upd/kc_upd_acl_cfg.sv
rtl/upd/kc_upd_acl_find.sv
rtl/upd/kc_upd_acl_eval.sv
rtl/upd/kc_upd_acl_rows.sv
rtl/upd/kc_upd_acl_settle.sv
rtl/upd/kc_upd_acl.sv
rtl/chk/kc_upd_acl_chk.sv
rtl/chk/kc_upd_acl_bind.sv
+incdir+dv/unit/upd_acl
dv/unit/upd_acl/kc_upd_acl_tb_pkg.sv
dv/unit/upd_acl/kc_upd_acl_tb.sv
