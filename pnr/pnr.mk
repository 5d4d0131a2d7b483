# layout, equivalence and gate-level checks of engine units, run from the repository root

PNR_BUILD := $(BUILD)/pnr
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/constraints.sdc
PNR_HOOKS := pnr/time_reset.tcl pnr/signoff_report.tcl pnr/macro_place.tcl
PNR_CORES ?= 3
EQUIV_WALL_S ?= 1800

PNR_UNITS ?= ingest cube_loader cube_writer lpddr_port rate_alloc lane stream_arbiter control rst_sync ecc_merge \
  packetizer

# top, file lists and core utilization of each unit
PNR_TOP_ingest := lmj_ingest
PNR_LISTS_ingest := rtl/common/common.f rtl/ingest/ingest.f
PNR_UTILIZATION_ingest := 40
PNR_TOP_cube_loader := lmj_cube_loader
PNR_LISTS_cube_loader := rtl/common/common.f rtl/cube/cube.f
PNR_UTILIZATION_cube_loader := 40
PNR_TOP_cube_writer := lmj_cube_writer
PNR_LISTS_cube_writer := rtl/common/common.f rtl/cube/cube.f
# at 40% the router left two signal wires shorted to the power rail ends of two row-buffer
# macros on M4 (the layout of the RTL in which stripe records carry the coefficient base)
PNR_UTILIZATION_cube_writer := 35
PNR_TOP_lpddr_port := lmj_lpddr_port
PNR_LISTS_lpddr_port := rtl/common/common.f rtl/cube/cube.f
# few cells and 2,098 ports, which need a longer edge than 40% would give
PNR_UTILIZATION_lpddr_port := 15
PNR_TOP_rate_alloc := lmj_rate_alloc
PNR_LISTS_rate_alloc := rtl/common/common.f rtl/ctrl/ctrl.f
PNR_UTILIZATION_rate_alloc := 40
PNR_TOP_lane := lmj_lane
PNR_LISTS_lane := rtl/common/common.f rtl/lane/lane.f
PNR_UTILIZATION_lane := 40
PNR_TOP_stream_arbiter := lmj_stream_arbiter
PNR_LISTS_stream_arbiter := rtl/common/common.f rtl/lane/lane.f
# about 1,500 cells and 2,092 ports, whose pins need a die edge of 50 um
PNR_UTILIZATION_stream_arbiter := 5
PNR_TOP_control := lmj_control
PNR_LISTS_control := rtl/common/common.f rtl/ctrl/ctrl.f
PNR_UTILIZATION_control := 40
PNR_TOP_packetizer := lmj_packetizer
PNR_LISTS_packetizer := rtl/common/common.f rtl/ctrl/ctrl.f
PNR_UTILIZATION_packetizer := 40
PNR_TOP_rst_sync := lmj_rst_sync
PNR_LISTS_rst_sync := rtl/common/common.f
# at 40% the core of its five cells is four rows (1.08 um) high, too low for a pair of M6 power straps
PNR_UTILIZATION_rst_sync := 30
PNR_TOP_ecc_merge := lmj_ecc_merge
PNR_LISTS_ecc_merge := rtl/common/common.f
PNR_PARAMS_ecc_merge := Count=3
PNR_UTILIZATION_ecc_merge := 40

# units whose register-file macros are placed in rows by pnr/macro_place.tcl
PNR_MACRO_ROWS := cube_loader cube_writer rate_alloc packetizer

# the three stages of each transform level, each alone
PNR_LEVELS := 1 2 3
PNR_LEVEL_UNITS := $(foreach level,$(PNR_LEVELS),dwt_spectral$(level) dwt_cross$(level) dwt_along$(level))
$(foreach level,$(PNR_LEVELS),$(eval PNR_TOP_dwt_spectral$(level) := lmj_dwt_spectral))
$(foreach level,$(PNR_LEVELS),$(eval PNR_TOP_dwt_cross$(level) := lmj_dwt_cross))
$(foreach level,$(PNR_LEVELS),$(eval PNR_TOP_dwt_along$(level) := lmj_dwt_along))
$(foreach level,$(PNR_LEVELS),$(foreach stage,spectral cross along, \
  $(eval PNR_PARAMS_dwt_$(stage)$(level) := Level=$(level))))
