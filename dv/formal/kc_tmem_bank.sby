[tasks]
prove default
cover default
bmc

[options]
prove: mode prove
prove: depth 6
cover: mode cover
bmc: mode bmc
bmc: depth 24
cover: depth 24
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define kc_pkg.sv kc_sram_sp.sv kc_secded_enc.sv kc_secded_dec.sv kc_tmem_bank.sv kc_tmem_bank_fv.sv --top kc_tmem_bank_fv
prep -top kc_tmem_bank_fv

[files]
../../rtl/common/kc_pkg.sv
../../rtl/common/kc_sram_sp.sv
../../rtl/common/kc_secded_enc.sv
../../rtl/common/kc_secded_dec.sv
../../rtl/tmem/kc_tmem_bank.sv
kc_tmem_bank_fv.sv
