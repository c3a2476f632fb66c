PNR_DIR = $(abspath $(BUILD)/pnr)

# every child of the top is laid out on its own, with the config and sdc of synthesis
pnr_open := (
PNR_PARTS := $(shell sed -n 's/^  \(kc_[a-z0-9_]*\) u_[a-z0-9_]* $(pnr_open)$$/\1/p' rtl/top/$(TOP).sv)

# Children past 40,000 cells are laid out at the table sizes that the define KC_LAYOUT_SIZES selects.
PNR_REDUCED ?= kc_keybld kc_em_stash kc_acl_hit kc_host_cmd kc_acl_lkp kc_lpm_l1 kc_acl_ovf kc_tmem kc_tmem_lpm \
               kc_tmem_acl kc_upd_audit kc_upd_audit_mux kc_upd_lpm kc_upd_acl kc_upd_ctrl

# Layouts run side by side as far as memory allows, PNR_MEMORY_GB each, and share PNR_CORES between them.
PNR_MEMORY_GB ?= 10
PNR_CORES     ?= $(shell nproc)
ifeq ($(origin PNR_JOBS),undefined)
PNR_JOBS := $(shell awk -v per=$(PNR_MEMORY_GB) -v cores=$(PNR_CORES) '/^MemAvailable:/ { \
              jobs = int($$2 / 1048576 / per); print (jobs < 1 ? 1 : (jobs > cores ? cores : jobs)) }' /proc/meminfo)
endif
PNR_THREADS = $(shell echo $$(( $(PNR_CORES) / $(PNR_JOBS) > 0 ? $(PNR_CORES) / $(PNR_JOBS) : 1 )))

pnr_reduced = $(filter $(1),$(PNR_REDUCED))
PNR_UNIT_DIR = $(PNR_DIR)/$(UNIT)
PNR_LOGS     = $(PNR_UNIT_DIR)/logs/asap7/$(UNIT)/base

# KC_PRE_LAYOUT is removed from the environment, because it would drop the recovery and removal checks of the
# asynchronous clear pins. abc can hang where TERM is unset or dumb, or where TMPDIR is a long path.
PNR_ORFS = env -u KC_PRE_LAYOUT TERM=xterm TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_UNIT_DIR) KC_ROOT=$(CURDIR) \
           DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT) NUM_CORES=$(PNR_THREADS) \
           $(if $(call pnr_reduced,$(UNIT)),KC_LAYOUT_SIZES=1)

.PHONY: pnr pnr-unit pnr-layout pnr-check

# A layout is redone when its sources, the config, the floorplan script or the sdc change, and its check when
# the layout or the check script change.
define pnr_unit_rule
$(PNR_DIR)/$(1)/layout.done: $(shell bash syn/unit_files.sh $(1)) syn/config.mk syn/pnr_floorplan.tcl \
  syn/kc_alpm.sdc
	$$(MAKE) --no-print-directory pnr-layout UNIT=$(1) PNR_INNER=

$(PNR_DIR)/$(1)/pnr_check.rpt: $(PNR_DIR)/$(1)/layout.done syn/pnr_check.tcl
	$$(MAKE) --no-print-directory pnr-check UNIT=$(1) PNR_INNER=
endef

ifneq ($(PNR_INNER),)
$(foreach p,$(PNR_PARTS),$(eval $(call pnr_unit_rule,$(p))))
endif

# Every unit is tried, whatever the others do, and the summary fails unless every one was laid out and passed.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; }
	@test -n "$(PNR_PARTS)" || { echo "pnr: no children found in rtl/top/$(TOP).sv"; exit 1; }
	@echo "pnr: $(words $(PNR_PARTS)) units, $(PNR_JOBS) at a time, $(PNR_THREADS) threads each"
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) PNR_INNER=1 \
	  $(foreach p,$(PNR_PARTS),$(PNR_DIR)/$(p)/pnr_check.rpt)
	@bash syn/pnr_figures.sh $(PNR_DIR) $(PNR_PARTS) > $(PNR_DIR)/figures.txt; status=$$?; \
	  cat $(PNR_DIR)/figures.txt; exit $$status

pnr-unit:
	@$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	@$(MAKE) --no-print-directory pnr-check UNIT=$(UNIT)

# a reduced unit is refused while no source reads the define, because it would be laid out at full size
pnr-layout:
	@test -n "$(FLOW_HOME)" || { echo "pnr-layout: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; }
	@test -n "$(UNIT)" || { echo "pnr-layout: UNIT must name a module"; exit 1; }
	@if [ -n "$(call pnr_reduced,$(UNIT))" ] && ! grep -qw KC_LAYOUT_SIZES $$(bash syn/unit_files.sh $(UNIT)); then \
	  echo "pnr-layout: $(UNIT) is to be laid out at reduced sizes, and none of its sources reads KC_LAYOUT_SIZES"; \
	  exit 1; \
	fi
	rm -rf $(PNR_UNIT_DIR)
	mkdir -p $(PNR_UNIT_DIR)
	date +%s > $(PNR_UNIT_DIR)/start
	$(PNR_ORFS) finish > $(PNR_UNIT_DIR)/flow.log 2>&1 || \
	  { echo "pnr-layout: $(UNIT) failed, see $(PNR_UNIT_DIR)/flow.log"; tail -n 20 $(PNR_UNIT_DIR)/flow.log; exit 1; }
	echo $$(( $$(date +%s) - $$(cat $(PNR_UNIT_DIR)/start) )) > $(PNR_UNIT_DIR)/seconds
	touch $(PNR_UNIT_DIR)/layout.done

# the report is kept when the check fails, so that the summary can show why
pnr-check:
	@test -n "$(UNIT)" || { echo "pnr-check: UNIT must name a module"; exit 1; }
	@test -f $(PNR_UNIT_DIR)/layout.done || { echo "pnr-check: $(UNIT) has no finished layout"; exit 1; }
	rm -f $(PNR_UNIT_DIR)/pnr_check.rpt $(PNR_UNIT_DIR)/figures.row
	@peak=$$(sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' $(PNR_LOGS)/*.log | sort -n | tail -n 1); \
	  KC_PNR_DIR=$(PNR_UNIT_DIR) KC_PNR_ROW=$(PNR_UNIT_DIR)/figures.row KC_PNR_SECONDS=$$(cat $(PNR_UNIT_DIR)/seconds) \
	  KC_PNR_PEAK_MB=$$(( $${peak:-0} / 1024 )) KC_PNR_SIZE=$(if $(call pnr_reduced,$(UNIT)),reduced,full) \
	  $(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check \
	  > $(PNR_UNIT_DIR)/pnr_check.part 2>&1; status=$$?; \
	  mv $(PNR_UNIT_DIR)/pnr_check.part $(PNR_UNIT_DIR)/pnr_check.rpt; \
	  grep -E '^(FAIL|result):' $(PNR_UNIT_DIR)/pnr_check.rpt; \
	  cat $(PNR_UNIT_DIR)/figures.row 2>/dev/null; \
	  exit $$status
