# Block error rate of the model against belief propagation

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)
BLER_ARGS ?=

.PHONY: bler

# Run outside continuous integration; a missed target fails the run
bler:
	@mkdir -p $(BUILD)/bler
	$(PYTHON) dv/bler/bler.py --jobs $(JOBS) $(BLER_ARGS) 2>&1 | tee $(BUILD)/bler/bler.log; \
	  exit $${PIPESTATUS[0]}
