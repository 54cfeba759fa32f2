# Coverage of the RTL over every unit and top-level test

COVERAGE_DIR := $(ROOT)/build/coverage
# Tests that run no RTL and so write no coverage data
COVERAGE_NO_RTL := fabric_endpoint_selftest

.PHONY: coverage coverage-report
# The instrumented run is make test itself, so in CI it stands for make test
coverage:
	$(MAKE) --no-print-directory COVERAGE=1 test
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	bash dv/coverage/run.sh $(COVERAGE_DIR) "$(COVERAGE_NO_RTL)" $(TESTS)
