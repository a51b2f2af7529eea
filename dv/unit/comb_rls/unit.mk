LINT_UNITS += comb_rls:pyr_comb_rls:rtl/common/common.f,rtl/combiner/rls.f

# COMBINER RECURSION
COMB_RLS_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/combiner/rls.f \
  rtl/combiner/rls_chk.f dv/unit/comb_rls/tb.f
COMB_RLS_GEN := $(PYTHON) $(ROOT)/dv/unit/comb_rls/gen_comb_rls.py

# comb-rls-gen-MODE: stimulus and model results of one mode, fixed seed
define comb_rls_case
.PHONY: comb-rls-gen-$(1)
comb-rls-gen-$(1):
	@mkdir -p $(BUILD)/tests/comb_rls_$(1)
	@$(COMB_RLS_GEN) $(1) $(BUILD)/tests/comb_rls_$(1) --seed $(2) > $(BUILD)/tests/comb_rls_$(1)/gen.log
endef

$(eval $(call comb_rls_case,twowave,21))
$(eval $(call comb_rls_case,multipath,22))
$(eval $(call comb_rls_case,random,23))
$(eval $(call comb_rls_case,events,24))

$(eval $(call vl_test,comb_rls_twowave,tb_comb_rls,$(COMB_RLS_FLISTS),+seed=21,comb-rls-gen-twowave))
$(eval $(call vl_test,comb_rls_multipath,tb_comb_rls,$(COMB_RLS_FLISTS),+seed=22,comb-rls-gen-multipath))
$(eval $(call vl_test,comb_rls_random,tb_comb_rls,$(COMB_RLS_FLISTS),+seed=23,comb-rls-gen-random))
$(eval $(call vl_test,comb_rls_events,tb_comb_rls,$(COMB_RLS_FLISTS),+seed=24,comb-rls-gen-events))

# LOWER END OF LAMBDA
# The fixed-point recursion against double precision on the two-wave bursts, at codes around
# the register's lower end, 32 bursts a cell. Outside make test.
COMB_RLS_LAMBDA_CODES ?= 0xC800 0xD000 0xD800 0xDC00 0xE000

.PHONY: comb-rls-lambda-range
comb-rls-lambda-range:
	@mkdir -p $(BUILD)/comb_rls_lambda
	@for code in $(COMB_RLS_LAMBDA_CODES); do \
	  $(PYTHON) $(ROOT)/dv/unit/comb_rls/fixed_figures.py 32 5306 $$code \
	    > $(BUILD)/comb_rls_lambda/$$code.txt; \
	  sed -n '1,8p' $(BUILD)/comb_rls_lambda/$$code.txt; \
	done
