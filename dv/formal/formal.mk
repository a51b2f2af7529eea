# FORMAL PROOFS
# Every task runs under a wall-clock limit and fails unless it ends in a pass, so an undecided
# proof, a time-out or a missing tool fails the target.
SBY            ?= sby
FORMAL_DIR     := $(ROOT)/dv/formal
FORMAL_WORK    := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_TASKS   := sched_window:prove dma_rings:prove sched_window:index sched_window:cover \
                  stream_out_order:prove stream_out_order:cover sched_dispatch:prove \
                  sched_dispatch:cover equalizer_banks:prove equalizer_banks:cover \
                  chan_join:prove chan_join:cover
export SBY FORMAL_TIMEOUT

.PHONY: formal formal-planted

# Tasks start longest first, two at a time.
formal:
	@rm -rf $(FORMAL_WORK)/results
	@$(MAKE) --no-print-directory -k -j2 $(addprefix formal-,$(subst :,-,$(FORMAL_TASKS))) || true
	@RESULTS_DIR=$(FORMAL_WORK)/results KNOWN_FAILURES=/dev/null SUMMARY_LABEL=formal \
	  $(ROOT)/dv/scripts/summary.sh $(subst :,-,$(FORMAL_TASKS))

formal-%:
	@$(FORMAL_DIR)/run_sby.sh $(firstword $(subst -, ,$*)) $(word 2,$(subst -, ,$*))

# Not part of the formal target: each proof again on a copy of the RTL with a deliberate bug.
formal-planted:
	@$(FORMAL_DIR)/planted.sh

# PROPERTIES IN SIMULATION
# The proofs' properties as concurrent assertions, bound into the existing scheduler and
# equalizer tests and run in the four-state simulator.
FORMAL_SCHED_FLISTS = $(SCHED_FLISTS) dv/formal/sched_chk.f

# These tests take the cases of the unit tests of the same name, which the generators
# write with the same arguments, and copy them instead of generating them again. The
# unit test may already be running beside them, so its own results are left out.
FORMAL_CASE_COPY = tar -C $(1) --exclude=run.log --exclude=run.time --exclude=times --exclude=outcome \
  --exclude=coverage.dat --exclude=build.log -cf - . | tar -C $(2) -xf -

FORMAL_REGIONS := frame aligned reset backlog

$(FORMAL_REGIONS:%=formal-gen-%): formal-gen-%: scheduler-gen-%
	@rm -rf $(BUILD)/tests/regions_$*_4state
	@mkdir -p $(BUILD)/tests/regions_$*_4state
	@$(call FORMAL_CASE_COPY,$(BUILD)/tests/scheduler_$*,$(BUILD)/tests/regions_$*_4state)

$(eval $(call fourstate_test,regions_frame_4state,tb_scheduler,$(FORMAL_SCHED_FLISTS),+load_prob=90,formal-gen-frame,))
$(eval $(call fourstate_test,regions_aligned_4state,tb_scheduler,$(FORMAL_SCHED_FLISTS),+load_prob=95 +est_prob=90 +sync_prob=90 +ready_prob=90 +pair_releases +expect_dual_release,formal-gen-aligned,))
$(eval $(call fourstate_test,regions_reset_4state,tb_scheduler,$(FORMAL_SCHED_FLISTS),+load_prob=90,formal-gen-reset,))
$(eval $(call fourstate_test,regions_backlog_4state,tb_scheduler,$(FORMAL_SCHED_FLISTS),+load_prob=95 +est_prob=90 +sync_prob=90 +ready_prob=90,formal-gen-backlog,))

FORMAL_EQ_FLISTS = $(EQ_FLISTS) dv/formal/eq_chk.f

formal-gen-eqbanks: equalizer-gen-flow
	@rm -rf $(BUILD)/tests/eqbanks_flow_4state
	@mkdir -p $(BUILD)/tests/eqbanks_flow_4state
	@$(call FORMAL_CASE_COPY,$(BUILD)/tests/equalizer_flow,$(BUILD)/tests/eqbanks_flow_4state)

$(eval $(call fourstate_test,eqbanks_flow_4state,tb_equalizer,$(FORMAL_EQ_FLISTS),,formal-gen-eqbanks,))
