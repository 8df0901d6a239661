# =============================================================================
# Makefile
# Lint, tests, elaboration, mutant runs and synthesis
# =============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS     += --no-print-directory

PYTHON ?= python3
JOBS   ?= $(shell nproc)
BUILD  := build

TOP           := jk_cabac
TOP_SOURCE    ?= rtl/$(TOP).v
RTL_LIST      := rtl/jk_cabac.f
BUILD_LIST    := rtl/builds.list
UNIT_LIST     := rtl/units.list
VLT_WAIVERS   := rtl/lint_waivers.vlt
SLANG_WAIVERS := rtl/lint_waivers_slang.f

VERILATOR_LINT := verilator --lint-only -Wall --quiet-stats $(VLT_WAIVERS) -f $(RTL_LIST)
SLANG_LINT     := slang --quiet -Wextra -Werror -f $(SLANG_WAIVERS) -f $(RTL_LIST)

include tools/tools.mk

# -----------------------------------------------------------------------------
# Check lists
# -----------------------------------------------------------------------------
# Each line reads "name top NAME=VALUE..": the shipped builds of the top once
# its source exists, and every unit of rtl/units.list under its own name.
strip_comments = sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d'
top_builds     = $(if $(wildcard $(TOP_SOURCE)),$(strip_comments) $(BUILD_LIST),true)
unit_builds    = $(strip_comments) $(UNIT_LIST) | awk '{ print $$1, $$0 }'

$(BUILD)/checks:
	@mkdir -p $@

.PHONY: check-lists
check-lists: | $(BUILD)/checks
	@{ $(top_builds); $(unit_builds); } > $(BUILD)/checks/lint.txt
	@if [ -f $(TOP_SOURCE) ]; then $(top_builds); else $(unit_builds); fi \
	  > $(BUILD)/checks/elab.txt

# -----------------------------------------------------------------------------
# CI targets
# -----------------------------------------------------------------------------
.PHONY: ci lint test coverage elab formal mutants test-all

# Lint, elaboration and the proofs run one after another beside the tests,
# which keep the other cores busy. The coverage report and the mutants follow
# the tests, and the mutants take their baselines from the tests' Verilator
# runs. The mutants do not run beside the tests, because at a lower priority
# their runs starve past the per-run time limit, and at the same priority
# they starve the build of the default top. The tests, the coverage report and
# the mutants run at a lower priority than the checks, so that on two cores a
# proof keeps a whole core and ends within its wall-clock limit. Each target
# writes its own log, shown when the target ends with its wall and processor
# time, and every target runs even when another fails.
CI_LOGS := $(BUILD)/ci

# Runs a command and writes the processor seconds of all its processes to
# the file given first
CPU_TIME := $(PYTHON) -c 'import resource, subprocess, sys; \
  code = subprocess.call(sys.argv[2:]); \
  usage = resource.getrusage(resource.RUSAGE_CHILDREN); \
  open(sys.argv[1], "w").write("%.0f\n" % (usage.ru_utime + usage.ru_stime)); \
  sys.exit(code)'

