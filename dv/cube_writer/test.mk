BUILD ?= build
VERILATOR ?= verilator
COMMON_FILELIST ?= rtl/common/common.f
MACRO_FILELIST ?= rtl/macros/macros.f
CUBE_WRITER_SEED ?= 1

CUBE_WRITER_BUILD = $(BUILD)/cube_writer

UNIT_TESTS += test-cube-writer

.PHONY: test-cube-writer lint-cube-writer

test-cube-writer:
	mkdir -p $(CUBE_WRITER_BUILD)
	{ cat $(COMMON_FILELIST) $(MACRO_FILELIST) dv/cube_writer/rtl.f dv/cube_writer/tb.f; } \
	  > $(CUBE_WRITER_BUILD)/files.f
	$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style --coverage-line --coverage-toggle -j 0 \
	  --top-module tb rtl/common/common.vlt -f $(CUBE_WRITER_BUILD)/files.f \
	  -Mdir $(CUBE_WRITER_BUILD)/obj -o tb
	$(call lmj_sim_closing,$(CUBE_WRITER_BUILD)/obj/tb +seed=$(CUBE_WRITER_SEED) \
	  +verilator+coverage+file+$(CUBE_WRITER_BUILD)/coverage.dat)
	$(call lmj_sim_closing,$(CUBE_WRITER_BUILD)/obj/tb +seed=$(CUBE_WRITER_SEED) +through_port \
	  +verilator+coverage+file+$(CUBE_WRITER_BUILD)/coverage_port.dat)
	$(call sim_run,$(CUBE_WRITER_BUILD)/files.f,tb,$(CUBE_WRITER_SEED),+seed=$(CUBE_WRITER_SEED))
	$(call sim_run,$(CUBE_WRITER_BUILD)/files.f,tb,$(CUBE_WRITER_SEED),+seed=$(CUBE_WRITER_SEED) \
	  +through_port)

lint-cube-writer:
	$(VERILATOR) --lint-only -Wall rtl/common/common.vlt -f $(COMMON_FILELIST) \
	  -f $(MACRO_FILELIST) -f dv/cube_writer/rtl.f --top-module lmj_cube_writer
	slang -q -f $(COMMON_FILELIST) -f $(MACRO_FILELIST) -f dv/cube_writer/rtl.f --top lmj_cube_writer
