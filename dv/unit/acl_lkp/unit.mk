# acl lookup unit testbench: banks, overflow array and lookup pipe against a linear scan
$(BUILD)/unit_acl_lkp/Vtb_acl_lkp: $(RTL_SRC) $(wildcard rtl/acl/*) rtl/tmem/kc_tmem_acl.sv rtl/tmem/kc_tmem_ecc_rpt.sv $(wildcard rtl/chk/kc_acl_*) $(wildcard dv/unit/acl_lkp/*)
	mkdir -p $(BUILD)/unit_acl_lkp
	$(VERILATOR) $(UNIT_FLAGS) -f dv/unit/acl_lkp/files.f -Mdir $(BUILD)/unit_acl_lkp -o Vtb_acl_lkp

UNIT_BINS += $(BUILD)/unit_acl_lkp/Vtb_acl_lkp
