# formal proofs and their random-stimulus runs, from the repository root

BUILD ?= build
VERILATOR ?= verilator
SBY ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 900
FORMAL_SEED ?= 1

ifndef sim_run
include tools/flow.mk
endif

# folder:task, one proof each, the longest first so that the jobs finish together
FORMAL_PROOFS := \
  lpddr_port:w_burst stream_arbiter:w_burst \
  fifo:depth4 fifo:depth3 fifo:depth1 \
  fifo_sram:depth16 fifo_sram:depth32 \
  rr_arbiter:count4 rr_arbiter:count3 rr_arbiter:count5 \
  $(addprefix lpddr_port:,r_ready_high reads_limit writes_limit r_routed r_payload ar_order \
    aw_order b_one_client b_routed ar_hold aw_hold w_hold) \
  $(addprefix stream_arbiter:,aw_order w_after_aw b_routed b_payload aw_hold w_burst_order2)

FORMAL_SIM_UNITS := fifo fifo_sram rr_arbiter lpddr_port stream_arbiter
FORMAL_WAIVERS := rtl/common/common.vlt formal/formal.vlt

formal_status = $(FORMAL_BUILD)/$(subst :,/,$(1)).result

.PHONY: formal formal-proofs formal-sim

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(foreach proof,$(FORMAL_PROOFS),$(call formal_status,$(proof)))
	@$(MAKE) --no-print-directory -f formal/formal.mk -j $(FORMAL_JOBS) BUILD=$(BUILD) \
	  FORMAL_BUILD=$(FORMAL_BUILD) formal-proofs
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(FORMAL_BUILD)/$$(echo $$proof | tr : /).result 2>/dev/null || echo MISSING); \
	  echo "proof $$proof: $$result"; \
	  case "$$result" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

formal-proofs: $(foreach proof,$(FORMAL_PROOFS),$(call formal_status,$(proof)))

# a proof that times out or errors has no PASS line and counts as failed
$(FORMAL_BUILD)/%.result:
	@mkdir -p $(@D)
	@folder=$$(echo $* | cut -d/ -f1); task=$$(echo $* | cut -d/ -f2); start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$* formal/$$folder/$$folder.sby $$task \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$*/status 2>/dev/null || echo TIMEOUT); \
	echo "$$status in $$(( $$(date +%s) - start )) s" > $@; \
	echo "$$folder $$task: $$status"

formal-sim:
	@mkdir -p $(FORMAL_BUILD)
	@passed=0; failed=0; \
	for unit in $(FORMAL_SIM_UNITS); do \
	  out=$(FORMAL_BUILD)/sim_$$unit; mkdir -p $$out; \
	  if $(VERILATOR) --binary --timing --assert --coverage-line -j 0 --top-module tb \
	       $(FORMAL_WAIVERS) -f formal/$$unit/files.f -Mdir $$out/obj -o tb \
	       > $$out/build.log 2>&1 \
	     && ( $(call lmj_sim_closing,$$out/obj/tb +verilator+seed+$(FORMAL_SEED) \
	          +verilator+coverage+file+$$out/coverage.dat) ) > $$out/verilator.log 2>&1; then \
	    echo "$$unit verilator: $$(grep -E '^[0-9]+ passed' $$out/verilator.log)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "$$unit verilator: failed, see $$out"; \
	    grep -m 5 -E 'Error|ERROR|never' $$out/build.log $$out/verilator.log; \
	    failed=$$((failed + 1)); \
	  fi; \
	  if ( $(call sim_run,formal/$$unit/files.f,tb,$(FORMAL_SEED),) ) \
	       > $$out/simulator.log 2>&1; then \
	    echo "$$unit simulator: $$(grep -E '^[0-9]+ passed' $$out/simulator.log)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "$$unit simulator: failed, see $$out"; \
	    grep -m 5 -E 'ERROR|never' $$out/simulator.log; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0
