# Alnaslink-CF build and test targets

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
COVERAGE ?= 0

# With COVERAGE=1 every test binary is built with coverage counters and cover
# points, in a build folder of its own (see make coverage)
ifeq ($(COVERAGE),1)
include dv/coverage/instrument.mk
endif

# Verilator groups its C++ into as many files as there are build jobs. The
# mutant runs build with one job and set OUTPUT_GROUPS=0, because one grouped
# file would change with every mutant and defeat the object cache.
OUTPUT_GROUPS ?=
VGROUPS := $(if $(OUTPUT_GROUPS),--output-groups $(OUTPUT_GROUPS))
VFLAGS_COMMON := -Wall --assert -Wno-fatal --x-assign unique --x-initial unique -O2 $(VGROUPS)
VFLAGS_TB := $(VFLAGS_COMMON) --binary --timing -j $(JOBS)
# CFLAGS must never carry -march=native. An -O in CFLAGS would override these.
# The slow-path files run once, at construction, and with coverage they hold
# one call per coverage point, which takes minutes to optimize.
VCFLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Object cache, when ccache is installed. Paths under ROOT are hashed relative
# to it, so that copies of the tree (mutants, coverage) share entries.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_BASEDIR ?= $(ROOT)
export CCACHE_NOHASHDIR ?= 1
endif

PKG_SRCS := rtl/pkg/aln_pkg.sv
LIB_SRCS := $(sort $(wildcard rtl/lib/*.sv))

TESTS :=

include $(sort $(wildcard dv/*/tests.mk))

FULL_F := rtl/aln_full.f
REDUCED_F := rtl/aln_reduced.f
LINT_WAIVERS := rtl/lint/waivers.vlt

.PHONY: all lint lint-verilator lint-slang test elab synth pnr model tests-list
all: lint test elab

# Lint: Verilator -Wall and slang on both shipped builds
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(FULL_F) --top-module aln_top
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(REDUCED_F) --top-module aln_top

lint-slang:
	slang --top aln_top -f $(FULL_F)
	slang --top aln_top -f $(REDUCED_F)

# Elaboration check: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	ALN_FILELIST=$(FULL_F) yosys -q -l $(BUILD)/elab/full.log -c syn/elab.tcl
	ALN_FILELIST=$(REDUCED_F) yosys -q -l $(BUILD)/elab/reduced.log -c syn/elab.tcl

tests-list:
	@echo $(TESTS)

# Each test-NAME target builds and runs one test; the runner counts results.
test:
	@BUILD=$(BUILD) COVERAGE=$(COVERAGE) bash dv/run_tests.sh $(TESTS)

include $(sort $(wildcard dv/*/targets.mk))
include syn/targets.mk
