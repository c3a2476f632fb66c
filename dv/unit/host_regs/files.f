--top-module tb_host_regs
rtl/common/kc_pkg.sv
rtl/host/kc_host_regs_cnt.sv
rtl/host/kc_host_regs.sv
rtl/chk/kc_host_regs_chk.sv
dv/unit/host_regs/tb_host_regs_bind.sv
dv/unit/host_regs/tb_host_regs.sv
