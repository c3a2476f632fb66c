--top-module tb_tmem
rtl/common/kc_pkg.sv
rtl/common/kc_sram_sp.sv
rtl/common/kc_secded_enc.sv
rtl/common/kc_secded_dec.sv
rtl/tmem/kc_tmem_bank.sv
rtl/chk/kc_tmem_bank_chk.sv
rtl/chk/kc_fifo_chk.sv
rtl/chk/kc_tmem_bind.sv
dv/unit/tmem/tb_tmem.sv
