# spectral and cross-track transform stages, and the lifting unit

DWT_JOBS ?= $(JOBS)
DWT_STAGE_RUN = $(PYTHON) dv/dwt_spectral/run.py --jobs $(DWT_JOBS)
DWT_STAGE_BUILD = $(BUILD)/dwt_stages
DWT_SIM_BUILD = $(BUILD)/dwt_stages_sim
DWT_SIM_CASE = l3_b16_full
DWT_SIM97_CASE = l3_mixed_full
DWT_PACKAGE_ARG = $(if $(DWT_PACKAGE),--package $(DWT_PACKAGE))
DWT_SIM_ARGS = +bands=16 +stripes=2 +seed=13 +stall=0 +gap=0 +abort_stripe=-1 +abort_after=0
DWT_STAGE_CASES = l1_b16_full l1_b16_random l1_b256_full l1_b256_random l2_b16_full l2_b16_random \
  l2_b256_full l2_b256_random l3_b16_full l3_b16_random l3_b256_full l3_b256_random l2_b16_abort \
  l3_b32_abort_early $(foreach level,1 2 3,l$(level)_b16_97_full l$(level)_b16_97_random \
  l$(level)_b256_97_full l$(level)_b256_97_random l$(level)_mixed_full l$(level)_mixed_random) \
  l2_b16_97_abort l3_b32_97_abort_early
DWT_ECC_FLIPS = column tail both
DWT_ECC_CASES = $(foreach level,1 2 3,$(foreach flip,$(DWT_ECC_FLIPS),l$(level)_ecc_$(flip)))

UNIT_TESTS += test-dwt-spectral test-dwt-cross test-dwt-spectral-sim test-dwt-cross-sim \
  test-dwt-spectral-sim-97 test-dwt-cross-sim-97
COVERAGE_DATA += $(foreach stage,spectral cross,\
  $(foreach case,$(DWT_STAGE_CASES),$(DWT_STAGE_BUILD)/$(stage)/$(case)/coverage.dat)) \
  $(foreach case,$(DWT_ECC_CASES),$(DWT_STAGE_BUILD)/spectral/$(case)/coverage.dat)

.PHONY: test-dwt-spectral test-dwt-cross test-dwt-spectral-sim test-dwt-cross-sim \
  test-dwt-spectral-sim-97 test-dwt-cross-sim-97 test-dwt-spectral-build test-dwt-cross-build

test-dwt-spectral-build test-dwt-cross-build: test-dwt-%-build:
	$(DWT_STAGE_RUN) --stage $* --build $(DWT_STAGE_BUILD) $(DWT_PACKAGE_ARG) --build-only

test-dwt-spectral test-dwt-cross: test-dwt-%:
	$(call run_check,dwt-$*,$(DWT_STAGE_RUN) --stage $* --build $(DWT_STAGE_BUILD) $(DWT_PACKAGE_ARG))

# one 5/3 case of each stage in the simulator, judged by the same comparison
test-dwt-spectral-sim test-dwt-cross-sim: test-dwt-%-sim:
	$(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) --prepare
	@mkdir -p $(DWT_SIM_BUILD)/$*
	@cp dv/dwt_$*/tb.f $(DWT_SIM_BUILD)/$*/files.f
	$(call run_check,dwt-$*-sim,( $(call sim_command,$(DWT_SIM_BUILD)/$*/files.f,tb,13,$(DWT_SIM_ARGS) \
	  +dir=$(DWT_SIM_BUILD)/$*/$(DWT_SIM_CASE)) >$(DWT_SIM_BUILD)/$*.log 2>&1; status=$$?; \
	  $(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) --case $(DWT_SIM_CASE) \
	    --check $(DWT_SIM_BUILD)/$*.log && exit $$status ))

# one case with 9/7 and 5/3 stripes in turn, in the simulator
test-dwt-spectral-sim-97 test-dwt-cross-sim-97: test-dwt-%-sim-97:
	@mkdir -p $(DWT_SIM_BUILD)/$*_97
	@cp dv/dwt_$*/tb.f $(DWT_SIM_BUILD)/$*_97/files.f
	$(call run_check,dwt-$*-sim-97,( arguments=$$($(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) \
	  --case $(DWT_SIM97_CASE) --prepare | tail -n 1) || exit 1; \
	  $(call sim_command,$(DWT_SIM_BUILD)/$*_97/files.f,tb,13,$$arguments \
	  +dir=$(DWT_SIM_BUILD)/$*/$(DWT_SIM97_CASE)) >$(DWT_SIM_BUILD)/$*_97.log 2>&1; status=$$?; \
	  $(DWT_STAGE_RUN) --stage $* --build $(DWT_SIM_BUILD) --case $(DWT_SIM97_CASE) \
	    --check $(DWT_SIM_BUILD)/$*_97.log && exit $$status ))

# levels 1 and 2 in the simulator, with the two cases of level 3
DWT_SIM_LEVELS = 1 2

# dwt_sim_level: stage, level, case, target suffix
define dwt_sim_level
.PHONY: test-dwt-$(1)-sim$(4)-l$(2)
test-dwt-$(1)-sim$(4)-l$(2):
	@mkdir -p $(DWT_SIM_BUILD)/$(1)$(subst -,_,$(4))_l$(2)
	@cp dv/dwt_$(1)/tb.f $(DWT_SIM_BUILD)/$(1)$(subst -,_,$(4))_l$(2)/files.f
	$$(call run_check,dwt-$(1)-sim$(4)-l$(2),( arguments=$$$$($(DWT_STAGE_RUN) --stage $(1) \
	  --build $(DWT_SIM_BUILD) --case $(3) --prepare | tail -n 1) || exit 1; \
	  $$(call sim_command,$(DWT_SIM_BUILD)/$(1)$(subst -,_,$(4))_l$(2)/files.f,tb,13,+define+LMJ_TB_LEVEL=$(2) \
	  $$$$arguments +dir=$(DWT_SIM_BUILD)/$(1)/$(3)) >$(DWT_SIM_BUILD)/$(1)$(subst -,_,$(4))_l$(2).log 2>&1; \
	  status=$$$$?; $(DWT_STAGE_RUN) --stage $(1) --build $(DWT_SIM_BUILD) --case $(3) \
	    --check $(DWT_SIM_BUILD)/$(1)$(subst -,_,$(4))_l$(2).log && exit $$$$status ))
