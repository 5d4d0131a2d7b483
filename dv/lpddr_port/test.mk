COMMON_FILELIST ?= rtl/common/common.f
LPDDR_PORT_SEED ?= 1

LPDDR_PORT_BUILD = $(BUILD)/lpddr_port
LPDDR_PORT_RTL = rtl/cube/lmj_lpddr_port.sv

UNIT_TESTS += test-lpddr-port
COVERAGE_DATA += $(LPDDR_PORT_BUILD)/coverage.dat

.PHONY: test-lpddr-port test-lpddr-port-build test-lpddr-port-verilator test-lpddr-port-sim lint-lpddr-port

$(LPDDR_PORT_BUILD)/files.f: $(COMMON_FILELIST) dv/lpddr_port/tb.f
	@mkdir -p $(@D)
	{ cat $(COMMON_FILELIST); echo $(LPDDR_PORT_RTL); cat dv/lpddr_port/tb.f; } >$@

$(LPDDR_PORT_BUILD)/tb: $(LPDDR_PORT_BUILD)/files.f $(LMJ_RTL) $(wildcard dv/lpddr_port/*.sv dv/common/*.sv)
	$(call verilator_build,$@,--coverage-line --top-module tb rtl/common/common.vlt -f $<)

test-lpddr-port-build: $(LPDDR_PORT_BUILD)/tb

test-lpddr-port: test-lpddr-port-verilator test-lpddr-port-sim

test-lpddr-port-verilator: $(LPDDR_PORT_BUILD)/tb
	$(call run_check,lpddr-port,$< +verilator+seed+$(LPDDR_PORT_SEED) \
	  +verilator+coverage+file+$(LPDDR_PORT_BUILD)/coverage.dat)

test-lpddr-port-sim: $(LPDDR_PORT_BUILD)/files.f
	$(call run_check,lpddr-port-sim,$(call sim_command,$<,tb,$(LPDDR_PORT_SEED),))

lint-lpddr-port:
	mkdir -p $(LPDDR_PORT_BUILD)
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	  $(LPDDR_PORT_RTL) --top-module lmj_lpddr_port
	$(SLANG) -q -f $(COMMON_FILELIST) $(LPDDR_PORT_RTL) --top lmj_lpddr_port
	{ cat $(COMMON_FILELIST); echo $(LPDDR_PORT_RTL); } > $(LPDDR_PORT_BUILD)/elab.f
	$(call elab_check,$(LPDDR_PORT_BUILD)/elab.f,lmj_lpddr_port,)

UNIT_TESTS += test-lpddr-port-counts
.PHONY: test-lpddr-port-counts
test-lpddr-port-counts: test-lpddr-port
	$(call count_match,lpddr-port-counts,$(RESULTS)/lpddr-port:$(RESULTS)/lpddr-port-sim)
