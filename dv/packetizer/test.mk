LMJ_PKG ?= rtl/lmj_pkg.sv
PACKETIZER_BUILD := $(BUILD)/packetizer
PACKETIZER_SEEDS ?= 1 2 3 4 5 6 7 8
PACKETIZER_C := dv/packetizer/tb_crc.c

UNIT_TESTS += test-packetizer
COVERAGE_DATA += $(foreach seed,$(PACKETIZER_SEEDS),$(PACKETIZER_BUILD)/coverage_$(seed).dat)

.PHONY: test-packetizer test-packetizer-build

$(PACKETIZER_BUILD)/files.f: rtl/common/common.f rtl/macros/macros.f dv/packetizer/tb.f
	@mkdir -p $(@D)
	{ echo $(LMJ_PKG); grep -v '^rtl/lmj_pkg.sv$$' rtl/common/common.f; \
	  cat rtl/macros/macros.f dv/packetizer/tb.f; } >$@

$(PACKETIZER_BUILD)/tb: $(PACKETIZER_BUILD)/files.f $(LMJ_RTL) $(PACKETIZER_C) \
  $(wildcard dv/packetizer/*.sv dv/common/*.sv)
	$(call verilator_build,$@,--coverage-line --top-module tb -f $< $(abspath $(PACKETIZER_C)) \
	  rtl/common/common.vlt rtl/ctrl/ctrl.vlt)

test-packetizer-build: $(PACKETIZER_BUILD)/tb

define packetizer_seed
.PHONY: test-packetizer-verilator-$(1) test-packetizer-sim-$(1)
test-packetizer-verilator-$(1): $(PACKETIZER_BUILD)/tb
	$$(call run_check,packetizer-$(1),$$< +seed=$(1) +verilator+coverage+file+$(PACKETIZER_BUILD)/coverage_$(1).dat)

test-packetizer-sim-$(1): $(PACKETIZER_BUILD)/files.f
	$$(call run_check,packetizer-sim-$(1),$$(call sim_command,$$<,tb,$(1),$(PACKETIZER_C) +seed=$(1)))
endef

$(foreach seed,$(PACKETIZER_SEEDS),$(eval $(call packetizer_seed,$(seed))))

# a stripe flag that reaches the record while a packet waits for ring room
.PHONY: test-packetizer-verilator-late-flag test-packetizer-sim-late-flag
test-packetizer-verilator-late-flag: $(PACKETIZER_BUILD)/tb
	$(call run_check,packetizer-late-flag,$< +seed=1 +late_flag \
	  +verilator+coverage+file+$(PACKETIZER_BUILD)/coverage_late_flag.dat)

test-packetizer-sim-late-flag: $(PACKETIZER_BUILD)/files.f
	$(call run_check,packetizer-sim-late-flag,$(call sim_command,$<,tb,1,$(PACKETIZER_C) +seed=1 +late_flag))

test-packetizer: $(foreach seed,$(PACKETIZER_SEEDS),test-packetizer-verilator-$(seed) test-packetizer-sim-$(seed)) \
  test-packetizer-verilator-late-flag test-packetizer-sim-late-flag

# every seed closes with the same number of checks in both simulators
UNIT_TESTS += test-packetizer-counts
.PHONY: test-packetizer-counts
test-packetizer-counts: test-packetizer
	$(call count_match,packetizer-counts,\
	  $(foreach seed,$(PACKETIZER_SEEDS),$(RESULTS)/packetizer-$(seed):$(RESULTS)/packetizer-sim-$(seed)))
