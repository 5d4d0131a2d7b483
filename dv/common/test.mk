COMMON_FILELIST ?= rtl/common/common.f
COMMON_SEED ?= 1

COMMON_BUILD = $(BUILD)/common
COMMON_SOURCES = $(COMMON_FILELIST) rtl/macros/macros.f dv/common/tb.f

UNIT_TESTS += test-common
COVERAGE_DATA += $(COMMON_BUILD)/coverage.dat

.PHONY: test-common test-common-build test-common-verilator test-common-sim lint-common

$(COMMON_BUILD)/files.f: $(COMMON_SOURCES)
	@mkdir -p $(@D)
	cat $^ >$@

$(COMMON_BUILD)/tb: $(COMMON_BUILD)/files.f $(LMJ_RTL) $(wildcard dv/common/*.sv dv/common/*.vlt)
	$(call verilator_build,$@,--coverage-line --top-module tb rtl/common/common.vlt dv/common/tb.vlt -f $<)

test-common-build: $(COMMON_BUILD)/tb

test-common: test-common-verilator test-common-sim

test-common-verilator: $(COMMON_BUILD)/tb
	$(call run_check,common,$< +verilator+seed+$(COMMON_SEED) +verilator+coverage+file+$(COMMON_BUILD)/coverage.dat)

test-common-sim: $(COMMON_BUILD)/files.f
	$(call run_check,common-sim,$(call sim_command,$<,tb,$(COMMON_SEED),))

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
	$(foreach top,$(COMMON_LINT_TOPS),\
	  $(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	    -f rtl/macros/macros.f --top-module $(subst :, ,$(top)) &&) true
	$(foreach top,$(COMMON_LINT_TOPS),\
	  $(SLANG) -q -f $(COMMON_FILELIST) -f rtl/macros/macros.f \
	    --top $(firstword $(subst :, ,$(top))) \
	    $(patsubst -G%,-G %,$(wordlist 2,9,$(subst :, ,$(top)))) &&) true
	$(foreach top,$(COMMON_LINT_TOPS),\
	  $(call elab_check,$(COMMON_FILELIST),$(firstword $(subst :, ,$(top))),\
	    $(patsubst -G%,-G %,$(wordlist 2,9,$(subst :, ,$(top))))) &&) true

UNIT_TESTS += test-common-counts
.PHONY: test-common-counts
test-common-counts: test-common
	$(call count_match,common-counts,$(RESULTS)/common:$(RESULTS)/common-sim)
