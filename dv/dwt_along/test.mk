# along-track stage at the three levels

DWT_ALONG_BUILD = $(BUILD)/dwt_along
DWT_ALONG_FILES = dv/dwt_along/files.f
DWT_ALONG_SOURCES = $(shell cat rtl/common/common.f rtl/macros/macros.f) \
  $(filter %.sv,$(shell cat $(DWT_ALONG_FILES)))

# name: level, bands, stripes, stall, order, beats of stripe 1 before its abort
DWT_ALONG_RUNS = l1 l1_stall l2 l2_stall l3 l3_stall
dwt_along_l1 = 1 256 2 0 0 0
dwt_along_l1_stall = 1 32 3 1 1 65869
dwt_along_l2 = 2 256 2 0 0 0
dwt_along_l2_stall = 2 48 3 1 0 36964
dwt_along_l3 = 3 256 2 0 0 0
dwt_along_l3_stall = 3 16 3 1 1 1500

# the simulator run, four-state, on the smallest case
DWT_ALONG_SIM_RUN = l3_stall

UNIT_TESTS += test-dwt-along test-dwt-along-sim

.PHONY: test-dwt-along test-dwt-along-sim

$(DWT_ALONG_BUILD)/level%/tb: $(DWT_ALONG_SOURCES) $(DWT_ALONG_FILES)
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert --coverage-line -j 0 \
	  --top-module tb rtl/common/common.vlt -f $(DWT_ALONG_FILES) -GLevel=$* \
	  -Mdir $(@D) -o tb >$(@D)/build.log

# inputs come from the level input through the reference's spectral and
# cross-track steps, and the expected output from its along-track step
define dwt_along_case
$(DWT_ALONG_BUILD)/$(1)/stripe0.ref: dv/dwt_along/prepare.sh dv/model/dwt_ref.py
	mkdir -p $(DWT_ALONG_BUILD)/$(1)
	for stripe in $$$$(seq 0 $$$$(($(word 3,$(2)) - 1))); do \
	  dv/dwt_along/prepare.sh $(PYTHON) $(word 2,$(2)) $(word 1,$(2)) \
	    $$$$((100 * $(word 1,$(2)) + 10 * $(word 4,$(2)) + stripe + 1)) \
	    $(DWT_ALONG_BUILD)/$(1)/stripe$$$$stripe || exit 1; \
	done

dwt_along_args_$(1) = +bands=$(word 2,$(2)) +stripes=$(word 3,$(2)) +stall=$(word 4,$(2)) \
  +order=$(word 5,$(2)) +seed=$(word 1,$(2))$(word 4,$(2))7 +cut1=$(word 6,$(2)) \
  $$(foreach stripe,0 1 2,+in$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).in \
    +ref$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).ref)

.PHONY: test-dwt-along-$(1)
test-dwt-along-$(1): $(DWT_ALONG_BUILD)/level$(word 1,$(2))/tb $(DWT_ALONG_BUILD)/$(1)/stripe0.ref
	$$(call lmj_sim_closing,$(DWT_ALONG_BUILD)/level$(word 1,$(2))/tb $$(dwt_along_args_$(1)) \
	  $$(foreach stripe,0 1 2,+out$$(stripe)=$(DWT_ALONG_BUILD)/$(1)/stripe$$(stripe).out) \
	  +verilator+coverage+file+$(DWT_ALONG_BUILD)/$(1)/coverage.dat)
endef

$(foreach run,$(DWT_ALONG_RUNS),$(eval $(call dwt_along_case,$(run),$(dwt_along_$(run)))))

test-dwt-along: $(foreach run,$(DWT_ALONG_RUNS),test-dwt-along-$(run))

test-dwt-along-sim: $(DWT_ALONG_BUILD)/$(DWT_ALONG_SIM_RUN)/stripe0.ref
	$(call sim_run,$(DWT_ALONG_FILES),tb,3,-GLevel=$(word 1,$(dwt_along_$(DWT_ALONG_SIM_RUN))) \
	  $(dwt_along_args_$(DWT_ALONG_SIM_RUN)) \
	  $(foreach stripe,0 1 2,+out$(stripe)=$(DWT_ALONG_BUILD)/$(DWT_ALONG_SIM_RUN)/stripe$(stripe).sim))
	$(call sim_run_random,$(DWT_ALONG_FILES),tb,3,lmj_dwt_along,\
	  -GLevel=$(word 1,$(dwt_along_$(DWT_ALONG_SIM_RUN))) $(dwt_along_args_$(DWT_ALONG_SIM_RUN)) \
	  $(foreach stripe,0 1 2,+out$(stripe)=$(DWT_ALONG_BUILD)/$(DWT_ALONG_SIM_RUN)/stripe$(stripe).random))
