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

# Sixteen peers send 1,500-byte packets into port 0 at four times its
# 100 Gb/s. Their weights run 1, 2, 3, 4 in the order of the source list
# (cards 0, 4, 9 and 13 weigh 1, cards 3, 8, 12 and 16 weigh 4). Every card
# caps its need at 2,048 bytes, because a grant is a whole need and a
# weight-1 source only gets about 29 KB in the window. Each grant then carries
# one packet and 548 bytes come back as a return, so the shares depend on
# the refunds. The run stops when the 40,000-cycle window closes, since the
# backlog would take three windows to drain.
SIM_WFQ_SHARE_ARGS := --load 0 --src-cards 0-4,6-16 --peer-load 0.5 \
  --peer-ports 0 --classes 0 --pkt-min 1500 --pkt-max 1500 --reg NEED_CAP=2048 \
  --reg SOURCE_WEIGHT_0=0x04030201 --reg SOURCE_WEIGHT_1=0x03020101 \
  --reg SOURCE_WEIGHT_2=0x03020104 --reg SOURCE_WEIGHT_3=0x03020104 \
  --reg SOURCE_WEIGHT_4=0x01010104 --warmup 5000 --window 40000 --end-after-window \
  --share-port 0 --require-share-error 0.03
SIM_ARGS_sim_wfq_share := --seed 1655 $(SIM_WFQ_SHARE_ARGS)

# The error-burst scenario of the link runs on another seed, without its
# recovery bound, so that only delivery and the end checks apply
SIM_ARGS_sim_err_burst_2202 := --seed 2202 --load 0.95 --cell-err 1e-4 \
  --error-burst 15@20000:3000:0.2 --reg ERR_THRESHOLD=16 --cycles 34000

# Packet sizes, every peer toward us and us toward every peer at 95% of the
# lesser of 800 Gb/s and one packet a beat, 1e-4 cell errors. A packet of n
# bytes takes ceil(n / 256) beats, so the streams carry at most
# n x 8 x 425 MHz / ceil(n / 256) of it: 217.6 Gb/s at 64 bytes, 436.9 Gb/s
# at 257 bytes and above 800 Gb/s at 240, 241, 256, 1,500 and 9,216 bytes.
# The loads below are 95% of that over 800 Gb/s. Each size runs alone, and
# the offered bytes of the window must be delivered by the end of the run and
# also carried inside the window.
SIM_SIZES := 64 65 127 128 240 241 256 257 1500 9216
SIM_SIZE_TESTS := $(addprefix sim_size_,$(SIM_SIZES))
SIM_TESTS += $(SIM_SIZE_TESTS)
TESTS += $(SIM_SIZE_TESTS)
SIM_SIZE_LOAD_64 := 0.2584
SIM_SIZE_LOAD_65 := 0.2624
SIM_SIZE_LOAD_127 := 0.5128
SIM_SIZE_LOAD_128 := 0.5168
SIM_SIZE_LOAD_257 := 0.5188
SIM_SIZE_CHECKS := --cell-err 1e-4 --require-goodput 0.995 --require-throughput 0.995 --require-control-kept \
  --require-cells-accounted
sim_size_offer = --load $(or $(SIM_SIZE_LOAD_$(1)),0.95) --pkt-min $(1) --pkt-max $(1) $(SIM_SIZE_CHECKS)
sim_size_args = --seed $(1)0$(2) $(call sim_size_offer,$(2))
SIM_SIZE_WINDOW := --cycles 30000
$(foreach size,$(SIM_SIZES),$(eval SIM_ARGS_sim_size_$(size) := $(call sim_size_args,3,$(size)) $(SIM_SIZE_WINDOW)))

# Receivers held off with XOFF: 64-byte packets from every peer into an
# egress held 6,000 cycles in every 14,000, with the pool at 1 MB so that
# credit lets the reorder buffer fill. The merge then slows to one data cell
# every five cycles and every link is held with XOFF. A fabric element that
# honours XOFF must never see an overrun Nak.
SIM_TESTS += sim_xoff_fill
TESTS += sim_xoff_fill
SIM_ARGS_sim_xoff_fill := --seed 4301 --load 0.05 --peer-load 0.25 --pkt-min 64 --pkt-max 64 \
  --egress-hold 6000@14000 --reg POOL_BYTES=1048576 --cycles 30000

