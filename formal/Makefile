# Formal proofs

SBY ?= sby
PROOFS := $(basename $(wildcard *.sby))

.PHONY: all $(PROOFS)

all: $(PROOFS)
	@echo "formal: all proofs passed"

# Run one proof file and accept nothing but a pass of every task
$(PROOFS):
	@echo "formal: $@"
	@if ! $(SBY) -f $@.sby > $@.log 2>&1; then grep -E "summary|ERROR" $@.log | tail -n 20; exit 1; fi
	@set -e; found=0; for dir in $@ $@_*; do \
	  [ -f "$$dir/config.sby" ] || continue; found=1; \
	  status=$$(cat "$$dir/status" 2>/dev/null || echo "no status"); \
	  echo "formal: $$dir $$status"; \
	  case "$$status" in PASS*) ;; *) exit 1;; esac; \
	done; [ $$found = 1 ]
