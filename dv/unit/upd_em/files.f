--top-module kc_upd_em_tb
rtl/common/kc_pkg.sv
rtl/common/kc_sram_1r1w.sv
rtl/em/kc_em_crc.sv
rtl/upd/kc_upd_em_pkg.sv
rtl/upd/kc_upd_cmd_pkg.sv
rtl/upd/kc_upd_cuckoo.sv
rtl/upd/kc_upd_em_seq.sv
rtl/upd/kc_upd_em_plan.sv
rtl/upd/kc_upd_em_lanes.sv
rtl/upd/kc_upd_em.sv
rtl/upd/kc_upd_rehash_fit.sv
rtl/upd/kc_upd_rehash_bits.sv
rtl/upd/kc_upd_rehash.sv
rtl/upd/kc_upd_cmd.sv
rtl/upd/kc_upd_txn.sv
rtl/upd/kc_upd_aged.sv
rtl/upd/kc_upd_ctrl_turn.sv
rtl/upd/kc_upd_ctrl_disp.sv
rtl/upd/kc_upd_ctrl_rcpt.sv
rtl/upd/kc_upd_ctrl_em.sv
rtl/upd/kc_upd_ctrl.sv
rtl/em/kc_hitmem.sv
rtl/chk/kc_upd_ctrl_chk.sv
rtl/chk/kc_upd_txn_chk.sv
rtl/chk/kc_upd_turn_chk.sv
rtl/chk/kc_upd_em_chk.sv
rtl/chk/kc_upd_em_move_chk.sv
rtl/chk/kc_upd_em_rb_chk.sv
rtl/chk/kc_upd_rehash_chk.sv
rtl/chk/kc_hitmem_chk.sv
rtl/chk/kc_upd_bind.sv
rtl/chk/kc_hitmem_bind.sv
dv/unit/upd_em/kc_upd_em_tb_pkg.sv
dv/unit/upd_em/kc_upd_em_tb_mem.sv
dv/unit/upd_em/kc_upd_em_tb_stash.sv
dv/unit/upd_em/kc_upd_em_tb_engine.sv
dv/unit/upd_em/kc_upd_em_tb.sv
