# The reference model's self-test registers here, beside the studies that run the model.

# BACK-END BIT ERROR RATE
# make ber runs the combiner, prefilter, equalizer and demapper on loaded bursts at every point
# below and prints the BER of the chain and of the model. It is a measurement and stays out of
# make test. A point is scene:modulation:Eb/N0:bursts:seed, at most 250 bursts (the loader BFM
# holds 256 jobs), and points of equal Eb/N0 are pooled.
BER_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f dv/unit/combiner/deps.f \
  rtl/prefilter/rtl.f rtl/prefilter/chk.f rtl/combiner/rtl.f rtl/combiner/chk.f \
  rtl/equalizer/rtl.f rtl/equalizer/chk.f rtl/demapper/rtl.f rtl/demapper/chk.f dv/ber/tb.f
BER_GEN   = $(PYTHON) $(ROOT)/dv/ber/gen_ber.py
BER_JOBS  ?= 4

# MEASURED POINTS
BER_GMSK := \
  multipath:gmsk:2.0:150:8201 multipath:gmsk:3.5:250:8202 \
  multipath:gmsk:5.0:250:8203 multipath:gmsk:5.0:250:8204 \
  multipath:gmsk:6.5:250:8205 multipath:gmsk:6.5:250:8206 multipath:gmsk:6.5:250:8207
BER_8PSK := \
  multipath:8psk:7.0:100:8301 multipath:8psk:8.5:150:8302 multipath:8psk:10.0:250:8303 \
  multipath:8psk:11.5:250:8304
BER_FLAT := \
  flat:8psk:3.0:60:8401 flat:8psk:4.0:100:8402 flat:8psk:5.0:150:8403 flat:8psk:6.0:250:8404
BER_OFFSET := offset:gmsk:6.5:40:8501 offset:8psk:11.5:30:8502
BER_POINTS ?= $(BER_GMSK) $(BER_8PSK) $(BER_FLAT) $(BER_OFFSET)

# LOSS BUDGET
# Flat-channel 8PSK at 1e-2 over 8PSK AWGN theory with the 6.02 dB array gain, from the loss ladder
# in the specification. The model is held to its decisions and the block to the model's soft signs
# plus the requirement's 0.3 dB.
BER_BUDGET_MODEL_DB := 3.53
BER_BUDGET_BLOCK_DB := 3.83
LADDER_JOBS ?= 2

ber_name  = ber_$(subst :,_,$(1))
ber_field = $(word $(2),$(subst _, ,$(1)))
BER_NAMES := $(foreach p,$(BER_POINTS),$(call ber_name,$(p)))

.PHONY: ber ber-ladder ber-interferer ber-interferer-drift ber-mon4-tap $(BER_NAMES:%=ber-run-%)

$(BER_NAMES:%=ber-run-%): ber-run-%:
	@mkdir -p $(BUILD)/tests/$*
	@$(BER_GEN) case $(BUILD)/tests/$* $(call ber_field,$*,2) $(call ber_field,$*,3) \
	  $(call ber_field,$*,4) $(call ber_field,$*,5) $(call ber_field,$*,6) > $(BUILD)/tests/$*/gen.log
	@$(ROOT)/dv/scripts/run_test.sh $* tb_ber "$(BER_FLISTS)" ""

ber:
	@mkdir -p $(BUILD)/ber
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(BER_JOBS) $(BER_NAMES:%=ber-run-%) || true; \
	$(BER_GEN) score $(BUILD)/ber/summary.txt $(BER_NAMES:%=$(BUILD)/tests/%); status=$$?; \
	$(PYTHON) $(ROOT)/dv/ber/budget.py $(BUILD)/ber/summary.txt $(BER_BUDGET_MODEL_DB) $(BER_BUDGET_BLOCK_DB) \
	  $(BER_NAMES:%=$(BUILD)/tests/%) || status=1; \
	echo "ber: $$(( $$(date +%s) - start )) s"; exit $$status

