[tasks]
cmd prove default
rcpt prove default
cover default
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
bmc: mode bmc
bmc: depth 16
cover: depth 70
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define kc_pkg.sv kc_fifo.sv kc_host_cmd.sv kc_host_cmd_fv.sv --top kc_host_cmd_fv
prep -top kc_host_cmd_fv
cmd: chformal -assert -remove c:a_rcpt_* c:l_rcpt_*
rcpt: chformal -assert -remove c:a_* c:l_cmd_* %u c:a_rcpt_* %d

[files]
../../rtl/common/kc_pkg.sv
../../rtl/common/kc_fifo.sv
../../rtl/host/kc_host_cmd.sv
kc_host_cmd_fv.sv
