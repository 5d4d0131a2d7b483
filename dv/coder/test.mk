# coder unit tests, run from the repository root

LMJ_PKG ?= rtl/lmj_pkg.sv
CODER_BUILD := $(BUILD)/coder
CODER_FILES := dv/coder/files.f
CODER_WAIVERS := rtl/common/common.vlt rtl/lane/lmj_ac_waivers.vlt
CODER_SEEDS ?= 1 2 3

# bench, top and parameters
CODER_BENCHES := lane:tb:-GLanes=1 arbiter:tb:-GLanes=4 recorder:tb_recorder:
CODER_BENCH_NAMES := $(foreach bench,$(CODER_BENCHES),$(firstword $(subst :, ,$(bench))))
coder_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(CODER_BENCHES))))

UNIT_TESTS += test-coder test-coder-sim
COVERAGE_DATA += $(foreach bench,$(CODER_BENCH_NAMES),\
  $(foreach seed,$(CODER_SEEDS),$(CODER_BUILD)/$(bench)/coverage$(seed).dat))

.PHONY: test-coder test-coder-build test-coder-sim

$(CODER_BUILD)/files.f: $(CODER_FILES)
	@mkdir -p $(@D)
	printf '%s\n' $(LMJ_PKG) >$@
	cat $(CODER_FILES) >>$@

# the testbenches mix counters of several widths on purpose
$(CODER_BUILD)/%/tb: $(CODER_BUILD)/files.f $(LMJ_RTL) $(wildcard dv/coder/*.sv)
	$(call verilator_build,$@,--coverage-line --coverage-user -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  --top-module $(call coder_field,$*,2) $(call coder_field,$*,3) $(CODER_WAIVERS) -f $<)

test-coder-build: $(foreach bench,$(CODER_BENCH_NAMES),$(CODER_BUILD)/$(bench)/tb)

define coder_run
.PHONY: test-coder-$(1)-$(2) test-coder-sim-$(1)-$(2)
test-coder-$(1)-$(2): $(CODER_BUILD)/$(1)/tb
	$$(call run_check,coder-$(1)-$(2),$$< +seed=$(2) +verilator+coverage+file+$(CODER_BUILD)/$(1)/coverage$(2).dat)

test-coder-sim-$(1)-$(2): $(CODER_BUILD)/files.f
	$$(call run_check,coder-sim-$(1)-$(2),$$(call sim_command,$$<,$(call coder_field,$(1),2),$(2),\
	  $(call coder_field,$(1),3) +seed=$(2)))
endef

$(foreach bench,$(CODER_BENCH_NAMES),$(foreach seed,$(CODER_SEEDS),$(eval $(call coder_run,$(bench),$(seed)))))

test-coder: $(foreach bench,$(CODER_BENCH_NAMES),$(foreach seed,$(CODER_SEEDS),test-coder-$(bench)-$(seed)))
test-coder-sim: $(foreach bench,$(CODER_BENCH_NAMES),$(foreach seed,$(CODER_SEEDS),test-coder-sim-$(bench)-$(seed)))

UNIT_TESTS += test-coder-counts
.PHONY: test-coder-counts
test-coder-counts: test-coder test-coder-sim
	$(call count_match,coder-counts,$(foreach bench,$(CODER_BENCH_NAMES),\
	  $(foreach seed,$(CODER_SEEDS),$(RESULTS)/coder-$(bench)-$(seed):$(RESULTS)/coder-sim-$(bench)-$(seed))))
