# synthesis at the slow corner, run from the repository root

BUILD ?= build
SYNTH_BUILD := $(BUILD)/synth

SYNTH_LANE_LISTS := rtl/common/common.f rtl/lane/lane.f
SYNTH_LANE_SDC := syn/lane.sdc
SYNTH_ENGINE_LISTS := rtl/lmj_engine.f
SYNTH_ENGINE_SDC := syn/unit.sdc
SYNTH_LIFT_LISTS := rtl/common/common.f rtl/dwt/dwt.f
SYNTH_LIFT_SDC := syn/unit.sdc

# the coder's interval register, which must close on itself in one clock
SYNTH_LANE_LOOPS := u_coder.u_coder.range_q*
SYNTH_ENGINE_LOOPS := g_lane*.u_lane.u_coder.u_coder.range_q*

.PHONY: synth-lane synth synth-lift

# Flip-flops and macro bits by instance, down to the given depth. Generate
# scopes (g_ and gen_ prefixes) add no depth.
synth_units_awk = { \
  cell = $$1; name = $$2; sub(/^\\/, "", name); \
  if (cell !~ /^(DFF|fakeram7_|fakeregfile_)/) next; \
  count = split(name, part, "."); unit = ""; level = 0; \
  for (item = 1; item < count && level < depth; item++) { \
    unit = unit (unit == "" ? "" : ".") part[item]; \
    if (part[item] !~ /^(g|gen)_/) level++; \
  } \
  if (unit == "") unit = "(top)"; \
  units[unit] = 1; \
  if (cell ~ /^DFF/) { flops[unit]++; next; } \
  shape = cell; sub(/^[a-z0-9]+_/, "", shape); split(shape, size, "x"); \
  macros[unit]++; bits[unit] += size[1] * size[2]; \
} \
END { \
  printf "%-56s %8s %7s %10s\n", "instance", "flops", "macros", "macro bits"; \
  for (unit in units) printf "%-56s %8d %7d %10d\n", unit, flops[unit], macros[unit], bits[unit]; \
}

# one block: name, file lists, top, constraints, loop registers, unit depth,
# and the macro budget by group, if any
define synth_block
	@$(if $(value synth_summary),true,echo "synthesis hook synth_summary is not defined"; exit 1)
	@$(if $(value synth_paths),true,echo "synthesis hook synth_paths is not defined"; exit 1)
	@mkdir -p $(SYNTH_BUILD)/$(1)
	@printf -- '-f %s\n' $(2) >$(SYNTH_BUILD)/$(1)/files.f
	@echo "synthesis of $(3) into $(SYNTH_BUILD)/$(1)"
	@start=$$(date +%s); \
	  ( $(call synth_run,$(SYNTH_BUILD)/$(1)/files.f,$(3),$(4),$(SYNTH_BUILD)/$(1)/$(3).v) ) \
	    >$(SYNTH_BUILD)/$(1)/synth.log 2>&1; status=$$?; \
	  echo "run time $$(( $$(date +%s) - start )) s" >$(SYNTH_BUILD)/$(1)/run_time.txt; \
	  test $$status -eq 0 || { tail -n 20 $(SYNTH_BUILD)/$(1)/synth.log; \
	    echo "synthesis exit status $$status"; exit 1; }
	@$(call synth_summary,$(SYNTH_BUILD)/$(1)/synth.log) >$(SYNTH_BUILD)/$(1)/summary.txt
	@grep -q '^slack -\{0,1\}[0-9]' $(SYNTH_BUILD)/$(1)/summary.txt \
	  || { echo "no slack in the synthesis log"; exit 1; }
	@sed -n 's/^latest path \(.*\) -> \(.*\)$$/\1 \2/p' $(SYNTH_BUILD)/$(1)/summary.txt \
	  >$(SYNTH_BUILD)/$(1)/paths.txt
	@$(foreach loop,$(5),echo '$(loop) $(loop)' >>$(SYNTH_BUILD)/$(1)/paths.txt;) true
	@$(call synth_paths,$(SYNTH_BUILD)/$(1)/$(3).v,$(3),$(4),$(SYNTH_BUILD)/$(1)/paths.txt,$(SYNTH_BUILD)/$(1)/paths.rpt) \
	  >$(SYNTH_BUILD)/$(1)/endpoints.txt 2>$(SYNTH_BUILD)/$(1)/paths.log \
	  || { cat $(SYNTH_BUILD)/$(1)/paths.log; exit 1; }
	@cat $(SYNTH_BUILD)/$(1)/summary.txt $(SYNTH_BUILD)/$(1)/run_time.txt $(SYNTH_BUILD)/$(1)/paths.rpt \
	  >$(SYNTH_BUILD)/$(1)/timing.rpt
	@awk -v depth=$(6) '$(synth_units_awk)' $(SYNTH_BUILD)/$(1)/$(3).v \
	  | { IFS= read -r header; echo "$$header"; sort; } >$(SYNTH_BUILD)/$(1)/units.txt
	@$(if $(7),awk -v budget='$(7)' '$(synth_budget_awk)' $(SYNTH_BUILD)/$(1)/units.txt \
	  >$(SYNTH_BUILD)/$(1)/budget.txt,true)
	@cat $(SYNTH_BUILD)/$(1)/summary.txt $(SYNTH_BUILD)/$(1)/run_time.txt $(SYNTH_BUILD)/$(1)/endpoints.txt
	@$(if $(7),cat $(SYNTH_BUILD)/$(1)/units.txt $(SYNTH_BUILD)/$(1)/budget.txt,true)
	@echo "netlist $(SYNTH_BUILD)/$(1)/$(3).v, timing report $(SYNTH_BUILD)/$(1)/timing.rpt"
	@$(foreach loop,$(5),grep -F 'path $(loop) ' $(SYNTH_BUILD)/$(1)/endpoints.txt | grep -q ' slack [0-9]' \
	  || { echo "$(loop) does not close in one clock"; exit 1; };) true
	@slack=$$(sed -n 's/^slack //p' $(SYNTH_BUILD)/$(1)/summary.txt); \
	  case "$$slack" in -*) echo "$(3) misses the clock by $${slack#-} ps"; exit 1;; esac
