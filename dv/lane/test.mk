# lane testbench against the reference model, run from the repository root

BUILD ?= build
VERILATOR ?= verilator
LMJ_PKG ?= rtl/lmj_pkg.sv
LANE_BUILD := $(BUILD)/lane

# the lane's own file list once it exists, else every lane source with the packages first
LANE_RTL_LIST := $(wildcard rtl/lane/lane.f)
LANE_COMMON := $(filter-out $(LMJ_PKG) rtl/lmj_pkg.sv,$(filter %.sv,$(shell cat rtl/common/common.f rtl/macros/macros.f)))
LANE_PKGS := rtl/lane/lmj_tables_pkg.sv $(filter-out rtl/lane/lmj_tables_pkg.sv,$(sort $(wildcard rtl/lane/*_pkg.sv)))
LANE_SOURCES := $(LANE_COMMON) $(if $(LANE_RTL_LIST),$(filter-out $(LMJ_PKG) rtl/lmj_pkg.sv $(LANE_COMMON),\
  $(filter %.sv,$(shell cat $(LANE_RTL_LIST)))),$(LANE_PKGS) $(filter-out $(LANE_PKGS),$(sort $(wildcard rtl/lane/*.sv))))
LANE_WAIVERS := $(wildcard rtl/common/*.vlt rtl/lane/*.vlt)
LANE_TB := dv/lane/tb_lane.sv
LANE_DPI := dv/lane/lane_model.cpp
LANE_DPI_DEPS := dv/lane/lane_dpi.cpp $(addprefix dv/model/,transform.cpp cube.cpp coder.cpp packet.cpp scene.cpp model.hpp lmj_tables.h)

# width warnings come from the design sources and are judged by the lint target
LANE_VERILATOR_FLAGS := --binary --assert --timing --coverage -j 0 --top-module tb_lane \
                        -Wno-TIMESCALEMOD -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -CFLAGS "-std=c++17 -O2"

UNIT_TESTS += test-lane test-lane-coder

.PHONY: test-lane test-lane-coder test-lane-four-state test-lane-coder-four-state

# build and run one variant: name, extra options
define lane_variant
$(LANE_BUILD)/$(1)/Vtb_lane: $(LMJ_PKG) $(LANE_SOURCES) $(LANE_TB) $(LANE_DPI) $(LANE_DPI_DEPS) dv/lane/test.mk
	@mkdir -p $$(@D)
	$(VERILATOR) $(LANE_VERILATOR_FLAGS) $(2) --Mdir $$(@D)/obj_dir -o ../Vtb_lane $(LANE_WAIVERS) \
	  $(LMJ_PKG) $(LANE_SOURCES) $(LANE_TB) $(abspath $(LANE_DPI)) >$$(@D)/build.log 2>&1 \
	  || { tail -n 30 $$(@D)/build.log; exit 1; }

$(LANE_BUILD)/$(1)/result.log: $(LANE_BUILD)/$(1)/Vtb_lane
	$(LANE_BUILD)/$(1)/Vtb_lane +verilator+coverage+file+$(LANE_BUILD)/$(1)/coverage.dat >$$@ 2>&1 || true
endef

$(eval $(call lane_variant,top,))
$(eval $(call lane_variant,coder,-DLMJ_TB_CODER))

# a build or run that ends without its summary line counts as a failure
lane_summary = grep -E '^(FAIL|  |[a-z_]+: .*decisions per clock|.*%Error|ERROR)' $(1) | head -n 40; \
  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1) | tail -n 1); \
  test -n "$$summary" || { echo "0 passed, 1 failed"; exit 1; }; \
  echo "$$summary"; echo "$$summary" | grep -q ' 0 failed$$'

test-lane:
	@rm -f $(LANE_BUILD)/top/result.log
	@$(MAKE) --no-print-directory -f dv/lane/test.mk BUILD=$(BUILD) LMJ_PKG=$(LMJ_PKG) $(LANE_BUILD)/top/result.log \
	  || { echo "0 passed, 1 failed"; exit 1; }
	@$(call lane_summary,$(LANE_BUILD)/top/result.log)

# the coder alone, fed with the model's decisions in place of the sequencer
test-lane-coder:
	@rm -f $(LANE_BUILD)/coder/result.log
	@$(MAKE) --no-print-directory -f dv/lane/test.mk BUILD=$(BUILD) LMJ_PKG=$(LMJ_PKG) $(LANE_BUILD)/coder/result.log \
	  || { echo "0 passed, 1 failed"; exit 1; }
	@$(call lane_summary,$(LANE_BUILD)/coder/result.log)

# the testbench four-state, through the simulator hook of the tool make include: name, extra options
define lane_four_state
	@mkdir -p $(LANE_BUILD)/four_state_$(1)
	@printf '%s\n' $(LMJ_PKG) $(LANE_SOURCES) $(LANE_TB) >$(LANE_BUILD)/four_state_$(1)/files.f
	$(if $(value sim_run),,@echo "simulator hook sim_run is not defined"; echo "0 passed, 1 failed"; exit 1)
	@( $(call sim_run,$(LANE_BUILD)/four_state_$(1)/files.f,tb_lane,1,$(2) $(LANE_DPI)) ) >$(LANE_BUILD)/four_state_$(1)/result.log 2>&1; \
	  status=$$?; $(call lane_summary,$(LANE_BUILD)/four_state_$(1)/result.log); exit $$status
endef

test-lane-four-state:
	$(call lane_four_state,top,)

test-lane-coder-four-state:
	$(call lane_four_state,coder,-DLMJ_TB_CODER)
