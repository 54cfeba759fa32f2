TESTS += csr_regs csr_regs_reduced csr_select_again csr_select_again_reduced

CSR_SRCS := $(PKG_SRCS) rtl/lib/aln_ram_1r1w.sv rtl/top/aln_csr_pkg.sv rtl/top/aln_csr_sweep.sv \
  rtl/top/aln_csr_lane.sv rtl/top/aln_csr_errors.sv rtl/top/aln_csr_registers.sv \
  rtl/top/aln_csr_status.sv rtl/top/aln_csr.sv

$(BUILD)/csr_regs/Valn_csr: $(CSR_SRCS) dv/csr/tb_csr.cpp sw/aln_regs.h
	mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) -Wno-fatal -j $(JOBS) $(VCFLAGS) \
	  -CFLAGS -I$(ROOT)/sw --top-module aln_csr -Mdir $(BUILD)/csr_regs \
	  $(CSR_SRCS) dv/csr/tb_csr.cpp > $(BUILD)/csr_regs.build.log 2>&1 || \
	  { cat $(BUILD)/csr_regs.build.log; exit 1; }

$(BUILD)/csr_regs_reduced/Valn_csr: $(CSR_SRCS) dv/csr/tb_csr.cpp sw/aln_regs.h
	mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) -Wno-fatal -j $(JOBS) $(VCFLAGS) \
	  +define+ALN_REDUCED -CFLAGS -DALN_REDUCED \
	  -CFLAGS -I$(ROOT)/sw --top-module aln_csr -Mdir $(BUILD)/csr_regs_reduced \
	  $(CSR_SRCS) dv/csr/tb_csr.cpp > $(BUILD)/csr_regs_reduced.build.log 2>&1 || \
	  { cat $(BUILD)/csr_regs_reduced.build.log; exit 1; }

test-csr_regs: $(BUILD)/csr_regs/Valn_csr
	python3 sw/gen_regs.py --check
	$(BUILD)/csr_regs/Valn_csr

test-csr_regs_reduced: $(BUILD)/csr_regs_reduced/Valn_csr
	python3 sw/gen_regs.py --check
	$(BUILD)/csr_regs_reduced/Valn_csr

# A second CNT_SELECT right behind the first, at every phase of the sweep
test-csr_select_again: $(BUILD)/csr_regs/Valn_csr
	$(BUILD)/csr_regs/Valn_csr --test select_again

test-csr_select_again_reduced: $(BUILD)/csr_regs_reduced/Valn_csr
	$(BUILD)/csr_regs_reduced/Valn_csr --test select_again
