SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:

TOP ?= dmsc_top
BUILD ?= build
NPROC ?= $(shell nproc)

# A large build takes up to 4 GB in Verilator, so memory also caps the jobs.
MEMORY_JOBS := $(shell awk '/^MemTotal/ { print int($$2 / 4194304) }' /proc/meminfo)
JOBS ?= $(shell echo $(NPROC) $(MEMORY_JOBS) 1 | awk '{ n = $$1 < $$2 ? $$1 : $$2; print n < $$3 ? $$3 : n }')
VERILATOR ?= verilator
SLANG ?= slang

RTL_LIST ?= rtl/dmsc.f
RTL_LISTS := $(shell awk '$$1 == "-f" { print $$2 }' $(RTL_LIST))
CHECKER_LISTS := $(sort $(wildcard rtl/checkers/*_checkers.f))
MACRO_MODELS := rtl/ram/asap7/asap7_models.f
WAIVERS := rtl/lint_waivers.vlt
KNOWN_ISSUES := dv/known_issues.txt
TB_MK := dv/tb/tb.mk
MODEL_MK := dv/murphi/model.mk

TEST_TIMEOUT ?= 600
TEST_SEED ?= 1

# COMPILER CACHE
# Verilator's makefiles compile through ccache where it is installed, so a model
# rebuilt after a small change compiles again only the files that changed.
export OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# BUILDS
# Each build is chosen by a define. The layout build maps arrays to macros, so
# its lint reads the macro models.
BUILDS := LARGE SMALL WIDE FULLMAP ONESLICE MANYSLICE ODDWAYS PNR
FLAGS_LARGE :=
FLAGS_SMALL := -DDMSC_BUILD_SMALL
FLAGS_WIDE := -DDMSC_BUILD_WIDE
FLAGS_FULLMAP := -DDMSC_BUILD_FULLMAP
FLAGS_ONESLICE := -DDMSC_BUILD_ONESLICE
FLAGS_MANYSLICE := -DDMSC_BUILD_MANYSLICE
FLAGS_ODDWAYS := -DDMSC_BUILD_ODDWAYS
FLAGS_PNR := -DDMSC_BUILD_PNR -DDMSC_ASAP7_MACROS -f $(MACRO_MODELS)
ELAB_BUILDS := LARGE SMALL

include tools/tools.mk

# Run a check quietly and show its log only when it fails
define check
@mkdir -p $(dir $(2))
@if $(1) > $(2) 2>&1 && ! grep -qi 'warning' $(2); then \
  echo "ok    $(3)"; \
else \
  cat $(2); echo "FAIL  $(3)"; exit 1; \
fi
endef

# Expand nested file lists into one, each line once
define flatten
function expand(list,  line, word, status) {
  while ((status = (getline line < list)) > 0) {
    sub(/\/\/.*/, "", line)
    if (split(line, word) == 0) continue
    if (word[1] == "-f") expand(word[2])
    else if (!files_only) { sub(/^[ \t]+/, "", line); sub(/[ \t]+$$/, "", line); if (!seen[line]++) print line }
    else if (word[1] !~ /^[-+]/ && !seen[word[1]]++) print word[1]
  }
  if (status < 0) { print "cannot read " list > "/dev/stderr"; failed = 1 }
  close(list)
}
BEGIN { for (i = 1; i < ARGC; i++) expand(ARGV[i]); exit failed }
endef
export flatten

.PHONY: all lint elab test test-one ci model formal synth pnr gate-reset gate-test mutants mutants-ci mutants-prove clean FORCE
FORCE:

all: lint elab test formal

# LINT
# Verilator lints by running its whole flow and writing the model to nowhere,
# so the optimizations that only reshape the generated code are turned off.
# Dataflow, gate and split optimization stay on, because without them false
# combinational cycles through array elements are reported as UNOPTFLAT.
# Turning an optimization off can add a report but never hide one.
LINT_SKIP := -fno-life -fno-life-post -fno-localize -fno-combine -fno-func-opt -fno-subst \
  -fno-merge-cond -fno-dedup -fno-reloop -fno-expand -fno-inline-cfuncs -fno-merge-const-pool \
  -fno-dfg-peephole --no-decoration

