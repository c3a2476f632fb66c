# leaf loop of kc_acl_ovf_cmp with one extra iteration past the last entry, at the entry count kc_acl_ovf gives it.
# every compare block of kc_acl_ovf has the same parameters, so the first one stands for all
read_slang --keep-hierarchy --top kc_acl_ovf gold_rtl/common/kc_pkg.sv gold_rtl/acl/kc_acl_pkg.sv gold_rtl/acl/kc_acl_ovf_cmp.sv gold_rtl/acl/kc_acl_ovf.sv
hierarchy -top kc_acl_ovf_cmp$kc_acl_ovf.g_cmp[0].u_cmp
prep -top kc_acl_ovf_cmp$kc_acl_ovf.g_cmp[0].u_cmp
rename -top gold
design -stash gold

read_slang --keep-hierarchy --top kc_acl_ovf rtl/common/kc_pkg.sv rtl/acl/kc_acl_pkg.sv rtl/acl/kc_acl_ovf_cmp.sv rtl/acl/kc_acl_ovf.sv
hierarchy -top kc_acl_ovf_cmp$kc_acl_ovf.g_cmp[0].u_cmp
prep -top kc_acl_ovf_cmp$kc_acl_ovf.g_cmp[0].u_cmp
rename -top gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# an undefined bit on either side counts as a difference
sat -verify -prove-asserts -enable_undef -set-def-inputs -show-inputs
