# Planted bugs of the link-model counterexamples, run on a copy of the tree (not in CI)

.PHONY: link-planted
link-planted:
	python3 dv/link/planted.py $(ROOT) $(BUILD)/planted $(JOBS)
