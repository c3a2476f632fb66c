# elaboration checks with yosys: latches, combinational loops, undriven and multiply driven nets. A flat read of the
# whole design takes over 10 GB, so every child of the top is read and checked as its own top, in parallel, and the
# top is checked with its children as black boxes.
ELAB_DIR   = $(BUILD)/elab
elab_open := (
ELAB_PARTS := $(shell sed -n 's/^  \(kc_[a-z0-9_]*\) u_[a-z0-9_]* $(elab_open)$$/\1/p' rtl/top/kc_alpm.sv | sort -u)
ELAB_CHECK := proc; opt_clean; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr

# abc can hang where TERM is unset or dumb
$(ELAB_DIR)/%.ok: $(RTL_SRC)
	@mkdir -p $(ELAB_DIR)
	@TERM=xterm yosys -q -l $(ELAB_DIR)/$*.log -p "read_slang --top $* -f $(RTL_F); hierarchy -check -top $*; \
	  $(ELAB_CHECK)" >/dev/null 2>&1 || { echo "elab: $* failed, see $(ELAB_DIR)/$*.log"; exit 1; }
	@touch $@
	@echo "elab: $* clean"

$(ELAB_DIR)/$(TOP).top.ok: $(RTL_SRC)
	@mkdir -p $(ELAB_DIR)
	@TERM=xterm yosys -q -l $(ELAB_DIR)/$(TOP).log -p "read_slang --top $(TOP) \
	  $(addprefix --blackboxed-module ,$(ELAB_PARTS)) -f $(RTL_F); hierarchy -check -top $(TOP); $(ELAB_CHECK)" \
	  >/dev/null 2>&1 || { echo "elab: $(TOP) failed, see $(ELAB_DIR)/$(TOP).log"; exit 1; }
	@touch $@
	@echo "elab: $(TOP) with its children as black boxes clean"

elab:
	@test -n "$(ELAB_PARTS)" || { echo "elab: no children found in rtl/top/$(TOP).sv"; exit 1; }
	$(MAKE) --no-print-directory -j$(JOBS) $(ELAB_DIR)/$(TOP).top.ok $(addprefix $(ELAB_DIR)/,$(addsuffix .ok,$(ELAB_PARTS)))
	@echo "elab: clean"
