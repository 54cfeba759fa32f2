TESTS += csr_regs

CSR_SRCS := $(PKG_SRCS) rtl/lib/aln_ram_1r1w.sv rtl/top/aln_csr_pkg.sv rtl/top/aln_csr_sweep.sv \
  rtl/top/aln_csr_lane.sv rtl/top/aln_csr_errors.sv rtl/top/aln_csr.sv

$(BUILD)/csr_regs/Valn_csr: $(CSR_SRCS) dv/csr/tb_csr.cpp sw/aln_regs.h
	mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) -Wno-fatal -j $(JOBS) $(VCFLAGS) \
	  -CFLAGS -I$(ROOT)/sw --top-module aln_csr -Mdir $(BUILD)/csr_regs \
	  $(CSR_SRCS) dv/csr/tb_csr.cpp > $(BUILD)/csr_regs.build.log 2>&1 || \
	  { cat $(BUILD)/csr_regs.build.log; exit 1; }

test-csr_regs: $(BUILD)/csr_regs/Valn_csr
	python3 sw/gen_regs.py --check
	$(BUILD)/csr_regs/Valn_csr
