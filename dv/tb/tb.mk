# SETTINGS
VERILATOR ?= verilator
BUILD ?= build
NPROC ?= $(shell nproc)
TEST_SEED ?= 1

# A hung design fails on the host models' cycle watchdog and the tests' wait limits, so this
# wall-clock limit only stops a harness that no longer advances the clock. It is about six
# times the 412 s of processor time that the longest run, large/random_maint, took in make
# test-one while the tracker checker still compared every pair of trackers, so a run on a
# loaded two-core machine stays well inside it.
TB_TIMEOUT ?= 2400
TB_BUILD_JOBS ?= $(NPROC)

# Under a parallel make the runs and the harness compiles take their slots from
# the caller's job server, so make test stays within its job count. Six harness
# builds of eight compile jobs each once ran out of memory.
TB_IN_JOBSERVER = $(findstring jobserver,$(MAKEFLAGS))
TB_JOBS_FLAG = $(if $(TB_IN_JOBSERVER),,-j$(NPROC))
TB_BUILD_JOBS_FLAG = $(if $(TB_IN_JOBSERVER),,-j$(TB_BUILD_JOBS))

# Line, branch and cover property counts are kept by the harnesses of the builds
# whose data make coverage reads. The small build runs the most tests. The other
# harnesses are built without them, because a counter on every line slows every
# run and the large build's runs are already the longest in CI.
# The counters keep Verilator from splitting some always blocks, so these
# harnesses report a combinational loop through the tag decision that the plain
# design does not have. The warning is left out here, and make lint still looks
# for loops in every build without the counters.
TB_COVERAGE ?= --coverage-line --coverage-user -Wno-UNOPTFLAT
TB_COVERAGE_BUILDS ?= small

