# audit engine and its port mux against banks of every table
# the testbench loops are kept rolled, since unrolling copies the inlined tasks into one very large coroutine
# the 47 banks and their checkers still make about 45 MB of C++, so the cold code is built at -O0
UPD_AUDIT_SRC := $(shell grep -v '^[-+]' dv/unit/upd_audit/files.f) $(wildcard dv/unit/upd_audit/*)
UPD_AUDIT_FLAGS := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 --CFLAGS -std=c++17 \
                   -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

$(BUILD)/unit_upd_audit/Vtb_upd_audit: $(UPD_AUDIT_SRC)
	mkdir -p $(BUILD)/unit_upd_audit
	$(VERILATOR) $(UPD_AUDIT_FLAGS) -f dv/unit/upd_audit/files.f -Mdir $(BUILD)/unit_upd_audit -o Vtb_upd_audit

UNIT_BINS += $(BUILD)/unit_upd_audit/Vtb_upd_audit
