LMJ_PKG ?= rtl/lmj_pkg.sv
CONTROL_BUILD := $(BUILD)/control
CONTROL_SEEDS ?= 1 2 3

UNIT_TESTS += test-control
COVERAGE_DATA += $(foreach seed,$(CONTROL_SEEDS),$(CONTROL_BUILD)/coverage_$(seed).dat)

.PHONY: test-control test-control-build

$(CONTROL_BUILD)/files.f: rtl/common/common.f rtl/macros/macros.f dv/control/tb.f
	@mkdir -p $(@D)
	{ echo $(LMJ_PKG); grep -v '^rtl/lmj_pkg.sv$$' rtl/common/common.f; \
	  cat rtl/macros/macros.f dv/control/tb.f; } >$@

$(CONTROL_BUILD)/tb: $(CONTROL_BUILD)/files.f $(LMJ_RTL) $(wildcard dv/control/*.sv dv/control/*.vlt dv/common/*.sv)
	$(call verilator_build,$@,--coverage-line --top-module tb -f $< rtl/common/common.vlt rtl/ctrl/ctrl.vlt dv/control/tb.vlt)

test-control-build: $(CONTROL_BUILD)/tb

define control_seed
.PHONY: test-control-verilator-$(1) test-control-sim-$(1)
test-control-verilator-$(1): $(CONTROL_BUILD)/tb
	$$(call run_check,control-$(1),$$< +seed=$(1) +verilator+coverage+file+$(CONTROL_BUILD)/coverage_$(1).dat)

test-control-sim-$(1): $(CONTROL_BUILD)/files.f
	$$(call run_check,control-sim-$(1),$$(call sim_command,$$<,tb,$(1),+seed=$(1)))
endef

$(foreach seed,$(CONTROL_SEEDS),$(eval $(call control_seed,$(seed))))

test-control: $(foreach seed,$(CONTROL_SEEDS),test-control-verilator-$(seed) test-control-sim-$(seed))

UNIT_TESTS += test-control-counts
.PHONY: test-control-counts
test-control-counts: test-control
	$(call count_match,control-counts,$(foreach seed,$(CONTROL_SEEDS),$(RESULTS)/control-$(seed):$(RESULTS)/control-sim-$(seed)))
