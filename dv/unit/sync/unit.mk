# SYNC AND DETECTION
SYNC_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/sync/rtl.f \
  rtl/sync/chk.f dv/unit/sync/tb.f
SYNC_GEN := cd $(ROOT)/dv/unit/sync && $(PYTHON) sync_gen.py
SYNC_RATE_COUNT ?= 20000

LINT_UNITS += sync:pyr_sync:rtl/common/common.f,rtl/common/sim.f,rtl/sync/rtl.f,rtl/sync/chk.f
LINT_UNITS += sync_derotator:pyr_derotator:rtl/common/common.f,rtl/sync/rtl.f,rtl/sync/chk.f

# sync-gen-NAME: MODE ANTENNAS COUNT [extra generator options]
define sync_case
.PHONY: sync-gen-$(1)
sync-gen-$(1):
	@mkdir -p $(BUILD)/tests/sync_$(1)
	@$(SYNC_GEN) $(2) $(BUILD)/tests/sync_$(1) --antennas $(3) --count $(4) $(5) > $(BUILD)/tests/sync_$(1)/gen.log
endef

SYNC_MULTI := --profiles two_path,urban6,weak_lead,late5,edges

$(eval $(call sync_case,exact_a4,exact,4,300))
$(eval $(call sync_case,exact_a1,exact,1,300))
$(eval $(call sync_case,rate_single_a4,rate,4,1000,--empty 4000))
$(eval $(call sync_case,rate_single_a1,rate,1,1000,--empty 4000))
$(eval $(call sync_case,rate_multi_a4,rate,4,1500,$(SYNC_MULTI)))
$(eval $(call sync_case,rate_multi_a1,rate,1,1500,$(SYNC_MULTI)))
$(eval $(call sync_case,corner_a4,corner,4,400))
$(eval $(call sync_case,corner_a1,corner,1,400))
$(eval $(call sync_case,cochannel_a4,cochannel,4,1600))
$(eval $(call sync_case,cochannel_a1,cochannel,1,1600))
$(eval $(call sync_case,ratio_zero_a4,corner,4,200,--ambiguity-ratio 0))
$(eval $(call sync_case,ratio_full_a1,corner,1,200,--ambiguity-ratio 255))
$(eval $(call sync_case,target_a4,target,4,6000))
$(eval $(call sync_case,target_a1,target,1,6000))
$(eval $(call sync_case,cochannel_target_a4,cochannel_target,4,3000,--pairs 800))
$(eval $(call sync_case,cochannel_target_a1,cochannel_target,1,3000,--pairs 800))
$(eval $(call sync_case,late5_a4,late5,4,2400))
$(eval $(call sync_case,late5_a1,late5,1,2400))
$(eval $(call sync_case,urban6_a4,urban6,4,300))
$(eval $(call sync_case,urban6_a1,urban6,1,300))
$(eval $(call sync_case,reset_a4,reset,4,150))
$(eval $(call sync_case,reset_a1,reset,1,150))
$(eval $(call sync_case,cycles_a4,flow,4,60))
$(eval $(call sync_case,reset_a4_4state,reset,4,40))
$(eval $(call sync_case,long_single_a4,rate,4,$(SYNC_RATE_COUNT),--empty $(SYNC_RATE_COUNT)))
$(eval $(call sync_case,long_single_a1,rate,1,$(SYNC_RATE_COUNT),--empty $(SYNC_RATE_COUNT)))
$(eval $(call sync_case,long_multi_a4,rate,4,$(SYNC_RATE_COUNT),$(SYNC_MULTI)))
$(eval $(call sync_case,long_multi_a1,rate,1,$(SYNC_RATE_COUNT),$(SYNC_MULTI)))

SYNC_A1 := $(SYNC_FLISTS) dv/unit/sync/tb_ant1.f

# Rate runs measure the decisions after the channel estimator's presence decision, so
# the estimator sits behind the unit in the same testbench.
SYNC_EST    := $(SYNC_FLISTS) dv/unit/sync/tb_est.f
SYNC_EST_A1 := $(SYNC_EST) dv/unit/sync/tb_ant1.f
DEROT_FLISTS := rtl/common/common.f dv/unit/sync/tb_derot.f

.PHONY: sync-gen-derot
sync-gen-derot:
	@mkdir -p $(BUILD)/tests/sync_derot
	@cd $(ROOT)/dv/unit/sync && $(PYTHON) derot_gen.py $(BUILD)/tests/sync_derot > $(BUILD)/tests/sync_derot/gen.log

$(eval $(call vl_test,sync_derot,tb_derotator,$(DEROT_FLISTS),,sync-gen-derot))

$(eval $(call vl_test,sync_exact_a4,tb_sync,$(SYNC_FLISTS),+bmem_ready_pct=60 +out_ready_pct=50,sync-gen-exact_a4))
$(eval $(call vl_test,sync_exact_a1,tb_sync,$(SYNC_A1),+bmem_ready_pct=60 +out_ready_pct=50 +bmem_latency=5,sync-gen-exact_a1))
SYNC_RATE_ARGS := +bmem_ready_pct=90 +out_ready_pct=100 +job_gap_max=0

