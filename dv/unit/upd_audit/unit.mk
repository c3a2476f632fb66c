# audit engine and its port mux against banks of every table
# the testbench loops are kept rolled, since unrolling copies the inlined tasks into one very large coroutine
UPD_AUDIT_SRC := $(shell grep -v '^[-+]' dv/unit/upd_audit/files.f) $(wildcard dv/unit/upd_audit/*)

$(BUILD)/unit_upd_audit/Vtb_upd_audit: $(UPD_AUDIT_SRC)
	mkdir -p $(BUILD)/unit_upd_audit
	$(VERILATOR) $(UNIT_FLAGS) --unroll-count 4 -f dv/unit/upd_audit/files.f -Mdir $(BUILD)/unit_upd_audit -o Vtb_upd_audit

UNIT_BINS += $(BUILD)/unit_upd_audit/Vtb_upd_audit
