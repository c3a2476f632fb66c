SYN_DIR     = $(abspath $(BUILD)/synth)
SYN_RESULTS = $(SYN_DIR)/results/asap7/$(TOP)/base
SYN_ORFS    = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(SYN_DIR) KC_ROOT=$(CURDIR)
SYN_STA     = KC_TOP=$(TOP) KC_NETLIST=$(SYN_RESULTS)/1_2_yosys.v KC_SDC=$(CURDIR)/syn/kc_alpm.sdc \
              sta -no_init -exit $(CURDIR)/syn/sta.tcl

# lookup units, each synthesized on its own with the top-level sdc. SYN_UNITS can name the update
# engines (kc_upd_lpm, kc_upd_acl, kc_upd_ctrl) as well.
SYN_UNITS     ?= kc_resolve kc_keybld kc_em_lkp kc_lpm_lkp kc_acl_lkp kc_lpm_l1 kc_acl_ovf
SYN_UNITS_DIR  = $(abspath $(BUILD)/synth_units)

.PHONY: synth synth-units

# synthesis with the openroad flow, then timing at the slow corner (setup) and the fast corner (hold)
# abc can hang where TERM is unset or dumb
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; }
	mkdir -p $(SYN_DIR)
	rm -f $(SYN_RESULTS)/1_*
	date +%s > $(SYN_DIR)/start
	TERM=xterm $(SYN_ORFS) synth
	KC_CHECK=max KC_LIBS="$$($(SYN_ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  $(SYN_STA) > $(SYN_DIR)/sta_slow.rpt
	KC_CHECK=min KC_LIBS="$$($(SYN_ORFS) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  $(SYN_STA) > $(SYN_DIR)/sta_fast.rpt
	@echo "synth: $$(( $$(date +%s) - $$(cat $(SYN_DIR)/start) )) s"
	@bash syn/summary.sh $(SYN_DIR)/reports/asap7/$(TOP)/base/synth_stat.txt $(SYN_DIR)/sta_slow.rpt \
	  $(SYN_DIR)/sta_fast.rpt

# one unit after the other, setup at the slow corner only
synth-units:
	@test -n "$(FLOW_HOME)" || { echo "synth-units: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; }
	@for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || exit 1; \
	done
	@for unit in $(SYN_UNITS); do \
	  echo "== $$unit"; \
	  bash syn/summary.sh $(SYN_UNITS_DIR)/$$unit/reports/asap7/$$unit/base/synth_stat.txt \
	    $(SYN_UNITS_DIR)/$$unit/sta_slow.rpt; \
	done

UNIT_ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
            WORK_HOME=$(SYN_UNITS_DIR)/$(UNIT) KC_ROOT=$(CURDIR) DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT)

.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: UNIT must name a module"; exit 1; }
	mkdir -p $(SYN_UNITS_DIR)/$(UNIT)
	rm -f $(SYN_UNITS_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_*
	date +%s > $(SYN_UNITS_DIR)/$(UNIT)/start
	TERM=xterm $(UNIT_ORFS) synth > $(SYN_UNITS_DIR)/$(UNIT)/synth.log 2>&1
	KC_CHECK=max KC_TOP=$(UNIT) KC_NETLIST=$(SYN_UNITS_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v \
	  KC_SDC=$(CURDIR)/syn/kc_alpm.sdc \
	  KC_LIBS="$$($(UNIT_ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl > $(SYN_UNITS_DIR)/$(UNIT)/sta_slow.rpt
	@echo "$(UNIT): $$(( $$(date +%s) - $$(cat $(SYN_UNITS_DIR)/$(UNIT)/start) )) s"
