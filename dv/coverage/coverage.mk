# Line and branch coverage of rtl/ and the test plan's cover points, in Verilator over the test lists

COVERAGE_BUILD  ?= build/coverage
COVERAGE_JOBS   ?= $(or $(JOBS),4)
COVERAGE_TARGET ?= 90
COVERAGE_TIMEOUT ?= 1800

.PHONY: coverage coverage-report

# Runs every test, then reports even when a test failed, so the figures are never lost.
coverage:
	@status=0; \
	python3 dv/coverage/run.py -j $(COVERAGE_JOBS) -s $(COVERAGE_TIMEOUT) -o $(COVERAGE_BUILD) \
	  -k $(or $(KNOWN),dv/tests/known_issues.list) -k dv/coverage/known_failures.txt || status=1; \
	python3 dv/coverage/report.py $(COVERAGE_BUILD)/merged.dat --target $(COVERAGE_TARGET) \
	  -o $(COVERAGE_BUILD)/report.txt || status=1; \
	exit $$status

# the report alone, from the data of the last run
coverage-report:
	python3 dv/coverage/report.py $(COVERAGE_BUILD)/merged.dat --target $(COVERAGE_TARGET) \
	  -o $(COVERAGE_BUILD)/report.txt
