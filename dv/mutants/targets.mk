# Mutants: deliberate faults in copies of the unit RTL, each to be caught by its unit tests

MUTANT_SEED := 425
# A test that runs past the wall-clock limit is neither a kill nor a pass and
# fails the target. The limit leaves room for a slow two-core machine.
MUTANT_TIMEOUT := 2400
MUTANT_ARGS := --root $(ROOT) --table dv/mutants/mutants.tsv --survivors dv/mutants/survivors.txt \
  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)
# The unmutated outcome of every unit test comes from the test run of make
# coverage when it ran at this commit with a clean tree
MUTANT_BASELINE := $(ROOT)/build/coverage/results

.PHONY: mutants mutants-ci mutants-draw mutants-reanchor mutants-eqy
mutants:
	python3 dv/mutants/run.py $(MUTANT_ARGS) --work $(BUILD)/mutants

# Every row: the rows listed as equivalent are proved with eqy, the others
# are simulated. Both halves always run, and the summary gives the verdict.
MUTANT_SUMMARY_ARGS := --root $(ROOT) --table dv/mutants/mutants.tsv \
  --survivors dv/mutants/survivors.txt --simulated $(BUILD)/mutants_ci/results.tsv \
  --proved $(BUILD)/mutants_eqy/results.tsv

mutants-ci:
	@status=0; \
	rm -f $(BUILD)/mutants_ci/results.tsv $(BUILD)/mutants_eqy/results.tsv; \
	python3 dv/mutants/run.py $(MUTANT_ARGS) --work $(BUILD)/mutants_ci --skip-equivalent \
	  --baseline-results $(MUTANT_BASELINE) || status=1; \
	$(MAKE) --no-print-directory mutants-eqy || status=1; \
	python3 dv/mutants/summary.py $(MUTANT_SUMMARY_ARGS) || status=1; \
	exit $$status

mutants-eqy:
	python3 dv/mutants/eqy.py --root $(ROOT) --work $(BUILD)/mutants_eqy --table dv/mutants/mutants.tsv \
	  --survivors dv/mutants/survivors.txt --jobs $(JOBS)

# Appends about five new rows a unit; existing rows are never redrawn
mutants-draw:
	python3 dv/mutants/draw.py --table dv/mutants/mutants.tsv --seed $(MUTANT_SEED) --count 5

# Moves rows to where their old text sits at HEAD; a row whose text is gone leaves with a note
mutants-reanchor:
	python3 dv/mutants/draw.py --table dv/mutants/mutants.tsv --reanchor HEAD
