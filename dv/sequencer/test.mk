# sequencer unit test, run from the repository root

BUILD ?= build
VERILATOR ?= verilator
LMJ_PKG ?= rtl/lmj_pkg.sv
SEQUENCER_SEEDS ?= 1 2 3

SEQUENCER_BUILD := $(BUILD)/sequencer
SEQUENCER_FILES := dv/sequencer/files.f
SEQUENCER_SOURCES := $(filter %.sv,$(shell cat $(SEQUENCER_FILES))) $(shell cat rtl/macros/macros.f)
STORE_SOURCES := rtl/common/lmj_ram_pkg.sv rtl/common/lmj_ram_macro.sv rtl/common/lmj_ram_sp.sv \
  $(shell cat rtl/macros/macros.f) rtl/lane/lmj_lane_store.sv

SEQUENCER_NO_HOOK := 0 passed, 1 failed

UNIT_TESTS += test-sequencer

.PHONY: test-sequencer test-sequencer-verilator test-sequencer-sim lint-sequencer

test-sequencer: test-sequencer-verilator test-sequencer-sim

$(SEQUENCER_BUILD)/files.f: $(SEQUENCER_FILES) dv/sequencer/test.mk
	@mkdir -p $(@D)
	printf '%s\n' $(LMJ_PKG) >$@
	cat $(SEQUENCER_FILES) >>$@

$(SEQUENCER_BUILD)/obj/tb: $(SEQUENCER_BUILD)/files.f $(LMJ_PKG) $(SEQUENCER_SOURCES)
	$(VERILATOR) --binary --assert --coverage-line -j 0 --top-module tb \
	  -Mdir $(SEQUENCER_BUILD)/obj rtl/common/common.vlt -f $(SEQUENCER_BUILD)/files.f -o tb \
	  >$(SEQUENCER_BUILD)/build.log 2>&1 || { tail -n 30 $(SEQUENCER_BUILD)/build.log; exit 1; }

# every seed must end with its closing line and no failure
test-sequencer-verilator: $(SEQUENCER_BUILD)/obj/tb
	$(foreach seed,$(SEQUENCER_SEEDS),\
	  $(call lmj_sim_closing,$(SEQUENCER_BUILD)/obj/tb +seed=$(seed) \
	    +verilator+coverage+file+$(SEQUENCER_BUILD)/coverage$(seed).dat) &&) true

# four-state, through the simulator hook of the tools include
test-sequencer-sim: $(SEQUENCER_BUILD)/files.f
	@$(if $(filter undefined,$(origin sim_run)),echo "simulator hook sim_run is not defined"; \
	  echo "$(SEQUENCER_NO_HOOK)"; exit 1,true)
	$(foreach seed,$(SEQUENCER_SEEDS),\
	  $(call sim_run,$(SEQUENCER_BUILD)/files.f,tb,$(seed),+seed=$(seed)) &&) true

lint-sequencer:
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt $(LMJ_PKG) \
	  $(filter-out dv/%,$(SEQUENCER_SOURCES)) --top-module lmj_sequencer
	slang -q $(LMJ_PKG) $(filter-out dv/%,$(SEQUENCER_SOURCES)) --top lmj_sequencer
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt $(LMJ_PKG) $(STORE_SOURCES) \
	  --top-module lmj_lane_store
	slang -q $(LMJ_PKG) $(STORE_SOURCES) --top lmj_lane_store
