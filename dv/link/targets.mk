# Planted bugs of the link-model counterexamples, run on a copy of the tree (not in CI)

.PHONY: link-planted
# PLANTED_ROWS=3,4 runs only those rows of the table
link-planted:
	python3 dv/link/planted.py $(ROOT) $(BUILD)/planted $(JOBS) "$(PLANTED_ROWS)"
