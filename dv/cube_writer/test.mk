COMMON_FILELIST ?= rtl/common/common.f
MACRO_FILELIST ?= rtl/macros/macros.f
CUBE_WRITER_SEED ?= 1

CUBE_WRITER_BUILD = $(BUILD)/cube_writer

# writer alone, and writer through the LPDDR port, each also with the 9/7 stripe
# at one sample a clock
CUBE_WRITER_RUNS = alone port alone-97 port-97
cube_writer_args_alone =
cube_writer_args_port = +through_port
cube_writer_args_alone-97 = +case97
cube_writer_args_port-97 = +case97 +through_port

UNIT_TESTS += test-cube-writer
COVERAGE_DATA += $(foreach run,$(CUBE_WRITER_RUNS),$(CUBE_WRITER_BUILD)/coverage_$(run).dat)

.PHONY: test-cube-writer test-cube-writer-build lint-cube-writer

$(CUBE_WRITER_BUILD)/files.f: $(COMMON_FILELIST) $(MACRO_FILELIST) dv/cube_writer/rtl.f dv/cube_writer/tb.f
	@mkdir -p $(@D)
	cat $^ >$@

$(CUBE_WRITER_BUILD)/tb: $(CUBE_WRITER_BUILD)/files.f $(LMJ_RTL) $(wildcard dv/cube_writer/*.sv dv/common/*.sv)
	$(call verilator_build,$@,-Wno-lint -Wno-style --coverage-line --top-module tb rtl/common/common.vlt -f $<)

test-cube-writer-build: $(CUBE_WRITER_BUILD)/tb

define cube_writer_run
.PHONY: test-cube-writer-verilator-$(1) test-cube-writer-sim-$(1)
test-cube-writer-verilator-$(1): $(CUBE_WRITER_BUILD)/tb
	$$(call run_check,cube-writer-$(1),$$< +seed=$(CUBE_WRITER_SEED) $(cube_writer_args_$(1)) \
	  +verilator+coverage+file+$(CUBE_WRITER_BUILD)/coverage_$(1).dat)

test-cube-writer-sim-$(1): $(CUBE_WRITER_BUILD)/files.f
	$$(call run_check,cube-writer-sim-$(1),$$(call sim_command,$$<,tb,$(CUBE_WRITER_SEED),\
	  +seed=$(CUBE_WRITER_SEED) $(cube_writer_args_$(1))))
endef

$(foreach run,$(CUBE_WRITER_RUNS),$(eval $(call cube_writer_run,$(run))))

test-cube-writer: $(foreach run,$(CUBE_WRITER_RUNS),test-cube-writer-verilator-$(run) test-cube-writer-sim-$(run))

lint-cube-writer:
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	  -f $(MACRO_FILELIST) -f dv/cube_writer/rtl.f --top-module lmj_cube_writer
	$(SLANG) -q -f $(COMMON_FILELIST) -f $(MACRO_FILELIST) -f dv/cube_writer/rtl.f --top lmj_cube_writer

UNIT_TESTS += test-cube-writer-counts
.PHONY: test-cube-writer-counts
test-cube-writer-counts: test-cube-writer
	$(call count_match,cube-writer-counts,\
	  $(foreach run,alone port,$(RESULTS)/cube-writer-$(run):$(RESULTS)/cube-writer-sim-$(run)))
