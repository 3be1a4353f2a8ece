# SOAK
# Random tests on many seeds and longer runs, outside CI. Each run is one build, test
# and seed, and a failing run leaves its log beside its result.
SOAK_BUILDS ?= $(TB_BUILDS)
SOAK_TESTS ?= random_mix random_hot random_reset random_soak
SOAK_SEEDS ?= 9
SOAK_FIRST_SEED ?= 1001
SOAK_SCALE ?= 3
SOAK_TIMEOUT ?= 3600
SOAK_OUT := $(BUILD)/soak

SOAK_SEED_LIST := $(shell seq $(SOAK_FIRST_SEED) $$(($(SOAK_FIRST_SEED) + $(SOAK_SEEDS) - 1)))
SOAK_RESULTS := $(foreach build,$(SOAK_BUILDS),$(foreach test,$(SOAK_TESTS),$(foreach seed,$(SOAK_SEED_LIST), \
  $(SOAK_OUT)/$(build)/$(test).$(seed).result)))

.PHONY: soak soak-results
soak:
	@mkdir -p $(SOAK_OUT)
	@$(MAKE) --no-print-directory -k -j$(NPROC) soak-results > $(SOAK_OUT)/make.log 2>&1 || true
	@for result in $(SOAK_RESULTS); do \
	  cat $$result 2> /dev/null || echo "FAIL $$result missing"; \
	done > $(SOAK_OUT)/summary.txt
	@grep '^FAIL' $(SOAK_OUT)/summary.txt || true
	@echo "soak: $$(grep -c '^PASS' $(SOAK_OUT)/summary.txt) passed, $$(grep -c '^FAIL' $(SOAK_OUT)/summary.txt) failed"
	@! grep -q '^FAIL' $(SOAK_OUT)/summary.txt

soak-results: $(SOAK_RESULTS)

define soak_rule
$(SOAK_OUT)/$(1)/$(2).$(3).result: $(TB_OUT)/$(1)/build.status
	@mkdir -p $$(@D)
	@if ! grep -qx ok $$<; then echo "FAIL $(1)/$(2) seed $(3) build error"; \
	elif timeout $(SOAK_TIMEOUT) $(TB_OUT)/$(1)/obj/dmsc_tb +test=$(2) +run_scale=$(SOAK_SCALE) \
	    +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
	    $(if $(filter $(1),$(TB_COVERAGE_BUILDS)),+verilator+coverage+file+$$(@D)/$(2).$(3).dat) \
	    > $$(@D)/$(2).$(3).log 2>&1 \
	    && grep -q '^RESULT PASS' $$(@D)/$(2).$(3).log; then \
	  echo "PASS $(1)/$(2) seed $(3)"; \
	else \
	  echo "FAIL $(1)/$(2) seed $(3), see $$(@D)/$(2).$(3).log"; \
	fi > $$@
endef
$(foreach build,$(SOAK_BUILDS),$(foreach test,$(SOAK_TESTS),$(foreach seed,$(SOAK_SEED_LIST), \
  $(eval $(call soak_rule,$(build),$(test),$(seed))))))
