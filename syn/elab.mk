# elaboration checks with yosys: latches, combinational loops, undriven and multiply driven nets. A flat read of the
# whole design takes over 10 GB and the loop check of one flat netlist grows faster than its size, so every child of
# the top is read and checked as its own top, in parallel, and the top is checked with its children as black boxes.
# The children in ELAB_DEEP are checked the same way one level further down.
ELAB_DIR   = $(BUILD)/elab
ELAB_DEEP := kc_upd_lpm
elab_open := (
elab_children = $(shell sed -n 's/^  \(kc_[a-z0-9_]*\) u_[a-z0-9_]* $(elab_open)$$/\1/p' $(1) | sort -u)
ELAB_PARTS := $(call elab_children,rtl/top/$(TOP).sv)
# expanded only in the recipe, where the shell sees \$dlatch inside its double quotes and passes $dlatch on
ELAB_CHECK = proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr

# a module, given its own children to keep as black boxes; abc can hang where TERM is unset or dumb
define elab_rule
$(ELAB_DIR)/$(1).ok: $(RTL_SRC)
	@mkdir -p $(ELAB_DIR)
	@TERM=xterm yosys -q -l $(ELAB_DIR)/$(1).log -p "read_slang --top $(1) \
	  $(addprefix --blackboxed-module ,$(2)) -f $(RTL_F); hierarchy -check -top $(1); $$(ELAB_CHECK)" \
	  >/dev/null 2>&1 || { echo "elab: $(1) failed, see $(ELAB_DIR)/$(1).log"; exit 1; }
	@touch $$@
	@echo "elab: $(1) clean$(if $(2), with its children as black boxes)"
endef

ELAB_SUBPARTS := $(foreach p,$(ELAB_DEEP),$(call elab_children,$(shell grep -m1 '/$(p)\.sv$$' $(RTL_F))))
# the parts of the deep children take longest, so they start first
ELAB_UNITS    := $(ELAB_SUBPARTS) $(ELAB_PARTS) $(TOP)

ifneq ($(filter elab,$(MAKECMDGOALS))$(ELAB_INNER),)
$(eval $(call elab_rule,$(TOP),$(ELAB_PARTS)))
$(foreach p,$(filter-out $(ELAB_DEEP),$(ELAB_PARTS)),$(eval $(call elab_rule,$(p),)))
$(foreach p,$(ELAB_DEEP),$(eval $(call elab_rule,$(p),$(call elab_children,$(shell grep -m1 '/$(p)\.sv$$' $(RTL_F))))))
$(foreach p,$(ELAB_SUBPARTS),$(eval $(call elab_rule,$(p),)))
endif

elab:
	@test -n "$(ELAB_PARTS)" || { echo "elab: no children found in rtl/top/$(TOP).sv"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) ELAB_INNER=1 $(addprefix $(ELAB_DIR)/,$(addsuffix .ok,$(ELAB_UNITS)))
	@echo "elab: clean, $(words $(ELAB_UNITS)) modules"
