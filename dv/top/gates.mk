# GATE-LEVEL SIMULATION
# MON1 with its largest units as synthesized netlists inside the RTL build, run
# in the four-state simulator. The cells are the ASAP7 platform's models.
GATE_UNITS ?= prefilter equalizer demapper
GATE_DIR   := $(BUILD)/gates
GATE_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_FLIST := build/gates/mon1_gates.f

gate-netlist-%:
	@SYNTH_TOP=$(call pnr_field,$*,2) SYNTH_FLIST="$(subst $(comma), ,$(call pnr_field,$*,3))" \
	  SYNTH_DIR=$(GATE_DIR)/$* $(ROOT)/tools/synth.sh > /dev/null

# Each replaced unit loses the file of its top module and the checker bound to
# that top. Its submodules stay in the list because other units share some of them.
gate-list: $(GATE_UNITS:%=gate-netlist-%)
	@mkdir -p $(GATE_DIR)
	@cd $(ROOT) && dv/scripts/flist.sh $(TOP_FLISTS) > $(GATE_DIR)/rtl_files.txt
	@cd $(ROOT) && for unit in $(GATE_UNITS); do \
	  top=$$(echo "$(PNR_UNITS)" | tr ' ' '\n' | awk -F: -v u=$$unit '$$1 == u { print $$2 }'); \
	  grep -lE "^[[:space:]]*(module[[:space:]]+$$top|bind[[:space:]]+$$top)([^A-Za-z0-9_]|$$)" \
	    $$(grep -v '^[-+]' $(GATE_DIR)/rtl_files.txt); \
	done | sort -u > $(GATE_DIR)/replaced.txt
	@{ grep -vxF -f $(GATE_DIR)/replaced.txt $(GATE_DIR)/rtl_files.txt; \
	   for unit in $(GATE_UNITS); do echo $(GATE_DIR)/$$unit/$$(echo "$(PNR_UNITS)" | tr ' ' '\n' | awk -F: -v u=$$unit '$$1 == u { print $$2 }').v; done; \
	   ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v; \
	   echo dv/top/gates/pyr_reset_known_chk.sv; } > $(ROOT)/$(GATE_FLIST)

# top_directed_xstart starts every register at x, and its checker counts the
# edges after the start of reset with a control output unknown. The channelizer
# then writes x into its reorder RAM during the first frame, which the RAM
# checker refuses, so top_directed_gates starts the channelizer alone from
# random two-state values.
GATE_RUNARGS := $(GATE_SIM_ARGS) +verilator+error+limit+1000
$(eval $(call fourstate_test,top_directed_gates,tb_mon1,$(GATE_FLIST),$(GATE_RUNARGS),gate-list top-gen-directed_gates,pyr_channelizer))
$(eval $(call fourstate_test,top_directed_xstart,tb_mon1,$(GATE_FLIST),$(GATE_RUNARGS),gate-list top-gen-directed_xstart))

# The gate-level runs belong to the release checks with the layout, not to make test.
TEST_TARGETS := $(filter-out test-top_directed_gates test-top_directed_xstart,$(TEST_TARGETS))

.PHONY: gates
gates: test-top_directed_xstart test-top_directed_gates
