# spectral and cross-track transform stages

DWT_STAGE_RUN = $(PYTHON) dv/dwt_spectral/run.py
DWT_STAGE_BUILD = $(BUILD)/dwt_stages
DWT_SIM_BUILD = $(BUILD)/dwt_stages_sim
DWT_SIM_CASE = l3_b16_full
DWT_PACKAGE_ARG = $(if $(DWT_PACKAGE),--package $(DWT_PACKAGE))
DWT_SIM_ARGS = +bands=16 +stripes=2 +seed=13 +stall=0 +gap=0 +abort_stripe=-1 +abort_after=0

DWT_SIM97_CASE = l3_mixed_full

UNIT_TESTS += test-dwt-spectral test-dwt-cross test-dwt-spectral-sim test-dwt-cross-sim \
  test-dwt-spectral-sim-97 test-dwt-cross-sim-97

.PHONY: test-dwt-spectral test-dwt-cross test-dwt-spectral-sim test-dwt-cross-sim \
  test-dwt-spectral-sim-97 test-dwt-cross-sim-97

test-dwt-spectral:
	$(DWT_STAGE_RUN) --stage spectral --build $(DWT_STAGE_BUILD) $(DWT_PACKAGE_ARG)

test-dwt-cross:
	$(DWT_STAGE_RUN) --stage cross --build $(DWT_STAGE_BUILD) $(DWT_PACKAGE_ARG)

# one case of each stage in the team simulator, judged by the same check
test-dwt-spectral-sim:
	$(DWT_STAGE_RUN) --stage spectral --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) --prepare
	rm -f $(DWT_SIM_BUILD)/spectral.log
	( $(call sim_run,dv/dwt_spectral/tb.f,tb,13,$(DWT_SIM_ARGS) +dir=$(DWT_SIM_BUILD)/spectral/$(DWT_SIM_CASE)) ) \
	    > $(DWT_SIM_BUILD)/spectral.log 2>&1; status=$$?; \
	$(DWT_STAGE_RUN) --stage spectral --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) \
	    --check $(DWT_SIM_BUILD)/spectral.log && test $$status -eq 0

test-dwt-cross-sim:
	$(DWT_STAGE_RUN) --stage cross --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) --prepare
	rm -f $(DWT_SIM_BUILD)/cross.log
	( $(call sim_run,dv/dwt_cross/tb.f,tb,13,$(DWT_SIM_ARGS) +dir=$(DWT_SIM_BUILD)/cross/$(DWT_SIM_CASE)) ) \
	    > $(DWT_SIM_BUILD)/cross.log 2>&1; status=$$?; \
	$(DWT_STAGE_RUN) --stage cross --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) \
	    --check $(DWT_SIM_BUILD)/cross.log && test $$status -eq 0

# one case with 9/7 and 5/3 stripes in turn, in the team simulator
test-dwt-spectral-sim-97 test-dwt-cross-sim-97: test-dwt-%-sim-97:
	arguments=$$($(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) --case $(DWT_SIM97_CASE) \
	    --prepare | tail -n 1) || exit 1; rm -f $(DWT_SIM_BUILD)/$*_97.log; \
	( $(call sim_run,dv/dwt_$*/tb.f,tb,13,$$arguments +dir=$(DWT_SIM_BUILD)/$*/$(DWT_SIM97_CASE)) ) \
	    > $(DWT_SIM_BUILD)/$*_97.log 2>&1; status=$$?; \
	$(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) --case $(DWT_SIM97_CASE) \
	    --check $(DWT_SIM_BUILD)/$*_97.log && test $$status -eq 0

# lifting unit: both steps and the scaling unit against the reference's one-dimensional lifts
DWT_LIFT_RUN = $(PYTHON) dv/dwt_spectral/run_lift.py
DWT_LIFT_BUILD = $(BUILD)/dwt_lift
DWT_LIFT_SIM_CASE = gaps

UNIT_TESTS += test-dwt-lift test-dwt-lift-sim

.PHONY: test-dwt-lift test-dwt-lift-sim

test-dwt-lift:
	$(DWT_LIFT_RUN) --build $(DWT_LIFT_BUILD)

test-dwt-lift-sim:
	arguments=$$($(DWT_LIFT_RUN) --build $(DWT_LIFT_BUILD) --case $(DWT_LIFT_SIM_CASE) --prepare) \
	  || exit 1; rm -f $(DWT_LIFT_BUILD)/lift.log; \
	( $(call sim_run,dv/dwt_spectral/lift.f,tb_lift,5,$$arguments) ) \
	    > $(DWT_LIFT_BUILD)/lift.log 2>&1; status=$$?; \
	$(DWT_LIFT_RUN) --build $(DWT_LIFT_BUILD) --case $(DWT_LIFT_SIM_CASE) \
	    --check $(DWT_LIFT_BUILD)/lift.log && test $$status -eq 0
