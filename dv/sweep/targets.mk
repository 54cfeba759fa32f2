# Seed sweeps of the target and recovery runs, outside CI. Each prints the
# figure of every named seed and the worst, and fails if a run fails.

SWEEP_SEEDS := $(ROOT)/dv/tests/cases/sweep_seeds.txt
SWEEP_JOBS ?= 3
SWEEP_LOGS := $(BUILD)/sweep
SWEEP := $(ROOT)/dv/sweep/sweep.sh $(SIM_BIN) $(SWEEP_SEEDS)

.PHONY: sim-sweep-recovery sim-sweep-kill sim-sweep-burst
.PHONY: sim-sweep-targets sim-sweep-target sim-sweep-target-kill sim-sweep-share sim-sweep-sizes

sim-sweep-recovery: sim-sweep-kill sim-sweep-burst

# The conditions of make sim-target-kill over 40,000 cycles
sim-sweep-kill: $(SIM_BIN)
	$(SWEEP) kill recovery $(SWEEP_JOBS) $(SWEEP_LOGS)/kill $(SIM_TARGET_KILL_ARGS) --cycles 40000

# The error burst of sim_link_err_burst
sim-sweep-burst: $(SIM_BIN)
	$(SWEEP) burst recovery $(SWEEP_JOBS) $(SWEEP_LOGS)/burst $(SIM_LINK_COMMON) $(SIM_ERR_BURST_ARGS)

sim-sweep-targets: sim-sweep-target sim-sweep-target-kill sim-sweep-share

sim-sweep-target: $(SIM_BIN)
	$(SWEEP) target goodput $(SWEEP_JOBS) $(SWEEP_LOGS)/target $(SIM_TARGET_ARGS) --cycles 200000

sim-sweep-target-kill: $(SIM_BIN)
	$(SWEEP) target-kill recovery $(SWEEP_JOBS) $(SWEEP_LOGS)/target-kill $(SIM_TARGET_KILL_ARGS) \
	  --cycles 200000

sim-sweep-share: $(SIM_BIN)
	$(SWEEP) share share $(SWEEP_JOBS) $(SWEEP_LOGS)/share $(SIM_WFQ_SHARE_ARGS)

# Each packet-size test on the named seeds of the size group, lowest
# throughput of the two directions (make -k sim-sweep-sizes goes on past a
# failing size)
SIM_SWEEP_SIZES := $(addprefix sim-sweep-size-,$(SIM_SIZES))
.PHONY: $(SIM_SWEEP_SIZES)
sim-sweep-sizes: $(SIM_SWEEP_SIZES)
$(foreach size,$(SIM_SIZES),$(eval sim-sweep-size-$(size): $(SIM_BIN) ; \
  $(SWEEP) size throughput $(SWEEP_JOBS) $(SWEEP_LOGS)/size-$(size) $(call sim_size_offer,$(size)) \
  $(SIM_SIZE_WINDOW)))
