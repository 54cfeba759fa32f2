# Mutants: deliberate faults in copies of the unit RTL, each to be caught by its unit tests

MUTANT_SEED := 425
MUTANT_CI_UNITS := reach reasm seg spray lib csr rob voq banks csched audit report seen link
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
# must be killed
mutants-ci:
	python3 dv/mutants/run.py $(MUTANT_ARGS) --work $(BUILD)/mutants_ci --units $(MUTANT_CI_UNITS) \
	  --skip-listed --baseline-results $(MUTANT_BASELINE)
	$(MAKE) --no-print-directory mutants-eqy

mutants-eqy:
	python3 dv/mutants/eqy.py --root $(ROOT) --work $(BUILD)/mutants_eqy --table dv/mutants/mutants.tsv \
	  --survivors dv/mutants/survivors.txt --jobs $(JOBS)

# Appends about five new rows a unit; existing rows are never redrawn
mutants-draw:
	python3 dv/mutants/draw.py --table dv/mutants/mutants.tsv --seed $(MUTANT_SEED) --count 5

# Moves rows to where their old text sits at HEAD; a row whose text is gone leaves with a note
mutants-reanchor:
	python3 dv/mutants/draw.py --table dv/mutants/mutants.tsv --reanchor HEAD
