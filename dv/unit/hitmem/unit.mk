$(BUILD)/unit_hitmem/Vtb_hitmem: $(RTL_SRC) $(wildcard dv/unit/hitmem/*)
	mkdir -p $(BUILD)/unit_hitmem
	$(VERILATOR) $(UNIT_FLAGS) -f dv/unit/hitmem/files.f -Mdir $(BUILD)/unit_hitmem -o Vtb_hitmem

UNIT_BINS += $(BUILD)/unit_hitmem/Vtb_hitmem
