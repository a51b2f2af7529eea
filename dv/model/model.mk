# MODEL SELF-TEST
# The reference model's own check runs in make test like a testbench: it passes when the module
# exits 0 and prints TEST PASSED, and its result goes where summary.sh counts it.
ifndef model_mk_included
model_mk_included := 1
MODEL_SELFTEST_TIMEOUT ?= 600

.PHONY: test-model_selftest
test-model_selftest:
	@dir=$(BUILD)/tests/model_selftest; mkdir -p $$dir $(BUILD)/results; \
	rm -f $$dir/outcome $(BUILD)/results/model_selftest; status=0; \
	cd $(ROOT) && PYTHONPATH=$(ROOT)/dv/model timeout $(MODEL_SELFTEST_TIMEOUT) $(PYTHON) -m pyrmodel.selftest \
	  > $$dir/run.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$dir/run.log; then \
	  echo PASS > $(BUILD)/results/model_selftest; echo pass > $$dir/outcome; \
	  printf '%-28s %s\n' model_selftest "PASS ($$(grep -m1 '^TEST PASSED' $$dir/run.log | cut -c13-))"; \
	else \
	  echo FAIL > $(BUILD)/results/model_selftest; \
	  if [ $$status -eq 124 ]; then echo timeout > $$dir/outcome; else echo fail > $$dir/outcome; fi; \
	  printf '%-28s %s\n' model_selftest "FAIL (see $$dir/run.log)"; exit 1; \
	fi
TEST_TARGETS += test-model_selftest
endif
