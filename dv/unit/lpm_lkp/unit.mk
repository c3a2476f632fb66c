# alpm lookup: table memory wrapper, l1 array and lookup engine against a linear longest-match scan
LPM_LKP_SRC := $(shell grep -v '^-' dv/unit/lpm_lkp/files.f)

$(BUILD)/unit_lpm_lkp/Vtb_lpm_lkp: $(LPM_LKP_SRC) dv/unit/lpm_lkp/files.f
	mkdir -p $(BUILD)/unit_lpm_lkp
	$(VERILATOR) $(UNIT_FLAGS) -f dv/unit/lpm_lkp/files.f -Mdir $(BUILD)/unit_lpm_lkp -o Vtb_lpm_lkp

UNIT_BINS += $(BUILD)/unit_lpm_lkp/Vtb_lpm_lkp
