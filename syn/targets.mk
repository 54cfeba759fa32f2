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
SYN_TIMING_GB ?= aln_rob=12 aln_voq=16 aln_csched=14 aln_top_reduced=16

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

# Layout with the OpenROAD flow, block by block, outside CI
# A block named MODULE_reduced is the module at the reduced configuration, any
# other name is the module of that name at full size. Every unit is a block,
# or is laid out as the blocks of its kept submodules.
ORFS_FLOW ?= $(if $(FLOW_HOME),$(FLOW_HOME)/Makefile)
PNR_LINK_BLOCKS ?= aln_ltx aln_lrx aln_lmgr_reduced
PNR_INGRESS_BLOCKS ?= aln_seg_control_reduced aln_seg_slice_reduced aln_voq_table_reduced \
  aln_voq_sched_reduced aln_voq_issue_reduced \
  aln_voq_slots_reduced aln_voq_window_reduced aln_voq_credit_reduced aln_voq_report_reduced \
  aln_voq_state_reduced aln_voq_status_reduced aln_spray_control_reduced aln_spray_slice_reduced
PNR_EGRESS_BLOCKS ?= aln_reach_reduced aln_reasm_control_reduced aln_reasm_slice_reduced \
  aln_csched_report_reduced aln_csched_session_reduced aln_csched_entry_reduced \
  aln_csched_flow_reduced aln_csched_grant_reduced aln_csched_audit_reduced \
  aln_csched_pool_reduced aln_csched_pack_reduced aln_rob_merge_reduced aln_rob_window_reduced \
  aln_rob_buffer_reduced aln_rob_release_reduced aln_rob_control_reduced aln_rob_timeout_reduced \
  aln_rob_seen_reduced aln_rob_hub_reduced
PNR_CSR_BLOCKS ?= aln_csr_registers_reduced aln_csr_status_reduced aln_csr_cells_reduced \
  aln_csr_timeouts_reduced aln_csr_releases_reduced aln_csr_links_reduced aln_csr_errors_reduced
PNR_BLOCKS ?= $(PNR_LINK_BLOCKS) $(PNR_INGRESS_BLOCKS) $(PNR_EGRESS_BLOCKS) $(PNR_CSR_BLOCKS)
PNR_WORK ?= $(BUILD)/pnr

# Blocks laid out side by side, the threads of each, and the memory (GB of
# virtual memory) and wall-clock hours after which a block counts as failed.
# The detailed router of a block whose core is sized by its pins took 7 to
# over 20 GB in its first iteration, so one block runs at a time by default.
PNR_JOBS ?= 1
PNR_THREADS ?= 4
PNR_MEMORY_GB ?= 20
PNR_HOURS ?= 8

# Largest synthesized block that goes on to placement, about what routes in
# 24 GB. A larger block stops after synthesis and counts as failed.
PNR_MAX_CELLS ?= 60000

# A submodule laid out on its own is named after its module, or after its
# instance where instances differ, and gets the module and the parameters of
# that instance. One block stands for identical instances.
PNR_PARAMS_aln_seg_slice_reduced ?= Width 32
PNR_PARAMS_aln_spray_slice_reduced ?= Words 2
PNR_PARAMS_aln_reasm_slice_reduced ?= SliceBits 32
PNR_TOP_aln_csr_cells_reduced ?= aln_csr_lane
PNR_PARAMS_aln_csr_cells_reduced ?= Entries 32 Columns 4 CountBits 48
PNR_TOP_aln_csr_timeouts_reduced ?= aln_csr_lane
PNR_PARAMS_aln_csr_timeouts_reduced ?= Entries 32 Columns 3 CountBits 48
PNR_TOP_aln_csr_releases_reduced ?= aln_csr_lane
PNR_PARAMS_aln_csr_releases_reduced ?= Entries 32 Columns 1 CountBits 48
PNR_TOP_aln_csr_links_reduced ?= aln_csr_sweep
PNR_PARAMS_aln_csr_links_reduced ?= Entries 4 Counters 32 CountBits 48
PNR_PARAMS_aln_csr_errors_reduced ?= Classes 18 IndexBits 9 KindBits 8 DetailBits 32

# Flow settings of one block, given to the flow's make
# aln_ltx is placed without the routability mode of global placement. With
# it, the placer kept inflating the cells around the ring macros and had
# not converged after 1,000 iterations, and without it the placement
# converges and global routing judges the congestion.
PNR_FLOW_aln_ltx ?= GPL_ROUTABILITY_DRIVEN=0

