# line and branch coverage of the RTL, merged over the unit tests and the top-level tests

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_GOAL ?= 90
COVERAGE_EXCLUSIONS = dv/coverage/exclusions.txt
COVERAGE_UNITS = \
  ingest=rtl/ingest \
  transform=rtl/dwt \
  cube_path=rtl/cube \
  lane=rtl/lane \
  control_packetizer=rtl/ctrl \
  infrastructure=rtl/common,rtl/top,rtl/lmj_pkg.sv
COVERAGE_DATA += $(foreach test,$(TOP_CI_TESTS),$(TOP_BUILD)/ci/$(test).dat)

.PHONY: coverage coverage-report

# the data comes from the test runs of the same make
coverage: test
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@mkdir -p $(COVERAGE_BUILD)
	@missing=0; for data in $(COVERAGE_DATA); do \
	  test -s $$data || { echo "coverage: no data file $$data"; missing=1; }; done; \
	test $$missing -eq 0
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA) \
	  >$(COVERAGE_BUILD)/merge.log 2>&1 || { cat $(COVERAGE_BUILD)/merge.log; exit 1; }
	$(foreach type,line branch,$(VERILATOR_COVERAGE) --filter-type $(type) \
	  --write-info $(COVERAGE_BUILD)/$(type).info $(COVERAGE_BUILD)/merged.dat >>$(COVERAGE_BUILD)/merge.log 2>&1 &&) true
	$(PYTHON) dv/coverage/summary.py --lines $(COVERAGE_BUILD)/line.info --branches $(COVERAGE_BUILD)/branch.info \
	  --exclusions $(COVERAGE_EXCLUSIONS) --goal $(COVERAGE_GOAL) $(foreach unit,$(COVERAGE_UNITS),--unit $(unit))