endef

$(foreach stage,spectral cross,$(foreach level,$(DWT_SIM_LEVELS),\
  $(eval $(call dwt_sim_level,$(stage),$(level),l$(level)_b16_full,))\
  $(eval $(call dwt_sim_level,$(stage),$(level),l$(level)_mixed_full,-97))))

UNIT_TESTS += $(foreach stage,spectral cross,$(foreach level,$(DWT_SIM_LEVELS),\
  test-dwt-$(stage)-sim-l$(level) test-dwt-$(stage)-sim-97-l$(level)))

# flipped store words around the stripe boundary, spectral stage only, every level
$(foreach level,1 2 3,$(foreach flip,$(DWT_ECC_FLIPS),\
  $(eval $(call dwt_sim_level,spectral,$(level),l$(level)_ecc_$(flip),-ecc-$(flip)))))

UNIT_TESTS += $(foreach level,1 2 3,$(foreach flip,$(DWT_ECC_FLIPS),\
  test-dwt-spectral-sim-ecc-$(flip)-l$(level)))

# lifting unit: both steps and the scaling unit against the reference's one-dimensional lifts
DWT_LIFT_RUN = $(PYTHON) dv/dwt_spectral/run_lift.py
DWT_LIFT_BUILD = $(BUILD)/dwt_lift
DWT_LIFT_SIM_CASE = gaps

UNIT_TESTS += test-dwt-lift test-dwt-lift-sim
COVERAGE_DATA += $(foreach case,full_rate gaps wide,$(DWT_LIFT_BUILD)/lift/$(case)/coverage.dat)

.PHONY: test-dwt-lift test-dwt-lift-sim test-dwt-lift-build

test-dwt-lift-build:
	$(DWT_LIFT_RUN) --build $(DWT_LIFT_BUILD) --build-only

test-dwt-lift:
	$(call run_check,dwt-lift,$(DWT_LIFT_RUN) --build $(DWT_LIFT_BUILD))

test-dwt-lift-sim:
	@mkdir -p $(DWT_LIFT_BUILD)/sim
	@cp dv/dwt_spectral/lift.f $(DWT_LIFT_BUILD)/sim/files.f
	$(call run_check,dwt-lift-sim,( arguments=$$($(DWT_LIFT_RUN) --build $(DWT_LIFT_BUILD) \
	  --case $(DWT_LIFT_SIM_CASE) --prepare) || exit 1; \
	  $(call sim_command,$(DWT_LIFT_BUILD)/sim/files.f,tb_lift,5,$$arguments) \
	    >$(DWT_LIFT_BUILD)/lift.log 2>&1; status=$$?; \
	  $(DWT_LIFT_RUN) --build $(DWT_LIFT_BUILD) --case $(DWT_LIFT_SIM_CASE) \
	    --check $(DWT_LIFT_BUILD)/lift.log && exit $$status ))

# each case that also runs in the simulator: the testbench's own closing lines of the two runs
DWT_COUNT_PAIRS = $(foreach stage,spectral cross,\
  $(DWT_STAGE_BUILD)/$(stage)/$(DWT_SIM_CASE)/sim.log:$(DWT_SIM_BUILD)/$(stage).log \
  $(DWT_STAGE_BUILD)/$(stage)/$(DWT_SIM97_CASE)/sim.log:$(DWT_SIM_BUILD)/$(stage)_97.log \
  $(foreach level,$(DWT_SIM_LEVELS),\
    $(DWT_STAGE_BUILD)/$(stage)/l$(level)_b16_full/sim.log:$(DWT_SIM_BUILD)/$(stage)_l$(level).log \
    $(DWT_STAGE_BUILD)/$(stage)/l$(level)_mixed_full/sim.log:$(DWT_SIM_BUILD)/$(stage)_97_l$(level).log)) \
  $(foreach level,1 2 3,$(foreach flip,$(DWT_ECC_FLIPS),\
    $(DWT_STAGE_BUILD)/spectral/l$(level)_ecc_$(flip)/sim.log:$(DWT_SIM_BUILD)/spectral_ecc_$(flip)_l$(level).log)) \
  $(DWT_LIFT_BUILD)/lift/$(DWT_LIFT_SIM_CASE)/sim.log:$(DWT_LIFT_BUILD)/lift.log

UNIT_TESTS += test-dwt-counts
.PHONY: test-dwt-counts
test-dwt-counts: test-dwt-spectral test-dwt-cross test-dwt-spectral-sim test-dwt-cross-sim \
  test-dwt-spectral-sim-97 test-dwt-cross-sim-97 test-dwt-lift test-dwt-lift-sim \
  $(foreach stage,spectral cross,$(foreach level,$(DWT_SIM_LEVELS),\
    test-dwt-$(stage)-sim-l$(level) test-dwt-$(stage)-sim-97-l$(level))) \
  $(foreach level,1 2 3,$(foreach flip,$(DWT_ECC_FLIPS),test-dwt-spectral-sim-ecc-$(flip)-l$(level)))
	$(call count_match,dwt-counts,$(DWT_COUNT_PAIRS))
