--top-module tb_hitmem
rtl/common/kc_pkg.sv
rtl/acl/kc_acl_pkg.sv
rtl/upd/kc_upd_acl_pkg.sv
rtl/common/kc_sram_1r1w.sv
rtl/em/kc_hitmem.sv
rtl/acl/kc_acl_hit.sv
rtl/chk/kc_hitmem_chk.sv
rtl/chk/kc_acl_hit_chk.sv
rtl/chk/kc_hitmem_bind.sv
dv/unit/hitmem/tb_hitmem_bind.sv
dv/unit/hitmem/tb_hitmem.sv
