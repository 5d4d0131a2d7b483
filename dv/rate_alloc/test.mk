LMJ_PKG ?= rtl/lmj_pkg.sv
RATE_ALLOC_BUILD := $(BUILD)/rate_alloc
RATE_ALLOC_SEEDS ?= 1 2 3 4 5 6

UNIT_TESTS += test-rate-alloc
COVERAGE_DATA += $(foreach seed,$(RATE_ALLOC_SEEDS),$(RATE_ALLOC_BUILD)/coverage_$(seed).dat)

.PHONY: test-rate-alloc test-rate-alloc-build

$(RATE_ALLOC_BUILD)/files.f: rtl/common/common.f rtl/macros/macros.f dv/rate_alloc/tb.f
	@mkdir -p $(@D)
	{ echo $(LMJ_PKG); grep -v '^rtl/lmj_pkg.sv$$' rtl/common/common.f; \
	  cat rtl/macros/macros.f dv/rate_alloc/tb.f; } >$@

$(RATE_ALLOC_BUILD)/tb: $(RATE_ALLOC_BUILD)/files.f $(LMJ_RTL) $(wildcard dv/rate_alloc/*.sv dv/common/*.sv)
	$(call verilator_build,$@,--coverage-line --top-module tb -f $< rtl/common/common.vlt rtl/ctrl/ctrl.vlt)

test-rate-alloc-build: $(RATE_ALLOC_BUILD)/tb

# every seed in Verilator, and from a random start state in the four-state simulator
define rate_alloc_seed
.PHONY: test-rate-alloc-verilator-$(1) test-rate-alloc-sim-$(1)
test-rate-alloc-verilator-$(1): $(RATE_ALLOC_BUILD)/tb
	$$(call run_check,rate-alloc-$(1),$$< +seed=$(1) +verilator+coverage+file+$(RATE_ALLOC_BUILD)/coverage_$(1).dat)

test-rate-alloc-sim-$(1): $(RATE_ALLOC_BUILD)/files.f
	$$(call run_check,rate-alloc-sim-$(1),$$(call sim_command_random,$$<,tb,$(1),dut,+seed=$(1)))
endef

$(foreach seed,$(RATE_ALLOC_SEEDS),$(eval $(call rate_alloc_seed,$(seed))))

test-rate-alloc: $(foreach seed,$(RATE_ALLOC_SEEDS),test-rate-alloc-verilator-$(seed) test-rate-alloc-sim-$(seed))

# the simulator's runs start the unit from random state, and still close with the same count
UNIT_TESTS += test-rate-alloc-counts
.PHONY: test-rate-alloc-counts
test-rate-alloc-counts: test-rate-alloc
	$(call count_match,rate-alloc-counts,\
	  $(foreach seed,$(RATE_ALLOC_SEEDS),$(RESULTS)/rate-alloc-$(seed):$(RESULTS)/rate-alloc-sim-$(seed)))
