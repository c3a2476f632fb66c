# line, branch and cover-property coverage of the ci runs
# make test builds its simulators with COV_FLAGS and every run writes its own data file into COV_DATA, so this
# target only merges and reports
COV_DIR   := $(BUILD)/cov
COV_DATA  ?= $(COV_DIR)/data
COV_FLAGS := --coverage-line --coverage-user
COV_MIN   ?= 90

# the upd_em testbench ends with a dpi call of exit, so its build takes a main that writes the data at exit
COV_UNIT_FLAGS := $(subst --binary,--cc --exe --build --timing --prefix Vcov_top,$(UNIT_FLAGS)) \
                  $(CURDIR)/dv/cov/kc_cov_main.cpp

.PHONY: coverage

coverage:
	bash dv/cov/run.sh $(COV_DATA) $(COV_DIR) $(COV_MIN)
