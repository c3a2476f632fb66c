TOP     := kc_alpm
RTL_F   := rtl/kc_alpm.f
CHK_F   := rtl/kc_alpm_chk.f
BUILD   ?= build
JOBS    ?= $(shell nproc)
# the harness is over 150 MB of generated C++, so it is compiled at -O1 and its cold code at -O0
TB_OPT   ?= -O1
UNIT_OPT ?= -O1
# simulators with line and cover-point counters write one data file per run; make coverage builds them in a
# folder of its own
COVERAGE ?=

export TMPDIR ?= /tmp

# the generated C++ goes into a fixed number of compile units, whatever the job count, and is compiled through
# ccache where it is installed, so that a mutant copy of the tree recompiles only the units its fault touches
OUTPUT_GROUPS := 16
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

VERILATOR := verilator

TB_SRC    := $(wildcard dv/tb/*.cpp) dv/model/kc_model.cpp
TB_HDR    := $(wildcard dv/tb/*.h) dv/model/kc_model.h
# the harness build alone makes the table memories public for the test backdoor (dv/tb/tb_backdoor.h)
TB_VLT    := dv/tb/harness.vlt
RTL_SRC   := $(shell cat $(RTL_F)) $(shell cat $(CHK_F))

.PHONY: all ci ci-static lint test elab model mutants mutants-pending mutants-draw alpm-policy targets lpm-fill-top clean

all: lint test elab

# lint: both shipped builds, synthesis and simulation with checkers, each check in parallel
LINT_CHECKS := lint-vlt lint-vlt-chk lint-slang lint-slang-chk lint-format
.PHONY: $(LINT_CHECKS)

lint:
	@$(MAKE) --no-print-directory -j$(JOBS) $(LINT_CHECKS)
	@echo "lint: clean"

lint-vlt:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) rtl/lint.vlt --top-module $(TOP)

lint-vlt-chk:
	$(VERILATOR) --lint-only -Wall --assert -f $(RTL_F) -f $(CHK_F) rtl/lint.vlt --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -f $(RTL_F)

lint-slang-chk:
	slang --top $(TOP) -f $(RTL_F) -f $(CHK_F)

# verible takes one file per call when it only checks
lint-format:
	@cat $(RTL_F) $(CHK_F) | xargs -P $(JOBS) -n 1 verible-verilog-format --verify

# ci: lint beside the simulator builds, then the simulations with elab and formal beside them at a lower
# priority, because the longest runs leave cores idle, then the mutants on the whole machine
ci:
	@$(MAKE) --no-print-directory -j2 lint sims
	@$(MAKE) --no-print-directory -j2 test ci-static
	@$(MAKE) --no-print-directory mutants

ci-static:
	@nice -n 10 $(MAKE) --no-print-directory elab formal

# top-level harness; its scheduler sees the whole flat design, so a combinational loop through several children
# stops the build (make elab checks one child at a time). The front end holds over 3 GB, so it exits before the
# C++ is compiled, and the compile joins this make's jobserver.
$(BUILD)/tb/V$(TOP): $(RTL_SRC) $(TB_SRC) $(TB_HDR) $(TB_VLT)
	mkdir -p $(BUILD)/tb
	$(VERILATOR) $(COVERAGE) --cc --exe -j $(JOBS) --output-groups $(OUTPUT_GROUPS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Werror-UNOPTFLAT --top-module $(TOP) -Mdir $(BUILD)/tb -o V$(TOP) \
	  $(TB_VLT) -f $(RTL_F) -f $(CHK_F) \
	  -CFLAGS "-std=c++17 -DVL_USER_FATAL -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw" \
	  $(addprefix $(CURDIR)/,$(TB_SRC))
	$(MAKE) -C $(BUILD)/tb -f V$(TOP).mk OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O1 V$(TOP)

# unit testbenches; a coverage build gets a main that also writes the data when the testbench calls exit
UNIT_BASE := --timing --assert -j $(JOBS) --output-groups $(OUTPUT_GROUPS) --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
             --CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=$(UNIT_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O1"
ifeq ($(strip $(COVERAGE)),)
UNIT_FLAGS := --binary $(UNIT_BASE)
else
UNIT_FLAGS := --cc --exe --build --prefix Vcov_top $(COVERAGE) $(UNIT_BASE) $(CURDIR)/dv/cov/kc_cov_main.cpp
endif

$(BUILD)/unit_tmem/Vtb_tmem: $(RTL_SRC) $(wildcard dv/unit/tmem/*)
	mkdir -p $(BUILD)/unit_tmem
	$(VERILATOR) $(UNIT_FLAGS) -f dv/unit/tmem/files.f -Mdir $(BUILD)/unit_tmem -o Vtb_tmem

# one build with the full transaction log and one whose log holds a single row
$(BUILD)/unit_upd_em/Vtb_upd_em: $(RTL_SRC) $(wildcard dv/unit/upd_em/*)
	mkdir -p $(BUILD)/unit_upd_em
	$(VERILATOR) $(UNIT_FLAGS) --unroll-count 4 -f dv/unit/upd_em/files.f -Mdir $(BUILD)/unit_upd_em -o Vtb_upd_em

$(BUILD)/unit_upd_em_row1/Vtb_upd_em: $(RTL_SRC) $(wildcard dv/unit/upd_em/*)
	mkdir -p $(BUILD)/unit_upd_em_row1
	$(VERILATOR) $(UNIT_FLAGS) --unroll-count 4 -GLOG_DEPTH=1 -GRANDOM_OPS=1500 -f dv/unit/upd_em/files.f \
	  -Mdir $(BUILD)/unit_upd_em_row1 -o Vtb_upd_em

$(BUILD)/model/model_selftest: dv/model/kc_model.cpp dv/model/kc_model.h dv/model/model_selftest.cpp
	mkdir -p $(BUILD)/model
	g++ -O2 -std=c++17 -Wall -Wextra -Werror dv/model/kc_model.cpp dv/model/model_selftest.cpp -o $@

UNIT_BINS := $(BUILD)/unit_tmem/Vtb_tmem $(BUILD)/unit_upd_em/Vtb_upd_em $(BUILD)/unit_upd_em_row1/Vtb_upd_em

# unit testbenches of the alpm and acl engines add their rules and binaries
include $(wildcard dv/unit/*/unit.mk)

