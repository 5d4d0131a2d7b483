CRC32_BUILD := $(BUILD)/crc32
CRC32_SEEDS ?= 1 2 3 4
CRC32_C := dv/packetizer/tb_crc.c

UNIT_TESTS += test-crc32
COVERAGE_DATA += $(foreach seed,$(CRC32_SEEDS),$(CRC32_BUILD)/coverage_$(seed).dat)

.PHONY: test-crc32 test-crc32-build

$(CRC32_BUILD)/files.f: dv/crc32/tb.f
	@mkdir -p $(@D)
	{ echo rtl/lmj_pkg.sv; cat dv/crc32/tb.f; } >$@

$(CRC32_BUILD)/tb: $(CRC32_BUILD)/files.f $(LMJ_RTL) $(CRC32_C) $(wildcard dv/crc32/*.sv dv/common/*.sv)
	$(call verilator_build,$@,--coverage-line --top-module tb -f $< $(abspath $(CRC32_C)) rtl/common/common.vlt rtl/ctrl/ctrl.vlt)

test-crc32-build: $(CRC32_BUILD)/tb

define crc32_seed
.PHONY: test-crc32-verilator-$(1) test-crc32-sim-$(1)
test-crc32-verilator-$(1): $(CRC32_BUILD)/tb
	$$(call run_check,crc32-$(1),$$< +seed=$(1) +verilator+coverage+file+$(CRC32_BUILD)/coverage_$(1).dat)

test-crc32-sim-$(1): $(CRC32_BUILD)/files.f
	$$(call run_check,crc32-sim-$(1),$$(call sim_command,$$<,tb,$(1),$(CRC32_C) +seed=$(1)))
endef

$(foreach seed,$(CRC32_SEEDS),$(eval $(call crc32_seed,$(seed))))

test-crc32: $(foreach seed,$(CRC32_SEEDS),test-crc32-verilator-$(seed) test-crc32-sim-$(seed))

UNIT_TESTS += test-crc32-counts
.PHONY: test-crc32-counts
test-crc32-counts: test-crc32
	$(call count_match,crc32-counts,$(foreach seed,$(CRC32_SEEDS),$(RESULTS)/crc32-$(seed):$(RESULTS)/crc32-sim-$(seed)))
