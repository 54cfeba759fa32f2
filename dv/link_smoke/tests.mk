# Link layer smoke test: two ends back to back

TESTS += link_smoke

LINK_RTL_SRCS := $(sort $(wildcard rtl/link/*.sv))
LINK_SMOKE_SRCS := $(addprefix $(ROOT)/,rtl/lint/waivers.vlt $(PKG_SRCS) $(LIB_SRCS) $(LINK_RTL_SRCS) \
  dv/link_smoke/link_smoke_channel.sv dv/link_smoke/tb_link_smoke.sv)

$(BUILD)/link_smoke/Vtb_link_smoke: $(LINK_SMOKE_SRCS)
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) $(LINK_SMOKE_SRCS) --top-module tb_link_smoke \
	  -Mdir $(BUILD)/link_smoke

.PHONY: test-link_smoke
test-link_smoke: $(BUILD)/link_smoke/Vtb_link_smoke
	$< +verilator+quiet
