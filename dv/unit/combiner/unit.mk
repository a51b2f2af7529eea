# COMBINER
COMB_RTL_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f dv/unit/combiner/deps.f \
  rtl/prefilter/rtl.f rtl/prefilter/chk.f rtl/combiner/rtl.f \
  rtl/combiner/chk.f
COMB_TB_FLISTS := $(COMB_RTL_FLISTS) dv/unit/combiner/tb.f
COMB_GEN := $(PYTHON) $(ROOT)/dv/unit/combiner/gen_combiner.py

# Each case is drawn and run through the model into its test folder.
comb-gen-%:
	@mkdir -p $(BUILD)/tests/combiner_$*
	@$(COMB_GEN) $(patsubst standin_%,%,$*) $(BUILD)/tests/combiner_$* > $(BUILD)/tests/combiner_$*/gen.log

COMB_ERRS := +verilator+error+limit+100
COMB_MODEL_ARGS := +free_pct=85 +ready_pct=70 +hold_max=1500 +write_gap_pct=3 +write_gap_max=12 \
  +offer_gap_max=20
COMB_FLOW_ARGS := +resets=16 +check_budget=1 +write_gap_pct=5 +write_gap_max=20 +offer_gap_max=30 \
  +shuffle=1 +free_pct=60 +ready_pct=50 +hold_max=2500 +free_anytime=1

$(eval $(call vl_test,combiner_two_wave,tb_combiner,$(COMB_TB_FLISTS),$(COMB_ERRS),comb-gen-two_wave))
$(eval $(call vl_test,combiner_model,tb_combiner,$(COMB_TB_FLISTS),$(COMB_MODEL_ARGS) $(COMB_ERRS),comb-gen-model))
# The invariants rest on the recursion's checker, which asserts the diagonal and gamma on every
# update, so the test is told whether the build has it and fails without it.
COMB_RLS_CHECKER := $(words $(shell grep -l pyr_comb_rls_chk $(ROOT)/rtl/combiner/chk.f 2> /dev/null))
$(eval $(call vl_test,combiner_invariants,tb_combiner,$(COMB_TB_FLISTS),+rls_checker=$(COMB_RLS_CHECKER) $(COMB_ERRS),comb-gen-invariants))
# The two-wave case at the lowest forgetting factor the register holds, against the model's
# values and SINR, with the recursion's invariants asserted.
$(eval $(call vl_test,combiner_lambda_low,tb_combiner,$(COMB_TB_FLISTS),+rls_checker=$(COMB_RLS_CHECKER) $(COMB_ERRS),comb-gen-lambda_low))
$(eval $(call vl_test,combiner_flow,tb_combiner,$(COMB_TB_FLISTS),$(COMB_FLOW_ARGS) $(COMB_ERRS),comb-gen-flow))
comb-gen-resets:
	@mkdir -p $(BUILD)/tests/combiner_resets
	@$(COMB_GEN) flow $(BUILD)/tests/combiner_resets > $(BUILD)/tests/combiner_resets/gen.log

# The flow case with every check but the stage budget, which combiner_flow and comb_stage hold.
# It keeps the resets in mid-burst under test apart from the budget.
$(eval $(call vl_test,combiner_resets,tb_combiner,$(COMB_TB_FLISTS),$(subst +check_budget=1,+check_budget=0,$(COMB_FLOW_ARGS)) $(COMB_ERRS),comb-gen-resets))

# The testbench on a stand-in that plays back the model's rounded results, outside make test.
# It checks the generator, the models and the scoreboard before and apart from the RTL.
COMB_STANDIN_FLISTS := rtl/common/common.f dv/unit/combiner/standin.f dv/unit/combiner/tb.f
COMB_STANDIN_ARGS_two_wave := $(COMB_ERRS)
COMB_STANDIN_ARGS_lambda_low := $(COMB_ERRS)
COMB_STANDIN_ARGS_model := $(COMB_MODEL_ARGS) $(COMB_ERRS)
COMB_STANDIN_ARGS_invariants := $(COMB_ERRS)
COMB_STANDIN_ARGS_flow := $(COMB_FLOW_ARGS) $(COMB_ERRS)

.PHONY: combiner-standin combiner-standin-%
combiner-standin-%: comb-gen-standin_%
	@$(ROOT)/dv/scripts/run_test.sh combiner_standin_$* tb_combiner "$(COMB_STANDIN_FLISTS)" \
	  "$(COMB_STANDIN_ARGS_$*) $(STANDIN_ARGS)"

combiner-standin:
	@$(MAKE) --no-print-directory -k combiner-standin-two_wave combiner-standin-model \
	  combiner-standin-invariants combiner-standin-flow combiner-standin-lambda_low
