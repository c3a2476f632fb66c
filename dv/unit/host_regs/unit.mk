$(BUILD)/unit_host_regs/Vtb_host_regs: $(RTL_SRC) $(wildcard dv/unit/host_regs/*)
	mkdir -p $(BUILD)/unit_host_regs
	$(VERILATOR) $(UNIT_FLAGS) -f dv/unit/host_regs/files.f -Mdir $(BUILD)/unit_host_regs -o Vtb_host_regs

UNIT_BINS += $(BUILD)/unit_host_regs/Vtb_host_regs
