# Dunhuang-MIMO: lint, simulation, synthesis checks
SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILD ?= build
TOP ?= dh_mimo_top
DEFAULT_BUILD ?= 4x4
LINT_BUILDS ?= 2x2 4x4 8x8
NPROC := $(shell nproc 2>/dev/null || echo 2)
TEST_TIMEOUT ?= 300
# The team simulator compiles the design at every run, and on a loaded machine that alone took minutes
TEAM_SIM_TIMEOUT ?= 900
PYTHON ?= python3
# PARTIAL=1 reads only the listed RTL files that exist (for work in progress, never in CI)
PARTIAL ?= 0

MODEL_FILES := $(wildcard dv/models/*.sv)
LINT_WAIVERS := rtl/lint/waivers.vlt
MACRO_BLACKBOXES := syn/macro_blackboxes.v

include tools/tools.mk

# File list of a build, or its copy with missing files left out under PARTIAL=1
ifeq ($(PARTIAL),1)
filelist = $(BUILD)/partial/build_$(1).f
else
filelist = rtl/build_$(1).f
endif
ELAB_FILELIST = $(call filelist,$(DEFAULT_BUILD))
SYNTH_FILELIST = $(call filelist,$(DEFAULT_BUILD))
EST_SYNTH_FILELIST = rtl/est_build_$(DEFAULT_BUILD).f
# Each block's layout units with the file list of its default build
PNR_LISTS = syn/units.txt:$(SYNTH_FILELIST) syn/est_units.txt:$(EST_SYNTH_FILELIST)

.PHONY: help lint test coverage coverage-report elab elab-one mutants-est synth synth-one gatesim pnr ci formal mutants versions \
  print-team-tools partial-lists clean

help:
	@echo "make lint   Verilator -Wall and slang on the 2x2, 4x4 and 8x8 builds (TOP=$(TOP))"
	@echo "make test   unit and top-level simulations"
	@echo "make coverage line and branch coverage of rtl/ and the plan's cover points, from make test's builds"
	@echo "make elab   synthesis lint of the default build"
	@echo "make synth  synthesis of both blocks' default builds at the slow corner (build/synth, build/synth_est)"
	@echo "make gatesim reset from X and one top-level test on the synthesized netlist (NETLIST=...)"
	@echo "make pnr    layout of each unit of syn/units.txt and syn/est_units.txt, or of PNR_UNITS, at both corners"
	@echo "make ci     lint, test, elab, coverage, formal and both mutant tables with one closing count"
	@echo "make formal every proof under dv/formal, and the same properties as assertions in the simulator"
	@echo "make mutants the mutant table's rows of the units in dv/mutants/units.txt"
	@echo "make mutants-est the channel estimator's mutant table"
	@echo "make equiv  equivalence of the synthesized top and of each routed unit with the RTL"

partial-lists:
ifeq ($(PARTIAL),1)
	@mkdir -p $(BUILD)/partial
	@: > $(BUILD)/partial/dh_mimo.f
	@while read -r word; do \
	  case "$$word" in \
	    ""|+*|-*) echo "$$word" >> $(BUILD)/partial/dh_mimo.f ;; \
	    *) if [ -f "$$word" ]; then echo "$$word" >> $(BUILD)/partial/dh_mimo.f; \
	       else echo "WARNING: PARTIAL=1 leaves out missing $$word"; fi ;; \
	  esac; \
	done < rtl/dh_mimo.f
	@for build in $(sort $(LINT_BUILDS) $(DEFAULT_BUILD)); do \
	  sed 's#^-f rtl/dh_mimo.f$$#-f $(BUILD)/partial/dh_mimo.f#' rtl/build_$$build.f > $(BUILD)/partial/build_$$build.f; \
	done
endif

# The builds are linted at once, each on its own core, and their logs printed in order. Each entry is
# top:name:file list, the detector's builds first, then the channel estimator's.
EST_TOP ?= dh_est_top
EST_LINT_BUILDS ?= 2x2 4x4 8x8
LINT_ENTRIES = $(foreach build,$(LINT_BUILDS),$(TOP):$(build):$(call filelist,$(build))) \
  $(foreach build,$(EST_LINT_BUILDS),$(EST_TOP):est_$(build):rtl/est_build_$(build).f)

lint: partial-lists
	@command -v verilator >/dev/null || { echo "ERROR: verilator not found"; exit 1; }
	@command -v slang >/dev/null || { echo "ERROR: slang not found"; exit 1; }
	@rm -rf $(BUILD)/lint; mkdir -p $(BUILD)/lint; \
	for entry in $(LINT_ENTRIES); do \
	  IFS=: read -r top build list <<< "$$entry"; \
	  ( bad=""; begin=$$(date +%s); \
	    echo "== Verilator -Wall, build $$build, top $$top"; \
	    verilator --lint-only --quiet-stats -Wall -Mdir $(BUILD)/lint/obj_$$build \
	      --top-module $$top $(LINT_WAIVERS) -f $$list $(MODEL_FILES) || bad="$$bad verilator:$$build"; \
	    echo "== slang, build $$build, top $$top"; \
	    slang --quiet --error-limit 50 -Werror --top $$top -f $$list $(MODEL_FILES) || bad="$$bad slang:$$build"; \
	    echo "== build $$build linted in $$(( $$(date +%s) - begin )) s"; \
	    echo "done$$bad" > $(BUILD)/lint/$$build.status ) > $(BUILD)/lint/$$build.log 2>&1 </dev/null & \
	done; \
	wait; failed=""; \
	for entry in $(LINT_ENTRIES); do \
	  IFS=: read -r top build list <<< "$$entry"; \
	  cat $(BUILD)/lint/$$build.log; \
	  status=$$(cat $(BUILD)/lint/$$build.status 2>/dev/null); \
	  case "$$status" in done*) failed="$$failed$${status#done}" ;; *) failed="$$failed $$build" ;; esac; \
	done; \
	if [ -n "$$failed" ]; then echo "ERROR: lint failed:$$failed"; exit 1; fi; \
	echo "lint: clean on $(LINT_BUILDS) ($(TOP)) and $(EST_LINT_BUILDS) ($(EST_TOP))"

# The compiler cache of the Verilator builds, which share Verilator's runtime
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# COVERAGE=1 gives every Verilator build coverage counters, so make coverage needs no builds of its own
COVERAGE ?= 0
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_DATA = $(COVERAGE_DIR)/data
COVERAGE_EXCLUSIONS = dv/coverage/exclusions.txt
# TEAM_SIM=0 leaves out the top-level runs in the team simulator, which count no coverage
TEAM_SIM ?= 1

test:
	@command -v verilator >/dev/null || { echo "ERROR: verilator not found"; exit 1; }
	@[ "$(TEAM_SIM)" != 1 ] || command -v $(firstword $(TEAM_SIM_RUN)) >/dev/null || \
	  { echo "ERROR: the team simulator is not found"; exit 1; }
	@TEAM_SIM_RUN='$(TEAM_SIM_RUN)' TEAM_SIM_UNIT_RUN='$(TEAM_SIM_UNIT_RUN)' TEAM_SIM_DPI='$(TEAM_SIM_DPI)' \
	  TEAM_SIM_NAME='$(TEAM_SIM_NAME)' \
	  $(PYTHON) dv/scripts/run_tests.py --jobs $(NPROC) --timeout $(TEST_TIMEOUT) --team-timeout $(TEAM_SIM_TIMEOUT) \
	  $(if $(filter 1,$(TEAM_SIM)),--team-sim) $(if $(filter 1,$(COVERAGE)),--coverage $(COVERAGE_DATA)) --build-dir $(BUILD)/sim $(TEST_ARGS)

# Fresh counts from every Verilator test, then the report; fails on a failed test as well
coverage:
	@rm -rf $(COVERAGE_DATA)
	@$(MAKE) --no-print-directory test TEAM_SIM=0 COVERAGE=1; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report || status=1; \
	  [ $$status -eq 0 ] || echo "ERROR: coverage failed, or a test failed"; exit $$status

# 90% of the RTL's lines and of its branches, and every cover point of dv/tb/dh_tb_cover.sv hit
coverage-report:
	@command -v verilator_coverage >/dev/null || { echo "ERROR: verilator_coverage not found"; exit 1; }
	@$(PYTHON) dv/scripts/coverage_report.py --data $(COVERAGE_DATA) --out $(COVERAGE_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --target 90

# Synthesis lint of the detector's default build, then of the channel estimator's
elab: partial-lists
	$(ELAB_RECIPE)
	@$(MAKE) --no-print-directory elab-one TOP=$(EST_TOP) ELAB_FILELIST=rtl/est_build_$(DEFAULT_BUILD).f \
	  ELAB_DIR=$(BUILD)/elab_est

elab-one:
	$(ELAB_RECIPE)

# The detector's default build, then the channel estimator's
synth: partial-lists
	$(SYNTH_RECIPE)
	@$(MAKE) --no-print-directory synth-one TOP=$(EST_TOP) SYNTH_FILELIST=$(EST_SYNTH_FILELIST) \
	  SYNTH_DIR=$(BUILD)/synth_est

synth-one:
	$(SYNTH_RECIPE)

gatesim:
	$(GATESIM_RECIPE)

pnr: partial-lists
	$(PNR_RECIPE)

# Lint, elab, the proofs, the coverage figure and the mutant run count as one test each beside every
# simulation. The simulations carry coverage counters, so the coverage report needs no builds of its own.
# Lint, elab and the proofs are mostly single-threaded: they start first and fill the cores that the builds
# leave idle, and the proofs, the longest of them, run on beside the mutants. Their logs are printed at the
# end.
CI_BESIDE_TEST = formal lint elab

ci:
	@mkdir -p $(BUILD)/ci
	@rm -rf $(BUILD)/ci/*.result $(BUILD)/ci/*.log $(BUILD)/ci/times.txt $(COVERAGE_DATA)
	@for check in $(CI_BESIDE_TEST); do \
	  ( begin=$$(date +%s); \
	    if $(MAKE) --no-print-directory $$check > $(BUILD)/ci/$$check.log 2>&1 </dev/null; then state=PASS; \
	    else state=FAIL; fi; \
	    echo "$$state $$check" > $(BUILD)/ci/$$check.result; \
	    echo "$$check $$(( $$(date +%s) - begin )) s" >> $(BUILD)/ci/times.txt ) & \
	done; \
	begin=$$(date +%s); \
	$(MAKE) --no-print-directory test COVERAGE=1 \
	  TEST_ARGS="--no-summary --results $(BUILD)/ci/test.result $(TEST_ARGS)" || true; \
	echo "test $$(( $$(date +%s) - begin )) s" >> $(BUILD)/ci/times.txt; \
	begin=$$(date +%s); \
	if $(MAKE) --no-print-directory coverage-report; then echo "PASS coverage"; else echo "FAIL coverage"; fi \
	  | tee /dev/stderr | tail -n 1 > $(BUILD)/ci/coverage.result; \
	echo "coverage $$(( $$(date +%s) - begin )) s" >> $(BUILD)/ci/times.txt; \
	begin=$$(date +%s); \
	if $(MAKE) --no-print-directory mutants; then echo "PASS mutants"; else echo "FAIL mutants"; fi \
	  | tee /dev/stderr | tail -n 1 > $(BUILD)/ci/mutants.result; \
	echo "mutants $$(( $$(date +%s) - begin )) s" >> $(BUILD)/ci/times.txt; \
	begin=$$(date +%s); \
	if $(MAKE) --no-print-directory mutants-est; then echo "PASS mutants-est"; else echo "FAIL mutants-est"; fi \
	  | tee /dev/stderr | tail -n 1 > $(BUILD)/ci/mutants-est.result; \
	echo "mutants-est $$(( $$(date +%s) - begin )) s" >> $(BUILD)/ci/times.txt; \
	wait; \
	for check in $(CI_BESIDE_TEST); do \
	  echo "== $$check"; cat $(BUILD)/ci/$$check.log; cat $(BUILD)/ci/$$check.result 2>/dev/null; \
	done
	@echo "== wall-clock seconds per check"; cat $(BUILD)/ci/times.txt
	@echo "== build seconds, conversion and C++ compile (wall, CPU), and the compile's cores"; \
	  cat $(BUILD)/sim/build_times.tsv 2>/dev/null || true
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/ci/lint.result $(BUILD)/ci/test.result \
	  $(BUILD)/ci/elab.result $(BUILD)/ci/coverage.result $(BUILD)/ci/formal.result $(BUILD)/ci/mutants.result \
	  $(BUILD)/ci/mutants-est.result

# Proofs, all at once, each failing on a failed or undecided property, and meanwhile the benches that hold
# the same properties as concurrent assertions, in the team simulator
# The whole-sorter proof took 39 minutes beside the simulations of make ci on a crowded machine
FORMAL_TIMEOUT ?= 3600
FORMAL_SVA_BENCHES ?= order_sva sorter_sva

formal:
	@command -v sby >/dev/null || { echo "ERROR: sby not found"; echo "0 passed, 1 failed"; exit 1; }
	@command -v $(firstword $(TEAM_SIM_RUN)) >/dev/null || \
	  { echo "ERROR: the team simulator is not found"; echo "0 passed, 1 failed"; exit 1; }
	@mkdir -p $(BUILD)/formal; passed=0; failed=0; \
	proofs=$$(find dv/formal -name '*.sby' | sort); \
	if [ -z "$$proofs" ]; then echo "FAIL formal: no proof found"; failed=1; fi; \
	for proof in $$proofs; do \
	  name=$$(basename "$$(dirname "$$proof")"); \
	  [ "$$(basename "$$proof" .sby)" = "$$name" ] || name=$${name}_$$(basename "$$proof" .sby); \
	  rm -f $(BUILD)/formal/$$name.status; \
	  ( start=$$(date +%s); \
	    cd "$$(dirname "$$proof")" && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	      sby -f --prefix "$(CURDIR)/$(BUILD)/formal/$$name" "$$(basename "$$proof")" \
	      > "$(CURDIR)/$(BUILD)/formal/$$name.log" 2>&1 </dev/null; \
	    echo "$$? $$(( $$(date +%s) - start ))" > "$(CURDIR)/$(BUILD)/formal/$$name.status" ) & \
	done; \
	for bench in $(FORMAL_SVA_BENCHES); do \
	  folder=dv/unit/$$bench; seed=0; \
	  defines="+incdir+rtl $$(sed 's#//.*##' $$folder/defines.f 2>/dev/null | tr '\n' ' ')"; \
	  while read -r test plusargs; do \
	    case "$$test" in ""|"#"*|@*) continue ;; esac; \
	    seed=$$((seed + 1)); log=$(BUILD)/formal/$$bench-$$test.log; \
	    command=$$(echo '$(TEAM_SIM_RUN)' | sed -e "s#{top}#tb_$$bench#" -e "s#{seed}#$$seed#" \
	      -e "s#{cache}#$(BUILD)/formal/cache_$$bench#" -e "s#{defines}#$$defines#" \
	      -e "s#{files}#$$folder/files.f#" -e "s#{dpi}##" -e "s#{plusargs}#$${plusargs%%#*}#"); \
	    if timeout $(TEST_TIMEOUT) $$command > "$$log" 2>&1 </dev/null && grep -q '^TEST PASSED' "$$log" && \
	      ! grep -E -q '%Error|Error:|\bERROR\b' "$$log"; then \
	      echo "PASS formal/$$bench/$$test [$(TEAM_SIM_NAME)]"; passed=$$((passed + 1)); \
	    else \
	      echo "FAIL formal/$$bench/$$test [$(TEAM_SIM_NAME)] (log $$log)"; failed=$$((failed + 1)); \
	    fi; \
	  done < $$folder/tests.txt; \
	done; \
	wait; \
	for proof in $$proofs; do \
	  name=$$(basename "$$(dirname "$$proof")"); \
	  [ "$$(basename "$$proof" .sby)" = "$$name" ] || name=$${name}_$$(basename "$$proof" .sby); \
	  log=$(BUILD)/formal/$$name.log; read -r status seconds < $(BUILD)/formal/$$name.status || status=missing; \
	  finished=$$(grep -c 'DONE (' "$$log"); other=$$(grep 'DONE (' "$$log" | grep -v -c 'DONE (PASS'); \
	  if [ "$$status" = 0 ] && [ $$finished -gt 0 ] && [ $$other -eq 0 ]; then \
	    echo "PASS formal/$$name ($$seconds s)"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL formal/$$name (exit status $$status; log $$log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Mutants of the units whose tests pass, each in a copy of the repository under $(BUILD)/mutants. Every
# row runs in the team simulator, which compiles and runs a unit bench in seconds where each Verilator
# build of a mutant took minutes (the tree layer twenty). Each test is first run on the unchanged RTL.
MUTANT_TIMEOUT ?= 900
# Rows to run, all by default (or IDs such as M03 E14)
MUTANT_IDS ?= all
MUTANT_TEAM_BENCHES ?= $(filter-out top,$(shell sed 's/\#.*//' dv/mutants/units.txt))

mutants:
	@test -f dv/mutants/mutants.tsv || \
	  { echo "ERROR: no mutant table dv/mutants/mutants.tsv"; echo "0 passed, 1 failed"; exit 1; }
	@TEAM_SIM_RUN='$(TEAM_SIM_RUN)' TEAM_SIM_UNIT_RUN='$(TEAM_SIM_UNIT_RUN)' TEAM_SIM_DPI='$(TEAM_SIM_DPI)' \
	  TEAM_EQUIV_RUN='$(TEAM_EQUIV_RUN)' \
	  bash dv/mutants/run.sh --units dv/mutants/units.txt --team-benches '$(MUTANT_TEAM_BENCHES)' \
	  --jobs $(NPROC) --timeout $(MUTANT_TIMEOUT) $(MUTANT_IDS)

# The channel estimator's own table, every row in the team simulator as well
MUTANT_EST_TEAM_BENCHES ?= $(shell sed 's/\#.*//' dv/mutants/est_units.txt)

mutants-est:
	@test -f dv/mutants/est_mutants.tsv || \
	  { echo "ERROR: no mutant table dv/mutants/est_mutants.tsv"; echo "0 passed, 1 failed"; exit 1; }
	@TEAM_SIM_RUN='$(TEAM_SIM_RUN)' TEAM_SIM_UNIT_RUN='$(TEAM_SIM_UNIT_RUN)' TEAM_SIM_DPI='$(TEAM_SIM_DPI)' \
	  TEAM_EQUIV_RUN='$(TEAM_EQUIV_RUN)' \
	  bash dv/mutants/run.sh --table dv/mutants/est_mutants.tsv --units dv/mutants/est_units.txt \
	  --team-benches '$(MUTANT_EST_TEAM_BENCHES)' --jobs $(NPROC) --timeout $(MUTANT_TIMEOUT) $(MUTANT_IDS)

.PHONY: equiv
equiv: partial-lists
	$(EQUIV_RECIPE)

print-team-tools:
	@echo $(TEAM_TOOLS)

versions:
	@for tool in $(TOOL_VERSIONS) verilator slang verible-verilog-format sby; do \
	  printf '%s: ' $$tool; $$tool --version 2>&1 | head -n 1; done

-include dv/accuracy/accuracy.mk

clean:
	rm -rf $(BUILD)
