# formal proofs with SymbiYosys, one sby file per unit
FORMAL_UNITS := kc_fifo kc_tmem_bank kc_em_stash kc_host_cmd kc_secded kc_acl_lane kc_acl_merge kc_lpm_l2 kc_range_chk
FORMAL_OUT = $(abspath $(BUILD))/formal

.PHONY: formal $(addprefix formal-,$(FORMAL_UNITS))

# sby exits non-zero on a failed, undecided, timed-out or broken task; the units run in parallel
formal:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-,$(FORMAL_UNITS))
	@echo "formal: every proof and cover passed"

$(addprefix formal-,$(FORMAL_UNITS)): formal-%:
	mkdir -p $(FORMAL_OUT)
	cd dv/formal && sby -f --prefix $(FORMAL_OUT)/$* $*.sby
