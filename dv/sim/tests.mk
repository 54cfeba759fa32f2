# Top-level tests on fixed seeds. Cycle numbers are absolute; the block
# spends its first cycles in reset, the init sweeps and configuration.

SIM_TESTS := sim_loopback sim_ingress_95 sim_both_50_4src sim_reset_4src \
  sim_backpressure_4src sim_both_50 \
  sim_both_95 sim_backpressure sim_cell_err sim_241_95 sim_pool_9216 sim_reset sim_kill_link \
  sim_long_latency sim_wfq_share sim_err_burst_2202
TESTS += $(SIM_TESTS)

SIM_DIR ?= $(ROOT)/obj_dir
SIM_BIN = $(SIM_DIR)/aln_sim

SIM_ARGS_sim_loopback := --seed 101 --loopback-only --load 0.5 --cycles 30000
# Our traffic only, toward the 63 other cards, with cell errors and a link
# kill. The peers act as destinations and send nothing of their own.
SIM_ARGS_sim_ingress_95 := --seed 1111 --load 0.95 --dst-cards 0-4,6-63 --src-cards none \
  --cell-err 1e-4 --kill-link 7@20000 --cycles 40000 --require-goodput 0.995 \
  --require-kill-recovery 1275
# Both directions and the block reset with only four peers sending toward us
SIM_ARGS_sim_both_50_4src := --seed 1212 --load 0.5 --src-cards 1-4 --cycles 30000
SIM_ARGS_sim_reset_4src := --seed 1313 --load 0.3 --src-cards 1-4 --dst-cards 0-4 \
  --reset-at 20000 --cycles 36000
SIM_ARGS_sim_backpressure_4src := --seed 1414 --load 0.5 --src-cards 1-4 --backpressure 0.3 \
  --egress-hold 3000@9000 --cycles 40000
SIM_ARGS_sim_both_50 := --seed 202 --load 0.5 --cycles 30000
SIM_ARGS_sim_both_95 := --seed 303 --load 0.95 --cycles 30000
# Long tready holds stop egress release, so the receive points stall and
# the send windows must hold the sources back.
SIM_ARGS_sim_backpressure := --seed 404 --load 0.5 --backpressure 0.3 \
  --egress-hold 3000@9000 --cycles 40000
SIM_ARGS_sim_cell_err := --seed 505 --load 0.5 --cell-err 1e-4 --cycles 30000
SIM_ARGS_sim_241_95 := --seed 606 --load 0.95 --pkt-min 241 --pkt-max 241 --cycles 30000 \
  --require-goodput 0.995
# Every peer and class sends 9,216-byte packets into port 0 at four times its
# rate, with the pool cut to 32 KB so that it stays nearly full. The backlog
# left at the end (about 2.8 MB) needs about 94,000 cycles at 100 Gb/s, hence
# the long drain.
SIM_ARGS_sim_pool_9216 := --seed 707 --load 0.1 --peer-load 0.5 --peer-ports 0 \
  --pkt-min 9216 --pkt-max 9216 --reg POOL_BYTES=32768 --cycles 40000 \
  --require-port-gbps 0@50 --drain 110000
SIM_ARGS_sim_reset := --seed 808 --load 0.5 --reset-at 22000 --cycles 50000
SIM_ARGS_sim_kill_link := --seed 909 --load 0.5 --kill-link 7@20000 --cycles 35000
# 2.6 us round trip, with the link and reorder timers the specification
# gives for it
SIM_ARGS_sim_long_latency := --seed 1010 --load 0.95 --latency 552 --cycles 30000 \
  --reg ACK_LATENCY=600 --reg REPLAY_TIMEOUT=1800 --reg REORDER_TIMEOUT=18432

# Sixteen peers send 256-byte packets into port 0 at four times its 100 Gb/s.
# Their weights run 1, 2, 3, 4 in the order of the source list (cards 0, 4,
# 9 and 13 weigh 1, cards 3, 8, 12 and 16 weigh 4). Every card caps its need
# at 2,048 bytes, because a grant is a whole need and a weight-1 source only
# gets about 29 KB in the window. The run stops when the 40,000-cycle window
# closes, since the backlog would take three windows to drain.
SIM_ARGS_sim_wfq_share := --seed 1616 --load 0 --src-cards 0-4,6-16 --peer-load 0.5 \
  --peer-ports 0 --classes 0 --pkt-min 256 --pkt-max 256 --reg NEED_CAP=2048 \
  --reg SOURCE_WEIGHT_0=0x04030201 --reg SOURCE_WEIGHT_1=0x03020101 \
  --reg SOURCE_WEIGHT_2=0x03020104 --reg SOURCE_WEIGHT_3=0x03020104 \
  --reg SOURCE_WEIGHT_4=0x01010104 --warmup 5000 --window 40000 --end-after-window \
  --share-port 0 --require-share-error 0.03

# The error-burst scenario of the link runs on another seed, without its
# recovery bound, so that only delivery and the end checks apply
SIM_ARGS_sim_err_burst_2202 := --seed 2202 --load 0.95 --cell-err 1e-4 \
  --error-burst 15@20000:3000:0.2 --reg ERR_THRESHOLD=16 --cycles 34000

define sim_test
.PHONY: test-$(1)
test-$(1): $(SIM_BIN)
	$(SIM_BIN) --name $(1) $(SIM_ARGS_$(1))
endef

$(foreach name,$(SIM_TESTS),$(eval $(call sim_test,$(name))))

# Target runs, outside CI because of their length
.PHONY: sim-target sim-target-kill
sim-target: $(SIM_BIN)
	$(SIM_BIN) --name sim_target_95 --seed 3 --load 0.95 --cell-err 1e-4 --cycles 200000 \
	  --require-goodput 0.995

sim-target-kill: $(SIM_BIN)
	$(SIM_BIN) --name sim_target_kill --seed 3 --load 0.95 --cell-err 1e-4 \
	  --kill-link 7@20000 --cycles 200000 --require-goodput 0.995 --require-kill-recovery 1275
