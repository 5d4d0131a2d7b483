LMJ_PKG ?= rtl/lmj_pkg.sv
RATE_ALLOC_BUILD := $(BUILD)/rate_alloc
RATE_ALLOC_SEEDS ?= 1 2 3 4 5 6
RATE_ALLOC_JOBS ?= 0

UNIT_TESTS += test-rate-alloc

.PHONY: test-rate-alloc

# every seed in Verilator and in the four-state simulator, with line coverage from Verilator
test-rate-alloc:
	@mkdir -p $(RATE_ALLOC_BUILD)
	{ echo $(LMJ_PKG); grep -v '^rtl/lmj_pkg.sv$$' rtl/common/common.f; \
	  cat rtl/macros/macros.f dv/rate_alloc/tb.f; } > $(RATE_ALLOC_BUILD)/files.f
	$(VERILATOR) --binary --timing --assert --coverage-line -j $(RATE_ALLOC_JOBS) --top-module tb \
	  -Mdir $(RATE_ALLOC_BUILD)/obj -f $(RATE_ALLOC_BUILD)/files.f \
	  rtl/common/common.vlt rtl/ctrl/ctrl.vlt -o tb
	@for seed in $(RATE_ALLOC_SEEDS); do \
	  $(RATE_ALLOC_BUILD)/obj/tb +seed=$$seed \
	    +verilator+coverage+file+$(RATE_ALLOC_BUILD)/coverage_$$seed.dat \
	    | tee $(RATE_ALLOC_BUILD)/verilator_$$seed.log | grep -E 'latency|passed|FAIL' || exit 1; \
	  grep -q ' 0 failed' $(RATE_ALLOC_BUILD)/verilator_$$seed.log || exit 1; \
	done
	@for seed in $(RATE_ALLOC_SEEDS); do \
	  $(call sim_run_random,$(RATE_ALLOC_BUILD)/files.f,tb,$$seed,dut,+seed=$$seed) || exit 1; \
	done
