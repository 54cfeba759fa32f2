# Line coverage of the RTL over the top-level runs, outside CI

COV_BUILD := $(BUILD)/coverage
COV_TESTS ?= $(SIM_TESTS) $(SIM_LINK_TESTS) $(SIM_IRQ_TESTS)

.PHONY: coverage
coverage:
	bash dv/coverage/run.sh $(COV_BUILD) $(JOBS) $(COV_TESTS)