pnr_top = $(or $(PNR_TOP_$(1)),$(patsubst %_reduced,%,$(1)))
pnr_filelist = $(if $(filter %_reduced,$(1)),$(REDUCED_F),$(FULL_F))
pnr_defines = $(if $(filter %_reduced,$(1)),-DALN_REDUCED)
pnr_limit = $(or $(PNR_MAX_CELLS_$(1)),$(PNR_MAX_CELLS))
pnr_env = ALN_ROOT=$(ROOT) ALN_INPUT_DELAYS=1 ALN_PNR_NAME=$(1) \
  ALN_MACRO_LIB_WC=$(PNR_WORK)/macros/fakeregfile_128x64_WC.lib \
  ALN_MACRO_LIB_BC=$(PNR_WORK)/macros/fakeregfile_128x64_BC.lib \
  ALN_PNR_TOP=$(call pnr_top,$(1)) ALN_PNR_FILELIST=$(call pnr_filelist,$(1)) \
  ALN_PNR_DEFINES="$(call pnr_defines,$(1))" ALN_PNR_PARAMS="$(PNR_PARAMS_$(1))" \
  ALN_PNR_FLOW="$(PNR_FLOW_$(1))" NUM_CORES=$(PNR_THREADS)
pnr_make = $(call pnr_env,$(1)) $(MAKE) --no-print-directory -C $(dir $(ORFS_FLOW)) \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_WORK) $(PNR_FLOW_$(1))

# Register-file models with the hold of a library flop, one for each corner
pnr_nldm = $(dir $(ORFS_FLOW))platforms/asap7/lib/NLDM
pnr_flops_WC = SS
pnr_flops_BC = FF
PNR_MACRO_LIBS = $(PNR_WORK)/macros/fakeregfile_128x64_WC.lib \
  $(PNR_WORK)/macros/fakeregfile_128x64_BC.lib

$(PNR_WORK)/macros/fakeregfile_128x64_%.lib: syn/layout/macro_hold.py
	@mkdir -p $(dir $@)
	python3 syn/layout/macro_hold.py $(pnr_nldm)/fakeregfile_128x64.lib \
	  $(pnr_nldm)/asap7sc7p5t_SEQ_RVT_$(pnr_flops_$*)_nldm_220123.lib $* $@

.PHONY: pnr pnr-blocks pnr-synth pnr-report pnr-hold
# Every block runs to its end, whatever became of the others, and the report
# at the end fails when any block failed or missed.
pnr: $(PNR_MACRO_LIBS)
	@test -n "$(ORFS_FLOW)" && test -f "$(ORFS_FLOW)" || \
	  { echo "pnr: no OpenROAD flow found, set ORFS_FLOW to its flow/Makefile"; exit 1; }
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-blocks
	python3 syn/layout/pnr_report.py $(PNR_WORK) $(PNR_BLOCKS)

pnr-blocks: $(addprefix pnr-block-,$(PNR_BLOCKS))

pnr-block-%: $(PNR_MACRO_LIBS)
	@mkdir -p $(PNR_WORK)/block_logs
	@echo "pnr: $* started, log in $(PNR_WORK)/block_logs/$*.log"
	@$(call pnr_env,$*) ORFS_FLOW=$(ORFS_FLOW) PNR_WORK=$(PNR_WORK) \
	  PNR_MEMORY_GB=$(PNR_MEMORY_GB) PNR_HOURS=$(PNR_HOURS) \
	  bash syn/layout/pnr_block.sh $* $(call pnr_limit,$*) > $(PNR_WORK)/block_logs/$*.log 2>&1; \
	  tail -n 1 $(PNR_WORK)/block_logs/$*.log

pnr-report:
	python3 syn/layout/pnr_report.py $(PNR_WORK) $(PNR_BLOCKS)

# Hold violations of each block before hold repair, by kind of path
pnr-hold: $(PNR_MACRO_LIBS)
	$(foreach block,$(PNR_BLOCKS),$(call pnr_make,$(block)) run \
	  RUN_SCRIPT=$(ROOT)/syn/layout/hold_sources.tcl RUN_LOG_NAME_STEM=hold_sources && ) true

# Cell count of every block after the flow's synthesis, to choose the blocks
pnr-synth: $(PNR_MACRO_LIBS)
	$(foreach block,$(PNR_BLOCKS),$(call pnr_make,$(block)) synth && ) true
	python3 syn/layout/pnr_report.py --synth $(PNR_WORK) $(PNR_BLOCKS)
