# spectral and cross-track transform stages

DWT_JOBS ?= $(JOBS)
DWT_STAGE_RUN = $(PYTHON) dv/dwt_spectral/run.py --jobs $(DWT_JOBS)
DWT_STAGE_BUILD = $(BUILD)/dwt_stages
DWT_SIM_BUILD = $(BUILD)/dwt_stages_sim
DWT_SIM_CASE = l3_b16_full
DWT_PACKAGE_ARG = $(if $(DWT_PACKAGE),--package $(DWT_PACKAGE))
DWT_SIM_ARGS = +bands=16 +stripes=2 +seed=13 +stall=0 +gap=0 +abort_stripe=-1 +abort_after=0
DWT_STAGE_CASES = l1_b16_full l1_b16_random l1_b256_full l1_b256_random l2_b16_full l2_b16_random \
  l2_b256_full l2_b256_random l3_b16_full l3_b16_random l3_b256_full l3_b256_random l2_b16_abort \
  l3_b32_abort_early

UNIT_TESTS += test-dwt-spectral test-dwt-cross test-dwt-spectral-sim test-dwt-cross-sim
COVERAGE_DATA += $(foreach stage,spectral cross,\
  $(foreach case,$(DWT_STAGE_CASES),$(DWT_STAGE_BUILD)/$(stage)/$(case)/coverage.dat))

.PHONY: test-dwt-spectral test-dwt-cross test-dwt-spectral-sim test-dwt-cross-sim \
  test-dwt-spectral-build test-dwt-cross-build

test-dwt-spectral-build test-dwt-cross-build: test-dwt-%-build:
	$(DWT_STAGE_RUN) --stage $* --build $(DWT_STAGE_BUILD) $(DWT_PACKAGE_ARG) --build-only

test-dwt-spectral test-dwt-cross: test-dwt-%:
	$(call run_check,dwt-$*,$(DWT_STAGE_RUN) --stage $* --build $(DWT_STAGE_BUILD) $(DWT_PACKAGE_ARG))

# one case of each stage in the simulator, judged by the same comparison
test-dwt-spectral-sim test-dwt-cross-sim: test-dwt-%-sim:
	$(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) --prepare
	@mkdir -p $(DWT_SIM_BUILD)/$*
	@cp dv/dwt_$*/tb.f $(DWT_SIM_BUILD)/$*/files.f
	$(call run_check,dwt-$*-sim,( $(call sim_command,$(DWT_SIM_BUILD)/$*/files.f,tb,13,$(DWT_SIM_ARGS) \
	  +dir=$(DWT_SIM_BUILD)/$*/$(DWT_SIM_CASE)) >$(DWT_SIM_BUILD)/$*.log 2>&1; status=$$?; \
	  $(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) \
	    --check $(DWT_SIM_BUILD)/$*.log && exit $$status ))
