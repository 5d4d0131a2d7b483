# along-track stage at the three levels

DWT_ALONG_BUILD = $(BUILD)/dwt_along
DWT_ALONG_FILES = dv/dwt_along/files.f
DWT_ALONG_SOURCES = $(shell cat rtl/common/common.f rtl/macros/macros.f) \
  $(filter %.sv,$(shell cat $(DWT_ALONG_FILES)))

# name: first seed, level, stripes, stall, order, beats of stripe 1 before its
# abort, then the filter and band count of each stripe, separated by dots, and
# in the memory-error runs the bits flipped in each word
DWT_ALONG_RUNS = l1 l1_stall l2 l2_stall l3 l3_stall \
  l1_97 l1_97_stall l1_mix l2_97 l2_97_stall l2_mix l3_97 l3_97_stall l3_mix \
  $(foreach level,1 2 3,l$(level)_ecc_double l$(level)_ecc_single)
dwt_along_l1 = 101 1 2 0 0 0 53.53 256.256
dwt_along_l1_stall = 111 1 3 1 1 65869 53.53.53 32.32.32
dwt_along_l2 = 201 2 2 0 0 0 53.53 256.256
dwt_along_l2_stall = 211 2 3 1 0 36964 53.53.53 48.48.48
dwt_along_l3 = 301 3 2 0 0 0 53.53 256.256
dwt_along_l3_stall = 311 3 3 1 1 1500 53.53.53 16.16.16
dwt_along_l1_97 = 121 1 2 0 0 0 97.97 256.256
dwt_along_l1_97_stall = 131 1 3 1 1 512905 97.97.97 32.32.32
dwt_along_l1_mix = 141 1 4 0 0 0 97.53.97.53 32.48.64.16
dwt_along_l2_97 = 221 2 2 0 0 0 97.97 256.256
dwt_along_l2_97_stall = 231 2 3 1 0 500 97.97.53 48.48.48
dwt_along_l2_mix = 241 2 4 0 1 0 97.53.97.53 32.48.64.16
dwt_along_l3_97 = 321 3 2 0 0 0 97.97 256.256
dwt_along_l3_97_stall = 331 3 3 1 1 3885 97.97.97 16.16.16
dwt_along_l3_mix = 341 3 4 0 0 0 97.53.97.53 32.48.64.16
dwt_along_l1_ecc_double = 151 1 3 0 0 0 97.97.53 16.16.16 2
dwt_along_l1_ecc_single = 161 1 3 0 0 0 97.97.53 16.16.16 1
dwt_along_l2_ecc_double = 251 2 3 0 0 0 97.97.53 16.16.16 2
dwt_along_l2_ecc_single = 261 2 3 0 0 0 97.97.53 16.16.16 1
dwt_along_l3_ecc_double = 351 3 3 0 0 0 97.97.53 16.16.16 2
dwt_along_l3_ecc_single = 361 3 3 0 0 0 97.97.53 16.16.16 1

# the simulator runs, four-state, on the smallest cases
DWT_ALONG_SIM_RUNS = l3_stall l3_97_stall l3_ecc_double l3_ecc_single

UNIT_TESTS += test-dwt-along test-dwt-along-sim test-dwt-along-sim-random
COVERAGE_DATA += $(foreach run,$(DWT_ALONG_RUNS),$(DWT_ALONG_BUILD)/$(run)/coverage.dat)

.PHONY: test-dwt-along test-dwt-along-build test-dwt-along-sim test-dwt-along-sim-random

