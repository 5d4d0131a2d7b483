BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= $(shell nproc)
TOP_F := rtl/lmj_engine.f

# threads of one Verilator build; make -j runs several builds side by side
VERILATOR_JOBS ?= 2

RUNS = $(BUILD)/runs
RESULTS = $(BUILD)/results
LMJ_RTL := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.f rtl/*/*.vlt)

export BUILD VERILATOR PYTHON

.PHONY: all lint test elab mutants clean tools-check

all: lint test elab

# verilator_build: binary, options and sources. The log stays beside the binary.
define verilator_build
@mkdir -p $(dir $(1)) $(RESULTS)
@$(VERILATOR) --binary --timing --assert -j $(VERILATOR_JOBS) -Mdir $(dir $(1))obj -o ../$(notdir $(1)) \
  $(2) >$(1).build.log 2>&1 || { tail -n 30 $(1).build.log; \
  echo "0 passed, 1 failed" >$(RESULTS)/build-$(subst /,-,$(patsubst $(BUILD)/%,%,$(1))); \
  echo "$(1): build failed"; exit 1; }
endef

# run_check: run name, command. The transcript goes to $(RUNS)/NAME.log. A run passes
# only with exit status zero, a closing line "N passed, 0 failed" and no violated unique or
# priority decision reported by the simulator. The rates that
# the testbenches measure are printed with the result. A failing run listed in
# dv/known_failures.txt is a known issue and counts as neither passed nor failed.
define run_check
@mkdir -p $(RUNS) $(RESULTS); log=$(RUNS)/$(1).log; \
$(2) >$$log 2>&1; status=$$?; \
line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
passed=$$(echo "$$line" | awk '{ print $$1 + 0 }'); failed=$$(echo "$$line" | awk '{ print $$3 + 0 }'); \
note=""; test $$status -eq 0 || note=", exit status $$status"; test -n "$$line" || note="$$note, no closing line"; \
! grep -qF -e '$(SIM_DECISION_WARNING) ' $$log || note="$$note, violated unique or priority decision"; \
test -z "$$note" -o $$failed -gt 0 || failed=1; \
known=$$(awk '$$1 == "$(1)"' dv/known_failures.txt); label="$(1)"; counted="$$passed passed, $$failed failed"; \
test -z "$$known" -o $$failed -gt 0 || note="$$note, passes but is listed as a known failure"; \
test -z "$$known" -o -z "$$line" -o $$failed -eq 0 || { label="known issue: $(1)"; counted="0 passed, 0 failed"; }; \
echo "$$counted" >$(RESULTS)/$(1); \
echo "$$label: $$passed passed, $$failed failed$$note"; \
sed -n -E '/per clock|per 1000 clocks|clocks per cube/s/^/  /p' $$log; \
test $$failed -eq 0 || { grep -m 10 -E 'ERROR|Error|FAIL|fatal|Assertion' $$log | sed 's/^/  /'; test -n "$$known" -a -n "$$line"; }
endef

# count_match: name, pairs FIRST:SECOND of result files or transcripts, the same seed's run in
# Verilator and in the simulator. A pair passes when the last closing lines of both read
# "N passed, 0 failed" with the same N. A missing file or closing line fails the pair.
define count_match
@mkdir -p $(RESULTS); passed=0; failed=0; \
for pair in $(2); do \
  first=$$(grep -oE '^[0-9]+ passed, [0-9]+ failed' $${pair%%:*} 2>/dev/null | tail -n 1); \
  second=$$(grep -oE '^[0-9]+ passed, [0-9]+ failed' $${pair#*:} 2>/dev/null | tail -n 1); \
  if [ -n "$$first" ] && [ "$$first" = "$$second" ] && [ "$${first#* passed, }" = "0 failed" ]; then \
    passed=$$((passed + 1)); \
  else \
    failed=$$((failed + 1)); \
    echo "  $${pair%%:*}: $${first:-no closing line}; $${pair#*:}: $${second:-no closing line}"; \
  fi; \
done; \
test $$passed -gt 0 -o $$failed -gt 0 || failed=1; \
echo "$$passed passed, $$failed failed" >$(RESULTS)/$(1); \
echo "$(1): $$passed passed, $$failed failed"; \
test $$failed -eq 0
endef

include tools/flow.mk
include $(sort $(wildcard dv/*/test.mk))
include formal/formal.mk
include dv/coverage/coverage.mk
include syn/synth.mk

lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module lmj_engine $(sort $(wildcard rtl/*/*.vlt)) -f rtl/macros/macros.f -f $(TOP_F)
	$(SLANG) --top lmj_engine -f rtl/macros/macros.f -f $(TOP_F) -Werror
	@echo "lint: passed"

# the top-level build and its tests take longest, so make starts them first
test: test-top $(UNIT_TESTS)

elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(TOP_F),lmj_engine)

# units whose own tests pass; their rows of dv/mutants/mutants.tsv run in CI
MUTANT_UNITS ?= common lpddr-port ingest dwt-spectral dwt-cross dwt-along cube-writer cube-loader \
  lane coder control packetizer rate-alloc dwt-lift
MUTANT_TESTS = $(sort $(shell awk -F'\t' '!/^#/ && $$1 != "id" && index(" $(MUTANT_UNITS) ", " " $$2 " ") { print $$8 }' \
  dv/mutants/mutants.tsv))

# seconds for one mutant's test run; the engine wiring rows (MUTANT_UNITS=top) run outside CI
# and need far longer than the unit rows
MUTANT_WALL ?= $(if $(filter top,$(MUTANT_UNITS)),5400,900)

# the unmutated run of each named test comes first, in the same make
mutants: $(MUTANT_TESTS)
	@$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(JOBS) --verilator-jobs $(VERILATOR_JOBS) \
	  --build $(BUILD)/mutants --results $(RESULTS) --wall $(MUTANT_WALL)

tools-check:
	$(call tools_check)

clean:
	rm -rf $(BUILD)
include pnr/pnr.mk
