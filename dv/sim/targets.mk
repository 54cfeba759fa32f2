# Top-level harness aln_sim

SIM_DIR ?= $(ROOT)/obj_dir
SIM_CPP := $(sort $(wildcard $(ROOT)/dv/sim/*.cpp))
SIM_HEADERS := $(sort $(wildcard $(ROOT)/dv/sim/*.h))
SIM_FABRIC_SRCS ?= $(sort $(wildcard $(ROOT)/dv/fabric/*.cpp))
SIM_FABRIC_HEADERS := $(sort $(wildcard $(ROOT)/dv/fabric/*.h))
SIM_RTL := $(shell grep -v '^\s*\(//\|$$\)' $(FULL_F))
SIM_CFLAGS := -std=c++17 -O2 -I$(ROOT)/dv/sim -I$(ROOT)/dv/fabric -I$(ROOT)/sw

.PHONY: sim
sim: $(SIM_DIR)/aln_sim

$(SIM_DIR)/aln_sim: $(SIM_CPP) $(SIM_HEADERS) $(SIM_FABRIC_SRCS) $(SIM_FABRIC_HEADERS) $(SIM_RTL) $(FULL_F) sw/aln_regs.h
	@if [ -z "$(SIM_FABRIC_SRCS)" ]; then echo "aln_sim needs the fabric model in dv/fabric"; exit 1; fi
	mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) -j $(JOBS) $(LINT_WAIVERS) \
	  -CFLAGS "$(SIM_CFLAGS)" -LDFLAGS -lz --top-module aln_top -f $(FULL_F) \
	  -Mdir $(SIM_DIR) -o aln_sim $(SIM_CPP) $(SIM_FABRIC_SRCS) > $(BUILD)/sim_build.log 2>&1 || \
	  { tail -n 60 $(BUILD)/sim_build.log; exit 1; }