# The model's loss ladder on the flat channel, step by step from the matched-filter bound.
ber-ladder:
	@mkdir -p $(BUILD)/ber
	@$(PYTHON) $(ROOT)/dv/ber/ladder.py --jobs $(LADDER_JOBS) --out $(BUILD)/ber/ladder.txt

# Two-wave bursts like the MON4 interferer test, every stage written and compared with the model.
ber-interferer:
	@mkdir -p $(BUILD)/tests/ber_interferer
	@$(BER_GEN) case $(BUILD)/tests/ber_interferer interferer 8psk 9.0 40 1402 dump \
	  > $(BUILD)/tests/ber_interferer/gen.log
	@$(ROOT)/dv/scripts/run_test.sh ber_interferer tb_ber "$(BER_FLISTS)" "+dump=1"
	@$(BER_GEN) stages $(BUILD)/tests/ber_interferer | tee $(BUILD)/tests/ber_interferer/stages.log

# The same bursts with a carrier offset left over, as a frequency loop steered by biased estimates leaves it.
BER_DRIFT_HZ ?= 150
ber-interferer-drift:
	@mkdir -p $(BUILD)/tests/ber_interferer_drift
	@$(BER_GEN) case $(BUILD)/tests/ber_interferer_drift interferer 8psk 9.0 40 1402 dump offset=$(BER_DRIFT_HZ) \
	  > $(BUILD)/tests/ber_interferer_drift/gen.log
	@$(ROOT)/dv/scripts/run_test.sh ber_interferer_drift tb_ber "$(BER_FLISTS)" "+dump=1"
	@$(BER_GEN) stages $(BUILD)/tests/ber_interferer_drift | tee $(BUILD)/tests/ber_interferer_drift/stages.log

# The MON4 interferer test with a tap on the back-end chain inside the core. It writes the loaded
# bursts and every stage's output to tap.txt, which gen_ber.py compares with the model.
ber-mon4-tap:
	@mkdir -p $(BUILD)/tests/ber_mon4_tap
	@cd $(ROOT)/dv/top && PYTHONPATH=$(ROOT)/dv/model $(PYTHON) gen_mon4.py interferer \
	  $(BUILD)/tests/ber_mon4_tap > $(BUILD)/tests/ber_mon4_tap/gen.log
	@$(ROOT)/dv/scripts/run_test.sh ber_mon4_tap tb_mon4 "$(MON4_FLISTS) dv/ber/tap.f" "+verilator+error+limit+1000"
	@$(BER_GEN) tap $(BUILD)/tests/ber_mon4_tap | tee $(BUILD)/tests/ber_mon4_tap/tap.log

# MON4 TOP-LEVEL BER
# make ber-top runs the MON4 top level on the multipath profiles, every carrier at +1 kHz or -1 kHz
# from its bin with SET_NCO 0, and scores the records' soft signs against the double-precision model
# on the same bursts. A run is seed:frames:carriers. Records of a carrier's first 96 slots, while its
# frequency loop pulls in and settles, are counted apart.
BER_TOP_GEN     = cd $(ROOT)/dv/top && PYTHONPATH=$(ROOT)/dv/model $(PYTHON) gen_ber_top.py
BER_TOP_EBN0    := 5.0 12.5
BER_TOP_RUNS    ?= 9101:16:32 9102:16:32
BER_TOP_TIMEOUT ?= 25000
BER_TOP_NAMES   := $(foreach r,$(BER_TOP_RUNS),ber_top_$(firstword $(subst :, ,$(r))))
ber_top_run      = $(subst :, ,$(filter $(1):%,$(BER_TOP_RUNS)))

.PHONY: ber-top $(BER_TOP_NAMES:%=ber-top-run-%)

