# ingest: sensor stream, line faults, fifo, stripe start

INGEST_BUILD = $(BUILD)/ingest
INGEST_FILES = dv/ingest/files.f

# run 1: clean 16 bands, no grant, reset in mid-line, every line fault
# run 2: clean 192 bands, 96 missing at the flight rate, 191 missing
# run 3: uncorrectable fifo word read ahead, in a granted and in a dropped stripe
# run 4: uncorrectable fifo word read as another kind, one case for each kind
# run 5: abort entry of three and of four stripes dropped in a row read as another kind
# run 6: bad-pixel map port, directed map with line faults, replacement off and on, drops,
#        uncorrectable and corrected map words, abort and reset in mid-traffic, the map block
#        alone reset 0 to 5 clocks into a write on its port, its words kept
# run 7: random clustered bad-pixel maps at 16 and 64 bands
INGEST_RUNS = 1 2 3 4 5 6 7
INGEST_SIM_RUNS = 1 3 4 5 6 7

UNIT_TESTS += test-ingest test-ingest-sim
COVERAGE_DATA += $(foreach run,$(INGEST_RUNS),$(INGEST_BUILD)/coverage_$(run).dat)

.PHONY: test-ingest test-ingest-build test-ingest-sim $(foreach run,$(INGEST_RUNS),test-ingest-$(run))

$(INGEST_BUILD)/tb: $(INGEST_FILES) $(LMJ_RTL) $(wildcard dv/ingest/* dv/common/*.sv)
	$(call verilator_build,$@,--coverage-line --top-module tb rtl/common/common.vlt -f $(INGEST_FILES))

test-ingest-build: $(INGEST_BUILD)/tb

define ingest_run
test-ingest-$(1): $(INGEST_BUILD)/tb
	$$(call run_check,ingest-$(1),$$< +run=$(1) +seed=$(1)1 +verilator+coverage+file+$(INGEST_BUILD)/coverage_$(1).dat)
endef

$(foreach run,$(INGEST_RUNS),$(eval $(call ingest_run,$(run))))

test-ingest: $(foreach run,$(INGEST_RUNS),test-ingest-$(run))

define ingest_sim_run
.PHONY: test-ingest-sim-$(1)
test-ingest-sim-$(1):
	@mkdir -p $(INGEST_BUILD)/sim_$(1)
	@cp $(INGEST_FILES) $(INGEST_BUILD)/sim_$(1)/files.f
	$$(call run_check,ingest-sim-$(1),$$(call sim_command,$(INGEST_BUILD)/sim_$(1)/files.f,tb,5,\
	  +run=$(1) +seed=$(1)1))
endef

$(foreach run,$(INGEST_SIM_RUNS),$(eval $(call ingest_sim_run,$(run))))

test-ingest-sim: $(foreach run,$(INGEST_SIM_RUNS),test-ingest-sim-$(run))

UNIT_TESTS += test-ingest-counts
.PHONY: test-ingest-counts
test-ingest-counts: test-ingest test-ingest-sim
	$(call count_match,ingest-counts,$(foreach run,$(INGEST_SIM_RUNS),$(RESULTS)/ingest-$(run):$(RESULTS)/ingest-sim-$(run)))
