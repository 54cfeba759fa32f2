CSCHED_TESTS := csched_grant csched_quantum csched_pool csched_stamp csched_pack \
  csched_session csched_session_traffic csched_lost csched_returned csched_shaping \
  csched_open_burst csched_entry_rate csched_late_fresh csched_lost_announce \
  csched_pool_write csched_pool_reset csched_audit csched_refund csched_overflow csched_lane_rate \
  csched_lane_skew csched_tag_refunds csched_tag_charge csched_class_tag_charge \
  csched_audit_single csched_audit_repeat \
  csched_audit_late_tail csched_audit_session csched_audit_range csched_audit_reports \
  csched_audit_busy \
  csched_audit_idle_tail csched_audit_session_traffic csched_audit_invalid \
  csched_audit_sync_report csched_audit_cap csched_audit_answer_load csched_audit_late_answer \
  csched_audit_step_other_source csched_claim_tie csched_claim_class csched_claim_pool_write csched_claim_lost
TESTS += $(CSCHED_TESTS)

CSCHED_SRCS := $(PKG_SRCS) $(LIB_SRCS) rtl/egress/aln_csched_pkg.sv \
  rtl/egress/aln_csched_cells.sv rtl/egress/aln_csched_session.sv \
  rtl/egress/aln_csched_lane.sv rtl/egress/aln_csched_entry.sv rtl/egress/aln_csched_flow.sv \
  rtl/egress/aln_csched_wfq_min.sv rtl/egress/aln_csched_shaper.sv \
  rtl/egress/aln_csched_class.sv rtl/egress/aln_csched_wfq_tags.sv \
  rtl/egress/aln_csched_grant.sv rtl/egress/aln_csched_pool.sv rtl/egress/aln_csched_audit.sv \
  rtl/egress/aln_csched_pack.sv rtl/egress/aln_csched_report.sv rtl/egress/aln_csched.sv

# Loops over the 64 sources are left rolled, because unrolling them makes the
# C++ compile take minutes
CSCHED_VFLAGS := --unroll-count 8

# One testbench binary, each test picks its scenario with +test
$(BUILD)/csched_tb/Vtb_aln_csched: $(CSCHED_SRCS) dv/csched/tb_aln_csched.sv
	mkdir -p $(BUILD)/csched_tb
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) $(CSCHED_VFLAGS) --top-module tb_aln_csched -Mdir $(BUILD)/csched_tb \
	  $(CSCHED_SRCS) dv/csched/tb_aln_csched.sv > $(BUILD)/csched_tb/build.log 2>&1 || \
	  { cat $(BUILD)/csched_tb/build.log; exit 1; }

$(addprefix test-,$(CSCHED_TESTS)): test-%: $(BUILD)/csched_tb/Vtb_aln_csched
	$(BUILD)/csched_tb/Vtb_aln_csched +test=$*

# The seen counts of the reorder unit's part of the pool audit
SEEN_TESTS := csched_seen_counts csched_seen_generation csched_seen_alias csched_seen_short
TESTS += $(SEEN_TESTS)

SEEN_SRCS := $(PKG_SRCS) $(LIB_SRCS) rtl/egress/aln_rob_pkg.sv rtl/egress/aln_rob_seen.sv

$(BUILD)/seen_tb/Vtb_aln_rob_seen: $(SEEN_SRCS) dv/csched/tb_aln_rob_seen.sv
	mkdir -p $(BUILD)/seen_tb
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) --top-module tb_aln_rob_seen -Mdir $(BUILD)/seen_tb \
	  $(SEEN_SRCS) dv/csched/tb_aln_rob_seen.sv > $(BUILD)/seen_tb/build.log 2>&1 || \
	  { cat $(BUILD)/seen_tb/build.log; exit 1; }

$(addprefix test-,$(SEEN_TESTS)): test-%: $(BUILD)/seen_tb/Vtb_aln_rob_seen
	$(BUILD)/seen_tb/Vtb_aln_rob_seen +test=$*
