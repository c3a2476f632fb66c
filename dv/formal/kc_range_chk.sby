[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 5
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define kc_pkg.sv kc_range_chk.sv kc_range_chk_fv.sv --top kc_range_chk_fv
prep -top kc_range_chk_fv

[files]
../../rtl/common/kc_pkg.sv
../../rtl/keybld/kc_range_chk.sv
kc_range_chk_fv.sv
