# FORMAL PROOFS
SBY         ?= sby
FORMAL_DIR  := $(ROOT)/dv/formal
FORMAL_WORK := $(BUILD)/formal

.PHONY: formal formal-index

formal:
	@mkdir -p $(FORMAL_WORK)
	cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_WORK)/sched_window_prove sched_window.sby prove
	cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_WORK)/sched_window_cover sched_window.sby cover

# Not part of the formal target: PDR has not closed the index bound.
formal-index:
	@mkdir -p $(FORMAL_WORK)
	cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_WORK)/sched_window_index sched_window.sby index
