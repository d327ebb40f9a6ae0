# Protocol models

SHELL := /bin/bash
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
MODELS := ab_protocol leg_pipeline
BUILD := build

# The pipeline model restarts once it has drained, so a state that cannot change is a wedged pipeline
FLAGS_leg_pipeline := --deadlock-detection stuttering --threads 4

.PHONY: all clean
.SECONDARY:
all: $(MODELS:%=$(BUILD)/%.ok)

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) $(FLAGS_$*) $< -o $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) $< -o $@ -lpthread

# Stop at the first error; a passing run leaves its log and a marker
$(BUILD)/%.ok: $(BUILD)/%
	@echo "model: checking $*"
	@set -o pipefail; ./$< 2>&1 | tee $(BUILD)/$*.log | grep -E "states|error|Status" | tail -4
	@grep -q "No error found" $(BUILD)/$*.log
	@touch $@

clean:
	rm -rf $(BUILD)
