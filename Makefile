# Wetterhorn-IFU: lint, elaboration check, tests, mutants, models, synthesis.
include tools/tools.mk
include tools/synth.mk

SHELL := /bin/bash
TOP := wh_ifu
BUILDS := large small
OUT := build
RESULTS := $(OUT)/results
JOBS ?= $(shell nproc)

RTL_F_large := rtl/wh_ifu_large.f
RTL_F_small := rtl/wh_ifu_small.f

export SIM SIM_SEED SIM_RANDOM_TEMPLATE

.PHONY: all ci lint elab test unit top verilator formal mutants coverage coverage-report model synth synth-unit synth-units pnr-unit pnr pnr-tally pnr-gate gate-top summary clean

all: ci

# Per-landing checks, one summary line at the end. The stages run side by
# side and share JOBS slots.
ci:
	@rm -rf $(RESULTS); mkdir -p $(RESULTS)
	-@MAKE="$(MAKE)" dv/scripts/run_ci.sh $(OUT) $(RESULTS) $(JOBS)
	@$(MAKE) --no-print-directory summary

# ---------------------------------------------------------------------------
# LINT
# ---------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(RESULTS) $(OUT)/lint-$*
	@if verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -F $(RTL_F_$*) \
	      > $(OUT)/lint-$*/verilator.log 2>&1; then \
	  echo "pass lint-verilator-$*" | tee -a $(RESULTS)/lint.txt; \
	else \
	  tail -40 $(OUT)/lint-$*/verilator.log; echo "fail lint-verilator-$*" | tee -a $(RESULTS)/lint.txt; \
	fi
	@if slang --top $(TOP) -F $(RTL_F_$*) > $(OUT)/lint-$*/slang.log 2>&1 \
	      && ! grep -q "warning:" $(OUT)/lint-$*/slang.log; then \
	  echo "pass lint-slang-$*" | tee -a $(RESULTS)/lint.txt; \
	else \
	  tail -40 $(OUT)/lint-$*/slang.log; echo "fail lint-slang-$*" | tee -a $(RESULTS)/lint.txt; \
	fi

# ---------------------------------------------------------------------------
# ELABORATION CHECK
# ---------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(RESULTS) $(OUT)/elab-$*
	@if $(call ELAB_CHECK,$(TOP)) -F $(RTL_F_$*) > $(OUT)/elab-$*/elab.log 2>&1; then \
	  echo "pass elab-$*" | tee -a $(RESULTS)/elab.txt; \
	else \
	  tail -40 $(OUT)/elab-$*/elab.log; echo "fail elab-$*" | tee -a $(RESULTS)/elab.txt; \
	fi

# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------
test: unit top verilator

