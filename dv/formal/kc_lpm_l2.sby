[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define kc_pkg.sv kc_lpm_pkg.sv kc_lpm_pick.sv kc_lpm_lkp.sv kc_lpm_l2_fv.sv --top kc_lpm_l2_fv
prep -top kc_lpm_l2_fv

[files]
../../rtl/common/kc_pkg.sv
../../rtl/lpm/kc_lpm_pkg.sv
../../rtl/lpm/kc_lpm_pick.sv
../../rtl/lpm/kc_lpm_lkp.sv
kc_lpm_l2_fv.sv
