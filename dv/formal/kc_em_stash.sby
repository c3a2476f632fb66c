[tasks]
entry prove default
lookup prove default
cover default
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
bmc: mode bmc
bmc: depth 10
cover: depth 6
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define kc_pkg.sv kc_em_stash.sv kc_em_stash_fv.sv --top kc_em_stash_fv
prep -top kc_em_stash_fv
memory_map
entry: chformal -assert -remove c:a_hit_* c:l_*
lookup: chformal -assert -remove c:a_write c:a_hold c:a_*_pending_only

[files]
../../rtl/common/kc_pkg.sv
../../rtl/em/kc_em_stash.sv
kc_em_stash_fv.sv