$(DWT_ALONG_BUILD)/level%/tb: $(DWT_ALONG_SOURCES) $(DWT_ALONG_FILES) $(LMJ_RTL) $(wildcard dv/dwt_along/*.sv)
	$(call verilator_build,$@,--coverage-line --top-module tb rtl/common/common.vlt -f $(DWT_ALONG_FILES) -GLevel=$*)

test-dwt-along-build: $(foreach level,1 2 3,$(DWT_ALONG_BUILD)/level$(level)/tb)

# dwt_along_field: run settings, field number, stripe number from 1
dwt_along_field = $(word $(3),$(subst ., ,$(word $(2),$(1))))
dwt_along_stripe = $(word $(1),0 1 2 3)

# Inputs come from the level input through the reference's spectral and
# cross-track steps, and the expected output from its along-track step. A 9/7
# stripe also gets the floating-point along-track step and its error bound.
define dwt_along_case
$(DWT_ALONG_BUILD)/$(1)/stripe0.ref: dv/dwt_along/prepare.sh dv/model/dwt_ref.py
	mkdir -p $(DWT_ALONG_BUILD)/$(1)
	$(foreach index,$(wordlist 1,$(word 3,$(2)),1 2 3 4),dv/dwt_along/prepare.sh $(PYTHON) \
	  $(call dwt_along_field,$(2),8,$(index)) $(word 2,$(2)) \
	  $$$$(($(word 1,$(2)) + $(call dwt_along_stripe,$(index)))) \
	  $(DWT_ALONG_BUILD)/$(1)/stripe$(call dwt_along_stripe,$(index)) \
	  $(call dwt_along_field,$(2),7,$(index)) &&) true

dwt_along_args_$(1) = +stripes=$(word 3,$(2)) +stall=$(word 4,$(2)) +order=$(word 5,$(2)) \
  +seed=$(word 2,$(2))$(word 4,$(2))7 +cut1=$(word 6,$(2)) +flip=$(or $(word 9,$(2)),0) \
  $$(foreach index,$(wordlist 1,$(word 3,$(2)),1 2 3 4), \
    $$(foreach stripe,$$(call dwt_along_stripe,$$(index)), \
    +bands$$(stripe)=$$(call dwt_along_field,$(2),8,$$(index)) \
    +filter$$(stripe)=$$(call dwt_along_field,$(2),7,$$(index)) \
    +in$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).in \
    +ref$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).ref \
    +float$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).float \
    +tol$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).tol))

.PHONY: test-dwt-along-$(1)
test-dwt-along-$(1): $(DWT_ALONG_BUILD)/level$(word 2,$(2))/tb $(DWT_ALONG_BUILD)/$(1)/stripe0.ref
	$$(call run_check,dwt-along-$(1),$(DWT_ALONG_BUILD)/level$(word 2,$(2))/tb $$(dwt_along_args_$(1)) \
	  $$(foreach stripe,0 1 2 3,+out$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).out) \
	  +verilator+coverage+file+$(DWT_ALONG_BUILD)/$(1)/coverage.dat)

.PHONY: test-dwt-along-sim-$(1)
test-dwt-along-sim-$(1): $(DWT_ALONG_BUILD)/$(1)/stripe0.ref
	@mkdir -p $(DWT_ALONG_BUILD)/sim_$(1)
	@cp $(DWT_ALONG_FILES) $(DWT_ALONG_BUILD)/sim_$(1)/files.f
	$$(call run_check,dwt-along-sim-$(1),$$(call sim_command,$(DWT_ALONG_BUILD)/sim_$(1)/files.f,tb,3,\
	  -GLevel=$(word 2,$(2)) $$(dwt_along_args_$(1)) \
	  $$(foreach stripe,0 1 2 3,+out$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).sim)))
endef

$(foreach run,$(DWT_ALONG_RUNS),$(eval $(call dwt_along_case,$(run),$(dwt_along_$(run)))))

test-dwt-along: $(foreach run,$(DWT_ALONG_RUNS),test-dwt-along-$(run))

test-dwt-along-sim: $(foreach run,$(DWT_ALONG_SIM_RUNS),test-dwt-along-sim-$(run))

# the stage started from a random state, so no stale store word is ever lifted
test-dwt-along-sim-random: $(DWT_ALONG_BUILD)/l3_97_stall/stripe0.ref
	@mkdir -p $(DWT_ALONG_BUILD)/sim_random
	@cp $(DWT_ALONG_FILES) $(DWT_ALONG_BUILD)/sim_random/files.f
	$(call run_check,dwt-along-sim-random,$(call sim_command_random,$(DWT_ALONG_BUILD)/sim_random/files.f,tb,3,\
	  lmj_dwt_along,-GLevel=3 $(dwt_along_args_l3_97_stall) \
	  $(foreach stripe,0 1 2 3,+out$(stripe)=$(DWT_ALONG_BUILD)/l3_97_stall/stripe$(stripe).random)))

UNIT_TESTS += test-dwt-along-counts
.PHONY: test-dwt-along-counts
test-dwt-along-counts: test-dwt-along test-dwt-along-sim
	$(call count_match,dwt-along-counts,\
	  $(foreach run,$(DWT_ALONG_SIM_RUNS),$(RESULTS)/dwt-along-$(run):$(RESULTS)/dwt-along-sim-$(run)))
