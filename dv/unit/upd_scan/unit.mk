$(BUILD)/unit_upd_scan/Vtb_upd_scan: $(RTL_SRC) $(wildcard dv/unit/upd_scan/*)
	mkdir -p $(BUILD)/unit_upd_scan
	$(VERILATOR) $(UNIT_FLAGS) -f dv/unit/upd_scan/files.f -Mdir $(BUILD)/unit_upd_scan -o Vtb_upd_scan

UNIT_BINS += $(BUILD)/unit_upd_scan/Vtb_upd_scan
