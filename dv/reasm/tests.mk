TESTS += reasm_stream

REASM_SRCS := $(PKG_SRCS) rtl/egress/aln_reasm_pkg.sv rtl/egress/aln_reasm_control.sv \
  rtl/egress/aln_reasm_slice.sv rtl/egress/aln_reasm.sv

$(BUILD)/reasm_stream/Vtb_aln_reasm: $(REASM_SRCS) dv/reasm/tb_aln_reasm.sv
	mkdir -p $(BUILD)/reasm_stream
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) --top-module tb_aln_reasm -Mdir $(BUILD)/reasm_stream \
	  $(REASM_SRCS) dv/reasm/tb_aln_reasm.sv > $(BUILD)/reasm_stream/build.log 2>&1 || \
	  { cat $(BUILD)/reasm_stream/build.log; exit 1; }

.PHONY: test-reasm_stream
test-reasm_stream: $(BUILD)/reasm_stream/Vtb_aln_reasm
	$(BUILD)/reasm_stream/Vtb_aln_reasm
