# Synthesis and timing of every unit on ASAP7 at the slow corner, outside CI

.PHONY: synth
synth:
	bash syn/run.sh $(ROOT) $(BUILD)/syn $(JOBS)

# Times the netlists of the last run again, after a change of constraints or scripts
.PHONY: synth-timing
synth-timing:
	ALN_SYN_TIMING_ONLY=1 bash syn/run.sh $(ROOT) $(BUILD)/syn $(JOBS)
