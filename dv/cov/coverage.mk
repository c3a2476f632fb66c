# line, branch and cover-property coverage over the cases of make test
COV_DIR   := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_MIN   ?= 90

# simulators and other programs that run_tests.sh calls, relative to its build folder
COV_SIMS  := tb/V$(TOP) $(UNIT_BINS:$(BUILD)/%=%)
COV_OTHER := model/model_selftest

# the unit testbenches get a main that also writes the data when the testbench calls exit
COV_UNIT_FLAGS := $(subst --binary,--cc --exe --build --timing --prefix Vcov_top,$(UNIT_FLAGS)) \
                  $(CURDIR)/dv/cov/kc_cov_main.cpp

.PHONY: coverage

# a change of the coverage options or main starts the coverage builds afresh
$(COV_DIR)/bin/.options: dv/cov/coverage.mk dv/cov/kc_cov_main.cpp
	rm -rf $(COV_DIR)/bin
	mkdir -p $(COV_DIR)/bin
	touch $@

# the simulators are built by the recipes of make test with the coverage options added
coverage: $(COV_DIR)/bin/.options
	$(MAKE) --no-print-directory BUILD=$(COV_DIR)/bin VERILATOR="$(VERILATOR) $(COV_FLAGS)" \
	  UNIT_FLAGS='$(COV_UNIT_FLAGS)' $(addprefix $(COV_DIR)/bin/,$(COV_SIMS) $(COV_OTHER))
	bash dv/cov/run.sh $(COV_DIR) $(JOBS) $(COV_MIN) "$(COV_SIMS)" "$(COV_OTHER)"
