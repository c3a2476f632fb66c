SYN_DIR     = $(abspath $(BUILD)/synth)
SYN_RESULTS = $(SYN_DIR)/results/asap7/$(TOP)/base
SYN_ORFS    = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(SYN_DIR) KC_ROOT=$(CURDIR)
SYN_STA     = KC_NETLIST=$(SYN_RESULTS)/1_2_yosys.v KC_SDC=$(CURDIR)/syn/kc_alpm.sdc sta -no_init -exit $(CURDIR)/syn/sta.tcl

.PHONY: synth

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
	@grep -E "Chip area|cells$$" $(SYN_DIR)/reports/asap7/$(TOP)/base/synth_stat.txt | tail -4
	@grep -h -E "^failing endpoints|^worst slack|^tns" $(SYN_DIR)/sta_slow.rpt $(SYN_DIR)/sta_fast.rpt