$(foreach unit,$(PNR_LEVEL_UNITS),$(eval PNR_LISTS_$(unit) := rtl/common/common.f rtl/dwt/dwt.f))
$(foreach unit,$(PNR_LEVEL_UNITS),$(eval PNR_UTILIZATION_$(unit) := 40))
# the cross-track stage has 2,247 ports at every level, whose pins need about 10%
# more die perimeter than 40% gives
$(foreach level,$(PNR_LEVELS),$(eval PNR_UTILIZATION_dwt_cross$(level) := 30))

# At the default 256 bands the along-track stage of level 1 needs 16,384 words
# in each of its six stores. It is laid out at 32 bands, which leaves 2,048
# words a store, the depth of one macro. The other fields are those of
# DefaultCfg in rtl/lmj_pkg.sv and must follow it.
PNR_SMALL_CFG := '{num_lanes:4,max_bands:32,strip_pixels:512,stripe_lines:32,segment_bands:16,levels:3,\
ingest_fifo_depth:16384,lpddr_max_reads:16,lpddr_max_writes:16,record_slots:8,coef_buffers:3,\
hull_record_bytes:1024,max_hull_points:48,engine_id:32'h4c4d_0001}
PNR_PARAMS_dwt_along1 := Level=1 "Cfg=$(subst $(lmj_space),,$(PNR_SMALL_CFG))"

# the packetizer comes last, because its RTL changes most often
PNR_ALL_UNITS := $(filter-out packetizer,$(PNR_UNITS)) $(PNR_LEVEL_UNITS) $(filter packetizer,$(PNR_UNITS))

.PHONY: pnr equiv $(foreach unit,$(PNR_ALL_UNITS),pnr-$(unit) equiv-$(unit))

# one unit: name
define pnr_unit
$(PNR_BUILD)/$(1)/synth/$(PNR_TOP_$(1)).v: $(LMJ_RTL) $(PNR_SDC)
	@rm -rf $(PNR_BUILD)/$(1)/synth
	@mkdir -p $(PNR_BUILD)/$(1)/synth
	@printf -- '-f %s\n' $(PNR_LISTS_$(1)) >$(PNR_BUILD)/$(1)/synth/files.f
	@$(if $(PNR_PARAMS_$(1)),printf -- '-G "%s"\n' $(PNR_PARAMS_$(1)) >>$(PNR_BUILD)/$(1)/synth/files.f)
	@echo "synthesis of $(PNR_TOP_$(1)) into $(PNR_BUILD)/$(1)/synth"
	@$$(call synth_stages_run,$(PNR_BUILD)/$(1)/synth/files.f,$(PNR_TOP_$(1)),$(PNR_SDC),$$@.tmp,$(PNR_BUILD)/$(1)/synth/stages) \
	  >$(PNR_BUILD)/$(1)/synth/synth.log 2>&1 || { tail -n 20 $(PNR_BUILD)/$(1)/synth/synth.log; exit 1; }
	@mv $$@.tmp $$@

# the flow's steps must run one at a time, hence -j1 under a parallel make
$(PNR_BUILD)/$(1)/flow.done: $(PNR_BUILD)/$(1)/synth/$(PNR_TOP_$(1)).v $(PNR_CONFIG) $(PNR_HOOKS) $(PNR_WIRING_HOOK) pnr/pnr.mk syn/asap7_macros.mk
	@rm -rf $(PNR_BUILD)/$(1)/flow $$@
	@mkdir -p $(PNR_BUILD)/$(1)/flow
	@echo "layout of $(PNR_TOP_$(1)) in $(PNR_BUILD)/$(1)/flow"
	@start=$$$$(date +%s); \
	  $$(call pnr_run,$(PNR_CONFIG),$$<,$(PNR_SDC),WORK_HOME=$(abspath $(PNR_BUILD)/$(1)/flow) \
	    PNR_TOP=$(PNR_TOP_$(1)) CORE_UTILIZATION=$(PNR_UTILIZATION_$(1)) NUM_CORES=$(PNR_CORES) -j1 \
	    $(if $(filter $(1),$(PNR_MACRO_ROWS)),MACRO_PLACEMENT_TCL=$(abspath pnr/macro_place.tcl)) finish) \
	    >$(PNR_BUILD)/$(1)/flow.log 2>&1; status=$$$$?; \
	  echo "run time $$$$(( $$$$(date +%s) - start )) s" >$(PNR_BUILD)/$(1)/run_time.txt; \
	  test $$$$status -eq 0 || { tail -n 30 $(PNR_BUILD)/$(1)/flow.log; echo "layout exit status $$$$status"; exit 1; }
	@touch $$@

