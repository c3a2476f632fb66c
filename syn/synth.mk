SYN_DIR       = $(abspath $(BUILD)/synth)
SYN_UNITS_DIR = $(abspath $(BUILD)/synth_units)
SYN_RESULTS   = $(SYN_DIR)/results/asap7/$(TOP)/base

# The flat run of the whole design does not fit in memory, so every child of the top is synthesized as its own
# netlist, the top is synthesized with the children as black boxes, and the timing is checked on all netlists
# linked together. Each child is also timed on its own against the io budget of the sdc.
syn_open := (
SYN_PARTS := $(shell sed -n 's/^  \(kc_[a-z0-9_]*\) u_[a-z0-9_]* $(syn_open)$$/\1/p' rtl/top/kc_alpm.sv)

# make synth-units times the modules named here, which can be any module of the design
SYN_UNITS ?= kc_resolve kc_keybld kc_em_lkp kc_lpm_lkp kc_acl_lkp kc_lpm_l1 kc_acl_ovf

# one synthesis holds up to 1.5 GB and one timing run up to 3 GB, so a job is given 3 GB of the memory free at
# the start
SYN_JOBS ?= $(shell awk -v cores=$$(nproc) '/^MemAvailable/ { jobs = int($$2 / 3145728); \
              print (jobs < 1 ? 1 : (jobs > cores ? cores : jobs)) }' /proc/meminfo)

syn_netlist  = $(SYN_UNITS_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
syn_buffered = $(SYN_UNITS_DIR)/$(1)/buffered.v
syn_orfs     = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               WORK_HOME=$(1) KC_ROOT=$(CURDIR) $(2)
syn_unit_orfs = $(call syn_orfs,$(SYN_UNITS_DIR)/$(1),DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1))
syn_libs     = $$($(call syn_orfs,$(SYN_DIR)) print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')
syn_lefs     = $$($(call syn_orfs,$(SYN_DIR)) print-SC_LEF print-ADDITIONAL_LEFS | sed -n 's/^[A-Z_]*LEFS*: //p')
syn_tech_lef = $$($(call syn_orfs,$(SYN_DIR)) print-TECH_LEF | sed -n 's/^TECH_LEF: //p')

# buffering of a synthesized netlist before placement, see syn/repair.tcl
syn_repair = KC_TECH_LEF="$(syn_tech_lef)" KC_LEFS="$(syn_lefs)" KC_LIBS="$(call syn_libs,WC)" KC_TOP=$(1) \
             KC_NETLIST=$(2) KC_SDC=$(CURDIR)/syn/kc_alpm.sdc KC_OUTPUT=$(3).part \
             openroad -no_init -no_splash -exit $(CURDIR)/syn/repair.tcl > $(SYN_UNITS_DIR)/$(1)/repair.log 2>&1

# timing of one or more netlists: check (max or min), corner, top, netlists, report
syn_sta = KC_CHECK=$(1) KC_LIBS="$(call syn_libs,$(2))" KC_TOP=$(3) KC_NETLIST="$(4)" \
          KC_SDC=$(CURDIR)/syn/kc_alpm.sdc sta -no_init -exit $(CURDIR)/syn/sta.tcl > $(5).part
syn_sta_done = mv $(1).part $(1)

syn_flow_home = @test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; }

# abc can hang where TERM is unset or dumb, or where TMPDIR is a long path
define syn_unit_rules
$(call syn_netlist,$(1)): $(shell bash syn/unit_files.sh $(1)) syn/config.mk
	$(syn_flow_home)
	mkdir -p $(SYN_UNITS_DIR)/$(1)
	rm -f $(SYN_UNITS_DIR)/$(1)/results/asap7/$(1)/base/1_*
	date +%s > $(SYN_UNITS_DIR)/$(1)/start
	TERM=xterm TMPDIR=/tmp $(call syn_unit_orfs,$(1)) $$@ > $(SYN_UNITS_DIR)/$(1)/synth.log 2>&1
	echo $$$$(( $$$$(date +%s) - $$$$(cat $(SYN_UNITS_DIR)/$(1)/start) )) > $(SYN_UNITS_DIR)/$(1)/seconds

$(call syn_buffered,$(1)): $(call syn_netlist,$(1)) syn/kc_alpm.sdc syn/repair.tcl
	$$(call syn_repair,$(1),$$<,$$@)
	$$(call syn_sta_done,$$@)

$(SYN_UNITS_DIR)/$(1)/sta_slow.rpt: $(call syn_buffered,$(1)) syn/kc_alpm.sdc syn/sta.tcl
	$$(call syn_sta,max,WC,$(1),$$<,$$@)
	$$(call syn_sta_done,$$@)

$(SYN_UNITS_DIR)/$(1)/sta_fast.rpt: $(call syn_buffered,$(1)) syn/kc_alpm.sdc syn/sta.tcl
	$$(call syn_sta,min,BC,$(1),$$<,$$@)
	$$(call syn_sta_done,$$@)
endef

ifneq ($(filter synth synth-% $(BUILD)/synth% $(SYN_DIR)/% $(SYN_UNITS_DIR)/%,$(MAKECMDGOALS)),)
$(foreach unit,$(sort $(SYN_PARTS) $(SYN_UNITS) $(UNIT)),$(eval $(call syn_unit_rules,$(unit))))
endif

syn_unit_timing = $(foreach unit,$(1),$(SYN_UNITS_DIR)/$(unit)/sta_slow.rpt $(SYN_UNITS_DIR)/$(unit)/sta_fast.rpt)
SYN_PART_NETLISTS = $(foreach part,$(SYN_PARTS),$(call syn_buffered,$(part)))

# top with the children as black boxes. the flow stops at the netlist, because its database step needs a layout
# view of every child. The top is mapped flat, because the flow's hierarchy pass cannot size a black box.
$(SYN_RESULTS)/1_2_yosys.v: $(shell grep '_pkg\.sv$$' $(RTL_F)) rtl/top/kc_alpm.sv syn/config.mk
	$(syn_flow_home)
	mkdir -p $(SYN_DIR)
	rm -f $(SYN_RESULTS)/1_*
	date +%s > $(SYN_DIR)/start
	TERM=xterm TMPDIR=/tmp $(call syn_orfs,$(SYN_DIR)) SYNTH_BLACKBOXES="$(SYN_PARTS)" SYNTH_HIERARCHICAL=0 $@ > $(SYN_DIR)/synth.log 2>&1
	echo $$(( $$(date +%s) - $$(cat $(SYN_DIR)/start) )) > $(SYN_DIR)/seconds

$(SYN_DIR)/kc_alpm_top.v: $(SYN_RESULTS)/1_2_yosys.v syn/drop_params.sed
	sed -f syn/drop_params.sed $< > $@

$(SYN_DIR)/sta_slow.rpt: $(SYN_DIR)/kc_alpm_top.v $(SYN_PART_NETLISTS) syn/kc_alpm.sdc syn/sta.tcl
	$(call syn_sta,max,WC,$(TOP),$(SYN_DIR)/kc_alpm_top.v $(SYN_PART_NETLISTS),$@)
	$(call syn_sta_done,$@)

$(SYN_DIR)/sta_fast.rpt: $(SYN_DIR)/kc_alpm_top.v $(SYN_PART_NETLISTS) syn/kc_alpm.sdc syn/sta.tcl
	$(call syn_sta,min,BC,$(TOP),$(SYN_DIR)/kc_alpm_top.v $(SYN_PART_NETLISTS),$@)
	$(call syn_sta_done,$@)

.PHONY: synth synth-timing synth-unit synth-units

# every netlist and its timing, in parallel; the figures fail the target where a netlist has a failing endpoint
synth:
	@$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-timing
	@bash syn/figures.sh $(SYN_UNITS_DIR) $(SYN_DIR) $(TOP) $(SYN_PARTS) > $(SYN_DIR)/figures.txt; status=$$?; \
	  cat $(SYN_DIR)/figures.txt; exit $$status

synth-timing: $(call syn_unit_timing,$(SYN_PARTS)) $(SYN_DIR)/sta_slow.rpt $(SYN_DIR)/sta_fast.rpt

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: UNIT must name a module"; exit 1; }
	@$(MAKE) --no-print-directory $(call syn_unit_timing,$(UNIT))
	@bash syn/summary.sh $(SYN_UNITS_DIR)/$(UNIT)/reports/asap7/$(UNIT)/base/synth_stat.txt \
	  $(SYN_UNITS_DIR)/$(UNIT)/sta_slow.rpt $(SYN_UNITS_DIR)/$(UNIT)/sta_fast.rpt

synth-units:
	@$(MAKE) --no-print-directory -j$(SYN_JOBS) $(call syn_unit_timing,$(SYN_UNITS))
	@for unit in $(SYN_UNITS); do \
	  echo "== $$unit"; \
	  bash syn/summary.sh $(SYN_UNITS_DIR)/$$unit/reports/asap7/$$unit/base/synth_stat.txt \
	    $(SYN_UNITS_DIR)/$$unit/sta_slow.rpt $(SYN_UNITS_DIR)/$$unit/sta_fast.rpt; \
	done
