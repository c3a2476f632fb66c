--top-module tb_upd_audit
rtl/common/kc_pkg.sv
rtl/upd/kc_upd_cmd_pkg.sv
rtl/upd/kc_upd_audit_pkg.sv
rtl/common/kc_sram_sp.sv
rtl/common/kc_secded_enc.sv
rtl/common/kc_secded_dec.sv
rtl/common/kc_fifo.sv
rtl/tmem/kc_tmem_bank.sv
rtl/upd/kc_upd_audit_crc.sv
rtl/upd/kc_upd_audit_digest.sv
rtl/upd/kc_upd_audit.sv
rtl/upd/kc_upd_audit_mux_bank.sv
rtl/upd/kc_upd_audit_mux.sv
rtl/chk/kc_tmem_bank_chk.sv
rtl/chk/kc_fifo_chk.sv
rtl/chk/kc_upd_audit_chk.sv
rtl/chk/kc_upd_audit_mux_chk.sv
rtl/chk/kc_tmem_bind.sv
rtl/chk/kc_upd_audit_bind.sv
+incdir+dv/unit/upd_audit
dv/unit/upd_audit/kc_upd_audit_tb_pkg.sv
dv/unit/upd_audit/kc_upd_audit_tb.sv
