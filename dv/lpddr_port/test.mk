BUILD ?= build
VERILATOR ?= verilator
COMMON_FILELIST ?= rtl/common/common.f
LPDDR_PORT_SEED ?= 1

LPDDR_PORT_BUILD = $(BUILD)/lpddr_port
LPDDR_PORT_RTL = rtl/cube/lmj_lpddr_port.sv

UNIT_TESTS += test-lpddr-port

.PHONY: test-lpddr-port lint-lpddr-port

test-lpddr-port:
	mkdir -p $(LPDDR_PORT_BUILD)
	$(VERILATOR) --binary --timing --assert --coverage-line -j 0 \
	  --top-module tb rtl/common/common.vlt -f $(COMMON_FILELIST) $(LPDDR_PORT_RTL) \
	  -f dv/lpddr_port/tb.f -Mdir $(LPDDR_PORT_BUILD)/obj -o tb
	$(call lmj_sim_closing,$(LPDDR_PORT_BUILD)/obj/tb +verilator+seed+$(LPDDR_PORT_SEED) \
	  +verilator+coverage+file+$(LPDDR_PORT_BUILD)/coverage.dat)
	{ cat $(COMMON_FILELIST); echo $(LPDDR_PORT_RTL); cat dv/lpddr_port/tb.f; } \
	  > $(LPDDR_PORT_BUILD)/files.f
	$(call sim_run,$(LPDDR_PORT_BUILD)/files.f,tb,$(LPDDR_PORT_SEED),)

lint-lpddr-port:
	mkdir -p $(LPDDR_PORT_BUILD)
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	  $(LPDDR_PORT_RTL) --top-module lmj_lpddr_port
	slang -q -f $(COMMON_FILELIST) $(LPDDR_PORT_RTL) --top lmj_lpddr_port
	{ cat $(COMMON_FILELIST); echo $(LPDDR_PORT_RTL); } > $(LPDDR_PORT_BUILD)/elab.f
	$(call elab_check,$(LPDDR_PORT_BUILD)/elab.f,lmj_lpddr_port,)
