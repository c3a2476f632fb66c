TOP     := kc_alpm
RTL_F   := rtl/kc_alpm.f
CHK_F   := rtl/kc_alpm_chk.f
BUILD   ?= build
JOBS    ?= $(shell nproc)
SEEDS   ?=
# the harness is over 150 MB of generated C++, so it is compiled at -O1; mutant copies use -O0
TB_OPT  ?= -O1

export TMPDIR ?= /tmp

VERILATOR := verilator

TB_SRC    := $(wildcard dv/tb/*.cpp) dv/model/kc_model.cpp
TB_HDR    := $(wildcard dv/tb/*.h) dv/model/kc_model.h
RTL_SRC   := $(shell cat $(RTL_F)) $(shell cat $(CHK_F))

.PHONY: all lint test elab model mutants mutants-top mutants-draw alpm-policy lpm-fill-top clean

all: lint test elab

# lint: both shipped builds, synthesis and simulation with checkers
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) rtl/lint.vlt --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall --assert -f $(RTL_F) -f $(CHK_F) rtl/lint.vlt --top-module $(TOP)
	slang --top $(TOP) -f $(RTL_F)
	slang --top $(TOP) -f $(RTL_F) -f $(CHK_F)
	for f in $$(cat $(RTL_F) $(CHK_F)); do verible-verilog-format --verify $$f || exit 1; done
	@echo "lint: clean"

# top-level harness
$(BUILD)/tb/V$(TOP): $(RTL_SRC) $(TB_SRC) $(TB_HDR)
	mkdir -p $(BUILD)/tb
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module $(TOP) -Mdir $(BUILD)/tb -o V$(TOP) \
	  -f $(RTL_F) -f $(CHK_F) \
	  -CFLAGS "-std=c++17 $(TB_OPT) -DVL_USER_FATAL -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw" \
	  -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0" \
	  $(addprefix $(CURDIR)/,$(TB_SRC))

# unit testbenches
UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style --CFLAGS "-O1 -std=c++17"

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

# the binaries build two at a time, each with half the cores, to stay within memory
test:
	$(MAKE) -j2 JOBS=$$(( ($(JOBS) + 1) / 2 )) $(BUILD)/tb/V$(TOP) $(UNIT_BINS) $(BUILD)/model/model_selftest
	bash dv/run_tests.sh $(BUILD) $(JOBS)

# elaboration: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang --top $(TOP) -f $(RTL_F); hierarchy -check -top $(TOP); \
	  proc; flatten; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" 
	@echo "elab: clean"

# protocol models, outside ci
model:
	bash dv/protocol/run.sh $(BUILD)/protocol

# alpm split policy on the project's route sets, outside ci
alpm-policy:
	mkdir -p $(BUILD)/alpm
	g++ -O2 -std=c++17 -Wall -Wextra -Werror dv/alpm/alloc_model.cpp -o $(BUILD)/alpm/alloc_model
	$(BUILD)/alpm/alloc_model

# ipv4 fill of the top level until the first TABLE_FULL, a long run kept outside ci
lpm-fill-top: $(BUILD)/tb/V$(TOP)
	$(BUILD)/tb/V$(TOP) +test=lpm_fill_ipv4_top +seed=1 +verilator+rand+reset+2 +verilator+seed+1

include dv/acl/acl.mk
include syn/synth.mk
include dv/formal/formal.mk

# ci runs the mutants that a unit testbench catches; those caught only at the top level each need a build of the
# harness and run outside ci
mutants:
	bash dv/mutants/run.sh $(BUILD)/mutants $$(( ($(JOBS) + 1) / 2 )) unit

mutants-top:
	bash dv/mutants/run.sh $(BUILD)/mutants-top $$(( ($(JOBS) + 1) / 2 )) top

mutants-draw:
	bash dv/mutants/draw.sh

clean:
	rm -rf $(BUILD)
include dv/cov/coverage.mk
