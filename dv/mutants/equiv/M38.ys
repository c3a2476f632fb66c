# reset value of scan_fresh in kc_upd_scan, proved by induction on a miter of the two copies
! sed 's/^module kc_upd_scan$/module kc_upd_scan_gold/' gold_rtl/upd/kc_upd_scan.sv > kc_upd_scan_gold.sv
read_slang --top kc_upd_scan_miter rtl/common/kc_pkg.sv kc_upd_scan_gold.sv rtl/upd/kc_upd_scan.sv dv/mutants/equiv/kc_upd_scan_miter.sv
prep -top kc_upd_scan_miter
flatten
async2sync
sat -tempinduct -prove-asserts -set-at 1 rst_n 0 -seq 1 -maxsteps 8 -verify
