TESTS += seg_basic

SEG_SRCS := $(PKG_SRCS) rtl/lib/aln_fifo.sv rtl/lib/aln_ffs.sv rtl/lib/aln_ram_1r1w.sv \
  rtl/ingress/aln_seg_control.sv rtl/ingress/aln_seg_slice.sv rtl/ingress/aln_seg.sv

$(BUILD)/seg_basic/Vtb_aln_seg: $(SEG_SRCS) dv/seg/tb_aln_seg.sv
	mkdir -p $(BUILD)/seg_basic
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) --top-module tb_aln_seg -Mdir $(BUILD)/seg_basic \
	  $(SEG_SRCS) dv/seg/tb_aln_seg.sv > $(BUILD)/seg_basic.build.log 2>&1 || \
	  { cat $(BUILD)/seg_basic.build.log; exit 1; }

.PHONY: test-seg_basic
test-seg_basic: $(BUILD)/seg_basic/Vtb_aln_seg
	$(BUILD)/seg_basic/Vtb_aln_seg
