# acl update engine against the acl banks and overflow array, with its own placement model
UPD_ACL_SRC := $(shell grep -v '^[-+]' dv/unit/upd_acl/files.f) $(wildcard dv/unit/upd_acl/*)

$(BUILD)/unit_upd_acl/Vtb_upd_acl: $(UPD_ACL_SRC)
	mkdir -p $(BUILD)/unit_upd_acl
	$(VERILATOR) $(UNIT_FLAGS) --unroll-count 4 -f dv/unit/upd_acl/files.f -Mdir $(BUILD)/unit_upd_acl -o Vtb_upd_acl

UNIT_BINS += $(BUILD)/unit_upd_acl/Vtb_upd_acl
