# Synthesis and timing of every unit on ASAP7 at the slow corner, outside CI

.PHONY: synth
synth:
	bash syn/run.sh $(ROOT) $(BUILD)/syn $(JOBS)
