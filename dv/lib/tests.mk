# Library module tests

LIB_SV_TESTS := lib_ram lib_secded lib_fifo lib_rr_arb lib_ffs lib_rst_sync
LIB_CPP_TESTS := lib_crc32 lib_crc16
TESTS += $(LIB_SV_TESTS) $(LIB_CPP_TESTS)

LIB_TB_lib_ram := tb_aln_ram_1r1w
LIB_TB_lib_secded := tb_aln_secded
LIB_TB_lib_fifo := tb_aln_fifo
LIB_TB_lib_rr_arb := tb_aln_rr_arb
LIB_TB_lib_ffs := tb_aln_ffs
LIB_TB_lib_rst_sync := tb_aln_rst_sync

# SystemVerilog testbenches, one binary each
define lib_sv_test
$(BUILD)/$(1)/V$(LIB_TB_$(1)): $(LIB_SRCS) dv/lib/$(LIB_TB_$(1)).sv
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) $(LIB_SRCS) dv/lib/$(LIB_TB_$(1)).sv \
	  --top-module $(LIB_TB_$(1)) -Mdir $(BUILD)/$(1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/V$(LIB_TB_$(1))
	$$< +verilator+quiet
endef

$(foreach name,$(LIB_SV_TESTS),$(eval $(call lib_sv_test,$(name))))

# CRC tests with C++ mains (zlib gives the CRC-32 reference)
$(BUILD)/lib_crc32/Valn_crc32_128: rtl/lib/aln_crc32_128.sv dv/lib/tb_aln_crc32_128.cpp
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j $(JOBS) $(VCFLAGS) -LDFLAGS -lz \
	  $^ --top-module aln_crc32_128 -Mdir $(BUILD)/lib_crc32

$(BUILD)/lib_crc16/Vtb_aln_crc16: rtl/lib/aln_crc16.sv dv/lib/tb_aln_crc16.sv dv/lib/tb_aln_crc16.cpp
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j $(JOBS) $(VCFLAGS) \
	  $^ --top-module tb_aln_crc16 -Mdir $(BUILD)/lib_crc16

.PHONY: test-lib_crc32 test-lib_crc16
test-lib_crc32: $(BUILD)/lib_crc32/Valn_crc32_128
	$<

test-lib_crc16: $(BUILD)/lib_crc16/Vtb_aln_crc16
	$<
