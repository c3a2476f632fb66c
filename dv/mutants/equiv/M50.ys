# route loop of kc_upd_lpm_l1def with one extra iteration past the last L1 entry
read_slang --top kc_upd_lpm_l1def gold_rtl/common/kc_pkg.sv gold_rtl/upd/kc_upd_lpm_pkg.sv gold_rtl/upd/kc_upd_lpm_l1def.sv
prep -top kc_upd_lpm_l1def
memory_map
opt_clean
rename kc_upd_lpm_l1def gold
design -stash gold

read_slang --top kc_upd_lpm_l1def rtl/common/kc_pkg.sv rtl/upd/kc_upd_lpm_pkg.sv rtl/upd/kc_upd_lpm_l1def.sv
prep -top kc_upd_lpm_l1def
memory_map
opt_clean
rename kc_upd_lpm_l1def gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_status -assert
