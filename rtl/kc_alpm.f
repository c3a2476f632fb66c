rtl/common/kc_pkg.sv
rtl/common/kc_rst_sync.sv
rtl/common/kc_sram_sp.sv
rtl/common/kc_sram_1r1w.sv
rtl/common/kc_secded_enc.sv
rtl/common/kc_secded_dec.sv
rtl/common/kc_fifo.sv
rtl/tmem/kc_tmem_bank.sv
rtl/tmem/kc_tmem.sv
rtl/keybld/kc_range_chk.sv
rtl/keybld/kc_keybld.sv
rtl/em/kc_em_crc.sv
rtl/em/kc_em_hash.sv
rtl/em/kc_em_stash.sv
rtl/em/kc_em_lkp.sv
rtl/em/kc_hitmem.sv
rtl/resolve/kc_resolve.sv
rtl/upd/kc_upd_em_pkg.sv
rtl/upd/kc_upd_cuckoo.sv
rtl/upd/kc_upd_em_seq.sv
rtl/upd/kc_upd_em_plan.sv
rtl/upd/kc_upd_em_lanes.sv
rtl/upd/kc_upd_em.sv
rtl/upd/kc_upd_rehash.sv
rtl/upd/kc_upd_ctrl.sv
rtl/host/kc_host_cmd.sv
rtl/host/kc_host_regs.sv
rtl/top/kc_alpm.sv
