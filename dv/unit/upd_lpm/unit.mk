# lpm update engine with the lpm table memory, l1 array and lookup
UPD_LPM_SRC := $(shell grep -v '^-' dv/unit/upd_lpm/files.f)

$(BUILD)/unit_upd_lpm/Vtb_upd_lpm: $(UPD_LPM_SRC)
	mkdir -p $(BUILD)/unit_upd_lpm
	$(VERILATOR) $(UNIT_FLAGS) -f dv/unit/upd_lpm/files.f -Mdir $(BUILD)/unit_upd_lpm -o Vtb_upd_lpm

UNIT_BINS += $(BUILD)/unit_upd_lpm/Vtb_upd_lpm
