# Top-level harness aln_sim

SIM_DIR ?= $(ROOT)/obj_dir
SIM_CPP := $(sort $(wildcard $(ROOT)/dv/sim/*.cpp))
SIM_HEADERS := $(sort $(wildcard $(ROOT)/dv/sim/*.h))
SIM_FABRIC_SRCS ?= $(filter-out $(ROOT)/dv/fabric/tb_%,$(sort $(wildcard $(ROOT)/dv/fabric/*.cpp)))
SIM_FABRIC_HEADERS := $(sort $(wildcard $(ROOT)/dv/fabric/*.h))
SIM_RTL := $(shell grep -v '^\s*\(//\|$$\)' $(FULL_F))
SIM_CFLAGS := -std=c++17 -I$(ROOT)/dv/sim -I$(ROOT)/dv/fabric -I$(ROOT)/sw
# The generated model is 40 to 60 MB of C++. At -O1, with the slow-path files
# at -O0, it builds in about a quarter of the time it takes at -O2. Without
# module inlining the 24 link instances share their code, which cuts the build
# by another third for about 10% of run time.
SIM_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
SIM_VFLAGS := -fno-inline

.PHONY: sim
sim: $(SIM_DIR)/aln_sim

$(SIM_DIR)/aln_sim: $(SIM_CPP) $(SIM_HEADERS) $(SIM_FABRIC_SRCS) $(SIM_FABRIC_HEADERS) $(SIM_RTL) $(FULL_F) sw/aln_regs.h
	@if [ -z "$(SIM_FABRIC_SRCS)" ]; then echo "aln_sim needs the fabric model in dv/fabric"; exit 1; fi
	mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) $(SIM_VFLAGS) -j $(JOBS) $(LINT_WAIVERS) \
	  -CFLAGS "$(SIM_CFLAGS)" -LDFLAGS -lz --top-module aln_top -f $(FULL_F) \
	  -MAKEFLAGS "$(SIM_OPT)" -Mdir $(SIM_DIR) -o aln_sim $(SIM_CPP) $(SIM_FABRIC_SRCS) \
	  > $(BUILD)/sim_build.log 2>&1 || \
	  { tail -n 60 $(BUILD)/sim_build.log; exit 1; }

# The same harness around the reduced build (4 cards, 2 ports, 4 links, 2
# fabric elements), for runs that need few links. make sim-reduced builds
# obj_dir_reduced/aln_sim.
SIM_REDUCED_RTL := $(shell grep -v '^\s*\(//\|+\|$$\)' $(REDUCED_F))

.PHONY: sim-reduced
sim-reduced: $(SIM_REDUCED_BIN)

$(SIM_REDUCED_BIN): $(SIM_CPP) $(SIM_HEADERS) $(SIM_FABRIC_SRCS) $(SIM_FABRIC_HEADERS) $(SIM_REDUCED_RTL) $(REDUCED_F) \
  sw/aln_regs.h
	@if [ -z "$(SIM_FABRIC_SRCS)" ]; then echo "aln_sim needs the fabric model in dv/fabric"; exit 1; fi
	mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) $(SIM_VFLAGS) -j $(JOBS) $(LINT_WAIVERS) \
	  -CFLAGS "$(SIM_CFLAGS) -DALN_REDUCED" -LDFLAGS -lz --top-module aln_top -f $(REDUCED_F) \
	  -MAKEFLAGS "$(SIM_OPT)" -Mdir $(SIM_REDUCED_DIR) -o aln_sim $(SIM_CPP) $(SIM_FABRIC_SRCS) \
	  > $(BUILD)/sim_reduced_build.log 2>&1 || \
	  { tail -n 60 $(BUILD)/sim_reduced_build.log; exit 1; }
