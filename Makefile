# Alnaslink-CF build and test targets

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

VFLAGS_COMMON := -Wall --assert -Wno-fatal --x-assign unique --x-initial unique -O2
VFLAGS_TB := $(VFLAGS_COMMON) --binary --timing -j $(JOBS)
# CFLAGS must never carry -march=native
VCFLAGS := -CFLAGS -O1

PKG_SRCS := rtl/pkg/aln_pkg.sv
LIB_SRCS := $(sort $(wildcard rtl/lib/*.sv))

TESTS :=

include $(sort $(wildcard dv/*/tests.mk))

.PHONY: all lint test elab model tests-list
all: lint test elab

tests-list:
	@echo $(TESTS)

# Each test-NAME target builds and runs one test; the runner counts results.
test:
	@bash dv/run_tests.sh $(TESTS)

include $(sort $(wildcard dv/*/targets.mk))
