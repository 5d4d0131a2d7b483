BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= $(shell nproc)
TOP_F := rtl/lmj_engine.f

export BUILD VERILATOR PYTHON

.PHONY: all lint test elab mutants clean tools-check

all: lint test elab

include tools/flow.mk
include $(sort $(wildcard dv/*/test.mk))
include formal/formal.mk
include dv/coverage/coverage.mk
include syn/synth.mk

lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module lmj_engine $(sort $(wildcard rtl/*/*.vlt)) -f rtl/macros/macros.f -f $(TOP_F)
	$(SLANG) --top lmj_engine -f rtl/macros/macros.f -f $(TOP_F) -Werror
	@echo "lint: passed"

test: $(UNIT_TESTS) test-coder-sim test-lane-four-state test-lane-coder-four-state test-top

elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(TOP_F),lmj_engine)

MUTANT_UNITS ?= common lpddr-port ingest dwt-spectral dwt-cross dwt-along cube-writer cube-loader \
  lane coder control packetizer

mutants:
	MUTANT_UNITS="$(MUTANT_UNITS)" $(PYTHON) dv/mutants/run.py --jobs $(JOBS) --build $(BUILD)/mutants

tools-check:
	$(call tools_check)

clean:
	rm -rf $(BUILD)
