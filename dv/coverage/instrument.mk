# Instrumented builds: line, branch and user coverage with the bound cover points

BUILD := $(ROOT)/build/coverage
SIM_DIR := $(BUILD)/obj_dir
SIM_REDUCED_DIR := $(BUILD)/obj_dir_reduced
COVER_BINDS := $(sort $(wildcard $(ROOT)/dv/coverage/aln_cover_*.sv))
# Line coverage keeps Verilator from splitting some always_comb blocks, which
# it then reports as loops (UNOPTFLAT). Lint runs on the plain build.
VERILATOR := $(VERILATOR) --coverage-line --coverage-user -Wno-fatal $(COVER_BINDS)