pnr-$(1): $(PNR_BUILD)/$(1)/flow.done
	@cat $(PNR_BUILD)/$(1)/run_time.txt
	@pnr/check_reports.sh $(PNR_BUILD)/$(1)/flow/reports/asap7/$(PNR_TOP_$(1))/base

equiv-$(1): $(PNR_BUILD)/$(1)/flow.done
	@rm -rf $(PNR_BUILD)/$(1)/equiv
	@mkdir -p $(PNR_BUILD)/$(1)/equiv/in
	@cp $(PNR_BUILD)/$(1)/synth/files.f $(PNR_BUILD)/$(1)/equiv/files.f
	@$$(call equiv_ref,$(PNR_BUILD)/$(1)/equiv/files.f,$(PNR_TOP_$(1)),$(PNR_BUILD)/$(1)/equiv/in/ref.v) \
	  >$(PNR_BUILD)/$(1)/equiv/ref.log 2>&1 || { tail -n 20 $(PNR_BUILD)/$(1)/equiv/ref.log; exit 1; }
	@cp $(PNR_BUILD)/$(1)/flow/results/asap7/$(PNR_TOP_$(1))/base/6_final.v $(PNR_BUILD)/$(1)/equiv/in/net.v
	@cp -r $(PNR_BUILD)/$(1)/synth/stages $(PNR_BUILD)/$(1)/equiv/in/stages
	@$$(call equiv_job,$(PNR_BUILD)/$(1)/equiv/job.yaml,$(PNR_TOP_$(1)),clk_i,$(EQUIV_WALL_S),$(PNR_CORES))
	@echo "equivalence of the routed $(PNR_TOP_$(1)) with its RTL"
	@( $$(call equiv_run,$(PNR_BUILD)/$(1)/equiv/job.yaml) ) >$(PNR_BUILD)/$(1)/equiv/run.log 2>&1; status=$$$$?; \
	  tail -n 3 $(PNR_BUILD)/$(1)/equiv/run.log; echo "$(1): equivalence exit status $$$$status"; test $$$$status -eq 0
endef

$(foreach unit,$(PNR_ALL_UNITS),$(eval $(call pnr_unit,$(unit))))

pnr: $(foreach unit,$(PNR_ALL_UNITS),pnr-$(unit))

equiv: $(foreach unit,$(PNR_ALL_UNITS),equiv-$(unit))

# gate level: the engine netlist of make synth, with the kit's cell models
GATES_BUILD := $(BUILD)/gates
GATES_NETLIST ?= $(BUILD)/synth/engine/lmj_engine.v
GATES_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gates gates-netlist

gates-netlist:
	@test -f $(GATES_NETLIST) || { echo "no engine netlist $(GATES_NETLIST): run make synth with the same BUILD"; exit 1; }

gates: gates-netlist
	@mkdir -p $(GATES_BUILD)/reset
	@{ echo rtl/lmj_pkg.sv; cat rtl/macros/macros.f; printf '%s\n' $(GATES_CELL_MODELS) $(abspath $(GATES_NETLIST)); \
	  echo dv/gates/tb_gates_reset.sv; } >$(GATES_BUILD)/reset/files.f
	@echo "engine netlist from unknown values through reset"
	@( $(call gate_sim_run,$(GATES_BUILD)/reset/files.f,tb_gates_reset,1) ) >$(GATES_BUILD)/reset/sim.log 2>&1; status=$$?; \
	  grep -E 'FAIL|passed, [0-9]+ failed|simulator exit|no clean' $(GATES_BUILD)/reset/sim.log; exit $$status

