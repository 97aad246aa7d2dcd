# Line and branch coverage of rtl/ and the test plan's cover points, in Verilator

COVERAGE_BUILD  ?= build/coverage
COVERAGE_JOBS   ?= $(or $(JOBS),4)
COVERAGE_TARGET ?= 90
COVERAGE_TIMEOUT ?= 1800
COVERAGE_LIST   ?= dv/coverage/tests.list
COVERAGE_KNOWN  := -k $(or $(KNOWN),dv/tests/known_issues.list) -k dv/coverage/known_failures.txt

.PHONY: coverage coverage-all coverage-report

# The tests of the coverage list (every test without one), then the report even when a test
# failed, so the figures are never lost.
coverage:
	@status=0; \
	python3 dv/coverage/run.py -j $(COVERAGE_JOBS) -s $(COVERAGE_TIMEOUT) -o $(COVERAGE_BUILD) \
	  $(if $(wildcard $(COVERAGE_LIST)),--list $(COVERAGE_LIST)) $(COVERAGE_KNOWN) || status=1; \
	python3 dv/coverage/report.py $(COVERAGE_BUILD)/merged.dat --target $(COVERAGE_TARGET) \
	  -o $(COVERAGE_BUILD)/report.txt || status=1; \
	exit $$status

# Every test once, outside CI, and a new coverage list chosen from what each test adds
coverage-all:
	@status=0; \
	python3 dv/coverage/run.py -j $(COVERAGE_JOBS) -s $(COVERAGE_TIMEOUT) -o $(COVERAGE_BUILD)-all \
	  $(COVERAGE_KNOWN) || status=1; \
	python3 dv/coverage/report.py $(COVERAGE_BUILD)-all/merged.dat --target $(COVERAGE_TARGET) \
	  -o $(COVERAGE_BUILD)-all/report.txt || status=1; \
	python3 dv/coverage/choose.py $(COVERAGE_BUILD)-all -o $(COVERAGE_LIST) || status=1; \
	exit $$status

# the report alone, from the data of the last run
coverage-report:
	python3 dv/coverage/report.py $(COVERAGE_BUILD)/merged.dat --target $(COVERAGE_TARGET) \
	  -o $(COVERAGE_BUILD)/report.txt
