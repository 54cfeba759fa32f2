# Proofs with SymbiYosys
# sby reads the paths of its [files] section from the folder it is started in.

FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
# The SECDED proof runs at 32 and 64 data bits. At the 128 bits of the
# design ABC's PDR found no answer within 10 minutes. The merge proof runs at
# two and three links.
FORMAL_PROOFS := fv_fifo fv_rr_arb fv_secded32 fv_secded64 fv_pool fv_ltx fv_lrx fv_merge fv_merge3 \
  fv_rob

.PHONY: formal formal-planted
formal: $(addprefix formal-,$(FORMAL_PROOFS))

FORMAL_TOOLS := sby yosys-abc yices-smt2 bitwuzla

formal-%: dv/formal/%.sby
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "FAIL $*: $$tool not found"; exit 1; }; \
	done
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	@cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* $*.sby > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "FAIL $*: no result within $(FORMAL_TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'DONE (PASS' $(FORMAL_DIR)/$*.log; then \
	  grep -E 'summary|DONE' $(FORMAL_DIR)/$*.log | sed 's/^/  /'; \
	  echo "FAIL $*: log in $(FORMAL_DIR)/$*.log"; exit 1; \
	fi; \
	echo "PASS $*"

# Each proof of dv/formal/planted.tsv against a copy of the RTL with its
# deliberate bug, which must give a counterexample (PLANTED_PROOFS selects)
formal-planted:
	@command -v sby >/dev/null || { echo "FAIL formal-planted: sby not found"; exit 1; }
	python3 dv/formal/planted.py $(ROOT) $(BUILD)/formal_planted $(FORMAL_TIMEOUT) "$(PLANTED_PROOFS)"
