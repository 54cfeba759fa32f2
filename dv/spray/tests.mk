TESTS += spray_basic spray_unsent spray_copy

SPRAY_SRCS := $(PKG_SRCS) rtl/lib/aln_fifo.sv rtl/lib/aln_ffs.sv rtl/lib/aln_rr_arb.sv \
  rtl/ingress/aln_spray_pkg.sv rtl/ingress/aln_spray_rank.sv rtl/ingress/aln_spray_pick.sv \
  rtl/ingress/aln_spray_choose.sv rtl/ingress/aln_spray_room.sv rtl/ingress/aln_spray_intake.sv \
  rtl/ingress/aln_spray_turn.sv rtl/ingress/aln_spray_control.sv rtl/ingress/aln_spray_slice.sv \
  rtl/ingress/aln_spray.sv

$(BUILD)/spray_basic/Vtb_aln_spray: $(SPRAY_SRCS) dv/spray/tb_aln_spray.sv
	mkdir -p $(BUILD)/spray_basic
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) --top-module tb_aln_spray -Mdir $(BUILD)/spray_basic \
	  $(SPRAY_SRCS) dv/spray/tb_aln_spray.sv > $(BUILD)/spray_basic.build.log 2>&1 || \
	  { cat $(BUILD)/spray_basic.build.log; exit 1; }

.PHONY: test-spray_basic test-spray_unsent test-spray_copy
test-spray_basic: $(BUILD)/spray_basic/Vtb_aln_spray
	$(BUILD)/spray_basic/Vtb_aln_spray

test-spray_unsent: $(BUILD)/spray_basic/Vtb_aln_spray
	$(BUILD)/spray_basic/Vtb_aln_spray +unsent

test-spray_copy: $(BUILD)/spray_basic/Vtb_aln_spray
	$(BUILD)/spray_basic/Vtb_aln_spray +copy
