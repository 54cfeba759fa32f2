# Synthesis and timing of every unit on ASAP7 at the slow corner, outside CI
SYN_UNITS ?= aln_reach aln_reasm aln_csched aln_lmgr aln_voq aln_lrx aln_rob aln_ltx aln_seg \
  aln_spray aln_csr aln_top_reduced

# Units whose direct submodules keep their own modules through mapping
SYN_HIERARCHICAL ?= aln_rob aln_top_reduced

# Hierarchical units whose kept submodules are mapped in Yosys runs of their
# own, and how many of those runs go side by side
SYN_SPLIT ?= aln_voq
SYN_PART_JOBS ?= 2

# Memory cap in GB of every Yosys and OpenROAD run, and the units whose
# OpenROAD run may take more
SYN_MEMORY_GB ?= 8
SYN_TIMING_GB ?= aln_rob=12 aln_voq=12 aln_top_reduced=16

SYN_ENV = ALN_SYN_HIERARCHICAL="$(SYN_HIERARCHICAL)" ALN_SYN_SPLIT="$(SYN_SPLIT)" \
  ALN_SYN_PART_JOBS=$(SYN_PART_JOBS) \
  ALN_SYN_MEMORY_GB=$(SYN_MEMORY_GB) ALN_SYN_TIMING_GB="$(SYN_TIMING_GB)"

.PHONY: synth
synth:
	$(SYN_ENV) bash syn/run.sh $(ROOT) $(BUILD)/syn $(JOBS) $(SYN_UNITS)

# Times the netlists of the last run again, after a change of constraints or scripts
.PHONY: synth-timing
synth-timing:
	$(SYN_ENV) ALN_SYN_TIMING_ONLY=1 bash syn/run.sh $(ROOT) $(BUILD)/syn $(JOBS) $(SYN_UNITS)

# Table of the last run of every unit, whichever commit it was made from
.PHONY: synth-summary
synth-summary:
	python3 syn/summary.py $(BUILD)/syn/out $(SYN_UNITS)