LINT_TARGETS = $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b) lint-assert-$(b)) $(addprefix lint-unit/,$(UNIT_TESTS))

lint:
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(LINT_TARGETS)

lint-verilator-%: FORCE
	$(call check,$(VERILATOR) --lint-only -Wall --quiet $(LINT_SKIP) --top-module $(TOP) $(FLAGS_$*) $(WAIVERS) -f $(RTL_LIST),$(BUILD)/lint/verilator-$*.log,lint verilator $*)

lint-slang-%: FORCE
	$(call check,$(SLANG) -q -Wextra -Werror --top $(TOP) $(FLAGS_$*) -f $(RTL_LIST),$(BUILD)/lint/slang-$*.log,lint slang $*)

lint-assert-%: FORCE
	@test -n "$(CHECKER_LISTS)" || { echo "FAIL  lint checkers $*: no checker list in rtl/checkers"; exit 1; }
	$(call check,$(VERILATOR) --lint-only -Wall --assert --quiet $(LINT_SKIP) --top-module $(TOP) $(FLAGS_$*) $(WAIVERS) -f $(RTL_LIST) $(addprefix -f ,$(CHECKER_LISTS)),$(BUILD)/lint/assert-$*.log,lint checkers $*)

# The unit testbenches run in the simulator, so their lint takes the options of
# their compiled models.
lint-unit/%: FORCE
	@mkdir -p $(BUILD)/lint/unit/$*
	@awk "$$flatten" $(SIM_LISTS) $(call unit_list,$*) > $(BUILD)/lint/unit/$*/files.f
	$(call check,$(VERILATOR) --lint-only -Wall --assert --timing --quiet --top-module tb +incdir+rtl $(WAIVERS) $(SIM_CONFIG) -f $(BUILD)/lint/unit/$*/files.f,$(BUILD)/lint/unit/$*/verilator.log,lint unit $*)

# A build with a top-level harness is verilated for its tests with the same
# top, defines, waivers, checkers, --assert and -Wall, so its checker lint reads
# that verilation's log instead of running the same work a second time.
lower = $(shell echo $(1) | tr A-Z a-z)
define harness_lint
lint-assert-$(1): $(TB_OUT)/$(call lower,$(1))/verilate.status
	@test -n "$(CHECKER_LISTS)" || { echo "FAIL  lint checkers $(1): no checker list in rtl/checkers"; exit 1; }
	@if grep -qx ok $$< && ! grep -qi 'warning' $(TB_OUT)/$(call lower,$(1))/verilate.log; then \
	  echo "ok    lint checkers $(1)"; \
	else \
	  cat $(TB_OUT)/$(call lower,$(1))/verilate.log; echo "FAIL  lint checkers $(1)"; exit 1; \
	fi
endef

# ELABORATION BY SYNTHESIS
ELAB_TARGETS := $(addprefix elab-,$(ELAB_BUILDS))

elab:
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(ELAB_TARGETS)

elab-%: FORCE
	@mkdir -p $(BUILD)/elab
	@if $(ELAB_CMD) $(FLAGS_$*) -f $(RTL_LIST) > $(BUILD)/elab/$*.log 2>&1; then \
	  echo "ok    elab $*"; \
	else \
	  cat $(BUILD)/elab/$*.log; echo "FAIL  elab $*"; exit 1; \
	fi

