TESTS += rob_reorder rob_link_hold rob_small_cells

ROB_SRCS := $(PKG_SRCS) $(LIB_SRCS) rtl/egress/aln_rob_pkg.sv rtl/egress/aln_rob_queue.sv \
  rtl/egress/aln_rob_merge.sv rtl/egress/aln_rob_ready.sv rtl/egress/aln_rob_window.sv \
  rtl/egress/aln_rob_buffer.sv rtl/egress/aln_rob_release.sv rtl/egress/aln_rob_control.sv \
  rtl/egress/aln_rob_timeout.sv rtl/egress/aln_rob_seen.sv rtl/egress/aln_rob_hub.sv \
  rtl/egress/aln_rob.sv

# The wide datapaths make large C++, which builds four times faster unoptimized
# and still runs in under a minute.
ROB_CFLAGS := -CFLAGS -O0

$(BUILD)/rob_reorder/Vtb_aln_rob: $(ROB_SRCS) dv/rob/tb_aln_rob.sv
	mkdir -p $(BUILD)/rob_reorder
	$(VERILATOR) $(VFLAGS_TB) $(ROB_CFLAGS) --top-module tb_aln_rob -Mdir $(BUILD)/rob_reorder \
	  $(ROB_SRCS) dv/rob/tb_aln_rob.sv > $(BUILD)/rob_reorder/build.log 2>&1 || \
	  { cat $(BUILD)/rob_reorder/build.log; exit 1; }

.PHONY: test-rob_reorder
test-rob_reorder: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob

# Link heads while sources open sessions and control consumers stall
.PHONY: test-rob_link_hold
test-rob_link_hold: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob +link_hold

# 64-byte packets on every link at the full link rate
.PHONY: test-rob_small_cells
test-rob_small_cells: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob +small_cells

# The same test on the reduced build, run by hand rather than in every test pass
$(BUILD)/rob_reorder_reduced/Vtb_aln_rob: $(ROB_SRCS) dv/rob/tb_aln_rob.sv
	mkdir -p $(BUILD)/rob_reorder_reduced
	$(VERILATOR) $(VFLAGS_TB) $(ROB_CFLAGS) +define+ALN_REDUCED --top-module tb_aln_rob \
	  -Mdir $(BUILD)/rob_reorder_reduced $(ROB_SRCS) dv/rob/tb_aln_rob.sv \
	  > $(BUILD)/rob_reorder_reduced/build.log 2>&1 || \
	  { cat $(BUILD)/rob_reorder_reduced/build.log; exit 1; }

.PHONY: test-rob_reorder_reduced
test-rob_reorder_reduced: $(BUILD)/rob_reorder_reduced/Vtb_aln_rob
	$(BUILD)/rob_reorder_reduced/Vtb_aln_rob

# Sixteen contexts time out in one sweep pass with every drop slot taken
TESTS += rob_drop_burst

.PHONY: test-rob_drop_burst
test-rob_drop_burst: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob +drop_burst

# Exactly the buffer's cells arrive while reassembly holds off, the packets at
# E last
TESTS += rob_full_buffer

.PHONY: test-rob_full_buffer
test-rob_full_buffer: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob +full_buffer

# A timeout waits for a drop slot while its context's word changes 64 times
TESTS += rob_owner_wrap

.PHONY: test-rob_owner_wrap
test-rob_owner_wrap: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob +owner_wrap

# Data cells taken a cycle against heads offered, under bank blocks and with
# two or more links urgent
TESTS += rob_merge_rate

.PHONY: test-rob_merge_rate
test-rob_merge_rate: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob +merge_rate

# The merge alone against its stated head bounds, with many links holding two
# cells and busy banks
TESTS += rob_merge_bound

ROB_MERGE_SRCS := $(PKG_SRCS) $(LIB_SRCS) rtl/egress/aln_rob_pkg.sv rtl/egress/aln_rob_queue.sv \
  rtl/egress/aln_rob_merge.sv

$(BUILD)/rob_merge/Vtb_aln_rob_merge: $(ROB_MERGE_SRCS) dv/rob/tb_aln_rob_merge.sv
	mkdir -p $(BUILD)/rob_merge
	$(VERILATOR) $(VFLAGS_TB) $(ROB_CFLAGS) --top-module tb_aln_rob_merge -Mdir $(BUILD)/rob_merge \
	  $(ROB_MERGE_SRCS) dv/rob/tb_aln_rob_merge.sv > $(BUILD)/rob_merge/build.log 2>&1 || \
	  { cat $(BUILD)/rob_merge/build.log; exit 1; }

.PHONY: test-rob_merge_bound
test-rob_merge_bound: $(BUILD)/rob_merge/Vtb_aln_rob_merge
	$(BUILD)/rob_merge/Vtb_aln_rob_merge

# Held packets leave before the others, the longest wait first
TESTS += rob_held_order

.PHONY: test-rob_held_order
test-rob_held_order: $(BUILD)/rob_reorder/Vtb_aln_rob
	$(BUILD)/rob_reorder/Vtb_aln_rob +held_order
