# first_entry of kc_upd_em_plan with two extra loop iterations above the slot mask
read_slang --top kc_upd_em_plan gold_rtl/common/kc_pkg.sv gold_rtl/upd/kc_upd_em_pkg.sv gold_rtl/upd/kc_upd_em_plan.sv
prep -top kc_upd_em_plan
memory_map
opt_clean
rename kc_upd_em_plan gold
design -stash gold

read_slang --top kc_upd_em_plan rtl/common/kc_pkg.sv rtl/upd/kc_upd_em_pkg.sv rtl/upd/kc_upd_em_plan.sv
prep -top kc_upd_em_plan
memory_map
opt_clean
rename kc_upd_em_plan gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
