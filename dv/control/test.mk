LMJ_PKG ?= rtl/lmj_pkg.sv
CONTROL_BUILD := $(BUILD)/control
CONTROL_SEEDS ?= 1 2 3
CONTROL_C :=

UNIT_TESTS += test-control

.PHONY: test-control

# every seed in Verilator and in the four-state simulator, with line and branch coverage from Verilator
test-control:
	@mkdir -p $(CONTROL_BUILD)
	{ echo $(LMJ_PKG); grep -v '^rtl/lmj_pkg.sv$$' rtl/common/common.f; \
	  cat rtl/macros/macros.f dv/control/tb.f; } > $(CONTROL_BUILD)/files.f
	$(VERILATOR) --binary --timing --assert --coverage-line -j 0 --top-module tb \
	  -Mdir $(CONTROL_BUILD)/obj -f $(CONTROL_BUILD)/files.f $(CONTROL_C) \
	  rtl/common/common.vlt rtl/ctrl/ctrl.vlt -o tb
	@for seed in $(CONTROL_SEEDS); do \
	  $(CONTROL_BUILD)/obj/tb +seed=$$seed +verilator+coverage+file+$(CONTROL_BUILD)/coverage_$$seed.dat \
	    | tee $(CONTROL_BUILD)/verilator_$$seed.log | grep -E 'passed|FAIL' || exit 1; \
	  grep -q ' 0 failed' $(CONTROL_BUILD)/verilator_$$seed.log || exit 1; \
	done
	@for seed in $(CONTROL_SEEDS); do \
	  $(call sim_run,$(CONTROL_BUILD)/files.f,tb,$$seed,$(CONTROL_C) +seed=$$seed) || exit 1; \
	done
