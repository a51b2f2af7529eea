COMMON_TEST_FLISTS = rtl/common/common.f rtl/common/sim.f rtl/common/chk.f

# LINT AND ELABORATION, each block as top with default parameters
LINT_UNITS += common_rst_sync:pyr_rst_sync:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_ram_1p:pyr_ram_1p:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_ram_1r1w:pyr_ram_1r1w:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_fifo:pyr_fifo:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_skid:pyr_skid:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_div_seq:pyr_div_seq:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_cmult:pyr_cmult:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_rsqrt:pyr_rsqrt:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_log2db:pyr_log2db:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f
LINT_UNITS += common_cordic_vec:pyr_cordic_vec:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f

common-gen-%:
	@mkdir -p $(BUILD)/tests/common_$*
	@$(PYTHON) $(ROOT)/dv/unit/common/gen_cases.py $* $(BUILD)/tests/common_$*

common-gen4s-%:
	@mkdir -p $(BUILD)/tests/common_$*_4s
	@$(PYTHON) $(ROOT)/dv/unit/common/gen_cases.py $* $(BUILD)/tests/common_$*_4s

$(eval $(call vl_test,common_ram_1p,tb_ram_1p,$(COMMON_TEST_FLISTS) dv/unit/common/tb_ram_1p.f,,common-gen-ram_1p))
$(eval $(call vl_test,common_ram_1r1w,tb_ram_1r1w,$(COMMON_TEST_FLISTS) dv/unit/common/tb_ram_1r1w.f,,common-gen-ram_1r1w))
$(eval $(call vl_test,common_rst_sync,tb_rst_sync,$(COMMON_TEST_FLISTS) dv/unit/common/tb_rst_sync.f,,common-gen-rst_sync))
$(eval $(call vl_test,common_fifo,tb_fifo,$(COMMON_TEST_FLISTS) dv/unit/common/tb_fifo.f,,common-gen-fifo))
$(eval $(call vl_test,common_skid,tb_skid,$(COMMON_TEST_FLISTS) dv/unit/common/tb_skid.f,,common-gen-skid))
$(eval $(call vl_test,common_rsqrt,tb_rsqrt,$(COMMON_TEST_FLISTS) dv/unit/common/tb_rsqrt.f,,common-gen-rsqrt))
$(eval $(call vl_test,common_log2db,tb_log2db,$(COMMON_TEST_FLISTS) dv/unit/common/tb_log2db.f,,common-gen-log2db))
$(eval $(call vl_test,common_cordic_vec,tb_cordic_vec,$(COMMON_TEST_FLISTS) dv/unit/common/tb_cordic_vec.f,,common-gen-cordic_vec))
$(eval $(call vl_test,common_div_seq,tb_div_seq,$(COMMON_TEST_FLISTS) dv/unit/common/tb_div_seq.f,,common-gen-div_seq))
$(eval $(call vl_test,common_cmult,tb_cmult,$(COMMON_TEST_FLISTS) dv/unit/common/tb_cmult.f,,common-gen-cmult))

# The same testbenches in the four-state simulator, every register starting at x
$(eval $(call fourstate_test,common_ram_1p_4s,tb_ram_1p,$(COMMON_TEST_FLISTS) dv/unit/common/tb_ram_1p.f,,common-gen4s-ram_1p))
$(eval $(call fourstate_test,common_ram_1r1w_4s,tb_ram_1r1w,$(COMMON_TEST_FLISTS) dv/unit/common/tb_ram_1r1w.f,,common-gen4s-ram_1r1w))
$(eval $(call fourstate_test,common_rst_sync_4s,tb_rst_sync,$(COMMON_TEST_FLISTS) dv/unit/common/tb_rst_sync.f,,common-gen4s-rst_sync))
$(eval $(call fourstate_test,common_fifo_4s,tb_fifo,$(COMMON_TEST_FLISTS) dv/unit/common/tb_fifo.f,,common-gen4s-fifo))
$(eval $(call fourstate_test,common_skid_4s,tb_skid,$(COMMON_TEST_FLISTS) dv/unit/common/tb_skid.f,,common-gen4s-skid))
$(eval $(call fourstate_test,common_rsqrt_4s,tb_rsqrt,$(COMMON_TEST_FLISTS) dv/unit/common/tb_rsqrt.f,,common-gen4s-rsqrt))
$(eval $(call fourstate_test,common_log2db_4s,tb_log2db,$(COMMON_TEST_FLISTS) dv/unit/common/tb_log2db.f,,common-gen4s-log2db))
$(eval $(call fourstate_test,common_cordic_vec_4s,tb_cordic_vec,$(COMMON_TEST_FLISTS) dv/unit/common/tb_cordic_vec.f,,common-gen4s-cordic_vec))
$(eval $(call fourstate_test,common_div_seq_4s,tb_div_seq,$(COMMON_TEST_FLISTS) dv/unit/common/tb_div_seq.f,,common-gen4s-div_seq))
$(eval $(call fourstate_test,common_cmult_4s,tb_cmult,$(COMMON_TEST_FLISTS) dv/unit/common/tb_cmult.f,,common-gen4s-cmult))
