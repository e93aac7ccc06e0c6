# Team tools: synthesis, synthesis lint, the simulator, equivalence and layout
GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

# ASAP7 slow corner, RVT cells, macros last (the first library sets the time unit)
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_32x46.lib

# Lint for synthesis: latches, loops, undriven and multiply driven nets refused
ELAB_DIR = $(BUILD)/elab
define ELAB_RECIPE
	@command -v $(GATESYN) >/dev/null || { echo "ERROR: $(GATESYN) not found"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/record.json
	$(GATESYN) --run-record $(ELAB_DIR)/record.json lint --top $(TOP) --rules chip --no-latches \
	  --ours $(MACRO_BLACKBOXES) --empty-blackboxes -f $(ELAB_FILELIST) > $(ELAB_DIR)/lint.log 2>&1; \
	  status=$$?; cat $(ELAB_DIR)/lint.log; \
	  python3 tools/check_record.py $(ELAB_DIR)/record.json $$status
endef

# Full synthesis at 600 MHz
SYNTH_DIR = $(BUILD)/synth
define SYNTH_RECIPE
	@command -v $(GATESYN) >/dev/null || { echo "ERROR: $(GATESYN) not found"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SLOW_LIBS); do test -f $$lib || { echo "ERROR: missing $$lib"; exit 1; }; done
	@rm -rf $(SYNTH_DIR); mkdir -p $(SYNTH_DIR)
	$(GATESYN) --run-record $(SYNTH_DIR)/record.json tools/synth.tcl $(TOP) $(SYNTH_FILELIST) \
	  syn/constraints.sdc $(SYNTH_DIR) $(NPROC) $(SLOW_LIBS) > $(SYNTH_DIR)/synth.log 2>&1; \
	  status=$$?; tail -n 30 $(SYNTH_DIR)/synth.log; \
	  python3 tools/check_record.py $(SYNTH_DIR)/record.json $$status
	python3 tools/synth_summary.py $(SYNTH_DIR) $(TOP)
endef

# Simulator for the top-level tests; the runner fills the braces. A run ends at its 20th error, because a
# broken design can fail an assertion in every cycle until the watchdog, with a log of gigabytes.
TEAM_SIM_NAME = sim
TEAM_SIM_RUN = $(POPPY) sim --stop-after-errors 20 --top {top} --seed {seed} --cache {cache} {defines} -f {files} \
  {dpi} {plusargs}
TEAM_SIM_DPI = -sv_lib {lib}
# Unit benches in two states from a random start, as Verilator runs them
TEAM_SIM_UNIT_RUN = $(POPPY) sim --stop-after-errors 20 --top {top} --seed {seed} --two-state=random:{seed} \
  --two-state-module {top} --cache {cache} {defines} -f {files} {dpi} {plusargs}

# Equivalence proofs of surviving mutants (dv/mutants/equivalence/ID.equiv): the mutant's module from one
# cycle of reset against the unchanged RTL; the mutant flow adds --proof and --work
TEAM_EQUIV_RUN = python3 tools/mutant_equiv.py --gatesyn $(GATESYN) --eqcheck $(EQCHECK) --threads 1 --lib $(SLOW_LIBS)

TEAM_TOOLS = $(GATESYN) $(POPPY) $(EQCHECK)
TOOL_VERSIONS = $(GATESYN) $(LAYPNR) $(POPPY) $(EQCHECK)

# Gate-level runs of the synthesized netlist: reset from an unknown state, then one top-level test.
# Without NETLIST, the netlist of make synth, synthesized first when it is missing.
GATESIM_DIR = $(BUILD)/gatesim
GATESIM_NETLIST = $(SYNTH_DIR)/netlist.v
NETLIST ?= $(GATESIM_NETLIST)
GATESIM_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_TEST ?= smoke_qpsk_k4
GATESIM_TIMEOUT ?= 3600
GATESIM_THREADS ?= 2
define GATESIM_RECIPE
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set"; echo "0 passed, 2 failed"; exit 1; }
	@if [ "$(NETLIST)" = "$(GATESIM_NETLIST)" ] && [ ! -f "$(NETLIST)" ]; then \
	  $(MAKE) --no-print-directory synth || { echo "ERROR: synthesis failed"; echo "0 passed, 2 failed"; exit 1; }; \
	fi
	python3 tools/gatesim.py --poppy $(POPPY) --netlist $(NETLIST) --cells $(GATESIM_CELLS) \
	  --build-file rtl/build_$(DEFAULT_BUILD).f --work $(GATESIM_DIR) --test $(GATESIM_TEST) \
	  --timeout $(GATESIM_TIMEOUT) --threads $(GATESIM_THREADS)
endef

# Equivalence of the synthesized top (make synth) and of each routed unit of syn/units.txt with the RTL;
# PNR_DIR may point at another checkout's layouts. The whole top needs far more memory than a unit.
PNR_DIR ?= $(BUILD)/pnr
EQCHECK_DIR = $(BUILD)/eqcheck
EQCHECK_CHECKS ?=
EQCHECK_UNITS ?= syn/units.txt
EQCHECK_TIMEOUT ?= 3600
EQCHECK_MEMORY_GB ?= 16
# The kit's flip-flops hold the complement of their data, so the reset synchronizer's last stage, which
# drives the clears, has no partner of its own polarity in the RTL and the checker's rule against pulses
# on clocks and clears leaves the proof undecided; these checks run without that rule
EQCHECK_CONTROL_RULE_OFF ?= glue top routed/small_units
# The RAM wrapper of a one-row tile selects its row through a one-bit index that can pass the end, where
# the reference holds an x and the netlist whatever synthesis chose; the whole top's check lets that x
# take the netlist's value
EQCHECK_X_DONT_CARE ?= top
define EQUIV_RECIPE
	@for lib in $(SLOW_LIBS); do test -f $$lib || { echo "ERROR: missing $$lib"; exit 1; }; done
	@mkdir -p $(EQCHECK_DIR)
	python3 tools/eqcheck.py --work $(EQCHECK_DIR) --file-list $(SYNTH_FILELIST) --top $(TOP) \
	  --synth-dir $(SYNTH_DIR) --pnr-dir $(PNR_DIR) --units $(EQCHECK_UNITS) --sdc syn/constraints.sdc --clock clk_i \
	  --control-rule-off $(EQCHECK_CONTROL_RULE_OFF) --x-dont-care $(EQCHECK_X_DONT_CARE) \
	  --timeout $(EQCHECK_TIMEOUT) --memory $(EQCHECK_MEMORY_GB) --threads $(NPROC) \
	  --gatesyn $(GATESYN) --eqcheck $(EQCHECK) $(if $(EQCHECK_CHECKS),--only $(EQCHECK_CHECKS)) \
	  --lib $(SLOW_LIBS) 2>&1 | tee $(EQCHECK_DIR)/summary.txt; exit $${PIPESTATUS[0]}
endef

# Layout unit by unit (every unit of PNR_LISTS, or the names in PNR_UNITS): synthesis, then the router
# under the OpenROAD flow with syn/config.mk, at NUM_CORES cores
PNR_UNITS ?=
NUM_CORES ?= 3
define PNR_RECIPE
	@for lib in $(SLOW_LIBS); do test -f $$lib || { echo "ERROR: missing $$lib"; exit 1; }; done
	GATESYN=$(GATESYN) LAYPNR=$(LAYPNR) tools/pnr.sh $(BUILD) $(NPROC) $(NUM_CORES) "$(PNR_UNITS)" \
	  "$(PNR_LISTS)" $(SLOW_LIBS)
endef