# Losses inside the fabric elements: 1e-4 of the data cells toward us are
# lost for good from cycle 12,000 to 42,000 at 95% load both ways, and the
# run then goes idle. Every packet with a lost cell must be declared lost and
# nothing else lost, and the pool must return to POOL_BYTES. The second run
# also drops every tenth VOQ-state cell toward us, 1,000 in all, which covers
# the loss window. A dropped entry is only repaired by the next change of its
# VOQ or by the refresh, so the peers refresh every VOQ once per 8,192 cycles
# (VOQ_REFRESH_STEP = 1 on our side). The third run restarts the source side
# of card 9 in the middle of the losses. The drain outlasts the audit's
# release bound of 27,024 cycles, which the harness waits once the run is
# quiet.
SIM_LOSS_TESTS := sim_loss_95 sim_loss_reports sim_loss_restart
SIM_TESTS += $(SIM_LOSS_TESTS)
TESTS += $(SIM_LOSS_TESTS)
SIM_LOSS_COMMON := --load 0.95 --lose-data-rate 1e-4@12000:42000 --require-pool-return --cycles 42000 \
  --drain 40000
SIM_ARGS_sim_loss_95 := --seed 4101 $(SIM_LOSS_COMMON)
SIM_ARGS_sim_loss_reports := --seed 4102 $(SIM_LOSS_COMMON) --drop-cells voq-state@12000:1000:10:-1:5 \
  --peer-refresh 64 --reg VOQ_REFRESH_STEP=1
SIM_ARGS_sim_loss_restart := --seed 4103 $(SIM_LOSS_COMMON) --peer-restart 9@27000

define sim_test
.PHONY: test-$(1)
test-$(1): $(SIM_BIN)
	$(SIM_BIN) --name $(1) $(SIM_ARGS_$(1))
endef

$(foreach name,$(SIM_TESTS),$(eval $(call sim_test,$(name))))

# Target runs, outside CI because of their length
SIM_TARGET_ARGS := --load 0.95 --cell-err 1e-4 --require-goodput 0.995
SIM_TARGET_KILL_ARGS := $(SIM_TARGET_ARGS) --kill-link 7@20000 --require-kill-recovery 1275

.PHONY: sim-target sim-target-kill sim-sizes-long sim-loss-long
sim-target: $(SIM_BIN)
	$(SIM_BIN) --name sim_target_95 --seed 3 $(SIM_TARGET_ARGS) --cycles 200000

sim-target-kill: $(SIM_BIN)
	$(SIM_BIN) --name sim_target_kill --seed 3 $(SIM_TARGET_KILL_ARGS) --cycles 200000

# The size sweep over 200,000 cycles, one run per size (make -j3 sim-sizes-long)
SIM_SIZE_LONG := $(addprefix sim-size-long-,$(SIM_SIZES))
.PHONY: $(SIM_SIZE_LONG)
sim-sizes-long: $(SIM_SIZE_LONG)
$(foreach size,$(SIM_SIZES),$(eval sim-size-long-$(size): $(SIM_BIN) ; \
  $(SIM_BIN) --name sim_size_long_$(size) $(call sim_size_args,5,$(size)) --cycles 200000 --drain 100000))

# Losses for 100,000 cycles, then idle
sim-loss-long: $(SIM_BIN)
	$(SIM_BIN) --name sim_loss_long --seed 4201 --load 0.95 --lose-data-rate 1e-4@12000:112000 \
	  --require-pool-return --cycles 112000 --drain 40000

# Error classes raised only inside the whole block, each twice with a clear
# and a re-arm between, as in the interrupt runs of dv/sim_irq
SIM_CLASS_TESTS := sim_irq_ecc_ring_corrected sim_irq_tm_error sim_irq_control_dropped \
  sim_irq_link_disable
SIM_TESTS += $(SIM_CLASS_TESTS)
TESTS += $(SIM_CLASS_TESTS)
SIM_CLASS_COMMON := --src-cards 1-4 --cycles 22000 --irq-clear-at 15000

# One bit of the next data cell written into the ring of link 4, then of
# link 6. It is corrected at every read of the slot, so the packet arrives.
SIM_ARGS_sim_irq_ecc_ring_corrected := --seed 3111 --load 0.2 $(SIM_CLASS_COMMON) \
  --ecc-inject ring:4@13000:single --ecc-inject ring:6@17000:single --check-irq RING_ECC_CORRECTED:0:6

# Our TM sends a closing report for VOQ 40/2/3, which has no command because
# our traffic only goes to cards 0 to 31. The block applies its depth and
# counts a mismatch.
SIM_ARGS_sim_irq_tm_error := --seed 3112 --load 0.2 $(SIM_CLASS_COMMON) --dst-cards 0-31 \
  --tm-stray-close 40,2,3@13000 --tm-stray-close 40,2,3@17000 --check-irq TM_ERROR:0