# UNIT TESTS
# Every file list under dv/unit builds one test whose top is module tb, with
# paths from the repository root. A test is named by its folder for tb.f, and
# by folder and list otherwise. Each test also reads the design's lists that
# exist, so a unit can be tested before the whole design is in place.
UNIT_LISTS := $(shell find dv/unit -name '*.f' 2> /dev/null)
UNIT_TESTS := $(sort $(patsubst dv/unit/%,%,$(patsubst %/tb,%,$(UNIT_LISTS:.f=))))
unit_list = $(firstword $(wildcard dv/unit/$(1)/tb.f dv/unit/$(1).f))
UNIT_RESULTS := $(UNIT_TESTS:%=$(BUILD)/unit/%/result)
SIM_CONFIG := rtl/simulation.vlt
SIM_GROUPS ?= 2
SIM_FLAGS := --binary --assert --timing -Wall --quiet --x-assign unique --x-initial unique \
  --output-groups $(SIM_GROUPS)
SIM_LISTS := $(wildcard $(RTL_LISTS)) $(CHECKER_LISTS)
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(TEST_SEED)

# The simulator compiles and runs each test in one step, in four states, so a value that
# a test reaches before any write or reset stays unknown instead of taking a random start
# value. A compile check comes first, so that a source which does not compile is reported
# as a build error and not as a failing test.
$(BUILD)/unit/%/result: FORCE
	@rm -f $(@D)/*.log $(@D)/status $@ && mkdir -p $(@D)
	@if ! awk "$$flatten" $(SIM_LISTS) $(call unit_list,$*) > $(@D)/files.f 2> $(@D)/build.log \
	  || ! $(call UNIT_SIM_CHECK,$(@D)/files.f) >> $(@D)/build.log 2>&1; then \
	  echo "FAIL $* build error, see $(@D)/build.log"; \
	else \
	  timeout $(TEST_TIMEOUT) $(call UNIT_SIM_RUN,$(@D)/files.f,$(@D)/status) > $(@D)/run.log 2>&1; status=$$?; \
	  if [ $$status -eq 124 ]; then echo "FAIL $* time-out, see $(@D)/run.log"; \
	  elif $(call UNIT_SIM_REFUSED,$(@D)/status); then echo "FAIL $* build error, see $(@D)/run.log"; \
	  elif [ $$status -ne 0 ] || ! grep -q '^PASS' $(@D)/run.log; then echo "FAIL $* see $(@D)/run.log"; \
	  else echo "PASS $*"; fi; \
	fi > $@

# COMPILED UNIT MODELS
# The same tests also build as compiled models, which can measure line and branch
# coverage. make unit-models runs every one of them, and make test-model TEST=name one.
UNIT_MODEL_RESULTS := $(UNIT_TESTS:%=$(BUILD)/unit-model/%/result)

# The models run for seconds, so they are built for a short compile, in a few
# large files because the tests already build side by side. The compiler is
# named instead of taken from c++, so a machine without g++ fails the build
# rather than using another compiler. With g++ 12 at -Og against -O1, the slice
# model builds in 135 instead of 168 processor seconds and its test runs in 2.8
# instead of 2.4, and the host model builds in 97 instead of 168. clang 14 at
# -O1 took 135 for the host model, and at -O0 the slice test ran 13 seconds
# instead of 2.
SIM_MAKE_FLAGS := CXX=g++ LINK=g++ OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The model folder is kept between runs. Verilator skips a verilation whose
# inputs and options are unchanged, and the model's make then compiles nothing,
# so a test that runs again in the same tree only runs. The file list is
# rewritten only when it changes, because its date is one of those inputs.
$(BUILD)/unit-model/%/result: FORCE
	@rm -f $(@D)/*.log $@ && mkdir -p $(@D)
	@if ! awk "$$flatten" $(SIM_LISTS) $(call unit_list,$*) > $(@D)/files.f.new 2> $(@D)/build.log \
	  || ! { cmp -s $(@D)/files.f.new $(@D)/files.f && rm $(@D)/files.f.new || mv $(@D)/files.f.new $(@D)/files.f; } \
	  || ! $(VERILATOR) $(SIM_FLAGS) --top-module tb +incdir+rtl $(WAIVERS) $(SIM_CONFIG) -f $(@D)/files.f \
	    -MAKEFLAGS "$(SIM_MAKE_FLAGS)" -Mdir $(@D)/obj -o sim >> $(@D)/build.log 2>&1; then \
	  echo "FAIL $* build error, see $(@D)/build.log"; \
	else \
	  timeout $(TEST_TIMEOUT) $(@D)/obj/sim $(SIM_ARGS) > $(@D)/run.log 2>&1; status=$$?; \
	  if [ $$status -eq 124 ]; then echo "FAIL $* time-out, see $(@D)/run.log"; \
	  elif [ $$status -ne 0 ] || ! grep -q '^PASS' $(@D)/run.log; then echo "FAIL $* see $(@D)/run.log"; \
	  else echo "PASS $*"; fi; \
	fi > $@

.PHONY: unit-models test-model
unit-models:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(UNIT_MODEL_RESULTS) || true
	@for result in $(UNIT_MODEL_RESULTS); do \
	  cat $$result 2> /dev/null || echo "FAIL $$result missing"; \
	done | awk -v known=$(KNOWN_ISSUES) "$$summary"

test-model:
	@test -n "$(call unit_list,$(TEST))" || { echo "FAIL test-model needs TEST=name of a unit test"; exit 1; }
	@$(MAKE) --no-print-directory $(BUILD)/unit-model/$(TEST)/result
	@cat $(BUILD)/unit-model/$(TEST)/result; grep -q '^PASS' $(BUILD)/unit-model/$(TEST)/result

# TOP-LEVEL TESTS
# The testbench make include defines test-top, which prints one PASS or FAIL
# line per test and takes TOP_TESTS to run fewer.
ifneq ($(wildcard $(TB_MK)),)
include $(TB_MK)
$(foreach build,$(BUILDS),$(if $(filter $(call lower,$(build)),$(TB_BUILDS)),$(eval $(call harness_lint,$(build)))))
include dv/tb/soak.mk

$(BUILD)/test/top.result: FORCE
	@mkdir -p $(@D)
	@$(MAKE) --no-print-directory test-top > $(@D)/top.log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL) ' $(@D)/top.log > $@; \
	if [ $$status -ne 0 ] && ! grep -q '^FAIL' $@; then echo "FAIL test-top exit $$status, see $(@D)/top.log" >> $@; fi; \
	if [ ! -s $@ ]; then echo "FAIL test-top reported no test, see $(@D)/top.log" > $@; fi
else
$(BUILD)/test/top.result: FORCE
	@mkdir -p $(@D)
	@echo "FAIL top-level tests missing" > $@
endif

# Known issues run as usual and are reported apart from the count.
define summary
BEGIN {
  while ((getline line < known) > 0)
    if (line !~ /^[ \t]*(#|$$)/) { split(line, word); listed[word[1]] = 1 }
}
$$2 in listed { print "KNOWN " $$2 ($$1 == "PASS" ? " passes now" : ""); known_count++; next }
{ print; if ($$1 == "PASS") passed++; else failed++ }
END {
  if (NR == 0) { print "FAIL no test found"; failed++ }
  printf "%d known issues\n%d passed, %d failed\n", known_count, passed, failed
  exit (failed > 0)
}
endef
export summary

test_summary = for result in $(1); do \
	  cat $$result 2> /dev/null || echo "FAIL $$result missing"; \
	done | awk -v known=$(KNOWN_ISSUES) "$$summary"

# Make starts its goals in the order given, so the top-level tests, whose
# harness builds are the longest chain, go ahead of the unit tests.
test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(BUILD)/test/top.result $(UNIT_RESULTS) || true
	@$(call test_summary,$(UNIT_RESULTS) $(BUILD)/test/top.result)

test-one:
	@test -n "$(TEST)" || { echo "FAIL test-one needs TEST=name"; exit 1; }
ifneq ($(call unit_list,$(TEST)),)
	@$(MAKE) --no-print-directory $(BUILD)/unit/$(TEST)/result
	@cat $(BUILD)/unit/$(TEST)/result; grep -q '^PASS' $(BUILD)/unit/$(TEST)/result
else
	@$(MAKE) --no-print-directory $(BUILD)/test/top.result TOP_TESTS=$(TEST)
	@grep -E '^(PASS|FAIL) ' $(BUILD)/test/top.result; grep -qx 'PASS $(TEST)' $(BUILD)/test/top.result
endif

include dv/coverage.mk

# PROTOCOL MODEL
ifneq ($(wildcard $(MODEL_MK)),)
include $(MODEL_MK)
else
model:
	@echo "FAIL model: $(MODEL_MK) is missing"; exit 1
endif

# FORMAL PROOFS
FORMAL_MK := dv/formal/formal.mk
ifneq ($(wildcard $(FORMAL_MK)),)
include $(FORMAL_MK)
else
formal:
	@echo "FAIL formal: $(FORMAL_MK) is missing"; exit 1
endif

# CONTINUOUS INTEGRATION
# make ci runs the jobs of lint, elab, test and formal and the coverage unit
# models under one job server. Run as separate steps, each step ends on its
# longest job while the other cores wait. Make starts a target only on a pass
# over its goals, and a pass over every other job would hold back the large
# harness's compile until most of them had started. The large build's harness
# and runs, the longest chain, therefore go to a make of their own beside the
# rest. Its checker lint only reads the harness's log, so it comes last. make
# coverage-report then reads what the runs left.
CI_FIRST_BUILD ?= large
CI_FIRST_LINT = lint-assert-$(shell echo $(CI_FIRST_BUILD) | tr a-z A-Z)
CI_FIRST = $(filter $(TB_OUT)/$(CI_FIRST_BUILD)/%,$(TB_RESULTS))
CI_REST = $(filter-out $(CI_FIRST),$(TB_RESULTS)) $(FORMAL_RESULTS) \
  $(if $(strip $(COVERAGE_UNITS)),coverage-units) $(ELAB_TARGETS) \
  $(filter-out $(CI_FIRST_LINT),$(LINT_TARGETS)) $(UNIT_RESULTS)

.PHONY: ci-first ci-rest
ci:
	@test -n "$(FORMAL_RUNS)" || { echo "FAIL formal: no proof in $(FORMAL_DIR)"; exit 1; }
	@$(SBY) --version 2> /dev/null | head -1 || echo "FAIL formal: $(SBY) not found"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget ci-first ci-rest || status=1; \
	$(if $(filter $(CI_FIRST_LINT),$(LINT_TARGETS)),$(MAKE) --no-print-directory $(CI_FIRST_LINT) || status=1;) \
	$(call test_summary,$(UNIT_RESULTS) $(TB_RESULTS)) || status=1; \
	$(FORMAL_SUMMARY) || status=1; \
	exit $$status

ci-first:
	@$(if $(strip $(CI_FIRST)),$(MAKE) --no-print-directory -k $(CI_FIRST),true)

ci-rest:
	@$(MAKE) --no-print-directory -k -Otarget $(CI_REST)

# SYNTHESIS AND LAYOUT
$(BUILD)/dmsc_files.txt: FORCE
	@mkdir -p $(@D)
	@awk -v files_only=1 "$$flatten" $(RTL_LIST) > $@

SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr

# Built flat, the whole large build needs more than 20 GB in synthesis. The slice is kept as a
# block and built apart, once for all slices, which holds the run to about 10 GB. Logic is not
# optimized across a slice's ports.
SYNTH_BLOCKS ?= $(if $(filter dmsc_top,$(TOP)),dmsc_slice)

synth: $(BUILD)/dmsc_files.txt
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@$(SYNTH_CMD) $(TOP) $(SYNTH_DIR) syn/constraints.sdc $< "DMSC_ASAP7_MACROS" "" "$(SYNTH_BLOCKS)" > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -40 $(SYNTH_DIR)/synth.log; echo "FAIL synth"; exit 1; }
	@grep -qE '^-?[0-9.e+-]+$$' $(SYNTH_DIR)/worst_slack.txt || { echo "FAIL synth: no worst slack"; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt
	@if [ -s $(SYNTH_DIR)/failing_groups.txt ]; then cat $(SYNTH_DIR)/failing_groups.txt; fi
	@if awk '{ exit !($$1 >= 1e29) }' $(SYNTH_DIR)/worst_slack.txt; then \
	  echo "FAIL synth: no path was timed"; exit 1; \
	fi
	@if awk '{ exit !($$1 < 0) }' $(SYNTH_DIR)/worst_slack.txt; then \
	  echo "FAIL synth: negative slack at the slow corner"; exit 1; \
	fi

# The layout build is past the cell count that the flow takes whole, so it is
# laid out unit by unit, each from the same settings and constraints. A unit is
# a module, or an instance of the top whose parameters differ from its module's
# defaults, named without its u_ prefix.
PNR_UNITS ?= dmsc_tag_pipe dmsc_host_port dmsc_data_array \
  dmsc_request_router ack_xbar snprsp_xbar wdat_xbar snoop_xbar comp_xbar line_xbar \
  dmsc_mem_xbar_read dmsc_mem_xbar_write dmsc_axi_master dmsc_regs dmsc_maint \
  dmsc_maint_walker dmsc_snoop_engine dmsc_mem_req dmsc_tracker dmsc_send dmsc_line_buffer \
  dmsc_bandwidth_regulator
PNR_DEFINES := DMSC_BUILD_PNR DMSC_ASAP7_MACROS

# UNIT PARAMETERS
# The values that the layout build's instances pass, where they differ from the
# module's defaults (4 hosts, 2 slices, 2 memory ports, 64 trackers).
PNR_TOP_ack_xbar := dmsc_routed_xbar
PNR_TOP_snprsp_xbar := dmsc_routed_xbar
PNR_TOP_wdat_xbar := dmsc_routed_xbar
PNR_TOP_snoop_xbar := dmsc_channel_xbar
PNR_TOP_comp_xbar := dmsc_routed_xbar
PNR_TOP_line_xbar := dmsc_routed_xbar
PNR_PARAMS_ack_xbar := INPUTS=4 OUTPUTS=2 WIDTH=14 DEST_W=4 OUTPUT_REG=1
PNR_PARAMS_snprsp_xbar := INPUTS=4 OUTPUTS=2 WIDTH=17 DEST_W=4 OUTPUT_REG=1
PNR_PARAMS_wdat_xbar := INPUTS=4 OUTPUTS=2 WIDTH=308 DEST_W=4 OUTPUT_REG=1
PNR_PARAMS_snoop_xbar := INPUTS=2 OUTPUTS=4 WIDTH=55 OUTPUT_REG=0 INPUT_SLOT=0
PNR_PARAMS_comp_xbar := INPUTS=2 OUTPUTS=4 WIDTH=22 DEST_W=6 OUTPUT_REG=0
PNR_PARAMS_line_xbar := INPUTS=2 OUTPUTS=4 WIDTH=542 DEST_W=6 OUTPUT_REG=0 DATA_LAG=1
PNR_PARAMS_dmsc_mem_xbar_read := SLICES=2 MEM_PORTS=2
PNR_PARAMS_dmsc_mem_xbar_write := SLICES=2 MEM_PORTS=2
PNR_PARAMS_dmsc_axi_master := SLICES=2
PNR_PARAMS_dmsc_regs := HOSTS=4 POINTERS=4 SLICES=2 CACHE_WAYS=8 CACHE_SETS=128 DIR_WAYS=8 \
  DIR_SETS=64 TRACKERS=64 EVICT_TRACKERS=8 MAINT_TRACKERS=4 MEM_PORTS=2 CLASSES=4 PREFETCH_TRACKERS=8
PNR_PARAMS_dmsc_bandwidth_regulator := SLICES=2 CLASSES=4
PNR_PARAMS_dmsc_data_array := TAG_W=6 TAG_GROUPS=4

# REDUCED UNITS
# The tracker has 76,131 cells after synthesis with the layout build's 64
# trackers, past the 40,000 that the flow takes whole, and is laid out and
# proved with 32 trackers (4 for evictions and 2 for maintenance, as on the
# full-map build).
PNR_PARAMS_dmsc_tracker := TRACKERS=32 EVICT_TRACKERS=4 MAINT_TRACKERS=2

# UNIT FLOW SETTINGS
# The crossbars carrying data and the send unit have more pins than the die's
# edge holds at the common utilization, so their dies are sized for the pins.
PNR_FLOW_wdat_xbar := CORE_UTILIZATION=18
PNR_FLOW_line_xbar := CORE_UTILIZATION=12
PNR_FLOW_dmsc_send := CORE_UTILIZATION=20

# The register block's hold repair leaves its fast corner with no margin, and the
# routed wires then took one endpoint 0.5 ps under. Its repair aims 20 ps over.
PNR_FLOW_dmsc_regs := HOLD_SLACK_MARGIN=20

# The memory request unit's macros go in one row along the bottom of the die. Left to
# the macro placer with the port clock following the tree, they stacked two deep along
# the left edge in front of about 1,200 pins, and global routing could not cross them.
PNR_FLOW_dmsc_mem_req := MACRO_PLACEMENT_TCL=$(abspath syn/macro_row.tcl)

# EQUIVALENCE FROM RESET
# Synthesis drops registers of these units that it finds constant (fixed fields
# of the error log's records, for one), and the proof from every power-up state
# ends without an answer on them. Their proof starts from the reset instead.
PNR_PROOF_FROM_RESET := dmsc_regs dmsc_tracker

pnr_top = $(or $(PNR_TOP_$(1)),$(1))

pnr: $(addprefix pnr-,$(PNR_UNITS)) gate-reset
	@$(MAKE) --no-print-directory gate-test

pnr-%: $(BUILD)/dmsc_files.txt FORCE
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/netlist
	@$(SYNTH_CMD) $(call pnr_top,$*) $(PNR_DIR)/$*/netlist syn/constraints.sdc $< "$(PNR_DEFINES)" "$(PNR_PARAMS_$*)" \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -40 $(PNR_DIR)/$*/synth.log; echo "FAIL $* synthesis"; exit 1; }
	@$(FLOW_CMD) SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/netlist/$(call pnr_top,$*).v) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(call pnr_top,$*) \
	  $(PNR_FLOW_$*) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -40 $(PNR_DIR)/$*/flow.log; echo "FAIL $* layout flow"; exit 1; }
	@python3 syn/layout_check.py $(PNR_DIR)/$* $(call pnr_top,$*)
	$(call EQUIVALENCE_ROUTED,$(PNR_DIR)/$*/equivalence,$(PNR_DIR)/$*/results/asap7/$(call pnr_top,$*)/base/6_final.v,$(addprefix -D,$(PNR_DEFINES)),$(call pnr_top,$*),$(PNR_DIR)/$*/netlist/stages,$(PNR_PARAMS_$*),$(if $(filter $*,$(PNR_PROOF_FROM_RESET)),rst))

