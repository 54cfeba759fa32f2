# Interrupt runs: each raises one error class with four peers sending at 20%
# load, checks status, capture with its detail word and irq_o, clears the
# status, re-arms the capture and raises the class a second time.

SIM_IRQ_TESTS := sim_irq_malformed_length sim_irq_malformed_dest sim_irq_malformed_type \
  sim_irq_link_kill sim_irq_damping sim_irq_reorder_timeout sim_irq_ecc_buffer sim_irq_ecc_buffer_corrected \
  sim_irq_ecc_ring sim_irq_retrain
TESTS += $(SIM_IRQ_TESTS)

SIM_IRQ_COMMON := --load 0.2 --src-cards 1-4 --cycles 22000

SIM_ARGS_sim_irq_malformed_length := --seed 3101 --malformed length@13000:2 --malformed length@17000:3 \
  --check-irq LINK_MALFORMED:0 --irq-clear-at 15000
SIM_ARGS_sim_irq_malformed_dest := --seed 3102 --malformed dest@13000:2 --malformed dest@17000:3 \
  --check-irq LINK_MALFORMED:1 --irq-clear-at 15000
SIM_ARGS_sim_irq_malformed_type := --seed 3103 --malformed type@13000:2 --malformed type@17000:3 \
  --check-irq LINK_MALFORMED:2 --irq-clear-at 15000
# Our receive side of link 7 goes dark, then that of link 9. Each failure is
# an alignment loss in UP (cause 1, state 3), reported in the cycle of the
# loss of alignment itself.
SIM_ARGS_sim_irq_link_kill := --seed 3104 --link-kill 7@13000:in --link-kill 9@17000:in \
  --check-irq LINK_FAILED:0:9 --irq-clear-at 15000 --irq-detail 0x31:0xff --irq-companion LINK_FRAMING:0
# Two outages 1,500 cycles apart without penalty decay. The first failure
# brings the penalty to 1,000, the second to 2,000, which suppresses the link
# for good, so there is one suppression and no second round. The failure
# capture is re-armed between the outages, so it holds the second failure,
# one cycle ahead of the suppression.
SIM_ARGS_sim_irq_damping := --seed 3105 --link-flap 13@13000:500:1500:2 \
  --reg DAMP_PENALTY=1000 --reg DAMP_SUPPRESS=2000 --reg DAMP_REUSE=750 --reg DAMP_DECAY=0 \
  --check-irq LINK_DAMPED:0:13 --irq-detail 2000:0xffff --rearm-capture LINK_FAILED@14000 \
  --irq-companion LINK_FAILED:-1

# A fabric element loses one data cell from peer 2 for good, and after the
# clear one from peer 3. Each capture must name the context of its lost cell.
# No link errs or leaves service in this run, so no cell waits on a link, and
# a reorder timeout of 2,048 cycles lets both losses time out while the
# traffic still runs.
SIM_ARGS_sim_irq_reorder_timeout := --seed 3106 --lose-data 1@12000:2 --lose-data 1@17000:3 \
  --reg REORDER_TIMEOUT=2048 --check-irq CONTEXT_TIMEOUT:1:lost --irq-clear-at 16000

# Two bits of word 1 of the next data cell into the reorder buffer, twice.
# Each costs exactly one packet toward us, dropped or ended with the error flag.
SIM_ARGS_sim_irq_ecc_buffer := --seed 3107 --ecc-inject buffer@13000:double --ecc-inject buffer@17000:double \
  --check-irq BUFFER_ECC_UNCORRECTABLE:0 --irq-clear-at 15000
SIM_ARGS_sim_irq_ecc_buffer_corrected := --seed 3108 --ecc-inject buffer@13000:single \
  --ecc-inject buffer@17000:single --check-irq BUFFER_ECC_CORRECTED:0 --irq-clear-at 15000

# Two bits of the next data cell written into the ring of link 4, then of
# link 6. The cell leaves with a bad CRC and is replayed as a null cell, so its
# packet ends in a reorder timeout at the destination, cut to 2,048 cycles as
# in the reorder-timeout run.
SIM_ARGS_sim_irq_ecc_ring := --seed 3109 --ecc-inject ring:4@13000:double --ecc-inject ring:6@17000:double \
  --reg REORDER_TIMEOUT=2048 --check-irq RING_ECC_UNCORRECTABLE:0:6 --irq-clear-at 15000

# Four cells toward us with a bad payload word on link 6, later on link 10,
# 150 cycles apart. With an error threshold of 4 the fourth bad cell starts
# an error-rate retrain. Each round is on a link of its own, because a second
# round on one link within the error window would fail it instead.
SIM_ARGS_sim_irq_retrain := --seed 3110 --corrupt-cells 6@13000:4:150:in --corrupt-cells 10@17000:4:150:in \
  --reg ERR_THRESHOLD=4 --check-irq LINK_RETRAIN:1:10 --irq-clear-at 15000

define sim_irq_test
.PHONY: test-$(1)
test-$(1): $(SIM_BIN)
	$(SIM_BIN) --name $(1) $(SIM_IRQ_COMMON) $(SIM_ARGS_$(1))
endef

$(foreach name,$(SIM_IRQ_TESTS),$(eval $(call sim_irq_test,$(name))))