# Every destination re-sends the count of each of our flows it has granted,
# twice in two cycles. That is about 130 credit cells at once, twice the
# burst the credit route queue covers, while the intake takes one entry a
# cycle, so credit cells are dropped. A grant lost that way waits for the
# destination's audit, which needs two visits of the flow, so AUDIT_INTERVAL
# is cut to 2,048 cycles to repair it well inside the drain.
SIM_ARGS_sim_irq_control_dropped := --seed 3114 --load 0.5 $(SIM_CLASS_COMMON) --pkt-min 64 --pkt-max 1500 \
  --reg AUDIT_INTERVAL=2048 --credit-resend 13000 --credit-resend 13001 --credit-resend 17000 \
  --credit-resend 17001 --check-irq CONTROL_DROPPED:0

# The far end of link 7 never sends, so the link waits in ALIGN. Clearing its
# LINK_ENABLE bit fails it from ALIGN (cause 7, state 1, no penalty), and
# setting the bit again puts it back in ALIGN for the second round.
SIM_ARGS_sim_irq_link_disable := --seed 3113 --load 0.2 $(SIM_CLASS_COMMON) --link-kill 7@0:in \
  --reg-at LINK_ENABLE=0xffff7f@13000 --reg-at LINK_ENABLE=0xffffff@14000 \
  --reg-at LINK_ENABLE=0xffff7f@17000 --check-irq LINK_FAILED:0:7 --irq-detail 0x17

# Packets of 64 to 256 bytes at 20% load. The first depth report of VOQ
# 23/13/7 is written in the cycle in which card 23's session is adopted.
SIM_CLASS_TESTS += sim_unreported_voq_3114
SIM_TESTS += sim_unreported_voq_3114
TESTS += sim_unreported_voq_3114
SIM_ARGS_sim_unreported_voq_3114 := --seed 3114 --load 0.2 --src-cards 1-4 --cycles 22000 --pkt-min 64 \
  --pkt-max 256 --reg AUDIT_INTERVAL=2048 --drain 4000

$(foreach name,$(SIM_CLASS_TESTS),$(eval $(call sim_test,$(name))))

# A reset of one edge in mid-traffic, every peer sending toward us. No link
# may get past LmTrain, and no stream or report port take anything, until
# the init sweeps are done. The access that follows in the first cycle
# after the reset waits for pready, and every link must read UP again soon
# after initialization.
SIM_INIT_TESTS := sim_reset_edge sim_link_words sim_wfq_class sim_pool_claim
SIM_TESTS += $(SIM_INIT_TESTS)
TESTS += $(SIM_INIT_TESTS)
SIM_ARGS_sim_reset_edge := --seed 5101 --load 0.3 --reset-at 10037 --reset-length 1 --cycles 24000

# WORDS_SENT and WORDS_RECEIVED of every link against the words the PCS took
# and delivered, which every run checks at its end, here in a short run
SIM_ARGS_sim_link_words := --seed 5102 --load 0.2 --src-cards 1-4 --cycles 14000

# Eight peers keep classes 0 to 3 toward our port 8 backlogged with
# 1,500-byte packets at four times its rate. The classes weigh 1 to 4, and
# every pair must stay within the share bound of 2L/w_i + 2L/w_j with the
# 2,048-byte grants of NEED_CAP.
SIM_ARGS_sim_wfq_class := --seed 5103 --load 0 --src-cards 1-4,6-9 --peer-load 0.5 --peer-ports 8 \
  --classes 0-3 --pkt-min 1500 --pkt-max 1500 --reg NEED_CAP=2048 --reg CLASS_WEIGHT_8_LO=0x04030201 \
  --warmup 5000 --window 16000 --end-after-window --class-share-port 8 --require-class-share

# Cards 0 and 1 keep class 7 of our port 9 backlogged with 9,216-byte
# packets from the start of traffic, and card 2 class 6 from cycle 9,116. Our
# TM sends nothing. NEED_CAP and a 16 KB pool make every grant 9,216 bytes
# and leave room for one, so a flow refused for room holds a claim that keeps
# every other flow out until it is granted itself. Card 2 starts inside a
# stretch in which a class 7 flow waits for room on this seed, and a change
# of the harness's timing can move that stretch. Deliveries may never pause
# for 4,000 cycles (more than twelve packet times at the port), and the
# drain must deliver every packet the peers offered.
SIM_ARGS_sim_pool_claim := --seed 5104 --load 0 --reg CREDIT_QUANTUM=9 --reg NEED_CAP=9216 \
  --reg POOL_BYTES=16384 --pkt-min 9216 --pkt-max 9216 --peer-flow 0,9,7@0 --peer-flow 1,9,7@0 \
  --peer-flow 2,9,6@9116 --cycles 30000 --stall-limit 4000 --drain 10000

