# coder unit tests, run from the repository root

BUILD ?= build
VERILATOR ?= verilator
LMJ_PKG ?= rtl/lmj_pkg.sv
CODER_BUILD := $(BUILD)/coder
CODER_FILES := dv/coder/files.f
CODER_WAIVERS := rtl/common/common.vlt rtl/lane/lmj_ac_waivers.vlt
CODER_SEEDS ?= 1 2 3
CODER_SOURCES := $(filter-out -f,$(shell cat $(CODER_FILES))) $(shell cat rtl/macros/macros.f)

# the testbenches mix counters of several widths on purpose
CODER_VERILATOR_FLAGS := --binary --timing --assert --coverage-line --coverage-user -j 0 \
                         -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

# bench, top and parameters
CODER_BENCHES := lane:tb:-GLanes=1 arbiter:tb:-GLanes=4 recorder:tb_recorder:
coder_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(CODER_BENCHES))))
CODER_BINARIES := $(foreach bench,$(CODER_BENCHES),$(CODER_BUILD)/$(firstword $(subst :, ,$(bench)))/Vbench)

UNIT_TESTS += test-coder

.PHONY: test-coder test-coder-sim

$(CODER_BUILD)/%/Vbench: $(LMJ_PKG) $(CODER_SOURCES) $(CODER_FILES) dv/coder/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(CODER_VERILATOR_FLAGS) --top-module $(call coder_field,$*,2) \
	  $(call coder_field,$*,3) --Mdir $(@D)/obj_dir -o ../Vbench $(CODER_WAIVERS) \
	  $(LMJ_PKG) -f $(CODER_FILES) >$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# every bench on every seed; a run without its closing line counts as a failure
test-coder:
	@$(MAKE) --no-print-directory -f dv/coder/test.mk BUILD=$(BUILD) LMJ_PKG=$(LMJ_PKG) \
	  VERILATOR=$(VERILATOR) $(CODER_BINARIES) || { echo "0 passed, 1 failed"; exit 1; }
	@passed=0; failed=0; \
	for bench in $(foreach bench,$(CODER_BENCHES),$(firstword $(subst :, ,$(bench)))); do \
	  for seed in $(CODER_SEEDS); do \
	    log=$(CODER_BUILD)/$$bench/seed$$seed.log; \
	    $(CODER_BUILD)/$$bench/Vbench +seed=$$seed \
	      +verilator+coverage+file+$(CODER_BUILD)/$$bench/coverage$$seed.dat >$$log 2>&1; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    if [ -z "$$line" ]; then \
	      echo "$$bench seed $$seed: no closing line"; grep -m 5 ERROR $$log; failed=$$((failed + 1)); \
	      continue; \
	    fi; \
	    echo "$$bench seed $$seed: $$line"; grep -m 5 ERROR $$log; \
	    passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

# the same benches four-state, through the simulator hook of the tool make include
CODER_NO_HOOK := 0 passed, 1 failed

define coder_sim_one
	@echo "$(1) seed $(2):"
	@( $(call sim_run,$(CODER_BUILD)/sim/files.f,$(call coder_field,$(1),2),$(2),$(call coder_field,$(1),3) +seed=$(2)) ) \
	  >$(CODER_BUILD)/sim/$(1)$(2).log 2>&1 || echo "$(1) $(2)" >>$(CODER_BUILD)/sim/failed
	@grep -E 'ERROR|passed, [0-9]+ failed|simulator exit|closing line' $(CODER_BUILD)/sim/$(1)$(2).log || true

endef

test-coder-sim:
	@$(if $(filter undefined,$(origin sim_run)),echo "simulator hook sim_run is not defined"; echo "$(CODER_NO_HOOK)"; exit 1,true)
	@mkdir -p $(CODER_BUILD)/sim
	@rm -f $(CODER_BUILD)/sim/failed
	@printf '%s\n' $(LMJ_PKG) >$(CODER_BUILD)/sim/files.f
	@cat $(CODER_FILES) >>$(CODER_BUILD)/sim/files.f
	$(foreach bench,$(CODER_BENCHES),$(foreach seed,$(CODER_SEEDS),$(call coder_sim_one,$(firstword $(subst :, ,$(bench))),$(seed))))
	@test ! -e $(CODER_BUILD)/sim/failed || { echo "failed:"; cat $(CODER_BUILD)/sim/failed; exit 1; }
