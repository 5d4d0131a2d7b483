COMMON_FILELIST ?= rtl/common/common.f
MACRO_FILELIST ?= rtl/macros/macros.f
CUBE_LOADER_SEED ?= 1

CUBE_LOADER_BUILD = $(BUILD)/cube_loader

UNIT_TESTS += test-cube-loader
COVERAGE_DATA += $(CUBE_LOADER_BUILD)/coverage.dat

.PHONY: test-cube-loader test-cube-loader-build test-cube-loader-verilator test-cube-loader-sim lint-cube-loader

$(CUBE_LOADER_BUILD)/files.f: $(COMMON_FILELIST) $(MACRO_FILELIST) dv/cube_loader/rtl.f dv/cube_loader/tb.f
	@mkdir -p $(@D)
	cat $^ >$@

$(CUBE_LOADER_BUILD)/tb: $(CUBE_LOADER_BUILD)/files.f $(LMJ_RTL) $(wildcard dv/cube_loader/*.sv dv/common/*.sv)
	$(call verilator_build,$@,-Wno-lint -Wno-style --coverage-line --top-module tb rtl/common/common.vlt -f $<)

test-cube-loader-build: $(CUBE_LOADER_BUILD)/tb

test-cube-loader: test-cube-loader-verilator test-cube-loader-sim

test-cube-loader-verilator: $(CUBE_LOADER_BUILD)/tb
	$(call run_check,cube-loader,$< +seed=$(CUBE_LOADER_SEED) \
	  +verilator+coverage+file+$(CUBE_LOADER_BUILD)/coverage.dat)

test-cube-loader-sim: $(CUBE_LOADER_BUILD)/files.f
	$(call run_check,cube-loader-sim,$(call sim_command,$<,tb,$(CUBE_LOADER_SEED),+seed=$(CUBE_LOADER_SEED)))

lint-cube-loader:
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	  -f $(MACRO_FILELIST) -f dv/cube_loader/rtl.f --top-module lmj_cube_loader
	$(SLANG) -q -f $(COMMON_FILELIST) -f $(MACRO_FILELIST) -f dv/cube_loader/rtl.f --top lmj_cube_loader

UNIT_TESTS += test-cube-loader-counts
.PHONY: test-cube-loader-counts
test-cube-loader-counts: test-cube-loader
	$(call count_match,cube-loader-counts,$(RESULTS)/cube-loader:$(RESULTS)/cube-loader-sim)
