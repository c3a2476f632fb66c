# reset value of res_tag in kc_resolve, proved by induction on a miter of the two copies; res_tag is compared from
# the first result on, because the specification gives it only with a result
! sed 's/^module kc_resolve$/module kc_resolve_gold/' gold_rtl/resolve/kc_resolve.sv > kc_resolve_gold.sv
read_slang --top kc_resolve_miter rtl/common/kc_pkg.sv kc_resolve_gold.sv rtl/resolve/kc_resolve.sv dv/mutants/equiv/kc_resolve_miter.sv
prep -top kc_resolve_miter
flatten
memory_map
opt_clean
async2sync
sat -tempinduct -prove-asserts -set-at 1 rst_n 0 -seq 1 -maxsteps 8 -verify
