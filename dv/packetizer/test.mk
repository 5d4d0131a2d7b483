LMJ_PKG ?= rtl/lmj_pkg.sv
PACKETIZER_BUILD := $(BUILD)/packetizer
PACKETIZER_SEEDS ?= 1 2 3 4 5 6 7 8
PACKETIZER_C := dv/packetizer/tb_crc.c

UNIT_TESTS += test-packetizer

.PHONY: test-packetizer

# every seed in Verilator and in the four-state simulator, with line and branch coverage from Verilator
test-packetizer:
	@mkdir -p $(PACKETIZER_BUILD)
	{ echo $(LMJ_PKG); grep -v '^rtl/lmj_pkg.sv$$' rtl/common/common.f; \
	  cat rtl/macros/macros.f dv/packetizer/tb.f; } > $(PACKETIZER_BUILD)/files.f
	$(VERILATOR) --binary --timing --assert --coverage-line -j 0 --top-module tb \
	  -Mdir $(PACKETIZER_BUILD)/obj -f $(PACKETIZER_BUILD)/files.f $(PACKETIZER_C) \
	  rtl/common/common.vlt rtl/ctrl/ctrl.vlt -o tb
	@for seed in $(PACKETIZER_SEEDS); do \
	  $(PACKETIZER_BUILD)/obj/tb +seed=$$seed +verilator+coverage+file+$(PACKETIZER_BUILD)/coverage_$$seed.dat \
	    | tee $(PACKETIZER_BUILD)/verilator_$$seed.log | grep -E 'passed|FAIL' || exit 1; \
	  grep -q ' 0 failed' $(PACKETIZER_BUILD)/verilator_$$seed.log || exit 1; \
	done
	@for seed in $(PACKETIZER_SEEDS); do \
	  $(call sim_run,$(PACKETIZER_BUILD)/files.f,tb,$$seed,$(PACKETIZER_C) +seed=$$seed) || exit 1; \
	done
