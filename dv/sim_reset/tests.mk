# Top-level runs of the shortest block resets in mid-traffic, with every peer
# sending toward us at 30% load. Packets of at most 1,500 bytes give every
# context later packets after the reset, which is how the scoreboard settles
# the packets lost in it. Each run must lose nothing but the packets in
# flight at the reset and duplicate nothing.
#
# The links must stay out of UP at the fabric end from 10,700 to 18,000. By
# 10,700 the fabric end has lost alignment (the last alignment word left at
# most ALIGN_INTERVAL words, about 139 cycles, before the reset, and
# ALIGN_LOSS is 320), and the sweeps run until at least 18,000 (about 8,200
# cycles from the release). Every link must be UP again and carry cells after
# 20,000.

SIM_RESET_TESTS := sim_reset_one_edge sim_reset_two_edges
TESTS += $(SIM_RESET_TESTS)

SIM_RESET_LINKS := $(shell seq 0 23)
SIM_RESET_COMMON := --load 0.3 --pkt-max 1500 --reset-at 10037 --cycles 50000 \
  $(foreach link,$(SIM_RESET_LINKS),--expect-damped $(link)@10700:18000 --expect-up $(link)@20000)

# rst_ni low over one rising edge, the shortest reset allowed
SIM_ARGS_sim_reset_one_edge := --seed 1337 --reset-length 1
# Low over two rising edges, with bytes held in the pool
SIM_ARGS_sim_reset_two_edges := --seed 1338 --reset-length 2

define sim_reset_test
.PHONY: test-$(1)
test-$(1): $(SIM_BIN)
	$(SIM_BIN) --name $(1) $(SIM_RESET_COMMON) $(SIM_ARGS_$(1))
endef

$(foreach name,$(SIM_RESET_TESTS),$(eval $(call sim_reset_test,$(name))))