# Units run side by side, each with its own result file.
UNITS := $(notdir $(patsubst %/unit.cfg,%,$(wildcard dv/unit/*/unit.cfg)))

unit:
	@mkdir -p $(RESULTS) $(OUT)/unit
	@for u in $(UNITS); do \
	  dv/scripts/run_units.sh $(OUT)/unit $(RESULTS)/unit-$$u.txt $$u > $(OUT)/unit/$$u.log 2>&1 & \
	done; wait
	@cat $(RESULTS)/unit-*.txt

top:
	@mkdir -p $(RESULTS)
	@dv/scripts/run_tests.sh $(OUT)/top $(RESULTS)/top.txt --simulators sim --jobs $(JOBS)

# Every unit and front-end test under Verilator, each bench built once with
# coverage. The test stage takes its Verilator results from these runs and
# the coverage stage merges their data.
verilator:
	@mkdir -p $(RESULTS) $(OUT)/coverage
	@rm -f $(RESULTS)/verilator.txt
	@python3 dv/coverage/run_coverage.py --out $(OUT)/coverage --runs-only \
	  --test-results $(RESULTS)/verilator.txt --jobs $(JOBS) > $(OUT)/coverage/runs.log 2>&1; \
	  status=$$?; grep -E '^(FAIL|KNOWN|built|measure|pass|fail|known) ' $(OUT)/coverage/runs.log; \
	  grep -q . $(RESULTS)/verilator.txt 2>/dev/null \
	    || echo "fail verilator: no result, see $(OUT)/coverage/runs.log" | tee -a $(RESULTS)/verilator.txt; \
	  exit $$status

summary:
	@dv/scripts/summary.sh $(RESULTS)

# ---------------------------------------------------------------------------
# FORMAL
# ---------------------------------------------------------------------------
formal:
	@mkdir -p $(RESULTS)
	-@$(MAKE) --no-print-directory -j$(JOBS) -C formal RESULTS=$(abspath $(RESULTS)) OUT=$(abspath $(OUT))/formal

# ---------------------------------------------------------------------------
# MUTANTS
# ---------------------------------------------------------------------------
mutants:
	@mkdir -p $(RESULTS)
	@dv/mutants/run_mutants.sh $(OUT)/mutants $(RESULTS)/mutants.txt

# ---------------------------------------------------------------------------
# COVERAGE
# ---------------------------------------------------------------------------
# Line and branch coverage of the RTL and the benches' cover points, under
# Verilator, over every unit and front-end test.
coverage: verilator
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@mkdir -p $(RESULTS) $(OUT)/coverage
	@python3 dv/coverage/run_coverage.py --out $(OUT)/coverage --merge-only \
	  --results $(RESULTS)/coverage.txt --jobs $(JOBS) > $(OUT)/coverage/run.log 2>&1; \
	  status=$$?; sed -n '/^file /,$$p' $(OUT)/coverage/report.txt 2>/dev/null; \
	  cat $(RESULTS)/coverage.txt 2>/dev/null || echo "fail coverage-lines: no result" | tee $(RESULTS)/coverage.txt; \
	  exit $$status

# ---------------------------------------------------------------------------
# OUTSIDE CI
# ---------------------------------------------------------------------------

model:
	@$(MAKE) --no-print-directory -C model OUT=$(abspath $(OUT))/model

# Synthesis of the whole design, or of one unit with UNIT=, at the build
# given by SYNTH_BUILD (large by default); the router on one unit.
synth:
	@$(call SYNTH_RUN,$(TOP),$(RTL_F_$(SYNTH_BUILD)),$(OUT)/synth/$(TOP)$(SYNTH_SUFFIX))

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=wh_bpu [SYNTH_BUILD=small]"; exit 2; }
	@$(call SYNTH_RUN,$(UNIT),$(RTL_F_$(SYNTH_BUILD)),$(OUT)/synth/$(UNIT)$(SYNTH_SUFFIX))

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-unit-%:
	@$(call SYNTH_RUN,$*,$(RTL_F_$(SYNTH_BUILD)),$(OUT)/synth/$*$(SYNTH_SUFFIX))

pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=wh_recovery"; exit 2; }
	@$(call PNR_RUN,$(UNIT),$(OUT)/pnr)

# Release layout: each unit of PNR_UNITS in both builds synthesized, placed
# and routed, timed at both corners, proved equal to its RTL and run from X,
# then the whole design's netlist of `make synth` through one front-end test
# and its reset from X. One line a check, and every line must pass. The whole
# design is too large for one layout, so the units go one by one from one
# configuration and one constraint file.
PNR_BUILDS := large small
# Two lines a unit and build (release check, routed netlist from X), then
# gate-top and the whole design's reset.
PNR_CHECKS = $(words $(foreach b,$(PNR_BUILDS),$(foreach u,$(PNR_UNITS),$(u)-$(b)-check $(u)-$(b)-gate)) gate-top $(TOP)-synth)
PNR_FILE ?= $(RESULTS)/pnr.txt
# The last pass or fail line of a gate-level run, or a fail line naming the
# run where it printed none.
PNR_LINE = awk -v name=$(1) '/^(pass|fail) / { line = $$0 } END { print (line != "" ? line : "fail " name " (no result line)") }' | tee -a $(RESULTS)/pnr.txt

pnr:
	@mkdir -p $(RESULTS) $(OUT); rm -f $(RESULTS)/pnr.txt
	@for b in $(PNR_BUILDS); do for u in $(PNR_UNITS); do \
	  { $(MAKE) --no-print-directory synth-unit UNIT=$$u SYNTH_BUILD=$$b && \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$u SYNTH_BUILD=$$b; } > $(OUT)/pnr-$$u-$$b.log 2>&1; \
	  $(call PNR_CHECK,$$u,$$b) | tee -a $(RESULTS)/pnr.txt; \
	  $(MAKE) --no-print-directory pnr-gate UNIT=$$u SYNTH_BUILD=$$b GATE_VERILATOR=no \
	      RESULTS=$(OUT)/pnr-gate-results 2>&1 | $(call PNR_LINE,pnr-gate-$$u-$$b); \
	done; done
	@$(MAKE) --no-print-directory gate-top SYNTH_BUILD=large \
	    RESULTS=$(OUT)/pnr-gate-results 2>&1 | $(call PNR_LINE,gate-top)
	@$(MAKE) --no-print-directory pnr-gate UNIT=$(TOP) GATE_NETLIST=synth SYNTH_BUILD=large \
	    GATE_VERILATOR=no RESULTS=$(OUT)/pnr-gate-results 2>&1 | $(call PNR_LINE,pnr-gate-$(TOP)-synth)
	@$(MAKE) --no-print-directory pnr-tally PNR_FILE=$(RESULTS)/pnr.txt

# The pass step of make pnr on its result file, or on another one given as
# PNR_FILE: passes when the file holds PNR_CHECKS lines, each a pass line.
pnr-tally:
	@lines=$$(wc -l < $(PNR_FILE)) || exit 1; passed=$$(grep -c '^pass ' $(PNR_FILE)); \
	  echo "pnr: $$passed of $(PNR_CHECKS) checks passed"; \
	  test "$$lines" -eq $(PNR_CHECKS) && test "$$passed" -eq $(PNR_CHECKS)

# A routed unit netlist leaves reset from X with its controls known, by the
# bench syn/gate/tb_NAME_gate.sv of unit wh_NAME (wh_recovery by default).
GATE_UNIT = $(or $(UNIT),wh_recovery)
GATE_BENCH = tb_$(patsubst wh_%,%,$(GATE_UNIT))_gate
GATE_NAME = pnr-gate-$(GATE_UNIT)$(SYNTH_SUFFIX)$(if $(filter synth,$(GATE_NETLIST)),-synth)
GATE_NOTE = $(if $(filter no,$(GATE_VERILATOR)), (Verilator run left out))

pnr-gate:
	@mkdir -p $(RESULTS) $(OUT)
	@if $(call PNR_GATE_SIM,$(GATE_UNIT),syn/gate/$(GATE_BENCH).sv,$(GATE_BENCH)) \
	      > $(OUT)/$(GATE_NAME).log 2>&1; then \
	  echo "pass $(GATE_NAME)$(GATE_NOTE)" | tee -a $(RESULTS)/pnr.txt; \
	else \
	  tail -20 $(OUT)/$(GATE_NAME).log; echo "fail $(GATE_NAME)$(GATE_NOTE)" | tee -a $(RESULTS)/pnr.txt; \
	  exit 1; \
	fi

# One front-end test of dv/tests/list on the whole design's netlist from
# `make synth`, in place of the RTL.
GATE_TEST ?= straight_$(SYNTH_BUILD)

gate-top:
	@mkdir -p $(RESULTS) $(OUT)
	@if $(call GATE_TOP_SIM,$(GATE_TEST)) > $(OUT)/gate-top-$(GATE_TEST).log 2>&1; then \
	  echo "pass gate-top-$(GATE_TEST)" | tee -a $(RESULTS)/gate.txt; \
	else \
	  tail -20 $(OUT)/gate-top-$(GATE_TEST).log; echo "fail gate-top-$(GATE_TEST)" | tee -a $(RESULTS)/gate.txt; \
	  exit 1; \
	fi

clean:
	rm -rf $(OUT)
