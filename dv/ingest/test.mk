# ingest: sensor stream, line faults, fifo, stripe start

INGEST_BUILD = $(BUILD)/ingest
INGEST_FILES = dv/ingest/files.f
INGEST_SOURCES = $(shell cat rtl/common/common.f rtl/macros/macros.f) \
  $(filter %.sv,$(shell cat rtl/ingest/ingest.f $(INGEST_FILES)))

# run 1: clean 16 bands, no grant, reset in mid-line, every line fault
# run 2: clean 192 bands, 96 missing at the flight rate, 191 missing
INGEST_RUNS = 1 2
INGEST_SIM_RUN = 1

UNIT_TESTS += test-ingest test-ingest-sim

.PHONY: test-ingest test-ingest-sim $(foreach run,$(INGEST_RUNS),test-ingest-$(run))

$(INGEST_BUILD)/obj/tb: $(INGEST_SOURCES) rtl/ingest/ingest.f dv/ingest/rtl.f $(INGEST_FILES)
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert --coverage-line -j 0 \
	  --top-module tb rtl/common/common.vlt -f $(INGEST_FILES) -Mdir $(@D) -o tb >$(@D)/build.log

define ingest_run
test-ingest-$(1): $(INGEST_BUILD)/obj/tb
	$$(call lmj_sim_closing,$(INGEST_BUILD)/obj/tb +run=$(1) +seed=$(1)1 \
	  +verilator+coverage+file+$(INGEST_BUILD)/coverage_$(1).dat)
endef

$(foreach run,$(INGEST_RUNS),$(eval $(call ingest_run,$(run))))

test-ingest: $(foreach run,$(INGEST_RUNS),test-ingest-$(run))

test-ingest-sim:
	$(call sim_run,$(INGEST_FILES),tb,5,+run=$(INGEST_SIM_RUN) +seed=$(INGEST_SIM_RUN)1)
