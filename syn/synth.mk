SYN_DIR     = $(abspath $(BUILD)/synth)
SYN_RESULTS = $(SYN_DIR)/results/asap7/$(TOP)/base
SYN_ORFS    = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(SYN_DIR) KC_ROOT=$(CURDIR)
SYN_STA     = KC_TOP=$(TOP) KC_NETLIST="$(SYN_DIR)/kc_alpm_top.v $(SYN_PART_NETLISTS)" KC_SDC=$(CURDIR)/syn/kc_alpm.sdc \
              sta -no_init -exit $(CURDIR)/syn/sta.tcl

# lookup units, each synthesized on its own with the top-level sdc. SYN_UNITS can name any module, the update
# engines included.
SYN_UNITS     ?= kc_resolve kc_keybld kc_em_lkp kc_lpm_lkp kc_acl_lkp kc_lpm_l1 kc_acl_ovf
SYN_UNITS_DIR  = $(abspath $(BUILD)/synth_units)

.PHONY: synth synth-units

# The flat run of the whole design does not fit in memory, so every child of the top is synthesized as its own
# netlist (the unit runs below, repeated only when one of its sources changed), the top is synthesized with the
# children as black boxes, and the timing is checked on all netlists linked together.
syn_open := (
SYN_PARTS := $(shell sed -n 's/^  \(kc_[a-z0-9_]*\) u_[a-z0-9_]* $(syn_open)$$/\1/p' rtl/top/kc_alpm.sv)
SYN_PART_NETLISTS = $(foreach p,$(SYN_PARTS),$(SYN_UNITS_DIR)/$(p)/results/asap7/$(p)/base/1_2_yosys.v)

define syn_part_rule
$(SYN_UNITS_DIR)/$(1)/sta_fast.rpt: $(shell bash syn/unit_files.sh $(1)) syn/config.mk syn/kc_alpm.sdc syn/sta.tcl
	$$(MAKE) --no-print-directory synth-unit UNIT=$(1)
endef

ifneq ($(filter synth synth-parts,$(MAKECMDGOALS)),)
$(foreach p,$(SYN_PARTS),$(eval $(call syn_part_rule,$(p))))
endif

.PHONY: synth-parts
synth-parts: $(foreach p,$(SYN_PARTS),$(SYN_UNITS_DIR)/$(p)/sta_fast.rpt)

# top with the children as black boxes, then timing at the slow corner (setup) and the fast corner (hold). the
# flow stops at the netlist, because its database step needs a layout view of every child.
# abc can hang where TERM is unset or dumb, or where TMPDIR is a long path
synth: synth-parts
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; }
	mkdir -p $(SYN_DIR)
	rm -f $(SYN_RESULTS)/1_*
	date +%s > $(SYN_DIR)/start
	TERM=xterm TMPDIR=/tmp $(SYN_ORFS) SYNTH_BLACKBOXES="$(SYN_PARTS)" $(SYN_RESULTS)/1_2_yosys.v > $(SYN_DIR)/synth.log 2>&1
	sed -f syn/drop_params.sed $(SYN_RESULTS)/1_2_yosys.v > $(SYN_DIR)/kc_alpm_top.v
	KC_CHECK=max KC_LIBS="$$($(SYN_ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  $(SYN_STA) > $(SYN_DIR)/sta_slow.rpt
	KC_CHECK=min KC_LIBS="$$($(SYN_ORFS) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  $(SYN_STA) > $(SYN_DIR)/sta_fast.rpt
	echo $$(( $$(date +%s) - $$(cat $(SYN_DIR)/start) )) > $(SYN_DIR)/seconds
	bash syn/figures.sh $(SYN_UNITS_DIR) $(SYN_DIR) $(TOP) $(SYN_PARTS) > $(SYN_DIR)/figures.txt
	@cat $(SYN_DIR)/figures.txt
	@bash syn/summary.sh "$(SYN_DIR)/reports/asap7/$(TOP)/base/synth_stat.txt $(foreach p,$(SYN_PARTS),\
	  $(SYN_UNITS_DIR)/$(p)/reports/asap7/$(p)/base/synth_stat.txt)" $(SYN_DIR)/sta_slow.rpt $(SYN_DIR)/sta_fast.rpt

# one unit after the other, setup at the slow corner and hold at the fast corner. the flow stops at the
# netlist, which is all that the timing needs.
synth-units:
	@test -n "$(FLOW_HOME)" || { echo "synth-units: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; }
	@for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || exit 1; \
	done
	@for unit in $(SYN_UNITS); do \
	  echo "== $$unit"; \
	  bash syn/summary.sh $(SYN_UNITS_DIR)/$$unit/reports/asap7/$$unit/base/synth_stat.txt \
	    $(SYN_UNITS_DIR)/$$unit/sta_slow.rpt $(SYN_UNITS_DIR)/$$unit/sta_fast.rpt; \
	done

UNIT_ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
            WORK_HOME=$(SYN_UNITS_DIR)/$(UNIT) KC_ROOT=$(CURDIR) DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT)

.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: UNIT must name a module"; exit 1; }
	mkdir -p $(SYN_UNITS_DIR)/$(UNIT)
	rm -f $(SYN_UNITS_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_*
	date +%s > $(SYN_UNITS_DIR)/$(UNIT)/start
	TERM=xterm TMPDIR=/tmp $(UNIT_ORFS) $(SYN_UNITS_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v \
	  > $(SYN_UNITS_DIR)/$(UNIT)/synth.log 2>&1
	KC_CHECK=max KC_TOP=$(UNIT) KC_NETLIST=$(SYN_UNITS_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v \
	  KC_SDC=$(CURDIR)/syn/kc_alpm.sdc \
	  KC_LIBS="$$($(UNIT_ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl > $(SYN_UNITS_DIR)/$(UNIT)/sta_slow.part
	mv $(SYN_UNITS_DIR)/$(UNIT)/sta_slow.part $(SYN_UNITS_DIR)/$(UNIT)/sta_slow.rpt
	KC_CHECK=min KC_TOP=$(UNIT) KC_NETLIST=$(SYN_UNITS_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v \
	  KC_SDC=$(CURDIR)/syn/kc_alpm.sdc \
	  KC_LIBS="$$($(UNIT_ORFS) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl > $(SYN_UNITS_DIR)/$(UNIT)/sta_fast.part
	mv $(SYN_UNITS_DIR)/$(UNIT)/sta_fast.part $(SYN_UNITS_DIR)/$(UNIT)/sta_fast.rpt
	echo $$(( $$(date +%s) - $$(cat $(SYN_UNITS_DIR)/$(UNIT)/start) )) > $(SYN_UNITS_DIR)/$(UNIT)/seconds
	@echo "$(UNIT): $$(cat $(SYN_UNITS_DIR)/$(UNIT)/seconds) s"
