CSCHED_WFQ_TESTS := csched_wfq_weights_255 csched_wfq_weights_1to4 csched_wfq_strict \
  csched_wfq_class_shares csched_wfq_class_backlog csched_wfq_weight_change csched_wfq_starve \
  csched_wfq_refund csched_wfq_refund_shares csched_wfq_queue_full csched_wfq_wrap \
  csched_wfq_ports csched_wfq_random csched_wfq_pick_hold csched_wfq_mark_window \
  csched_wfq_claim_tie csched_wfq_claim_class csched_wfq_claim_random
TESTS += $(CSCHED_WFQ_TESTS)

CSCHED_WFQ_SRCS := $(PKG_SRCS) $(LIB_SRCS) rtl/egress/aln_csched_pkg.sv \
  rtl/egress/aln_csched_wfq_min.sv rtl/egress/aln_csched_shaper.sv \
  rtl/egress/aln_csched_class.sv rtl/egress/aln_csched_wfq_tags.sv \
  rtl/egress/aln_csched_grant.sv

# One testbench binary, each test picks its scenario with +test
$(BUILD)/csched_wfq_tb/Vtb_aln_csched_grant: $(CSCHED_WFQ_SRCS) dv/csched_wfq/tb_aln_csched_grant.sv
	mkdir -p $(BUILD)/csched_wfq_tb
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) --top-module tb_aln_csched_grant -Mdir $(BUILD)/csched_wfq_tb \
	  $(CSCHED_WFQ_SRCS) dv/csched_wfq/tb_aln_csched_grant.sv > $(BUILD)/csched_wfq_tb/build.log 2>&1 || \
	  { cat $(BUILD)/csched_wfq_tb/build.log; exit 1; }

$(addprefix test-,$(CSCHED_WFQ_TESTS)): test-%: $(BUILD)/csched_wfq_tb/Vtb_aln_csched_grant
	$(BUILD)/csched_wfq_tb/Vtb_aln_csched_grant +test=$*
