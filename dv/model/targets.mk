# Murphi models of the link retry protocol, run by make model

MODEL_DIR := $(BUILD)/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc

MODELS := aln_link_msg aln_link_pipe

# The message model lets its failure part run out of cells and faults, so a
# quiet end state is normal there. Progress is checked by its liveness
# properties instead.
aln_link_msg_RUMUR_FLAGS := --deadlock-detection off
aln_link_pipe_RUMUR_FLAGS :=

model: $(addprefix model-,$(MODELS))

model-%: dv/model/%.m
	@command -v $(RUMUR) >/dev/null || { echo "FAIL $*: rumur not found (Debian package rumur)"; exit 1; }
	@command -v $(MODEL_CC) >/dev/null || { echo "FAIL $*: C compiler $(MODEL_CC) not found"; exit 1; }
	@command -v timeout >/dev/null || { echo "FAIL $*: timeout not found"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --colour off --threads $(MODEL_THREADS) $($*_RUMUR_FLAGS) --output $(MODEL_DIR)/$*.c $<
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	grep -E 'states,|cover ' $(MODEL_DIR)/$*.log | sed 's/^[[:space:]]*/  /'; \
	if [ $$rc -eq 124 ]; then echo "FAIL $*: did not finish within $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$*.log; then \
	  grep -A2 'error trace for' $(MODEL_DIR)/$*.log | sed 's/^/  /'; \
	  echo "FAIL $*: error found, trace in $(MODEL_DIR)/$*.log"; exit 1; \
	fi; \
	echo "PASS $* ($${secs} s)"
