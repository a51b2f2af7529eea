# GATE-LEVEL SIMULATION
# The largest units of each build run as synthesized netlists inside the RTL of
# that build, in the four-state simulator with the ASAP7 platform's cell models.
# An entry is unit or unit:name=value, with the parameters the unit has in that
# build. Units left out stay RTL. The MON4 channelizer stays RTL because as a
# netlist it ran the directed case past 100 minutes without finishing.
GATE_MON1_UNITS ?= channelizer:NumAnt=1 prefilter equalizer demapper
GATE_MON4_UNITS ?= combiner:NumAnt=4 prefilter equalizer demapper
GATE_DIR   := $(BUILD)/gates
GATE_LISTS := $(patsubst $(ROOT)/%,%,$(GATE_DIR))
GATE_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

gate_unit    = $(word 1,$(subst :, ,$(1)))
gate_params  = $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))
gate_key     = $(subst =,,$(subst :,_,$(subst $(comma),_,$(1))))
gate_top     = $(call pnr_field,$(call gate_unit,$(1)),2)
gate_lists   = $(subst $(comma), ,$(call pnr_field,$(call gate_unit,$(1)),3))
gate_netlist = $(GATE_DIR)/net/$(call gate_key,$(1))/netlist.v
gate_sources = $(foreach list,$(call gate_lists,$(1)),$(list) $(wildcard $(dir $(list))*.sv))

# NETLISTS
# A netlist is built again when a source of its unit changes. It is simulated
# without its delays, so a unit that misses the clock in synthesis still runs.
define gate_netlist_rule
$(call gate_netlist,$(1)): $(call gate_sources,$(1)) syn/constraints.sdc
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@echo "gates: synthesizing $(1)"
	@SYNTH_TOP=$(call gate_top,$(1)) SYNTH_FLIST="$(call gate_lists,$(1))" \
	  SYNTH_PARAMS="$(call gate_params,$(1))" \
	  SYNTH_DIR=$$(@D) $(ROOT)/tools/synth.sh > $$(@D)/run.log 2>&1 || \
	  { test -s $$(@D)/$(call gate_top,$(1)).v && tail -n 2 $$(@D)/run.log; } || \
	  { cat $$(@D)/run.log; exit 1; }
	@$(ROOT)/dv/top/gates/netlist_params.sh $(call gate_top,$(1)) $$(@D)/$(call gate_top,$(1)).v \
	  $(call gate_params,$(1)) > $$@.part
	@mv $$@.part $$@
endef

$(foreach entry,$(sort $(GATE_MON1_UNITS) $(GATE_MON4_UNITS)),$(eval $(call gate_netlist_rule,$(entry))))

# FILE LISTS
# gate-list-BUILD writes the build's list with every module that a netlist
# defines taken out, together with the checkers bound to those modules. The
# other files of a replaced unit stay, because some are shared between units.
# gate_list_rule: build, units, RTL lists, checker list
define gate_list_rule
.PHONY: gate-list-$(1)
gate-list-$(1): $(foreach entry,$(2),$(call gate_netlist,$(entry)))
	@mkdir -p $(GATE_DIR)/$(1)
	@cd $(ROOT) && dv/scripts/flist.sh $(3) > $(GATE_DIR)/$(1)/rtl_files.txt
	@cd $(ROOT) && for module in $$$$(cat /dev/null $$^ | sed -nE 's/^module[[:space:]]+([A-Za-z0-9_]+).*/\1/p' | sort -u); do \
	  grep -lE "^[[:space:]]*(module|bind)[[:space:]]+$$$$module([^A-Za-z0-9_]|$$$$)" \
	    $$$$(grep -v '^[-+]' $(GATE_DIR)/$(1)/rtl_files.txt) || true; \
	done | sort -u > $(GATE_DIR)/$(1)/replaced.txt
	@cd $(ROOT) && { grep -vxF -f $(GATE_DIR)/$(1)/replaced.txt $(GATE_DIR)/$(1)/rtl_files.txt; \
	  printf '%s\n' $$^; \
	  ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v; \
	  echo -f $(4); } > $(GATE_DIR)/$(1).f
endef

$(eval $(call gate_list_rule,mon1,$(GATE_MON1_UNITS),$$(TOP_FLISTS),dv/top/gates/mon1.f))
$(eval $(call gate_list_rule,mon4,$(GATE_MON4_UNITS),$$(MON4_FLISTS),dv/top/gates/mon4.f))

# TESTS
# Every register starts at x. The bound checker counts the clock edges, from the
# second edge of reset on, on which a control output is unknown, and fails the
# run on them. The xstart tests run the RTL of a build alone, which takes samples
# before the bench writes the prototype, so the first bins are unknown and must
# reach no carrier word.
GATE_RUNARGS := $(GATE_SIM_ARGS) +verilator+error+limit+1000
$(eval $(call fourstate_test,top_directed_gates,tb_mon1,$(GATE_LISTS)/mon1.f,$(GATE_RUNARGS),gate-list-mon1 top-gen-directed_gates))
$(eval $(call fourstate_test,mon4_directed_gates,tb_mon4,$(GATE_LISTS)/mon4.f,$(GATE_RUNARGS),gate-list-mon4 mon4-gen-directed_gates))
$(eval $(call fourstate_test,top_directed_xstart,tb_mon1,$$(TOP_FLISTS) dv/top/gates/mon1.f,$(GATE_RUNARGS),top-gen-directed_xstart))
$(eval $(call fourstate_test,mon4_directed_xstart,tb_mon4,$$(MON4_FLISTS) dv/top/gates/mon4.f,$(GATE_RUNARGS),mon4-gen-directed_xstart))

# The netlist runs belong to the release checks with the layout, not to make test. The
# runs of the RTL from x take about a minute each and stay in make test as well.
GATE_TESTS := top_directed_gates mon4_directed_gates top_directed_xstart mon4_directed_xstart
TEST_TARGETS := $(filter-out test-top_directed_gates test-mon4_directed_gates,$(TEST_TARGETS))

.PHONY: gates gates-mon1 gates-mon4
gates-mon1: test-top_directed_gates test-top_directed_xstart
gates-mon4: test-mon4_directed_gates test-mon4_directed_xstart
gates:
	@rm -f $(GATE_TESTS:%=$(BUILD)/results/%)
	@$(MAKE) --no-print-directory -k $(GATE_TESTS:%=test-%) || true
	@RESULTS_DIR=$(BUILD)/results KNOWN_FAILURES=/dev/null SUMMARY_LABEL=gates \
	  $(ROOT)/dv/scripts/summary.sh $(GATE_TESTS)
