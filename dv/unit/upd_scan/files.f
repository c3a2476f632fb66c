--top-module tb_upd_scan
rtl/common/kc_pkg.sv
rtl/common/kc_sram_1r1w.sv
rtl/em/kc_hitmem.sv
rtl/upd/kc_upd_scan.sv
rtl/upd/kc_upd_ctrl_turn.sv
rtl/chk/kc_hitmem_chk.sv
rtl/chk/kc_upd_scan_chk.sv
rtl/chk/kc_hitmem_bind.sv
dv/unit/upd_scan/tb_upd_scan_bind.sv
dv/unit/upd_scan/tb_upd_scan.sv
