# SCHEDULER AND BURST MEMORY
SCHED_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/scheduler/rtl.f \
  rtl/scheduler/chk.f dv/unit/scheduler/tb.f

LINT_UNITS += scheduler:pyr_scheduler:rtl/common/common.f,rtl/common/sim.f,rtl/scheduler/rtl.f,rtl/scheduler/chk.f

scheduler-gen-%:
	@mkdir -p $(BUILD)/tests/scheduler_$*
	@cd $(ROOT)/dv/unit/scheduler && PYTHONDONTWRITEBYTECODE=1 $(PYTHON) gen_sched.py $* $(BUILD)/tests/scheduler_$* \
	  > $(BUILD)/tests/scheduler_$*/gen.log

$(eval $(call vl_test,scheduler_frame,tb_scheduler,$(SCHED_FLISTS),+load_prob=90,scheduler-gen-frame))
$(eval $(call vl_test,scheduler_aligned,tb_scheduler,$(SCHED_FLISTS),+load_prob=95 +est_prob=90 +sync_prob=90 +ready_prob=90 +pair_releases +expect_dual_release,scheduler-gen-aligned))
$(eval $(call vl_test,scheduler_backlog,tb_scheduler,$(SCHED_FLISTS),+load_prob=95 +est_prob=90 +sync_prob=90 +ready_prob=90,scheduler-gen-backlog))
$(eval $(call vl_test,scheduler_commit,tb_scheduler,$(SCHED_FLISTS),+load_prob=90,scheduler-gen-commit))
$(eval $(call vl_test,scheduler_agc,tb_scheduler,$(SCHED_FLISTS),+load_prob=80,scheduler-gen-agc))
$(eval $(call vl_test,scheduler_mon1,tb_scheduler_mon1,$(SCHED_FLISTS),+load_prob=70 +est_prob=60 +sync_prob=60 +ready_prob=50,scheduler-gen-mon1))
$(eval $(call vl_test,scheduler_reset,tb_scheduler,$(SCHED_FLISTS),+load_prob=90,scheduler-gen-reset))
$(eval $(call vl_test,scheduler_release_fault,tb_scheduler,$(SCHED_FLISTS),+load_prob=90 +sched_chk_expect_faults +expect_release_faults=3 +expect_read_faults=1,scheduler-gen-release_fault))
$(eval $(call vl_test,scheduler_moves,tb_scheduler,$(SCHED_FLISTS),+load_prob=90,scheduler-gen-moves))
$(eval $(call vl_test,scheduler_disable,tb_scheduler,$(SCHED_FLISTS),+load_prob=90,scheduler-gen-disable))
$(eval $(call vl_test,scheduler_geometry,tb_scheduler,$(SCHED_FLISTS),+load_prob=90,scheduler-gen-geometry))
$(eval $(call vl_test,scheduler_stall,tb_scheduler,$(SCHED_FLISTS),+load_prob=90,scheduler-gen-stall))

# Reorder buffer and scheduler back to back, for the bin of each captured window
SCHED_FRONT_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/scheduler/rtl.f \
  rtl/scheduler/chk.f dv/unit/scheduler/front.f

scheduler-front-gen-%:
	@mkdir -p $(BUILD)/tests/scheduler_front_$*
	@cd $(ROOT)/dv/unit/scheduler && PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(ROOT)/dv/model \
	  $(PYTHON) gen_front.py $* $(BUILD)/tests/scheduler_front_$* > $(BUILD)/tests/scheduler_front_$*/gen.log

$(eval $(call vl_test,scheduler_front_disable,tb_sched_front,$(SCHED_FRONT_FLISTS),+verilator+error+limit+100,scheduler-front-gen-disable))

# Channelizer, carrier and timing recovery and scheduler in a chain at the full input
# rate with gaps, for the timestamps
SCHED_CHAIN_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/channelizer/rtl.f \
  rtl/channelizer/chk.f rtl/nco/rtl.f rtl/nco/chk.f rtl/resampler/rtl.f rtl/resampler/chk.f \
  rtl/scheduler/rtl.f rtl/scheduler/chk.f dv/unit/scheduler/chain.f

$(eval $(call vl_test,scheduler_chain,tb_sched_chain,$(SCHED_CHAIN_FLISTS),,))
$(eval $(call vl_test,scheduler_chain4,tb_sched_chain_mon4,$(SCHED_CHAIN_FLISTS),,))
