[tasks]
w36 prove
w58 prove
w103 prove
w123 prove
w380 prove

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
w36: read_slang --no-synthesis-define kc_pkg.sv kc_secded_enc.sv kc_secded_dec.sv kc_secded_fv.sv --top kc_secded_fv -G DATA_W=36
w58: read_slang --no-synthesis-define kc_pkg.sv kc_secded_enc.sv kc_secded_dec.sv kc_secded_fv.sv --top kc_secded_fv -G DATA_W=58
w103: read_slang --no-synthesis-define kc_pkg.sv kc_secded_enc.sv kc_secded_dec.sv kc_secded_fv.sv --top kc_secded_fv -G DATA_W=103
w123: read_slang --no-synthesis-define kc_pkg.sv kc_secded_enc.sv kc_secded_dec.sv kc_secded_fv.sv --top kc_secded_fv -G DATA_W=123
w380: read_slang --no-synthesis-define kc_pkg.sv kc_secded_enc.sv kc_secded_dec.sv kc_secded_fv.sv --top kc_secded_fv -G DATA_W=380
prep -top kc_secded_fv

[files]
../../rtl/common/kc_pkg.sv
../../rtl/common/kc_secded_enc.sv
../../rtl/common/kc_secded_dec.sv
kc_secded_fv.sv
