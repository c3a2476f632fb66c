[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 14
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define kc_pkg.sv kc_acl_pkg.sv kc_acl_merge.sv kc_acl_merge_fv.sv --top kc_acl_merge_fv
prep -top kc_acl_merge_fv

[files]
../../rtl/common/kc_pkg.sv
../../rtl/acl/kc_acl_pkg.sv
../../rtl/acl/kc_acl_merge.sv
kc_acl_merge_fv.sv
