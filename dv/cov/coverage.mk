# line, branch and cover-property coverage of the ci runs. make test builds its simulators with COVERAGE and every
# run writes its own data file into COV_DATA, so this target only merges and reports; without that data it runs
# make test first.
COV_DIR  := $(BUILD)/cov
COV_DATA ?= $(COV_DIR)/data
COV_MIN  ?= 90

.PHONY: coverage

coverage:
	@test -n "$(strip $(COVERAGE))" || { echo "coverage: the simulators are built without COVERAGE"; exit 1; }
	@[ -s $(BUILD)/logs/ci/summary ] && [ -d $(COV_DATA) ] || $(MAKE) --no-print-directory test
	bash dv/cov/run.sh $(COV_DATA) $(COV_DIR) $(COV_MIN)
