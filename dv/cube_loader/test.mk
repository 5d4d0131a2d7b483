BUILD ?= build
VERILATOR ?= verilator
COMMON_FILELIST ?= rtl/common/common.f
MACRO_FILELIST ?= rtl/macros/macros.f
CUBE_LOADER_SEED ?= 1

CUBE_LOADER_BUILD = $(BUILD)/cube_loader

UNIT_TESTS += test-cube-loader

.PHONY: test-cube-loader lint-cube-loader

test-cube-loader:
	mkdir -p $(CUBE_LOADER_BUILD)
	{ cat $(COMMON_FILELIST) $(MACRO_FILELIST) dv/cube_loader/rtl.f dv/cube_loader/tb.f; } \
	  > $(CUBE_LOADER_BUILD)/files.f
	$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style --coverage-line --coverage-toggle -j 0 \
	  --top-module tb rtl/common/common.vlt -f $(CUBE_LOADER_BUILD)/files.f \
	  -Mdir $(CUBE_LOADER_BUILD)/obj -o tb
	$(call lmj_sim_closing,$(CUBE_LOADER_BUILD)/obj/tb +seed=$(CUBE_LOADER_SEED) \
	  +verilator+coverage+file+$(CUBE_LOADER_BUILD)/coverage.dat)
	$(call sim_run,$(CUBE_LOADER_BUILD)/files.f,tb,$(CUBE_LOADER_SEED),+seed=$(CUBE_LOADER_SEED))

lint-cube-loader:
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	  -f $(MACRO_FILELIST) -f dv/cube_loader/rtl.f --top-module lmj_cube_loader
	slang -q -f $(COMMON_FILELIST) -f $(MACRO_FILELIST) -f dv/cube_loader/rtl.f --top lmj_cube_loader
