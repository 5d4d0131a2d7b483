# engine wiring rows: part of the top-level CI set on a build without coverage, outside CI

TOP_MUTANT_BUILD ?= $(BUILD)/top/mutant-engine
TOP_MUTANT_TESTS ?= registers main16_lossless main16_rate abort_ingest abort_coding ecc_single \
  descriptor_error
# this fragment is read before dv/top/test.mk, so the prerequisites are listed here
TOP_MUTANT_SOURCES = $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.f rtl/*/*.vlt dv/top/* dv/model/*.cpp dv/model/*.h)
TOP_MUTANT_FLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) --top-module tb \
  --x-assign unique --x-initial unique --output-split-cfuncs 1000 -CFLAGS -std=c++17 -o tb

.PHONY: test-top-mutants test-top-mutants-build

$(TOP_MUTANT_BUILD)/tb: $(TOP_MUTANT_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_MUTANT_FLAGS) $(TOP_WAIVERS) \
	  -f $(TOP_FILELIST) -f $(TOP_MACROS) -f dv/top/tb.f $(TOP_CXX_SOURCES) -Mdir $(@D) >$@.build.log 2>&1 \
	  || { tail -n 30 $@.build.log; exit 1; }

test-top-mutants-build: $(TOP_MUTANT_BUILD)/tb

test-top-mutants: $(TOP_MUTANT_BUILD)/tb
	dv/top/run_tests.sh $< $(BUILD)/top/mutants $(TOP_SEED) $(JOBS) "$(TOP_MUTANT_TESTS)" $(TOP_MUTANT_PLUSARGS)
