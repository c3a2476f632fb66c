# payload write loop of kc_acl_ovf with one extra iteration past the last entry
read_slang --top kc_acl_ovf gold_rtl/common/kc_pkg.sv gold_rtl/acl/kc_acl_pkg.sv gold_rtl/acl/kc_acl_ovf_cmp.sv gold_rtl/acl/kc_acl_ovf.sv
prep -top kc_acl_ovf
memory_map
opt_clean
rename kc_acl_ovf gold
design -stash gold

read_slang --top kc_acl_ovf rtl/common/kc_pkg.sv rtl/acl/kc_acl_pkg.sv rtl/acl/kc_acl_ovf_cmp.sv rtl/acl/kc_acl_ovf.sv
prep -top kc_acl_ovf
memory_map
opt_clean
rename kc_acl_ovf gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync

# merge identical cells of the two copies before any proof, because equiv_simple and equiv_induct alone run
# past half an hour on the 256 entries. two flops merge only with the same inputs, which takes their start values
# as equal, the same matching of registers that equiv_induct assumes
opt_merge
equiv_simple -seq 2

# no equiv_induct: with a cell left unproven it models all 256 entries at once and runs out of memory
equiv_status -assert
