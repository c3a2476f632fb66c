# line, branch and cover-property coverage of the runs of make test, whose simulators carry the counters
COV_MIN ?= 90

.PHONY: coverage

# the data of an earlier make test in this build folder is used; without it the tests run first
coverage:
	@test -n "$(strip $(COVERAGE))" || { echo "coverage: the simulators were built without COVERAGE"; exit 1; }
	@[ -s $(BUILD)/logs/ci/summary ] && [ -d $(BUILD)/cov/data ] || $(MAKE) --no-print-directory test
	bash dv/cov/report.sh $(BUILD)/cov $(COV_MIN)
