# Block error rate of the model against belief propagation

BUILD ?= build
PYTHON ?= python3
BLER_JOBS ?= 3
BLER_ARGS ?=

.PHONY: bler

# Run outside continuous integration; a missed target fails the run
bler:
	@mkdir -p $(BUILD)/bler
	$(PYTHON) dv/bler/bler.py --jobs $(BLER_JOBS) $(BLER_ARGS) 2>&1 | tee $(BUILD)/bler/bler.log; \
	  exit $${PIPESTATUS[0]}
