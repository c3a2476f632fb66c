--top-module tb_acl_lkp
rtl/common/kc_pkg.sv
rtl/acl/kc_acl_pkg.sv
rtl/common/kc_sram_sp.sv
rtl/common/kc_secded_enc.sv
rtl/common/kc_secded_dec.sv
rtl/tmem/kc_tmem_bank.sv
rtl/tmem/kc_tmem_ecc_rpt.sv
rtl/tmem/kc_tmem_acl.sv
rtl/acl/kc_acl_crc.sv
rtl/acl/kc_acl_hash.sv
rtl/acl/kc_acl_lane.sv
rtl/acl/kc_acl_merge.sv
rtl/acl/kc_acl_lkp.sv
rtl/acl/kc_acl_ovf_cmp.sv
rtl/acl/kc_acl_ovf.sv
rtl/chk/kc_tmem_bank_chk.sv
rtl/chk/kc_fifo_chk.sv
rtl/chk/kc_tmem_bind.sv
rtl/chk/kc_acl_lkp_chk.sv
rtl/chk/kc_acl_ovf_chk.sv
rtl/chk/kc_tmem_acl_chk.sv
rtl/chk/kc_acl_bind.sv
dv/unit/acl_lkp/tb_acl_lkp.sv