TB_DIR := dv/tb
TB_OUT := $(BUILD)/tb
TB_CASES := $(sort $(wildcard dv/tests/cases/*.case))
TB_SOURCES := $(filter-out $(TB_DIR)/unit_test.cpp,$(wildcard $(TB_DIR)/*.cpp))
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) dv/include/dmsc_defs.h
TB_RTL_FILES := $(shell find rtl -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.f' 2> /dev/null)
TB_CHECKER_LISTS := $(sort $(wildcard rtl/checkers/*_checkers.f)) $(wildcard rtl/checkers/monitors.f)
TB_VERILATOR_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2> /dev/null)

# BUILDS
TB_BUILDS := large small wide fullmap oneslice manyslice
TB_DEFINE_large :=
TB_DEFINE_small := DMSC_BUILD_SMALL
TB_DEFINE_wide := DMSC_BUILD_WIDE
TB_DEFINE_fullmap := DMSC_BUILD_FULLMAP
TB_DEFINE_oneslice := DMSC_BUILD_ONESLICE
TB_DEFINE_manyslice := DMSC_BUILD_MANYSLICE

# TESTS
TB_DIRECTED := read_shared read_own read_once write_no_snoop write_back write_back_cancel \
  clean_evict snoop_inv snoop_data comp_ack illegal_opcode read_error_poison registers reset_idle \
  read_once_by_owner \
  dr1_dirty_owner_drop dr2_sharer_write dr2_owner_write dr3_evict_then_write_around \
  dr5_same_line_ack_sweep dr6_bresp_poison
TB_RANDOM := random_mix random_hot random_reset
TB_TARGETS := hit_latency ownership_contention
TB_POINTER_LIMITED := zero_broadcast broadcast_counter broadcast_then_silent_drop
TB_CORNER := dir_evict_writeback_race dirty_double_bit_read dirty_single_bit_read tag_bit_errors \
  trackers_full_writebacks first_cycle_after_reset

TB_ERROR_LOG := errors_same_cycle overflow_before_clear error_record_entry flush_corrected_word rewrite_second_upset rewrite_clean_double
TB_REMOVAL_DIRECTED := removal_owed_compack removal_deferred_eviction removal_lost_entry
TB_INTERLEAVE := slice_spread

TB_TESTS_small := $(TB_DIRECTED) $(TB_RANDOM) $(TB_TARGETS) $(TB_CORNER) $(TB_ERROR_LOG) $(TB_REMOVAL_DIRECTED) $(TB_INTERLEAVE) fault_inject_smoke \
  maint_refused busy_set_deadlock removal_poison_zero prefetch_failed_overflow full_write_clears_failed \
  snoop_data_clears_failed
TB_TESTS_large := $(TB_DIRECTED) $(TB_RANDOM) $(TB_TARGETS) $(TB_CORNER) $(TB_POINTER_LIMITED) bandwidth dr13_miss_bandwidth \
  sequential_read
TB_TESTS_wide := $(TB_DIRECTED) $(TB_RANDOM) $(TB_TARGETS) $(TB_CORNER) $(TB_POINTER_LIMITED) $(TB_ERROR_LOG) $(TB_REMOVAL_DIRECTED) $(TB_INTERLEAVE) \
  snoop_data_clears_failed
TB_TESTS_fullmap := $(TB_DIRECTED) $(TB_RANDOM) $(TB_TARGETS) $(TB_CORNER) $(TB_ERROR_LOG) $(TB_REMOVAL_DIRECTED) $(TB_INTERLEAVE)
TB_TESTS_oneslice := $(TB_DIRECTED) $(TB_RANDOM) $(TB_TARGETS) $(TB_CORNER)
TB_TESTS_manyslice := $(TB_DIRECTED) $(TB_RANDOM) $(TB_TARGETS) $(TB_CORNER) $(TB_POINTER_LIMITED) $(TB_INTERLEAVE)

# Reset, protocol error, maintenance status and removal credit rules at the ports. The removal
# and host error tests also run on the 64-host build, whose highest host sits in HOST_ENABLE_HI
# and fills the host field of an error record.
TB_PORT_RULES := reset_first_cycle_accept protocol_errors_same_cycle host_errors_same_cause maint_status_end \
  removal_reenable_credits
TB_TESTS_small += $(TB_PORT_RULES)
TB_TESTS_wide += removal_reenable_credits host_errors_same_cause

# Class, way mask and bandwidth regulation tests. The directed ones run on the small
# and 64-host builds, and the random one on every build, kept short on the large build.
TB_CLASSES := wp5_class_out_of_range wp_empty_mask wp_one_way_mask wp_all_pending wp_mask_change wp_class_change \
  wp_isolation wp1_no_allocate_dirty_snoop wp4_evict_disjoint_masks wp3_wait_bound bw_accuracy bw_neighbour \
  bw_all_hits bw_enable_toggle bw_removal bw_reset bw_lost_state_charge wp_illegal_head
TB_TESTS_small += $(TB_CLASSES)
TB_TESTS_wide += $(TB_CLASSES) wp2_starved_host
TB_TESTS_fullmap += wp5_class_out_of_range
TB_TESTS_oneslice += wp5_class_out_of_range
TB_TESTS_manyslice += wp5_class_out_of_range
$(foreach build,$(TB_BUILDS),$(eval TB_TESTS_$(build) += random_classes))

# Maintenance tests run on every build.
TB_MAINTENANCE := flush_range invalidate_range host_removal scrub random_maint random_removal maint_reset
$(foreach build,$(TB_BUILDS),$(eval TB_TESTS_$(build) += $(TB_MAINTENANCE)))

# Prefetch streams and targets run on every build with a detector, the regulation variants
# where their own tests run. On the one-slice build, which has none, prefetch_stream checks
# that enabling does nothing.
TB_PREFETCH_STREAM := prefetch_stream prefetch_region_end prefetch_two_streams prefetch_random prefetch_hit_latency \
  ownership_contention_prefetch
TB_TESTS_small += $(TB_PREFETCH_STREAM) bw_accuracy_prefetch wp3_wait_bound_prefetch
TB_TESTS_wide += $(TB_PREFETCH_STREAM) prefetch_all_hosts bw_accuracy_prefetch wp3_wait_bound_prefetch
TB_TESTS_fullmap += $(TB_PREFETCH_STREAM)
TB_TESTS_manyslice += $(TB_PREFETCH_STREAM)
TB_TESTS_large += prefetch_stream prefetch_random prefetch_all_hosts prefetch_hit_latency ownership_contention_prefetch
TB_TESTS_oneslice += prefetch_stream

# The random prefetch test runs on every build with a stride detector.
TB_PREFETCH_RANDOM := random_prefetch
$(foreach build,large small wide fullmap manyslice,$(eval TB_TESTS_$(build) += $(TB_PREFETCH_RANDOM)))

# Prefetch races, limits and errors, on every build with a stride detector.
TB_PREFETCH_RACE := prefetch_race_reads prefetch_race_writes prefetch_race_maintenance prefetch_invalidate_range \
  prefetch_ownership_chain prefetch_ownership_conflict prefetch_directory_victim prefetch_budget prefetch_masks \
  prefetch_poison prefetch_ecc prefetch_counters prefetch_enable_change prefetch_removal_saturated prefetch_reset \
  prefetch_class_change
$(foreach build,large small wide fullmap manyslice,$(eval TB_TESTS_$(build) += $(TB_PREFETCH_RACE)))

# A case file names its build on a config line; any runs on the small and large builds.
tb_case_config = $(or $(shell sed -n 's/^config[ \t]*\([a-z]*\).*/\1/p' $(1) | head -1),any)
tb_case_builds = $(if $(filter any,$(1)),small large,$(1))
$(foreach case,$(TB_CASES),$(foreach build,$(call tb_case_builds,$(call tb_case_config,$(case))), \
  $(eval TB_CASE_RUNS_$(build) += $(basename $(notdir $(case))))))

# Make starts the runs in the order listed, so the large build, whose harness
# and runs take longest, comes first and the longest tests lead each build.
TB_LONG_TESTS := random_maint flush_range errors_same_cycle invalidate_range random_removal rewrite_clean_double \
  scrub host_removal maint_reset sequential_read bandwidth dr13_miss_bandwidth random_mix random_reset random_hot \
  random_classes wp2_starved_host bw_accuracy busy_set_deadlock
tb_long_first = $(foreach test,$(TB_LONG_TESTS),$(filter $(test),$(1))) $(filter-out $(TB_LONG_TESTS),$(1))

TB_ALL_RUNS := tb_unit $(foreach build,$(TB_BUILDS),$(addprefix $(build)/,$(call tb_long_first,$(TB_TESTS_$(build))) \
  $(addprefix case_,$(TB_CASE_RUNS_$(build)))))
TB_RUNS := $(if $(TOP_TESTS),$(filter $(TOP_TESTS),$(TB_ALL_RUNS)),$(TB_ALL_RUNS))
TB_RESULTS := $(foreach run,$(TB_RUNS),$(if $(filter tb_unit,$(run)),$(TB_OUT)/unit/result, \
  $(TB_OUT)/$(dir $(run))run/$(notdir $(run)).result))

# Verilator emits the logic of every instance as functions of its own, up to 20000
# statements long by default, and the compiler's time grows faster than the
# length of a function. Split at 1000 statements, the wide harness built in 735
# instead of 870 processor seconds with the model at -O1 (make
# build/tb/wide/build.status).
TB_SPLIT_FLAGS := --output-split-cfuncs 1000

# Hierarchical verilation does not suit this harness. The RAM wrappers' DPI
# exports would be defined twice at link time, and the block wrappers add
# UNOPTFLAT warnings to the log that the checker lint reads.

TB_VERILATOR_FLAGS := --cc --exe -Wall -Wno-fatal --assert --quiet --output-groups 4 $(TB_SPLIT_FLAGS) \
  --x-assign unique --x-initial unique --top-module dmsc_top --prefix Vdmsc_top \
  $(wildcard rtl/lint_waivers.vlt rtl/simulation.vlt)
TB_CXX_FLAGS := -std=c++17 -I$(abspath dv/include) -I$(abspath $(TB_DIR))

# The generated model is large and mostly straight-line code, so a light
# optimization level saves more build time than it costs at run time. Its
# construction code runs once and is not optimized. The harness is small and
# does most of the work per cycle, so it keeps -O2. With g++ 12 at -Og against
# -O1 the wide harness builds in 479 instead of 621 processor seconds, and its
# random_mix, random_maint, ownership_contention, scrub and host_removal runs
# take 50 seconds either way. clang 14 took 493 at -O1, and at -O0 it built the
# small harness in 184 instead of 341 but ran those tests five times as long.
TB_MODEL_OPT := CXX=g++ LINK=g++ OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_HARNESS_OBJECTS := $(notdir $(TB_SOURCES:.cpp=.o))
TB_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(TEST_SEED) +seed=$(TEST_SEED)

.PHONY: test-top tb-results tb-list tb-force
tb-force:

test-top:
	@mkdir -p $(TB_OUT)
	@$(MAKE) --no-print-directory -k $(TB_JOBS_FLAG) tb-results > $(TB_OUT)/make.log 2>&1 || true
	@for result in $(TB_RESULTS); do \
	  cat $$result 2> /dev/null || echo "FAIL $$result missing"; \
	done | tee $(TB_OUT)/summary.txt
	@! grep -q '^FAIL' $(TB_OUT)/summary.txt

tb-results: $(TB_RESULTS)

tb-list:
	@for run in $(TB_ALL_RUNS); do echo $$run; done

# HARNESS PER BUILD
# The configuration header is translated from the shipped Verilog defines, so
# the harness and the design read the same values.
define tb_build_rules
$(TB_OUT)/$(1)/dmsc_config_gen.h: rtl/dmsc_config.vh
	@mkdir -p $$(@D)
	@sed -e 's/^`ifndef/#ifndef/' -e 's/^`ifdef/#ifdef/' -e 's/^`elsif \(.*\)/#elif defined(\1)/' \
	  -e 's/^`else/#else/' -e 's/^`endif/#endif/' -e 's/^`define/#define/' $$< > $$@

TB_VERILATE_$(1) = $(VERILATOR) $(TB_VERILATOR_FLAGS) $(if $(TB_DEFINE_$(1)),+define+$(TB_DEFINE_$(1))) \
  $(if $(filter $(1),$(TB_COVERAGE_BUILDS)),$(TB_COVERAGE)) \
  -CFLAGS "$(TB_CXX_FLAGS) -I$(abspath $(TB_OUT)/$(1)) $(if $(TB_DEFINE_$(1)),-D$(TB_DEFINE_$(1)))" \
  -f rtl/dmsc.f $(addprefix -f ,$(TB_CHECKER_LISTS)) $(abspath $(TB_SOURCES)) --Mdir $(TB_OUT)/$(1)/obj -o dmsc_tb

# The command is kept in a file that changes only when the command does.
$(TB_OUT)/$(1)/verilate.cmd: tb-force
	@mkdir -p $$(@D)
	@echo '$$(TB_VERILATE_$(1)) $(TB_MODEL_OPT)' > $$@.new
	@if cmp -s $$@.new $$@; then rm $$@.new; else mv $$@.new $$@; fi

$(TB_OUT)/$(1)/verilate.status: $(TB_RTL_FILES) $(TB_OUT)/$(1)/dmsc_config_gen.h $(TB_OUT)/$(1)/verilate.cmd
	@rm -f $(TB_OUT)/$(1)/build.status
	@if $$(TB_VERILATE_$(1)) > $(TB_OUT)/$(1)/verilate.log 2>&1; then echo ok > $$@; else echo error > $$@; fi

# The harness alone recompiles when only the testbench changes.
$(TB_OUT)/$(1)/build.status: $(TB_OUT)/$(1)/verilate.status $(TB_SOURCES) $(TB_HEADERS)
	@if grep -qx ok $$< && $(MAKE) --no-print-directory -C $(TB_OUT)/$(1)/obj -f Vdmsc_top.mk \
	    $$(TB_BUILD_JOBS_FLAG) $(TB_MODEL_OPT) --eval='$(TB_HARNESS_OBJECTS): override OPT_FAST = -O2' \
	    dmsc_tb > $(TB_OUT)/$(1)/build.log 2>&1; \
	then echo ok > $$@; else echo error > $$@; fi
endef
$(foreach build,$(TB_BUILDS),$(eval $(call tb_build_rules,$(build))))

# RUNS
# A run passes only when the harness exits 0 and prints its own pass line. A run
# of a build with coverage writes its counts beside its result, and the counts of
# an earlier run are removed first so that a crash leaves none behind.
tb_coverage_file = $(TB_OUT)/$(1)/run/$(2).dat
tb_coverage_args = $(if $(filter $(1),$(TB_COVERAGE_BUILDS)),+verilator+coverage+file+$(call tb_coverage_file,$(1),$(2)))

define tb_run
@mkdir -p $(TB_OUT)/$(1)/run; rm -f $(call tb_coverage_file,$(1),$(2)); \
if ! grep -qx ok $(TB_OUT)/$(1)/build.status; then \
  echo "FAIL $(1)/$(2) build error, see $(TB_OUT)/$(1)/verilate.log and build.log"; \
else \
  timeout $(TB_TIMEOUT) $(TB_OUT)/$(1)/obj/dmsc_tb $(3) $(TB_RUN_ARGS) $(call tb_coverage_args,$(1),$(2)) \
    > $(TB_OUT)/$(1)/run/$(2).log 2>&1; \
  status=$$$$?; \
  if [ $$$$status -eq 124 ]; then echo "FAIL $(1)/$(2) time-out, see $(TB_OUT)/$(1)/run/$(2).log"; \
  elif [ $$$$status -ne 0 ] || ! grep -q '^RESULT PASS' $(TB_OUT)/$(1)/run/$(2).log; then echo "FAIL $(1)/$(2)"; \
  else echo "PASS $(1)/$(2)"; fi; \
fi > $(TB_OUT)/$(1)/run/$(2).result
endef

define tb_test_rule
$(TB_OUT)/$(1)/run/$(2).result: $(TB_OUT)/$(1)/build.status tb-force
	$(call tb_run,$(1),$(2),+test=$(2))
endef

define tb_case_rule
$(TB_OUT)/$(1)/run/case_$(2).result: $(TB_OUT)/$(1)/build.status dv/tests/cases/$(2).case tb-force
	$(call tb_run,$(1),case_$(2),+case=dv/tests/cases/$(2).case)
endef

$(foreach build,$(TB_BUILDS),$(foreach test,$(TB_TESTS_$(build)),$(eval $(call tb_test_rule,$(build),$(test)))))
$(foreach build,$(TB_BUILDS),$(foreach case,$(TB_CASE_RUNS_$(build)),$(eval $(call tb_case_rule,$(build),$(case)))))

# MODEL SELF-TEST
# The reference, host and memory models are checked against scripted messages
# without the design.
$(TB_OUT)/unit/result: $(TB_SOURCES) $(TB_HEADERS) $(TB_DIR)/unit_test.cpp $(TB_OUT)/small/dmsc_config_gen.h tb-force
	@mkdir -p $(@D)
	@if ! $(CXX) -O2 $(TB_CXX_FLAGS) -Wall -isystem $(TB_VERILATOR_ROOT)/include -I$(TB_OUT)/small \
	    -DDMSC_BUILD_SMALL $(addprefix $(TB_DIR)/,unit_test.cpp host_model.cpp reference_model.cpp class_model.cpp \
	    memory_model.cpp common.cpp messages.cpp stride_model.cpp) $(TB_VERILATOR_ROOT)/include/verilated.cpp \
	    $(TB_VERILATOR_ROOT)/include/verilated_threads.cpp -o $(@D)/unit_test > $(@D)/build.log 2>&1; then \
	  echo "FAIL tb_unit build error, see $(@D)/build.log"; \
	elif timeout 60 $(@D)/unit_test > $(@D)/run.log 2>&1 && grep -q '^RESULT PASS' $(@D)/run.log; then \
	  echo "PASS tb_unit"; \
	else \
	  echo "FAIL tb_unit"; \
	fi > $@
