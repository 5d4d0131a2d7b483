# line and branch coverage of the RTL, merged over the unit tests and the top-level test

PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_GOAL ?= 90

# name, make target, data folder under $(BUILD), sources that make the data stale
COVERAGE_SHARED = rtl/lmj_pkg.sv,rtl/common,rtl/macros,dv/common/tb_random.sv
COVERAGE_DWT = $(COVERAGE_SHARED),rtl/dwt,dv/model/dwt_ref.py
COVERAGE_RUNS = \
  common:test-common:common:$(COVERAGE_SHARED),dv/common \
  ingest:test-ingest:ingest:$(COVERAGE_SHARED),rtl/ingest,dv/ingest \
  dwt_along:test-dwt-along:dwt_along:$(COVERAGE_DWT),dv/dwt_along \
  dwt_spectral:test-dwt-spectral:dwt_stages/spectral:$(COVERAGE_DWT),dv/dwt_spectral \
  dwt_cross:test-dwt-cross:dwt_stages/cross:$(COVERAGE_DWT),dv/dwt_cross,dv/dwt_spectral \
  cube_writer:test-cube-writer:cube_writer:$(COVERAGE_SHARED),rtl/cube,dv/cube_writer \
  cube_loader:test-cube-loader:cube_loader:$(COVERAGE_SHARED),rtl/cube,dv/cube_loader \
  lpddr_port:test-lpddr-port:lpddr_port:$(COVERAGE_SHARED),rtl/cube,dv/lpddr_port \
  coder:test-coder:coder:$(COVERAGE_SHARED),rtl/lane,dv/coder \
  sequencer:test-sequencer-verilator:sequencer:$(COVERAGE_SHARED),rtl/lane,dv/sequencer \
  lane:test-lane:lane/top:$(COVERAGE_SHARED),rtl/lane,dv/lane,dv/model \
  lane_coder:test-lane-coder:lane/coder:$(COVERAGE_SHARED),rtl/lane,dv/lane,dv/model \
  control:test-control:control:$(COVERAGE_SHARED),rtl/ctrl,dv/control \
  packetizer:test-packetizer:packetizer:$(COVERAGE_SHARED),rtl/ctrl,dv/packetizer \
  top:test-top:top/ci:rtl,dv/top,dv/model

COVERAGE_UNITS = \
  ingest:rtl/ingest \
  transform:rtl/dwt \
  cube_path:rtl/cube \
  lane:rtl/lane \
  control_packetizer:rtl/ctrl \
  infrastructure:rtl/common,rtl/top,rtl/lmj_pkg.sv

COVERAGE_ARGS = --build $(BUILD) --out $(COVERAGE_BUILD) --goal $(COVERAGE_GOAL) \
  --rtl rtl --skip rtl/macros --exclusions dv/coverage/exclusions.txt \
  --verilator-coverage $(VERILATOR_COVERAGE) \
  $(foreach run,$(COVERAGE_RUNS),--run $(run)) $(foreach unit,$(COVERAGE_UNITS),--unit $(unit))

.PHONY: coverage coverage-report coverage-selftest

# runs every test whose data is missing or older than its sources, then merges
coverage:
	@+$(PYTHON) dv/coverage/coverage.py $(COVERAGE_ARGS) --make "$(MAKE)"

# merges the data already in the build folder
coverage-report:
	@$(PYTHON) dv/coverage/coverage.py $(COVERAGE_ARGS) --no-run

# the merge itself, on a probe whose missed lines and arms are marked in its source
COVERAGE_PROBE = dv/coverage/selftest/lmj_coverage_probe.sv

coverage-selftest:
	@mkdir -p $(COVERAGE_BUILD)/selftest/data
	$(VERILATOR) --binary --timing --coverage-line --top-module lmj_coverage_probe $(COVERAGE_PROBE) \
	  -Mdir $(COVERAGE_BUILD)/selftest/obj -o probe >$(COVERAGE_BUILD)/selftest/build.log 2>&1
	$(COVERAGE_BUILD)/selftest/obj/probe \
	  +verilator+coverage+file+$(COVERAGE_BUILD)/selftest/data/probe.dat >/dev/null
	$(PYTHON) dv/coverage/selftest/check.py $(COVERAGE_BUILD)/selftest
