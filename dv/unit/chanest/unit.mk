CHANEST_RTL_FLISTS  = rtl/common/common.f rtl/chanest/deps.f rtl/chanest/rtl.f
CHANEST_TEST_FLISTS = rtl/common/common.f rtl/common/sim.f rtl/common/chk.f \
  rtl/chanest/deps.f rtl/chanest/rtl.f rtl/chanest/chk.f dv/unit/chanest/tb.f

LINT_UNITS += chanest:pyr_chanest:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/chanest/deps.f,rtl/chanest/rtl.f,rtl/chanest/chk.f

# Each case is generated into its test folder by the estimator's model.
chanest-gen-%:
	@mkdir -p $(BUILD)/tests/chanest_$*
	@cd $(ROOT)/dv/unit/chanest && $(PYTHON) gen_chanest.py $* $(BUILD)/tests/chanest_$* \
	  > $(BUILD)/tests/chanest_$*/gen.log

$(eval $(call vl_test,chanest_mon4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=3 +mem_ready_pct=70 +out_ready_pct=60 +release_gap_max=40,chanest-gen-mon4))
$(eval $(call vl_test,chanest_mon1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=6 +mem_ready_pct=50 +out_ready_pct=40 +release_gap_max=40,chanest-gen-mon1))
$(eval $(call vl_test,chanest_release1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=2 +mem_ready_pct=90 +out_ready_pct=70 +release_gap_max=3,chanest-gen-release1))
$(eval $(call vl_test,chanest_freq4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=3 +mem_ready_pct=100 +out_ready_pct=100 +job_gap_max=0,chanest-gen-freq4))
$(eval $(call vl_test,chanest_freq1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=3 +mem_ready_pct=100 +out_ready_pct=100 +job_gap_max=0,chanest-gen-freq1))
$(eval $(call vl_test,chanest_reset4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=4 +mem_ready_pct=60 +out_ready_pct=30 +resets=12 +release_gap_max=20,chanest-gen-reset4))
$(eval $(call vl_test,chanest_reset1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=2 +mem_ready_pct=80 +out_ready_pct=30 +resets=12,chanest-gen-reset1))
$(eval $(call vl_test,chanest_cir1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=3 +mem_ready_pct=80 +out_ready_pct=80,chanest-gen-cir1))
$(eval $(call vl_test,chanest_range4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=3 +mem_ready_pct=70 +out_ready_pct=60 +release_gap_max=40,chanest-gen-range4))
$(eval $(call vl_test,chanest_range1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=6 +mem_ready_pct=50 +out_ready_pct=40 +release_gap_max=40,chanest-gen-range1))
$(eval $(call vl_test,chanest_budget4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=8 +mem_ready_pct=25 +out_ready_pct=100 +job_gap_max=0,chanest-gen-budget4))
$(eval $(call fourstate_test,chanest_reset4_4state,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=4 +mem_ready_pct=60 +out_ready_pct=30 +resets=12,chanest-gen-reset4_4state,))

# PLACEMENT SEARCH
$(eval $(call vl_test,chanest_search4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=3 +mem_ready_pct=70 +out_ready_pct=60 +release_gap_max=40,chanest-gen-search4))
$(eval $(call vl_test,chanest_search1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=6 +mem_ready_pct=50 +out_ready_pct=40 +release_gap_max=40,chanest-gen-search1))
$(eval $(call vl_test,chanest_searchreset4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=4 +mem_ready_pct=60 +out_ready_pct=30 +resets=16 +reset_search +release_gap_max=20,chanest-gen-searchreset4))
$(eval $(call vl_test,chanest_searchreset1,tb_chanest_mon1,$(CHANEST_TEST_FLISTS),+mem_latency=2 +mem_ready_pct=80 +out_ready_pct=30 +resets=16 +reset_search,chanest-gen-searchreset1))
$(eval $(call vl_test,chanest_searchbudget4,tb_chanest_mon4,$(CHANEST_TEST_FLISTS),+mem_latency=8 +mem_ready_pct=25 +out_ready_pct=100 +job_gap_max=0,chanest-gen-searchbudget4))
