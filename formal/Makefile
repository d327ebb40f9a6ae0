# Formal proofs

SBY ?= sby
# The leg state proof takes more than 3 minutes, so it runs only by its own target
SEPARATE := leg_state
PROOFS := $(filter-out $(SEPARATE),$(basename $(wildcard *.sby)))

.PHONY: all $(PROOFS) $(SEPARATE)

all: $(PROOFS)
	@echo "formal: all proofs passed"

# Run one proof file and accept nothing but a pass of every task
$(PROOFS) $(SEPARATE):
	@echo "formal: $@"
	@rm -rf $@ $@_*
	@if ! $(SBY) -f $@.sby > $@.log 2>&1; then grep -E "summary|ERROR" $@.log | tail -n 20; exit 1; fi
	@set -e; found=0; for dir in $@ $@_*; do \
	  [ -f "$$dir/config.sby" ] || continue; found=1; \
	  status=$$(cat "$$dir/status" 2>/dev/null || echo "no status"); \
	  echo "formal: $$dir $$status"; \
	  case "$$status" in PASS*) ;; *) exit 1;; esac; \
	done; [ $$found = 1 ]

# Leg state proof with planted bugs. Every mutant is applied to a copy of the RTL under build/ and must
# fail the bounded proof on the assertion that it is named after.
LEG_MUTANTS := tick_waits undo_at_pending undo_at_release undo_not_freed mark_after_read mark_in_pass mark_covered

FILE_tick_waits      := sng_leg_issue.sv
EDIT_tick_waits      := s/issue_open \&\& issue_slot == rec.order.slot/issue_open/
FILE_undo_at_pending := sng_leg_walk_build.sv
EDIT_undo_at_pending := s/assign push = write_valid \&\& write_stage.walk;/assign push = write_valid \&\& write_stage.walk \&\& write_stage.kind != WALK_UNDO;/
FILE_undo_at_release := sng_leg_walk_queue.sv
EDIT_undo_at_release := s/assign release_valid  = pop \&\& head.release_entry;/assign release_valid  = pop;/
FILE_undo_not_freed  := sng_leg_walk_build.sv
EDIT_undo_not_freed  := s/^\(\s*\)!pending_valid;/\1write_valid;/
FILE_mark_after_read := sng_leg_walk_build.sv
EDIT_mark_after_read := s/write_stage.leg <= cursor_q;/write_stage.leg < cursor_q;/
FILE_mark_in_pass    := sng_leg_walk_build.sv
EDIT_mark_in_pass    := s/assign marked = pass_same \&\& /assign marked = /
FILE_mark_covered    := sng_leg_walk_build.sv
EDIT_mark_covered    := s/end else if (read_done \&\& (!cursor_valid_q || write_stage.leg > cursor_q)) begin/end else if (read_done) begin/

.PHONY: leg_state_mutants

leg_state_mutants: $(addprefix leg_state_mutant_,$(LEG_MUTANTS))
	@echo "formal: every leg state mutant was caught"

leg_state_mutant_%:
	@echo "formal: mutant $*"
	@rm -rf build/$@ && mkdir -p build/$@
	@cp -r ../rtl build/$@/rtl && cp sng_leg_state_formal.sv build/$@/
	@sed -e 's#\.\./rtl/#rtl/#' leg_state.sby > build/$@/leg_state.sby
	@sed -i -e '$(EDIT_$*)' build/$@/rtl/$(FILE_$*)
	@if cmp -s ../rtl/$(FILE_$*) build/$@/rtl/$(FILE_$*); then echo "formal: mutant $* did not apply"; exit 1; fi
	@cd build/$@ && $(SBY) -f leg_state.sby prove > prove.log 2>&1 || true
	@if grep -q "Assert failed in .*\.a_$*$$" build/$@/prove.log; then \
	  echo "formal: mutant $* caught by a_$*"; \
	else \
	  grep -E "Assert failed|summary|ERROR|DONE" build/$@/prove.log | tail -n 5; \
	  echo "formal: mutant $* not caught by a_$*"; exit 1; \
	fi