# GATE LEVEL
# The whole layout build's netlist starts from unknown values and must leave
# reset with every control output known.
GATE_DIR := $(BUILD)/gate
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate-reset: $(BUILD)/dmsc_files.txt
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate-reset: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)/netlist
	@$(SYNTH_CMD) $(TOP) $(GATE_DIR)/netlist syn/constraints.sdc $< "$(PNR_DEFINES)" > $(GATE_DIR)/synth.log 2>&1 \
	  || { tail -40 $(GATE_DIR)/synth.log; echo "FAIL gate-reset synthesis"; exit 1; }
	@printf '%s\n' +incdir+rtl $(addprefix -D,$(PNR_DEFINES)) $(CELL_MODELS) -f $(MACRO_MODELS) \
	  $(GATE_DIR)/netlist/$(TOP).v dv/gate/tb_top_reset.sv > $(GATE_DIR)/files.f
	@if $(call GATE_SIM_RUN,$(GATE_DIR)/files.f,$(GATE_DIR)/status) > $(GATE_DIR)/run.log 2>&1 \
	  && grep -q '^PASS' $(GATE_DIR)/run.log; then \
	  echo "ok    layout build netlist leaves reset with its control outputs known"; \
	else \
	  tail -20 $(GATE_DIR)/run.log; echo "FAIL layout build netlist leaves reset with its control outputs known"; exit 1; \
	fi

