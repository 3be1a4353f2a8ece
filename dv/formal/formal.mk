# SETTINGS
FORMAL_DIR := dv/formal
FORMAL_OUT := $(BUILD)/formal
# A proof's wall-clock limit. The tracker proof takes about 200 processor seconds, and on a
# loaded machine its wall time has passed 300 s and reached ten minutes, so the limit leaves
# room for that. A proof that reaches the limit fails.
FORMAL_TIMEOUT ?= 900
SBY ?= sby

# RUNS
# Each task of a .sby file is one run, named file/task, or file alone without tasks.
define formal_tasks
/^\[/ { inside = ($$0 == "[tasks]"); next }
inside && NF { print $$1 }
endef
export formal_tasks

formal_runs = $(foreach file,$(wildcard $(FORMAL_DIR)/*.sby),$(or \
  $(addprefix $(basename $(notdir $(file)))/,$(shell awk "$$formal_tasks" $(file))),$(basename $(notdir $(file)))))
# The longest proofs start first, so that a short one ends the run.
FORMAL_LONG := tracker error_log/wide_records error_log/small_records fifo/flop_8
FORMAL_RUNS := $(foreach run,$(FORMAL_LONG),$(filter $(run),$(formal_runs))) $(filter-out $(FORMAL_LONG),$(formal_runs))
FORMAL_RESULTS := $(FORMAL_RUNS:%=$(FORMAL_OUT)/%/result)

# The prover starts in dv/formal, where the paths in each file begin. Only a PASS verdict
# passes, so a failed, undecided, timed-out or broken run fails.
$(FORMAL_OUT)/%/result: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@file=$(firstword $(subst /, ,$*)); task=$(word 2,$(subst /, ,$*)); \
	cd $(FORMAL_DIR) && timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -d $(abspath $(@D))/work $$file.sby $$task \
	  > $(abspath $(@D))/run.log 2>&1; status=$$?; cd $(CURDIR); \
	times > $(@D)/times; seconds=$$(tail -1 $(@D)/times | tr 'ms' '  ' | awk '{ printf "%.1f", 60 * ($$1 + $$3) + $$2 + $$4 }'); \
	verdict=$$(head -1 $(@D)/work/status 2> /dev/null | awk '{ print $$1 }'); \
	if [ $$status -eq 124 ]; then echo "FAIL $* time-out after $(FORMAL_TIMEOUT) s, see $(@D)/run.log"; \
	elif [ $$status -ne 0 ] || [ "$$verdict" != PASS ]; then echo "FAIL $* $${verdict:-no verdict}, see $(@D)/run.log"; \
	else echo "PASS $* ($$seconds processor seconds)"; fi > $@

FORMAL_SUMMARY = for result in $(FORMAL_RESULTS); do \
	  cat $$result 2> /dev/null || echo "FAIL $$result missing"; \
	done | awk '{ print } $$1 == "PASS" { proved++ } $$1 != "PASS" { failed++ } \
	  END { printf "proofs: %d proved, %d failed\n", proved, failed; exit (failed > 0) }'

.PHONY: formal formal-one
formal:
	@test -n "$(FORMAL_RUNS)" || { echo "FAIL formal: no proof in $(FORMAL_DIR)"; exit 1; }
	@$(SBY) --version 2> /dev/null | head -1 || echo "FAIL formal: $(SBY) not found"
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(FORMAL_RESULTS) || true
	@$(FORMAL_SUMMARY)

# make formal-one PROOF=fifo/ram_4 runs one proof
formal-one:
	@test -n "$(filter $(PROOF),$(FORMAL_RUNS))" || { echo "FAIL formal-one needs PROOF= one of $(FORMAL_RUNS)"; exit 1; }
	@$(MAKE) --no-print-directory $(FORMAL_OUT)/$(PROOF)/result
	@cat $(FORMAL_OUT)/$(PROOF)/result; grep -q '^PASS' $(FORMAL_OUT)/$(PROOF)/result
