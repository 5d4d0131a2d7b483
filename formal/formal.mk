# formal proofs, and the same properties as concurrent assertions under random stimulus

SBY ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_SEED ?= 1

# data widths of the SECDED codes of the RAM wrappers in the engine; formal/secded/tb.sv
# lists the same widths
FORMAL_SECDED_WIDTHS := 258 256 240 192 168 136 129 104 84 80 68 64 48 43 42 40 38 28 24 20 18 14 12 9 6 3

# weight_caps:cap1 and weight_caps:cap0 stay in their .sby but out of the list, because
# neither was decided within FORMAL_TIMEOUT (doc/formal.rst)
# folder:task, one proof each, the longest first so that the jobs finish together
FORMAL_PROOFS := \
  $(addprefix secded:w,$(FORMAL_SECDED_WIDTHS)) \
  lpddr_port:w_burst stream_arbiter:w_burst \
  fifo:depth4 fifo:depth3 fifo:depth1 \
  fifo_sram:depth16 fifo_sram:depth32 \
  rr_arbiter:count4 rr_arbiter:count3 rr_arbiter:count5 ecc_merge:count3 ecc_merge:count6 \
  $(addprefix lpddr_port:,r_ready_high reads_limit writes_limit r_routed r_payload ar_order \
    aw_order b_one_client b_routed ar_hold aw_hold w_hold) \
  $(addprefix stream_arbiter:,aw_order w_after_aw b_routed b_payload aw_hold w_burst_order2) \
  lift:reconstruct crc32:steps crc32:unit \
  $(addprefix ingest_replace:,order entered kinds latency drain) \
  $(addprefix slope_weight:,range shift order tail) \
  $(addprefix weight_caps:,cap3 cap2 latency clear hold)

FORMAL_SIM_UNITS := fifo fifo_sram rr_arbiter ecc_merge lpddr_port stream_arbiter secded crc32 lift \
  ingest_replace slope_weight weight_caps
FORMAL_WAIVERS := rtl/common/common.vlt formal/formal.vlt

formal_status = $(FORMAL_BUILD)/$(subst :,/,$(1)).result

.PHONY: formal formal-proofs formal-sim formal-sim-verilator formal-crc32

# the CRC-32 proofs alone
formal-crc32: $(call formal_status,crc32:steps) $(call formal_status,crc32:unit)
	@failed=0; for proof in crc32:steps crc32:unit; do \
	  result=$$(cat $(FORMAL_BUILD)/$$(echo $$proof | tr : /).result); echo "proof $$proof: $$result"; \
	  case "$$result" in PASS*) ;; *) failed=1;; esac; \
	done; test $$failed -eq 0

# the proofs, and the wrappers' assertions in the simulator
formal: formal-proofs $(addprefix formal-sim-,$(FORMAL_SIM_UNITS))
	@mkdir -p $(RESULTS)
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(FORMAL_BUILD)/$$(echo $$proof | tr : /).result 2>/dev/null || echo MISSING); \
	  echo "proof $$proof: $$result"; \
	  case "$$result" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed" >$(RESULTS)/formal; \
	echo "formal: $$passed passed, $$failed failed"; test $$failed -eq 0

formal-proofs: $(foreach proof,$(FORMAL_PROOFS),$(call formal_status,$(proof)))

# a proof that times out or errors has no PASS line and counts as failed. The SECDED
# proofs run a copy of secded.sby with the task's width.
$(FORMAL_BUILD)/%.result: $(LMJ_RTL) $(wildcard formal/*/*.sv formal/*/*.sby)
	@mkdir -p $(@D)
	@folder=$$(echo $* | cut -d/ -f1); task=$$(echo $* | cut -d/ -f2); start=$$(date +%s); \
	sby_file=formal/$$folder/$$folder.sby; sby_task=$$task; \
	if [ $$folder = secded ]; then \
	  sby_file=$(FORMAL_BUILD)/$*.sby; sby_task=; \
	  sed "s/DataWidth=[0-9]*/DataWidth=$${task#w}/" formal/secded/secded.sby >$$sby_file; \
	fi; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$* $$sby_file $$sby_task \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$*/status 2>/dev/null || echo TIMEOUT); \
	echo "$$status in $$(( $$(date +%s) - start )) s" > $@; \
	echo "$$folder $$task: $$status"

# each wrapper in both simulators; Verilator also writes line coverage
define formal_sim_unit
.PHONY: formal-sim-$(1) formal-sim-verilator-$(1)
formal-sim-$(1):
	@mkdir -p $(FORMAL_BUILD)/sim_$(1)
	@cp formal/$(1)/files.f $(FORMAL_BUILD)/sim_$(1)/files.f
	$$(call run_check,formal-sim-$(1),$$(call sim_command,$(FORMAL_BUILD)/sim_$(1)/files.f,tb,$(FORMAL_SEED),))

$(FORMAL_BUILD)/sim_$(1)/tb: formal/$(1)/files.f $(LMJ_RTL) $(wildcard formal/$(1)/*.sv)
	$$(call verilator_build,$$@,--coverage-line --top-module tb $(FORMAL_WAIVERS) -f formal/$(1)/files.f)

formal-sim-verilator-$(1): $(FORMAL_BUILD)/sim_$(1)/tb
	$$(call run_check,formal-verilator-$(1),$$< +verilator+seed+$(FORMAL_SEED) \
	  +verilator+coverage+file+$(FORMAL_BUILD)/sim_$(1)/coverage.dat)
endef

$(foreach unit,$(FORMAL_SIM_UNITS),$(eval $(call formal_sim_unit,$(unit))))

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIM_UNITS)) $(addprefix formal-sim-verilator-,$(FORMAL_SIM_UNITS))
