# lane testbench against the reference model, run from the repository root

LMJ_PKG ?= rtl/lmj_pkg.sv
LANE_BUILD := $(BUILD)/lane

LANE_COMMON := $(filter-out $(LMJ_PKG) rtl/lmj_pkg.sv,$(filter %.sv,$(shell cat rtl/common/common.f rtl/macros/macros.f)))
LANE_SOURCES := $(LANE_COMMON) $(filter-out $(LMJ_PKG) rtl/lmj_pkg.sv $(LANE_COMMON),$(filter %.sv,$(shell cat rtl/lane/lane.f)))
LANE_WAIVERS := $(wildcard rtl/common/*.vlt rtl/lane/*.vlt)
LANE_TB := dv/lane/tb_lane.sv
LANE_DPI := dv/lane/lane_model.cpp
LANE_DPI_DEPS := dv/lane/lane_dpi.cpp $(addprefix dv/model/,transform.cpp cube.cpp coder.cpp packet.cpp scene.cpp model.hpp lmj_tables.h)

# variant name and options: the whole lane, and the coder alone fed with the
# model's decisions in place of the sequencer
LANE_VARIANTS := top coder
lane_options_top :=
lane_options_coder := -DLMJ_TB_CODER

UNIT_TESTS += test-lane test-lane-coder test-lane-four-state test-lane-coder-four-state
COVERAGE_DATA += $(foreach variant,$(LANE_VARIANTS),$(LANE_BUILD)/$(variant)/coverage.dat)

.PHONY: test-lane test-lane-coder test-lane-four-state test-lane-coder-four-state test-lane-build test-lane-coder-build

$(LANE_BUILD)/files.f: rtl/common/common.f rtl/macros/macros.f rtl/lane/lane.f
	@mkdir -p $(@D)
	printf '%s\n' $(LMJ_PKG) $(LANE_SOURCES) $(LANE_TB) >$@

# width warnings come from the design sources and are judged by the lint target
$(LANE_BUILD)/%/tb: $(LANE_BUILD)/files.f $(LMJ_RTL) $(LANE_TB) $(LANE_DPI) $(LANE_DPI_DEPS)
	$(call verilator_build,$@,--coverage-line --coverage-user --top-module tb_lane -Wno-TIMESCALEMOD -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  -CFLAGS "-std=c++17 -O2" $(lane_options_$*) $(LANE_WAIVERS) -f $< $(abspath $(LANE_DPI)))

test-lane-build: $(LANE_BUILD)/top/tb
test-lane-coder-build: $(LANE_BUILD)/coder/tb

test-lane: $(LANE_BUILD)/top/tb
	$(call run_check,lane,$< +verilator+coverage+file+$(LANE_BUILD)/top/coverage.dat)

test-lane-coder: $(LANE_BUILD)/coder/tb
	$(call run_check,lane-coder,$< +verilator+coverage+file+$(LANE_BUILD)/coder/coverage.dat)

test-lane-four-state: $(LANE_BUILD)/files.f
	$(call run_check,lane-sim,$(call sim_command,$<,tb_lane,1,$(LANE_DPI)))

test-lane-coder-four-state: $(LANE_BUILD)/files.f
	$(call run_check,lane-coder-sim,$(call sim_command,$<,tb_lane,1,$(lane_options_coder) $(LANE_DPI)))

UNIT_TESTS += test-lane-counts
.PHONY: test-lane-counts
test-lane-counts: test-lane test-lane-coder test-lane-four-state test-lane-coder-four-state
	$(call count_match,lane-counts,$(RESULTS)/lane:$(RESULTS)/lane-sim $(RESULTS)/lane-coder:$(RESULTS)/lane-coder-sim)
