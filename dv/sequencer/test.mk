# sequencer unit test, run from the repository root

LMJ_PKG ?= rtl/lmj_pkg.sv
SEQUENCER_SEEDS ?= 1 2 3

SEQUENCER_BUILD := $(BUILD)/sequencer
SEQUENCER_FILES := dv/sequencer/files.f
SEQUENCER_SOURCES := $(filter %.sv,$(shell cat $(SEQUENCER_FILES))) $(shell cat rtl/macros/macros.f)
STORE_SOURCES := rtl/common/lmj_secded_pkg.sv rtl/common/lmj_ram_pkg.sv rtl/common/lmj_ram_macro.sv \
  rtl/common/lmj_secded_enc.sv rtl/common/lmj_secded_dec.sv rtl/common/lmj_ram_check.sv \
  rtl/common/lmj_ram_sp.sv $(shell cat rtl/macros/macros.f) rtl/lane/lmj_lane_store.sv

UNIT_TESTS += test-sequencer
COVERAGE_DATA += $(foreach seed,$(SEQUENCER_SEEDS),$(SEQUENCER_BUILD)/coverage$(seed).dat)

.PHONY: test-sequencer test-sequencer-build test-sequencer-verilator test-sequencer-sim lint-sequencer

$(SEQUENCER_BUILD)/files.f: $(SEQUENCER_FILES) dv/sequencer/test.mk
	@mkdir -p $(@D)
	printf '%s\n' $(LMJ_PKG) >$@
	cat $(SEQUENCER_FILES) >>$@

$(SEQUENCER_BUILD)/tb: $(SEQUENCER_BUILD)/files.f $(LMJ_PKG) $(SEQUENCER_SOURCES) $(LMJ_RTL)
	$(call verilator_build,$@,--coverage-line --top-module tb rtl/common/common.vlt -f $<)

test-sequencer-build: $(SEQUENCER_BUILD)/tb

define sequencer_seed
.PHONY: test-sequencer-verilator-$(1) test-sequencer-sim-$(1)
test-sequencer-verilator-$(1): $(SEQUENCER_BUILD)/tb
	$$(call run_check,sequencer-$(1),$$< +seed=$(1) +verilator+coverage+file+$(SEQUENCER_BUILD)/coverage$(1).dat)

test-sequencer-sim-$(1): $(SEQUENCER_BUILD)/files.f
	$$(call run_check,sequencer-sim-$(1),$$(call sim_command,$$<,tb,$(1),+seed=$(1)))
endef

$(foreach seed,$(SEQUENCER_SEEDS),$(eval $(call sequencer_seed,$(seed))))

test-sequencer-verilator: $(foreach seed,$(SEQUENCER_SEEDS),test-sequencer-verilator-$(seed))
test-sequencer-sim: $(foreach seed,$(SEQUENCER_SEEDS),test-sequencer-sim-$(seed))
test-sequencer: test-sequencer-verilator test-sequencer-sim

lint-sequencer:
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt $(LMJ_PKG) \
	  $(filter-out dv/%,$(SEQUENCER_SOURCES)) --top-module lmj_sequencer
	$(SLANG) -q $(LMJ_PKG) $(filter-out dv/%,$(SEQUENCER_SOURCES)) --top lmj_sequencer
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt $(LMJ_PKG) $(STORE_SOURCES) \
	  --top-module lmj_lane_store
	$(SLANG) -q $(LMJ_PKG) $(STORE_SOURCES) --top lmj_lane_store

UNIT_TESTS += test-sequencer-counts
.PHONY: test-sequencer-counts
test-sequencer-counts: test-sequencer
	$(call count_match,sequencer-counts,\
	  $(foreach seed,$(SEQUENCER_SEEDS),$(RESULTS)/sequencer-$(seed):$(RESULTS)/sequencer-sim-$(seed)))
