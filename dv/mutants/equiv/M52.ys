# pair loop of kc_acl_lane with one extra iteration past the last pair
read_slang --top kc_acl_lane gold_rtl/common/kc_pkg.sv gold_rtl/acl/kc_acl_pkg.sv gold_rtl/acl/kc_acl_lane.sv
prep -top kc_acl_lane
memory_map
opt_clean
rename kc_acl_lane gold
design -stash gold

read_slang --top kc_acl_lane rtl/common/kc_pkg.sv rtl/acl/kc_acl_pkg.sv rtl/acl/kc_acl_lane.sv
prep -top kc_acl_lane
memory_map
opt_clean
rename kc_acl_lane gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