# the harness first, because it takes longest. Every verilator build joins the jobserver of this make, so all of
# them together run at most JOBS front ends and compilers.
SIM_BINS := $(BUILD)/tb/V$(TOP) $(UNIT_BINS) $(BUILD)/model/model_selftest

.PHONY: sims
sims:
	$(MAKE) -j$(JOBS) $(SIM_BINS)

# every run of a coverage build writes its own data file into $(BUILD)/cov/data
test: sims
	rm -rf $(BUILD)/cov/data
	bash dv/run_tests.sh $(BUILD) $(JOBS) ci $(if $(strip $(COVERAGE)),$(BUILD)/cov/data)

# runs that measure the targets, outside ci
targets: sims
	bash dv/run_tests.sh $(BUILD) $(JOBS) targets

# the ipv4 fill of the top level alone
lpm-fill-top: $(BUILD)/tb/V$(TOP)
	$(BUILD)/tb/V$(TOP) +test=lpm_fill_ipv4_top +seed=1 +verilator+rand+reset+2 +verilator+seed+1

# elaboration: latches, loops, undriven and multiply driven nets
include syn/elab.mk

# protocol models, outside ci
model:
	bash dv/protocol/run.sh $(BUILD)/protocol

# alpm split policy on the project's route sets, outside ci
alpm-policy:
	mkdir -p $(BUILD)/alpm
	g++ -O2 -std=c++17 -Wall -Wextra -Werror dv/alpm/alloc_model.cpp -o $(BUILD)/alpm/alloc_model
	$(BUILD)/alpm/alloc_model

include dv/acl/acl.mk
include syn/synth.mk
include syn/pnr.mk
include dv/formal/formal.mk
include dv/cov/coverage.mk

# every row of the mutant table, each on its own copy of the tree; rows drawn but not yet run once wait in
# dv/mutants/pending.tsv for make mutants-pending
mutants:
	bash dv/mutants/run.sh $(BUILD)/mutants $$(( ($(JOBS) + 1) / 2 )) all

mutants-pending:
	bash dv/mutants/run.sh $(BUILD)/mutants-pending $$(( ($(JOBS) + 1) / 2 )) pending

mutants-draw:
	bash dv/mutants/draw.sh

clean:
	rm -rf $(BUILD)
