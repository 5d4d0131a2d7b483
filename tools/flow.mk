POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# FLOW_HOME comes from the environment of the machine that runs the flow
NPROC ?= $(shell nproc)

LMJ_MACRO_LIST ?= rtl/macros/macros.f
LMJ_MACRO_MODELS = $(shell cat $(LMJ_MACRO_LIST))

# slow corner, standard cells first because the first library sets the time unit
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS ?= $(sort $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_*.lib*))
ASAP7_MACRO_LIBS ?= $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib)

# A run passes only when the simulator exits cleanly and the testbench
# prints its closing line with no failures. A violated unique or priority
# decision is only a warning of the simulator, so its report fails the run.
# run_check of the Makefile looks for the same line in every transcript.
SIM_DECISION_WARNING := : warning: violation:

define lmj_sim_closing
out=$$($(1) 2>&1); status=$$?; printf '%s\n' "$$out"; \
test $$status -eq 0 || { echo "simulator exit status $$status"; exit 1; }; \
! printf '%s\n' "$$out" | grep -qF -e '$(SIM_DECISION_WARNING) ' || { echo "violated unique or priority decision"; exit 1; }; \
printf '%s\n' "$$out" | grep -Eq '^[0-9]+ passed, 0 failed' \
  || { echo "no clean closing line"; exit 1; }
endef

# sim_command: file list, top, seed, extra options (four-state). The compiled image is
# kept in a cache beside the file list, so later runs of the same bench skip the build.
sim_command = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --cache $(dir $(1))simulator-cache $(4)

# sim_command_random: file list, top, seed, module started from random state, extra options
sim_command_random = $(call sim_command,$(1),$(2),$(3),--two-state=random:$(3) --two-state-module $(4) $(5))

# sim_run, sim_run_random: the same, judged by their exit status and closing line
sim_run = $(call lmj_sim_closing,$(call sim_command,$(1),$(2),$(3),$(4)))
sim_run_random = $(call lmj_sim_closing,$(call sim_command_random,$(1),$(2),$(3),$(4),$(5)))

# elab_check: file list, top, extra options such as -G parameters.
# Refuses latches, combinational loops, undriven and multiply driven nets.
# The macro models are trusted and not judged. A read that can pass the end of
# an array is only a warning of the lint (SV-276), so the check fails on it,
# because synthesis may then give that read any value.
elab_check = ( out=$$($(GATESYN) lint --top $(2) --rules chip --no-latches \
  $(foreach model,$(LMJ_MACRO_MODELS),--ours $(model)) -f $(1) $(3) 2>&1); status=$$?; \
  printf '%s\n' "$$out"; test $$status -eq 0 || exit 1; \
  ! printf '%s\n' "$$out" | grep -q '\[SV-276\]' || { echo "elab: a read can pass the end of an array"; exit 1; } )

# synth_run: file list, top, constraints, netlist out, extra options
synth_run = $(GATESYN) --top $(2) $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
  --sdc $(3) --same-polarity --threads $(NPROC) -o $(4) -f $(1) $(5)

# pnr_run: layout config, netlist, constraints, extra make arguments. The
# sign-off report counts wiring faults through the proc of PNR_WIRING_HOOK.
PNR_WIRING_HOOK := tools/wiring_faults.tcl
pnr_run = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(abspath $(2)) \
  SDC_FILE=$(abspath $(3)) NUM_CORES=$(NPROC) WIRING_CHECK_TCL=$(abspath $(PNR_WIRING_HOOK)) $(4)

# equiv_run: job file, run in its own folder
equiv_run = cd $(dir $(1)) && $(EQCHECK) --config $(notdir $(1))

# synth_summary: log of synth_run. Prints cells, registers, area, the slack in ps
# (negative when missed) and the latest path, one figure a line.
synth_summary = sed -nE \
  -e 's/.*\[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.* is met with ([0-9]+) ps.*/cells \1\nregisters \2\narea \3\nslack \4/p' \
  -e 's/.*\[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.* is missed by ([0-9]+) ps.*/cells \1\nregisters \2\narea \3\nslack -\4/p' \
  -e 's/.*\[FLOW-046\] the latest path runs from ([^ ,;]+) to ([^ ,;]+)[,;].*/latest path \1 -> \2/p' $(1)

# synth_paths: netlist, top, constraints, file of "from to" pairs, report out.
# Times the netlist as written, with ideal clocks, so wide nets that the layout
# will buffer count unbuffered. Prints "path FROM -> TO slack N" for each pair.
synth_paths = set --; while read -r from to; do \
  set -- "$$@" "report_checks -from {$$from} -to {$$to} -digits 1"; done <$(4); \
  $(GATESYN) -e 'read_liberty $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' 'read_rtl -top $(2) $(1)' \
    'link_design -as_written $(2)' 'read_sdc $(3)' "$$@" >$(5) || exit 1; \
  grep '^Endpoint' $(5) | sed -E 's/^Endpoint .*, slack (-?[0-9.]+).*/\1/' | paste -d' ' $(4) - \
    | awk '{ print "path " $$1 " -> " $$2 " slack " $$3 }'

# tools_check: the simulator and the synthesis tool that CI uses must be on PATH
tools_check = for tool in $(POPPY) $(GATESYN); do \
  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done; \
  $(GATESYN) --version | head -n 1

# synth_stages_run: file list, top, constraints, netlist out, stages folder, extra options.
# The stages guide the equivalence check of the netlist and of its layout.
synth_stages_run = $(call synth_run,$(1),$(2),$(3),$(4),--stages $(5) $(6))

# equiv_ref: file list, top, reference out. The macros stay boxes, compared at
# their pins, and file.boxes lists their ports.
equiv_ref = $(GATESYN) ref --top $(2) $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
  --findings $(3).findings -o $(3) -f $(1)

# equiv_job: job file, top, clock, wall seconds, threads (optional). The
# checker refuses inputs in its own folder, so the reference ref.v, the
# netlist net.v and the stages folder lie in in/ below the job file.
equiv_job = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(2)'" \
  "verilog_design2_top: '$(2)'" \
  "liberty_files: [$(subst $(lmj_space),$(lmj_comma)$(lmj_space),$(strip $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),'$(lib)')))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['$(3)']" \
  "hints: ['in/stages']" \
  "budget_wall_s: $(4)" \
  $(if $(5),"threads: $(5)") \
  "report_json: report.json" \
  "log_file: equiv.log" >$(1)
lmj_comma := ,
lmj_empty :=
lmj_space := $(lmj_empty) $(lmj_empty)

# gate_sim_run: file list, top, seed, extra options. A netlist with the kit's cell
# models, their timing left out, four-state from unknown values.
gate_sim_command = $(call sim_command,$(1),$(2),$(3),-nospecify $(4))
gate_sim_run = $(call lmj_sim_closing,$(call gate_sim_command,$(1),$(2),$(3),$(4)))
# threads of one netlist run
gate_sim_threads = --threads $(1)