ci:
	@mkdir -p $(CI_LOGS)
	@: > $(BUILD)/ci_times.txt
	@rm -f $(CI_LOGS)/*.cpu
	@step() { \
	  local start=$$(date +%s) status=0 verdict=passed; \
	  $$priority $(CPU_TIME) $(CI_LOGS)/$$1.cpu $(MAKE) "$$@" > $(CI_LOGS)/$$1.log 2>&1 || status=$$?; \
	  [ $$status -eq 0 ] || verdict=FAILED; \
	  local line="ci: $$1 $$verdict in $$(( $$(date +%s) - start )) s"; \
	  line+=", $$(cat $(CI_LOGS)/$$1.cpu 2> /dev/null || echo unknown) s of processor time"; \
	  echo "$$line" >> $(BUILD)/ci_times.txt; \
	  cat $(CI_LOGS)/$$1.log; \
	  echo "$$line"; \
	  return $$status; \
	}; \
	failed=0; priority=; \
	{ status=0; step lint || status=1; step elab || status=1; step formal || status=1; \
	  exit $$status; } & checks=$$!; \
	priority="nice -n 5"; \
	step test || failed=1; \
	step coverage || failed=1; \
	step mutants MUTANT_BASELINES=$(BUILD)/test/results.csv || failed=1; \
	wait $$checks || failed=1; \
	cpu=$$(cat $(CI_LOGS)/*.cpu 2> /dev/null | awk '{ total += $$1 } END { print total + 0 }'); \
	echo "ci: $$([ $$failed -eq 0 ] && echo passed || echo FAILED) in $$SECONDS s," \
	  "$$cpu s of processor time" | tee -a $(BUILD)/ci_times.txt; \
	exit $$failed

# Each build is linted by both tools in a job of its own, up to JOBS at once,
# and the verdicts are printed in the order of the list
lint: check-lists
	@mkdir -p $(BUILD)/lint
	@for tool in verilator slang; do \
	  command -v $$tool > /dev/null || { echo "lint: $$tool is not on PATH"; exit 1; }; \
	done
	$(PYTHON) sw/gen_regs.py --check
	@rm -f $(BUILD)/lint/*.status; \
	while read -r name top parameters; do \
	  while [ $$(jobs -rp | wc -l) -ge $(JOBS) ]; do wait -n || true; done; \
	  ( overrides=""; \
	    for parameter in $$parameters; do overrides+=" -G$$parameter"; done; \
	    log=$(BUILD)/lint/$$name.log; \
	    status=0; \
	    $(VERILATOR_LINT) --top-module $$top $$overrides < /dev/null > $$log 2>&1 || status=1; \
	    $(SLANG_LINT) --top $$top $$overrides < /dev/null >> $$log 2>&1 || status=1; \
	    echo $$status > $(BUILD)/lint/$$name.status ) & \
	done < $(BUILD)/checks/lint.txt; \
	wait; \
	clean=0; failed=0; \
	while read -r name top parameters; do \
	  log=$(BUILD)/lint/$$name.log; \
	  if [ "$$(cat $(BUILD)/lint/$$name.status 2> /dev/null)" = 0 ]; then \
	    echo "lint clean   $$name"; clean=$$((clean + 1)); \
	  else \
	    cat $$log 2> /dev/null || true; \
	    echo "lint FAILED  $$name (log in $$log)"; failed=$$((failed + 1)); \
	  fi; \
	done < $(BUILD)/checks/lint.txt; \
	if [ $$((clean + failed)) -eq 0 ]; then \
	  echo "lint: no top or unit to lint yet ($(UNIT_LIST) lists none, $(TOP_SOURCE) is absent)"; \
	fi; \
	echo "lint: $$clean clean, $$failed failed"; \
	[ $$failed -eq 0 ]

# Every test runs in Verilator, and the tests marked "both" in dv/tests.list
# in the team simulator as well. The Verilator models are built with
# coverage, so the same runs give the verdict and the data of the coverage
# target.
test:
	$(PYTHON) dv/run_tests.py --coverage --team-set --jobs $(JOBS) \
	  --simulator $(SIM_NAME)=$(SIM_RUNNER)

# Every test in both simulators, outside CI, with the coverage of its
# Verilator runs
test-all:
	$(PYTHON) dv/run_tests.py --coverage --jobs $(JOBS) --out $(BUILD)/test-all \
	  --simulator $(SIM_NAME)=$(SIM_RUNNER)
	$(PYTHON) dv/coverage/report.py --run $(BUILD)/test-all | tee $(BUILD)/test-all/coverage.txt

# Line and branch coverage of the RTL and the test plan's cover points over
# the Verilator runs of the last make test. The report is kept beside the
# run, and its last line gives the figures.
coverage:
	$(PYTHON) dv/coverage/report.py --run $(BUILD)/test | tee $(BUILD)/test/coverage.txt

elab: check-lists
	$(ELAB) --checks $(BUILD)/checks/elab.txt --sources $(RTL_LIST) --out $(BUILD)/elab

# MUTANT_BASELINES names the results of a test run of the same sources, whose
# Verilator verdicts stand for the runs on the unchanged RTL
MUTANT_BASELINES ?=

mutants:
	$(PYTHON) dv/mutants/run.py --joined --jobs $(JOBS) \
	  $(if $(MUTANT_BASELINES),--baselines $(MUTANT_BASELINES))

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
.PHONY: formal

# Proofs of formal/proofs.list, each a SymbiYosys task with its own time limit
FORMAL_LIST    := formal/proofs.list
FORMAL_TIMEOUT ?= 400

formal:
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@passed=0; failed=0; start=$$(date +%s); \
	while read -r name file task; do \
	  log=$(BUILD)/formal/$$name.log; \
	  status=0; \
	  ( cd formal && timeout -k 10 $(FORMAL_TIMEOUT) sby -f $$file $$task \
	    -d $(abspath $(BUILD))/formal/$$name ) < /dev/null > $$log 2>&1 || status=1; \
	  grep -q 'DONE (PASS, rc=0)' $$log || status=1; \
	  if [ $$status -eq 0 ]; then \
	    echo "formal passed  $$name"; passed=$$((passed + 1)); \
	  else \
	    tail -n 20 $$log; echo "formal FAILED  $$name (log in $$log)"; failed=$$((failed + 1)); \
	  fi; \
	done < <($(strip_comments) $(FORMAL_LIST)); \
	echo "formal: $$passed passed, $$failed failed in $$(( $$(date +%s) - start )) s"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# -----------------------------------------------------------------------------
# Outside CI
# -----------------------------------------------------------------------------
.PHONY: synth-unit synth equiv-unit equiv regs clean fairness-full throughput-full

# Full-size system runs, hours each in one simulator
FULL_LIST    := dv/tests_full.list
FULL_TIMEOUT ?= 172800

fairness-full throughput-full:
	$(PYTHON) dv/run_tests.py --list $(FULL_LIST) --only top_$(subst -,_,$@) \
	  --out $(BUILD)/full --jobs 2 --timeout $(FULL_TIMEOUT) --simulator $(SIM_NAME)=$(SIM_RUNNER)

# Parameters come from the unit's line in rtl/units.list unless PARAMS is given
synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "usage: make synth-unit UNIT=jk_ad [PARAMS='NAME=VALUE ..']"; exit 2; fi
	@parameters="$(PARAMS)"; \
	if [ -z "$$parameters" ]; then \
	  parameters=$$($(strip_comments) $(UNIT_LIST) | awk '$$1 == "$(UNIT)" { $$1 = ""; print }'); \
	fi; \
	$(SYNTH_UNIT) $(UNIT) $(RTL_LIST) $(BUILD)/synth/$(UNIT) $$parameters

# The default build of rtl/builds.list, flat, with its macros
synth:
	@read -r top parameters < <($(strip_comments) $(BUILD_LIST) | \
	  awk '$$1 == "default" { $$1 = ""; print }') || true; \
	if [ -z "$$top" ]; then echo "synth: no default build in $(BUILD_LIST)"; exit 1; fi; \
	$(SYNTH_UNIT) $$top $(RTL_LIST) $(BUILD)/synth/$$top $$parameters

# Each synthesized unit proved equal to its RTL, with the unit's parameters
equiv-unit:
	@if [ -z "$(UNIT)" ]; then echo "usage: make equiv-unit UNIT=jk_ad"; exit 2; fi
	$(EQUIV_UNIT) $(RTL_LIST) $(UNIT_LIST) $(BUILD)/equiv $(UNIT)

equiv:
	$(EQUIV_UNIT) $(RTL_LIST) $(UNIT_LIST) $(BUILD)/equiv $(EQUIV_UNITS)

regs:
	$(PYTHON) sw/gen_regs.py

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Layout and gate-level simulation, outside CI
# -----------------------------------------------------------------------------
.PHONY: pnr pnr-synth gates

# The layout build of rtl/builds.list, laid out whole and flat
PNR_BUILD ?= e2c4
PNR_SDC   := syn/pnr/constraints.sdc
PNR_OUT   := $(BUILD)/pnr
NUM_CORES ?= 4

# The whole build, synthesized under the layout's constraints with the
# inputs of the proof, again only when a source, the SDC or the build list
# has changed
PNR_NETLIST := $(PNR_OUT)/$(PNR_BUILD)/netlist.v
PNR_SOURCES := $(shell sed -e 's@//.*@@' -e '/^[[:space:]]*+/d' $(RTL_LIST)) \
               $(wildcard rtl/include/*.vh)
pnr_top      = $(strip_comments) $(BUILD_LIST) | awk '$$1 == "$(PNR_BUILD)" { print $$2 }'

pnr-synth: $(PNR_NETLIST)

$(PNR_NETLIST): $(PNR_SOURCES) $(PNR_SDC) $(BUILD_LIST)
	@read -r top parameters < <($(strip_comments) $(BUILD_LIST) | \
	  awk '$$1 == "$(PNR_BUILD)" { $$1 = ""; print }') || true; \
	if [ -z "$$top" ]; then echo "pnr-synth: no build $(PNR_BUILD) in $(BUILD_LIST)"; exit 1; fi; \
	SYNTH_CONSTRAINTS=$(abspath $(PNR_SDC)) SYNTH_EQUIV_DIR=$(abspath $(PNR_OUT)/$(PNR_BUILD))/equiv \
	  $(SYNTH_UNIT) $$top $(RTL_LIST) $(PNR_OUT)/$(PNR_BUILD) $$parameters || { rm -f $@; exit 1; }

# Routed, checked and proved. The routed netlist is left in
# $(PNR_OUT)/$(PNR_BUILD)/routed.v, and without fill and tap cells in
# routed_logic.v beside it.
pnr: pnr-synth
	@top=$$($(pnr_top)); \
	NUM_CORES=$(NUM_CORES) $(PNR_LAYOUT) $(PNR_BUILD) $$top $(PNR_OUT)/$(PNR_BUILD)

# Gate-level runs on the routed netlist of the layout build. GATE_NETLIST
# may name another netlist of that build, such as the synthesized one.
GATE_NETLIST ?= $(PNR_OUT)/$(PNR_BUILD)/routed.v
GATE_OUT     := $(PNR_OUT)/gates
gate_build    = $(strip_comments) $(BUILD_LIST) | \
                awk '$$1 == "$(PNR_BUILD)" { $$1 = ""; $$2 = ""; print }'

.PHONY: gates-netlist gates-reset gates-frames
gates: gates-reset gates-frames

# The testbenches pass the build parameters, which the netlist's top declares
gates-netlist:
	@if [ ! -s "$(GATE_NETLIST)" ]; then \
	  echo "gates: no netlist at $(GATE_NETLIST); make pnr leaves it there, or give GATE_NETLIST"; \
	  exit 1; \
	fi
	@mkdir -p $(GATE_OUT)
	$(PYTHON) dv/gates/declare_parameters.py $(GATE_NETLIST) $(GATE_OUT)/netlist.v $$($(gate_build))

# From unknown values: every control output must be known once the reset has
# been held
gates-reset: gates-netlist
	$(GATE_SIM) tb_jk_cabac_reset $(GATE_OUT)/netlist.v $(GATE_OUT)/reset dv/gates/files_reset.f

# top_e2c4_frames with the testbench's monitors of internal signals left out
gates-frames: gates-netlist
	rm -rf $(GATE_OUT)/top_e2c4_frames
	$(PYTHON) dv/top/gen.py $(GATE_OUT)/top_e2c4_frames top_e2c4_frames > /dev/null
	$(GATE_SIM) tb_jk_cabac $(GATE_OUT)/netlist.v $(GATE_OUT)/top_e2c4_frames \
	  dv/gates/files_frames.f
