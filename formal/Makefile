# Formal proofs
#
# Each job is a .sby file of the same name. A job passes only when SymbiYosys
# ends with PASS, so an undecided proof fails the run. ym_sched_iter.sby is not
# listed because its induction step does not close without invariants of the
# scheduler's pipeline.

JOBS := \
	ym_shift_rotation \
	ym_app_hazard

BUILD ?= ../build/formal

.PHONY: all $(JOBS)

all: $(JOBS)

$(JOBS):
	@mkdir -p $(BUILD)
	@echo "proving $@"
	sby -f -d $(BUILD)/$@ $@.sby
