# Reset from X of one block netlist in Icarus, outside CI
# GATE_STAGE=synth checks the netlist of the flow's synthesis, final the
# routed one.
GATE_BLOCK ?= aln_reach_reduced
GATE_STAGE ?= final
GATE_NETLIST ?= $(PNR_WORK)/results/asap7/$(GATE_BLOCK)/base/$(if $(filter synth,$(GATE_STAGE)),1_2_yosys.v,6_final.v)

.PHONY: gate-reset
gate-reset:
	@test -n "$(ORFS_FLOW)" && test -f "$(ORFS_FLOW)" || \
	  { echo "gate-reset: no OpenROAD flow found, set ORFS_FLOW to its flow/Makefile"; exit 1; }
	python3 dv/gate/gate_reset.py --top $(call pnr_top,$(GATE_BLOCK)) --netlist $(GATE_NETLIST) \
	  --cells $(dir $(ORFS_FLOW))platforms/asap7/verilog/stdcell \
	  --work $(BUILD)/gate/$(GATE_BLOCK)-$(GATE_STAGE) syn/layout/fakeregfile_128x64.v
