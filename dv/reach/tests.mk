TESTS += reach_table

REACH_SRCS := $(PKG_SRCS) rtl/egress/aln_reach.sv

$(BUILD)/reach_table/Vtb_aln_reach: $(REACH_SRCS) dv/reach/tb_aln_reach.sv
	mkdir -p $(BUILD)/reach_table
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) --top-module tb_aln_reach -Mdir $(BUILD)/reach_table \
	  $(REACH_SRCS) dv/reach/tb_aln_reach.sv > $(BUILD)/reach_table/build.log 2>&1 || \
	  { cat $(BUILD)/reach_table/build.log; exit 1; }

test-reach_table: $(BUILD)/reach_table/Vtb_aln_reach
	$(BUILD)/reach_table/Vtb_aln_reach