# GATE-LEVEL TOP-LEVEL TEST
# The top-level harness runs one test on the layout build's netlist from
# gate-reset, with random start values, and its reference model checks every
# read. The simulator's Verilator front end builds it with the platform's cell
# models, sequential tables included. The netlist has no monitors, so the
# directory view check is off, and stand-ins for their DPI functions let the
# harness link.
GATE_TEST ?= random_mix
GATE_TEST_DIR := $(BUILD)/gate_test
GATE_TEST_JOBS ?= 2
GATE_TEST_OPTIONS = -Wno-fatal -Wno-lint -Wno-style --quiet --x-assign unique --x-initial unique \
  --top-module $(TOP) --prefix Vdmsc_top \
  -CFLAGS "$(TB_CXX_FLAGS) -I$(abspath $(TB_OUT)/small) $(addprefix -D,$(PNR_DEFINES))" \
  $(CELL_MODELS) -f $(MACRO_MODELS) $(GATE_DIR)/netlist/$(TOP).v dv/gate/tb_gate_dpi.sv \
  $(abspath $(TB_SOURCES)) --Mdir $(GATE_TEST_DIR)/obj -o dmsc_tb

gate-test: $(TB_OUT)/small/dmsc_config_gen.h
	@test -s $(GATE_DIR)/netlist/$(TOP).v || { echo "FAIL gate-test: no layout build netlist, run make gate-reset"; exit 1; }
	@rm -rf $(GATE_TEST_DIR) && mkdir -p $(GATE_TEST_DIR)
	@$(call GATE_HARNESS_BUILD,$(GATE_TEST_OPTIONS),$(GATE_TEST_JOBS)) > $(GATE_TEST_DIR)/build.log 2>&1 \
	  || { tail -20 $(GATE_TEST_DIR)/build.log; echo "FAIL gate-test build"; exit 1; }
	@if timeout $(TB_TIMEOUT) $(GATE_TEST_DIR)/obj/dmsc_tb +test=$(GATE_TEST) +no_directory_view $(TB_RUN_ARGS) \
	    > $(GATE_TEST_DIR)/run.log 2>&1 && grep -q '^RESULT PASS' $(GATE_TEST_DIR)/run.log; then \
	  grep -E '^INFO [0-9]+ cycles' $(GATE_TEST_DIR)/run.log; \
	  echo "ok    layout build netlist passes $(GATE_TEST)"; \
	else \
	  tail -20 $(GATE_TEST_DIR)/run.log; echo "FAIL layout build netlist passes $(GATE_TEST)"; exit 1; \
	fi

# MUTANTS
mutants:
	@JOBS=$(JOBS) bash dv/mutants/run.sh all

mutants-ci:
	@JOBS=$(JOBS) bash dv/mutants/run.sh ci

# Rows proved equivalent, one eqy setup each
mutants-prove:
	@status=0; for config in dv/mutants/m*.eqy; do \
	  JOBS=$(JOBS) bash dv/mutants/prove.sh $$(basename $$config .eqy) || status=1; \
	done; exit $$status

clean:
	rm -rf $(BUILD) obj_dir
