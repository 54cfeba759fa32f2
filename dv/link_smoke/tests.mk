# Link layer smoke tests: two ends back to back, one binary, one scenario each

LINK_SMOKE_TESTS := link_smoke link_retrain link_kill link_reset link_wrap link_rejoin \
  link_rejoin_ack link_damp link_damp_step link_damp_enable link_error_rate link_xoff link_hold
TESTS += $(LINK_SMOKE_TESTS)

LINK_RTL_SRCS := $(sort $(wildcard rtl/link/*.sv))
LINK_SMOKE_SRCS := $(addprefix $(ROOT)/,rtl/lint/waivers.vlt $(PKG_SRCS) $(LIB_SRCS) $(LINK_RTL_SRCS) \
  dv/link_smoke/link_smoke_pkg.sv dv/link_smoke/link_smoke_channel.sv \
  dv/link_smoke/tb_link_smoke.sv)

$(BUILD)/link_smoke/Vtb_link_smoke: $(LINK_SMOKE_SRCS)
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) $(LINK_SMOKE_SRCS) --top-module tb_link_smoke \
	  -Mdir $(BUILD)/link_smoke

.PHONY: $(addprefix test-,$(LINK_SMOKE_TESTS))
$(addprefix test-,$(LINK_SMOKE_TESTS)): test-link_%: $(BUILD)/link_smoke/Vtb_link_smoke
	$< +verilator+quiet +scenario=$*

# Sender retry rules against a cycle model
TESTS += link_retry

LINK_RETRY_SRCS := $(addprefix $(ROOT)/,rtl/lint/waivers.vlt $(PKG_SRCS) \
  rtl/link/aln_ltx_retry.sv dv/link_smoke/tb_link_retry.sv)

$(BUILD)/link_retry/Vtb_link_retry: $(LINK_RETRY_SRCS)
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) $(LINK_RETRY_SRCS) --top-module tb_link_retry \
	  -Mdir $(BUILD)/link_retry

.PHONY: test-link_retry
test-link_retry: $(BUILD)/link_retry/Vtb_link_retry
	$< +verilator+quiet
