# register header against the register block, the RTL packages and the model's packets

LMJ_PKG ?= rtl/lmj_pkg.sv
REGS_BUILD := $(BUILD)/regs
REGS_HEADER := include/lmj_regs.h
REGS_CXX := dv/regs/tb_regs_dpi.cpp \
  $(addprefix dv/model/,transform.cpp cube.cpp coder.cpp packet.cpp scene.cpp api.cpp)
REGS_CXX_DEPS := $(REGS_CXX) $(addprefix dv/model/,model.hpp lmj_model.h lmj_tables.h)

UNIT_TESTS += test-regs test-regs-counts

.PHONY: test-regs test-regs-build test-regs-verilator test-regs-sim test-regs-counts

$(REGS_BUILD)/files.f: dv/regs/tb.f
	@mkdir -p $(@D)
	{ echo $(LMJ_PKG); cat dv/regs/tb.f; } >$@

# software includes the header from C as well, which the C++ testbench does not show
$(REGS_BUILD)/header-c: $(REGS_HEADER)
	@mkdir -p $(@D)
	$(CC) -std=c99 -fsyntax-only -Wall -Wextra -pedantic -Werror -x c $<
	touch $@

$(REGS_BUILD)/tb: $(REGS_BUILD)/files.f $(REGS_BUILD)/header-c $(LMJ_RTL) $(REGS_HEADER) \
  $(REGS_CXX_DEPS) $(wildcard dv/regs/*.sv)
	$(call verilator_build,$@,--top-module tb -f $< rtl/common/common.vlt rtl/ctrl/ctrl.vlt -CFLAGS "-std=c++17 -O2" $(abspath $(REGS_CXX)))

test-regs-build: $(REGS_BUILD)/tb

test-regs-verilator: $(REGS_BUILD)/tb
	$(call run_check,regs,$<)

test-regs-sim: $(REGS_BUILD)/files.f $(REGS_BUILD)/header-c
	$(call run_check,regs-sim,$(call sim_command,$<,tb,1,$(REGS_CXX)))

test-regs: test-regs-verilator test-regs-sim

# both simulators close with the same number of checks
test-regs-counts: test-regs
	$(call count_match,regs-counts,$(RESULTS)/regs:$(RESULTS)/regs-sim)