endef

synth-lane:
	$(call synth_block,lane,$(SYNTH_LANE_LISTS),lmj_lane,$(SYNTH_LANE_SDC),$(SYNTH_LANE_LOOPS),2)

# both lifting steps and the scaling unit, each alone
synth-lift:
	$(call synth_block,lift_step0,$(SYNTH_LIFT_LISTS),lmj_lift,$(SYNTH_LIFT_SDC),,1)
	$(call synth_block,lift_step1,$(SYNTH_LIFT_LISTS) syn/lift_step1.f,lmj_lift,$(SYNTH_LIFT_SDC),,1)
	$(call synth_block,lift_scale,$(SYNTH_LIFT_LISTS),lmj_lift_scale,$(SYNTH_LIFT_SDC),,1)

# the specification's SRAM budget in Mbit, check bits included
SYNTH_ENGINE_BUDGET := along=28.4 lane=7.7 other=0.5 total=37

# Macro bits of the engine's units against the budget, by group: the
# along-track line stores, the four lanes and every other unit.
synth_budget_awk = \
  BEGIN { split(budget, item, " "); for (i in item) { split(item[i], pair, "="); limit[pair[1]] = pair[2]; } } \
  NR > 1 { group = $$1 ~ /u_along$$/ ? "along" : $$1 ~ /^g_lane/ ? "lane" : "other"; \
    macros[group] += $$3; bits[group] += $$4; macros["total"] += $$3; bits["total"] += $$4; } \
  END { printf "%-8s %7s %10s %10s\n", "group", "macros", "Mbit", "budget"; \
    split("along lane other total", order, " "); \
    for (i = 1; i <= 4; i++) printf "%-8s %7d %10.1f %10.1f\n", order[i], macros[order[i]], \
      bits[order[i]] / 1e6, limit[order[i]]; }

synth:
	$(call synth_block,engine,$(SYNTH_ENGINE_LISTS),lmj_engine,$(SYNTH_ENGINE_SDC),$(SYNTH_ENGINE_LOOPS),1,$(SYNTH_ENGINE_BUDGET))
