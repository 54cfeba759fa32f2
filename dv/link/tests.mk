# Link-layer testbench: RTL link ends against the C++ endpoint or each other

LINK_TB_TESTS := link_tb_bringup link_tb_ep_rand_1e4 link_tb_ep_rand_1e2 link_tb_b2b_rand_1e4 \
  link_tb_b2b_rand_1e2 link_tb_throughput link_tb_word_counts link_tb_wrap link_tb_nak_replay link_tb_rollover \
  link_tb_timeout_ack link_tb_bad_ctrl link_tb_framing link_tb_dark link_tb_overrun link_tb_ecc link_tb_reset \
  link_tb_retrain_join link_tb_align link_tb_fail_mid_cell link_tb_enable link_tb_replay_fail link_tb_training \
  link_tb_xoff_hold link_tb_xoff_f100 link_tb_xoff_f157 link_tb_damping link_tb_error_rate link_tb_error_fail \
  link_tb_hold_copy link_tb_retrain_copy link_tb_hold_burst \
  link_tb_model_stale_ack link_tb_model_id_reset
LINK_TB_TESTS += link_tb_hold_backoff link_tb_hold_timer_write link_tb_unsent_full link_tb_retrain_backoff
TESTS += $(LINK_TB_TESTS)

LINK_TB_BUILD := $(BUILD)/link_tb_model
LINK_TB_RTL := $(addprefix $(ROOT)/,rtl/lint/waivers.vlt $(PKG_SRCS) $(LIB_SRCS) \
  $(sort $(wildcard rtl/link/*.sv)) dv/link/tb_link_wrap.sv)
LINK_TB_CPP := $(addprefix $(ROOT)/,dv/link/link_tb.cpp dv/link/link_tests.cpp dv/link/link_bench.cpp \
  dv/link/link_parts.cpp dv/link/link_end.cpp dv/fabric/link_endpoint.cpp dv/sim/wire.cpp)
LINK_TB_HDRS := $(addprefix $(ROOT)/,dv/link/link_tb.h dv/link/link_bench.h dv/link/link_tests.h \
  dv/fabric/link_endpoint.h dv/sim/wire.h dv/sim/rng.h dv/sim/fabric_if.h)

$(LINK_TB_BUILD)/Vtb_link_wrap: $(LINK_TB_RTL) $(LINK_TB_CPP) $(LINK_TB_HDRS)
	mkdir -p $(LINK_TB_BUILD)
	$(VERILATOR) --cc --exe --build -Wall --assert --x-assign unique --x-initial unique -O2 -j $(JOBS) \
	  $(VGROUPS) $(VCFLAGS) -CFLAGS "-std=c++17 -I$(ROOT)/dv/link -I$(ROOT)/dv/fabric -I$(ROOT)/dv/sim" -LDFLAGS -lz \
	  $(LINK_TB_RTL) $(LINK_TB_CPP) --top-module tb_link_wrap -Mdir $(LINK_TB_BUILD)

.PHONY: $(addprefix test-,$(LINK_TB_TESTS))
$(addprefix test-,$(LINK_TB_TESTS)): test-%: $(LINK_TB_BUILD)/Vtb_link_wrap
	$< +verilator+rand+reset+2 +verilator+seed+7 --test $*
