# request loop of kc_em_lkp with one extra iteration past the last bank
read_slang --top kc_em_lkp gold_rtl/common/kc_pkg.sv gold_rtl/em/kc_em_crc.sv gold_rtl/em/kc_em_hash.sv gold_rtl/em/kc_em_lkp.sv
prep -top kc_em_lkp
memory_map
opt_clean
rename kc_em_lkp gold
design -stash gold

read_slang --top kc_em_lkp rtl/common/kc_pkg.sv rtl/em/kc_em_crc.sv rtl/em/kc_em_hash.sv rtl/em/kc_em_lkp.sv
prep -top kc_em_lkp
memory_map
opt_clean
rename kc_em_lkp gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