$(foreach name,$(SIM_INIT_TESTS),$(eval $(call sim_test,$(name))))

# Runs on the reduced build (make sim-reduced), whose four links let one
# disturbed link carry a large share of the traffic
SIM_REDUCED_DIR ?= $(ROOT)/obj_dir_reduced
SIM_REDUCED_BIN = $(SIM_REDUCED_DIR)/aln_sim
SIM_REDUCED_TESTS := sim_copy_other_link sim_copy_after_nak sim_pool_claim_small sim_pool_claim_large
TESTS += $(SIM_REDUCED_TESTS)

# Our TM offers 5% toward the three other cards in packets of 64 to 9,216
# bytes, and the peers as much toward us. The fabric end of link 1 loses its
# Acks and Naks from cycle 1,850 for 3,000 cycles, so the hold limit copies
# the cells of link 1 while the other links stay nearly idle. No copied cell
# may go back on link 1, and every cell that link 1 holds unacknowledged must
# have a copy leaving on another link within the held-copy bound (651 cycles
# at the default timers, or 699 after an early end of link 1's copy, see the
# README).
SIM_ARGS_sim_copy_other_link := --seed 2401 --load 0.05 --dst-cards 0,2,3 --lose-acks 1@1850:3000 \
  --cycles 8000 --require-held-copies

# Both directions at 15% in packets of 64 to 9,216 bytes, with 1e-4 cell
# errors and no disruption. A cell that needs a Nak round is acknowledged
# about 504 cycles after it starts, past the hold limit, so its link copies
# it. The copying link has nothing left to send and is the least loaded when
# its last copied cells reach the spray, yet none of them may go back on it.
SIM_ARGS_sim_copy_after_nak := --seed 2504 --load 0.15 --cell-err 1e-4 --cycles 30000

# A flow refused for pool room must be offered again and granted once it
# fits. The pool is cut to 17,992 bytes with NEED_CAP at 9,267 and 512-byte
# quanta, so a grant is at most 9,728 bytes and a claim of that size leaves
# room for no grant above 8,264 bytes. Our TM offers 5% and the peers 10%
# toward every port and class, in packets of 64 to 9,216 bytes, with 1e-4
# cell errors, the Acks and Naks of link 1 lost from cycle 15,000 for 3,000
# cycles and link 2 killed at 25,000. The run must drain, with every packet
# toward us delivered.
SIM_ARGS_sim_pool_claim_small := --seed 2608 --load 0.05 --peer-load 0.1 --reg POOL_BYTES=17992 \
  --reg NEED_CAP=9267 --reg CREDIT_QUANTUM=9 --cell-err 1e-4 --lose-acks 1@15000:3000 \
  --kill-link 2@25000 --cycles 40000

# The same rule with grants of up to 64,512 bytes (NEED_CAP 64,349 and
# 1,024-byte quanta) in a pool of 89,525 bytes, which holds one of them with
# 25,013 bytes to spare. Our TM and the peers use classes 0 and 1 only, and
# the peers send 40% toward both ports, so that the 12 flows toward us build
# backlogs past NEED_CAP. Link 2 loses its Acks and Naks from cycle 20,000
# for 3,000 cycles and link 3 is killed at 25,000. The backlog left at cycle
# 30,000 takes about 50,000 cycles to deliver at the 150 to 170 Gb/s that
# this pool carries, hence the long drain.
SIM_ARGS_sim_pool_claim_large := --seed 2701 --load 0.05 --peer-load 0.4 --classes 0-1 \
  --reg POOL_BYTES=89525 --reg NEED_CAP=64349 --reg CREDIT_QUANTUM=10 --cell-err 1e-4 \
  --lose-acks 2@20000:3000 --kill-link 3@25000 --cycles 30000 --drain 60000

define sim_reduced_test
.PHONY: test-$(1)
test-$(1): $(SIM_REDUCED_BIN)
	$(SIM_REDUCED_BIN) --name $(1) $(SIM_ARGS_$(1))
endef

$(foreach name,$(SIM_REDUCED_TESTS),$(eval $(call sim_reduced_test,$(name))))
