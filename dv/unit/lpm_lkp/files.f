--top-module kc_lpm_lkp_tb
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
rtl/chk/kc_tmem_bank_chk.sv
rtl/chk/kc_fifo_chk.sv
rtl/chk/kc_tmem_bind.sv
rtl/chk/kc_lpm_l1_chk.sv
rtl/chk/kc_lpm_lkp_chk.sv
rtl/chk/kc_lpm_tmem_chk.sv
rtl/chk/kc_lpm_bind.sv
dv/unit/lpm_lkp/kc_lpm_lkp_tb_pkg.sv
dv/unit/lpm_lkp/kc_lpm_lkp_tb.sv
