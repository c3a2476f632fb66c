# line, branch and cover-property coverage of the runs of make test, built with counters in a folder of their own
COV_BUILD := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_MIN   ?= 90

.PHONY: coverage

# a failing run is reported by make test; the data of every run that wrote some is merged and reported
coverage:
	-$(MAKE) --no-print-directory BUILD=$(COV_BUILD) COVERAGE="$(COV_FLAGS)" test
	bash dv/cov/run.sh $(COV_BUILD)/cov/data $(COV_BUILD)/cov $(COV_MIN)