$(eval $(call vl_test,sync_rate_single_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-rate_single_a4))
$(eval $(call vl_test,sync_rate_single_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-rate_single_a1))
$(eval $(call vl_test,sync_rate_multi_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-rate_multi_a4))
$(eval $(call vl_test,sync_rate_multi_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-rate_multi_a1))
$(eval $(call vl_test,sync_corner_a4,tb_sync,$(SYNC_FLISTS),+bmem_ready_pct=80 +out_ready_pct=80,sync-gen-corner_a4))
$(eval $(call vl_test,sync_corner_a1,tb_sync,$(SYNC_A1),+bmem_ready_pct=80 +out_ready_pct=80,sync-gen-corner_a1))
$(eval $(call vl_test,sync_cochannel_a4,tb_sync,$(SYNC_EST),+bmem_ready_pct=80 +out_ready_pct=80,sync-gen-cochannel_a4))
$(eval $(call vl_test,sync_cochannel_a1,tb_sync,$(SYNC_EST_A1),+bmem_ready_pct=80 +out_ready_pct=80,sync-gen-cochannel_a1))
$(eval $(call vl_test,sync_ratio_zero_a4,tb_sync,$(SYNC_FLISTS),+bmem_ready_pct=80 +out_ready_pct=80,sync-gen-ratio_zero_a4))
$(eval $(call vl_test,sync_ratio_full_a1,tb_sync,$(SYNC_A1),+bmem_ready_pct=80 +out_ready_pct=80,sync-gen-ratio_full_a1))
$(eval $(call vl_test,sync_target_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-target_a4))
$(eval $(call vl_test,sync_target_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-target_a1))
$(eval $(call vl_test,sync_cochannel_target_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-cochannel_target_a4))
$(eval $(call vl_test,sync_cochannel_target_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-cochannel_target_a1))
$(eval $(call vl_test,sync_late5_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-late5_a4))
$(eval $(call vl_test,sync_late5_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-late5_a1))
$(eval $(call vl_test,sync_urban6_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-urban6_a4))
$(eval $(call vl_test,sync_urban6_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-urban6_a1))
$(eval $(call vl_test,sync_reset_a4,tb_sync,$(SYNC_FLISTS),+bmem_ready_pct=50 +out_ready_pct=40,sync-gen-reset_a4))
$(eval $(call vl_test,sync_reset_a1,tb_sync,$(SYNC_A1),+bmem_ready_pct=50 +out_ready_pct=40 +bmem_latency=2,sync-gen-reset_a1))
$(eval $(call vl_test,sync_cycles_a4,tb_sync,$(SYNC_FLISTS),+bmem_ready_pct=25 +out_ready_pct=100 +job_gap_max=0 +bmem_latency=8,sync-gen-cycles_a4))

# Four-state run from a random start state of the unit, with clears and resets in mid-job
$(eval $(call fourstate_test,sync_reset_a4_4state,tb_sync,$(SYNC_FLISTS),+bmem_ready_pct=50 +out_ready_pct=40,sync-gen-reset_a4_4state,pyr_sync))

# LONG RATE RUNS
# Outside CI: SYNC_RATE_COUNT bursts per run through sync and the channel estimator, each run
# printing its rates per profile.
SYNC_LONG := long_single_a4 long_single_a1 long_multi_a4 long_multi_a1

$(eval $(call vl_test,sync_long_single_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-long_single_a4))
$(eval $(call vl_test,sync_long_single_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-long_single_a1))
$(eval $(call vl_test,sync_long_multi_a4,tb_sync,$(SYNC_EST),$(SYNC_RATE_ARGS),sync-gen-long_multi_a4))
$(eval $(call vl_test,sync_long_multi_a1,tb_sync,$(SYNC_EST_A1),$(SYNC_RATE_ARGS),sync-gen-long_multi_a1))
TEST_TARGETS := $(filter-out $(SYNC_LONG:%=test-sync_%),$(TEST_TARGETS))

.PHONY: sync-rates
# 20,000 bursts take longer than the default limit of one test. The target fails if
# any run fails.
SYNC_RATES_TIMEOUT ?= 3600
$(SYNC_LONG:%=test-sync_%): TEST_TIMEOUT = $(SYNC_RATES_TIMEOUT)
sync-rates:
	@status=0; $(MAKE) --no-print-directory -k $(SYNC_LONG:%=test-sync_%) || status=1; \
	  for t in $(SYNC_LONG); do echo "== sync_$$t"; \
	    grep -h '^rate\|^cycles\|^found\|^TEST' $(BUILD)/tests/sync_$$t/run.log || status=1; done; \
	  exit $$status

# MODEL STUDY
# Timing and presence estimators from the LS taps, on the model only.
SYNC_STUDY_COUNT ?= 6000
.PHONY: sync-timing-study
sync-timing-study:
	@cd $(ROOT)/dv/unit/sync && $(PYTHON) timing_study.py --antennas 1,4 --count $(SYNC_STUDY_COUNT) \
	  --empty $(SYNC_STUDY_COUNT) --pulse-count 1500
	@cd $(ROOT)/dv/unit/sync && for p in urban6 cochannel; do \
	  $(PYTHON) timing_study.py --antennas 1,4 --count 1000 --empty 0 --profile $$p --seed 13; done

# Ambiguity rules on the detection target and the co-channel pairs, on the model only.
SYNC_AMBIGUITY_COUNT ?= 4000
SYNC_AMBIGUITY_ARGS ?=
.PHONY: sync-ambiguity-study
sync-ambiguity-study:
	@cd $(ROOT)/dv/unit/sync && $(PYTHON) ambiguity_study.py --antennas 4,1 --count $(SYNC_AMBIGUITY_COUNT) \
	  $(SYNC_AMBIGUITY_ARGS)

# LS placement rules on the bit-exact model through the receiver model: bit errors at Es/N0
# 30 dB on late5 and the other profiles, and the target's figures at Eb/N0 3 dB
SYNC_LATE5_ARGS ?= --antennas 1,4 --count 200
.PHONY: sync-late5-study
sync-late5-study:
	@cd $(ROOT)/dv/unit/sync && $(PYTHON) placement_study.py $(SYNC_LATE5_ARGS)
