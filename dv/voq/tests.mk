# VOQ unit tests: one testbench, one scenario per test

VOQ_TESTS := voq_cells voq_basic voq_return voq_need_cap voq_close_first voq_window \
  voq_credit_loss voq_session voq_tm_errors voq_reset voq_random \
  voq_adopt_backlog voq_table_rate voq_context_burst voq_adopt_inflight \
  voq_resend voq_hot_voq voq_refresh_share voq_charge_per_packet \
  voq_received_entry voq_decision_rate voq_entry_queue voq_need_quanta voq_power_up \
  voq_announce_once voq_adopt_retire voq_adopt_report
TESTS += $(VOQ_TESTS)

VOQ_SRCS := $(PKG_SRCS) $(LIB_SRCS) rtl/ingress/aln_voq_pkg.sv rtl/ingress/aln_voq_cells.sv \
  rtl/ingress/aln_voq_lanes.sv rtl/ingress/aln_voq_dirty.sv rtl/ingress/aln_voq_decide.sv \
  rtl/ingress/aln_voq_table.sv rtl/ingress/aln_voq_sched.sv rtl/ingress/aln_voq_issue.sv \
  rtl/ingress/aln_voq_slots.sv rtl/ingress/aln_voq_window.sv rtl/ingress/aln_voq_credit.sv \
  rtl/ingress/aln_voq_report.sv rtl/ingress/aln_voq_state.sv rtl/ingress/aln_voq_status.sv \
  rtl/ingress/aln_voq.sv

# The scenarios share one binary so that CI builds it once
$(BUILD)/voq_tb/Vtb_aln_voq: $(VOQ_SRCS) dv/voq/tb_aln_voq.sv
	mkdir -p $(BUILD)/voq_tb
	$(VERILATOR) $(VFLAGS_TB) $(VCFLAGS) --top-module tb_aln_voq -Mdir $(BUILD)/voq_tb \
	  $(VOQ_SRCS) dv/voq/tb_aln_voq.sv > $(BUILD)/voq_tb.build.log 2>&1 || \
	  { cat $(BUILD)/voq_tb.build.log; exit 1; }

# Every flop and RAM word of voq_power_up starts from a random value, as in
# silicon, drawn from VOQ_POWER_UP_SEED
VOQ_RANDOM_START := voq_power_up
VOQ_POWER_UP_SEED ?= 4250

define voq_test
.PHONY: test-$(1)
test-$(1): $(BUILD)/voq_tb/Vtb_aln_voq
	mkdir -p $(BUILD)/$(1)
	cd $(BUILD)/$(1) && $(BUILD)/voq_tb/Vtb_aln_voq +test=$(1) +verilator+quiet \
	  $(if $(filter $(1),$(VOQ_RANDOM_START)),+verilator+rand+reset+2 +verilator+seed+$(VOQ_POWER_UP_SEED))
endef

$(foreach name,$(VOQ_TESTS),$(eval $(call voq_test,$(name))))