# gate level: a top-level test on the engine netlist in the simulator, with the
# kit's cell models, four-state from unknown values
GATE_TEST ?= hot_pixel
GATE_TEST_SEED ?= 1
GATE_TEST_CYCLES ?= 1000000
GATE_TEST_PROGRESS ?= 10000
GATE_TEST_THREADS ?= 1
GATE_TEST_SOURCES := $(wildcard dv/top/*.sv dv/top/*.svh dv/top/*.cpp dv/model/*.cpp dv/model/*.h) \
  rtl/lmj_pkg.sv $(wildcard rtl/macros/*.sv)

.PHONY: gates-test

# The memory error tests and the stripe record check reach into the RTL's hierarchy,
# which the netlist lacks, so a copy of the testbench deletes the blocks guarded by
# TB_NETLIST. The copy also prints the clock count every GATE_TEST_PROGRESS clocks.
$(GATES_BUILD)/test/files.f: $(GATES_NETLIST) $(GATE_TEST_SOURCES)
	@rm -rf $(@D)/src
	@mkdir -p $(@D)/src
	@cp dv/top/*.sv dv/top/*.svh $(@D)/src/
	@sed -i '/^`ifndef TB_NETLIST$$/,/^`endif$$/d' $(@D)/src/*.sv $(@D)/src/*.svh
	@! grep -q 'u_dut\.' $(@D)/src/*.sv* || { echo "the testbench still reaches into the engine"; exit 1; }
	@sed -i -e 's#`include "dv/top/#`include "$(abspath $(@D))/src/#' \
	  -e 's/^endmodule/  initial forever begin\n    wait_cycles($(GATE_TEST_PROGRESS));\n    $$display("gate level: clock %0d, %0d beats", cycle, u_sensor.beats);\n  end\n\nendmodule/' \
	  $(@D)/src/tb.sv
	@{ echo rtl/lmj_pkg.sv; cat rtl/macros/macros.f; printf '%s\n' $(GATES_CELL_MODELS) $(abspath $(GATES_NETLIST)); \
	  for file in $(notdir $(TOP_TB_FILES)); do echo $(abspath $(@D))/src/$$file; done; } >$@

# gate_test_judge: log, status file. Passes only on exit status zero and the
# test's own closing line. Each line of the log starts with the wall time in seconds.
gate_test_judge = grep -E '^[0-9]+ ([0-9]+ clocks|[0-9]+ passed, [0-9]+ failed)$$' $(1); \
  status=$$(cat $(2)); test "$$status" = 0 || { echo "exit status $$status"; exit 1; }; \
  grep -Eq '^[0-9]+ [0-9]+ passed, 0 failed$$' $(1) || { echo "no clean closing line"; exit 1; }

# gate_test_log: command, log, status file
gate_test_log = start=$$(date +%s); \
  { $(1) 2>&1; echo $$? >$(3); } | while IFS= read -r line; do echo "$$(date +%s) $$line"; done >$(2); \
  echo "run time $$(( $$(date +%s) - start )) s"

gates-test: $(GATES_BUILD)/test/files.f
	@echo "top-level test $(GATE_TEST) on the engine netlist in the simulator, log $(GATES_BUILD)/test/$(GATE_TEST).log"
	@$(call gate_test_log,$(call gate_sim_command,$(GATES_BUILD)/test/files.f,tb,$(GATE_TEST_SEED),$(call gate_sim_threads,$(GATE_TEST_THREADS)) \
	  $(TOP_CXX_SOURCES) +test=$(GATE_TEST) +max_cycles=$(GATE_TEST_CYCLES)),$(GATES_BUILD)/test/$(GATE_TEST).log,$(GATES_BUILD)/test/$(GATE_TEST).status)
	@$(call gate_test_judge,$(GATES_BUILD)/test/$(GATE_TEST).log,$(GATES_BUILD)/test/$(GATE_TEST).status)
