BUILD ?= build
VERILATOR ?= verilator
COMMON_FILELIST ?= rtl/common/common.f
COMMON_SEED ?= 1
COMMON_JOBS ?= 0

COMMON_BUILD = $(BUILD)/common
COMMON_SOURCES = $(COMMON_FILELIST) rtl/macros/macros.f dv/common/tb.f

UNIT_TESTS += test-common

.PHONY: test-common lint-common

test-common:
	mkdir -p $(COMMON_BUILD)
	$(VERILATOR) --binary --timing --assert --coverage-line -j $(COMMON_JOBS) \
	  --top-module tb rtl/common/common.vlt dv/common/tb.vlt \
	  $(foreach list,$(COMMON_SOURCES),-f $(list)) \
	  -Mdir $(COMMON_BUILD)/obj -o tb
	$(call lmj_sim_closing,$(COMMON_BUILD)/obj/tb +verilator+seed+$(COMMON_SEED) \
	  +verilator+coverage+file+$(COMMON_BUILD)/coverage.dat)
	cat $(COMMON_SOURCES) > $(COMMON_BUILD)/files.f
	$(call sim_run,$(COMMON_BUILD)/files.f,tb,$(COMMON_SEED),)

# every unit on its own, at the shapes that pick each storage kind
COMMON_LINT_TOPS = \
  lmj_rst_sync \
  lmj_rr_arbiter \
  lmj_fifo:-GDepth=5 \
  lmj_fifo_sram:-GDepth=16384 \
  lmj_ram_sp:-GWidth=24:-GDepth=100 \
  lmj_ram_sp:-GWidth=40:-GDepth=8192 \
  lmj_ram_1r1w:-GWidth=16:-GDepth=64 \
  lmj_ram_1r1w:-GWidth=64:-GDepth=200 \
  lmj_ram_1r1w:-GWidth=32:-GDepth=512:-GBankedByMsb=1

lint-common:
	mkdir -p $(COMMON_BUILD)
	grep -v '^rtl/lmj_pkg.sv' $(COMMON_FILELIST) > $(COMMON_BUILD)/units.f
	$(foreach top,$(COMMON_LINT_TOPS),\
	  $(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	    -f rtl/macros/macros.f --top-module $(subst :, ,$(top)) &&) true
	$(foreach top,$(COMMON_LINT_TOPS),\
	  slang -q -f $(COMMON_FILELIST) -f rtl/macros/macros.f \
	    --top $(firstword $(subst :, ,$(top))) \
	    $(patsubst -G%,-G %,$(wordlist 2,9,$(subst :, ,$(top)))) &&) true
	$(foreach top,$(COMMON_LINT_TOPS),\
	  $(call elab_check,$(COMMON_FILELIST),$(firstword $(subst :, ,$(top))),\
	    $(patsubst -G%,-G %,$(wordlist 2,9,$(subst :, ,$(top))))) &&) true