$(BER_TOP_NAMES:%=ber-top-run-%): ber-top-run-ber_top_%:
	@mkdir -p $(BUILD)/tests/ber_top_$*
	@$(BER_TOP_GEN) case $(BUILD)/tests/ber_top_$* $(call ber_top_run,$*) --ebn0 $(BER_TOP_EBN0) \
	  > $(BUILD)/tests/ber_top_$*/gen.log
	@TEST_TIMEOUT=$(BER_TOP_TIMEOUT) $(ROOT)/dv/scripts/run_test.sh ber_top_$* tb_mon4 "$(MON4_FLISTS)" \
	  "$(MON4_RUNARGS) +records" || true

ber-top:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j2 $(BER_TOP_NAMES:%=ber-top-run-%) || true; \
	status=0; \
	for name in $(BER_TOP_NAMES); do \
	  grep -q '^TEST PASSED' $(BUILD)/tests/$$name/run.log 2> /dev/null || { echo "FAILED: $$name record checks"; status=1; }; \
	done; \
	$(BER_TOP_GEN) score $(BER_TOP_NAMES:%=$(BUILD)/tests/%) | tee $(BUILD)/tests/ber_top.log || status=1; \
	echo "ber-top: $$(( $$(date +%s) - start )) s"; exit $$status

# make loop-study measures the per-burst frequency estimate, the cost of a residual frequency and
# the frequency loop's pull-in, noise and tracking on the model, for the carrier recovery note.
.PHONY: loop-study
loop-study:
	@mkdir -p $(BUILD)/tests
	@cd $(ROOT)/dv/top && PYTHONPATH=$(ROOT)/dv/model $(PYTHON) loop_study.py | tee $(BUILD)/tests/loop_study.log

# The make test entry runs the same bench for half a frame. SET_NCO removes the offset and the
# loop is held (kp = ki = 0), so no slot is spent on pull-in and block and model derotate every
# burst with the same word. The test fails when the block's excess of errors over the model's on
# the same bursts has a chance below BER_TOP_CI_CHANCE under exchanged signs, as derived in the
# top-level test note.
BER_TOP_CI        := 9201 0.5 32
BER_TOP_CI_EBN0   := 5.0 12.5
BER_TOP_CI_CHANCE := 0.001

# Eleven minutes of MON4 BER against the model: make regress, not make test.
.PHONY: test-mon4_ber
test-mon4_ber:
	@mkdir -p $(BUILD)/tests/mon4_ber $(BUILD)/results
	@$(BER_TOP_GEN) case $(BUILD)/tests/mon4_ber $(BER_TOP_CI) --ebn0 $(BER_TOP_CI_EBN0) --preset --hold \
	  > $(BUILD)/tests/mon4_ber/gen.log
	@$(ROOT)/dv/scripts/run_test.sh mon4_ber tb_mon4 "$(MON4_FLISTS)" "$(MON4_RUNARGS) +records" || true
	@$(BER_TOP_GEN) score --paired $(BER_TOP_CI_CHANCE) $(BUILD)/tests/mon4_ber > $(BUILD)/tests/mon4_ber/score.log \
	  || { echo FAIL > $(BUILD)/results/mon4_ber; echo FAIL > $(BUILD)/tests/mon4_ber/outcome; \
	       printf '%-28s %s\n' mon4_ber "FAIL (gap, see $(BUILD)/tests/mon4_ber/score.log)"; }
	@grep -qx PASS $(BUILD)/results/mon4_ber
REGRESS_TARGETS += test-mon4_ber

# make ber-floor breaks the model's 8PSK errors on the ber-top scene (offset in the NCO, loop held)
# down by profile and burst outcome, and takes the receiver apart step by step on the same windows.
BER_FLOOR_EBN0   ?= 12 14 20
BER_FLOOR_FRAMES ?= 6

.PHONY: ber-floor
ber-floor:
	@mkdir -p $(BUILD)/ber_floor
	@$(PYTHON) $(ROOT)/dv/ber/floor.py run $(BUILD)/ber_floor --frames $(BER_FLOOR_FRAMES) --ebn0 $(BER_FLOOR_EBN0) \
	  --jobs $(LADDER_JOBS) | tee $(BUILD)/ber_floor/floor.log
