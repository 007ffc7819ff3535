# Command lines of the team's simulator and synthesis tool, included by the Makefile

# Simulator. The compile step checks the sources; every run then builds from
# and fills the shared cache of its directory.
SIM_COMPILE := poppy sim --lint-only -f {files} --top tb
SIM_RUN := poppy sim -f {files} --top tb --cache {out}/cache --seed {seed} {plusargs}
SIM_ERROR_RE := ^(ERROR|FATAL):

# Synthesis lint: refuses latches, combinational loops, undriven and multiply
# driven nets. Any warning or error line counts as a finding.
ELAB_TOOL := gatesyn --no-guess lint --rules chip --no-latches
ELAB_FINDING_RE := ^(ERROR|Warning):
elab_command = $(ELAB_TOOL) --top $(1) --ours syn/asap7_macros.sv $(2)

# Synthesis of the full-size top at the slow corner. The summary gives the
# slack of the layout estimate (the FLOW-040 note) and its latest path, and
# beside it the ideal-clock figures of the results file. It fails where the
# clock was out of reach (FLOW-042) or a figure is missing.
SYNTH_TOOL := gatesyn tools/synth.tcl
synth_summary = python3 tools/synth_summary.py $(1)
# The same with the modules of SYNTH_KEEP_MODULES kept, for the layout
SYNTH_KEPT_TOOL := gatesyn tools/synth_kept.tcl
# The top's wiring alone, with the units kept exactly as written
SYNTH_WIRING_TOOL := gatesyn tools/synth_wiring.tcl

TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Place and route: the stock flow with the router standing in for OpenROAD.
# Run from the layout's own folder, which the flow takes as WORK_HOME. The
# hook before the clock tree has the SDC's virtual port clock follow the tree.
# The hook after the netlist is read stores -keep_module_ports in the design,
# so that kept modules keep their ports through repair, for the proof unit by
# unit. PNR_KEEP_MODULES=1 on the flow's command line does not set it.
PNR_ROUTER := $(shell command -v laypnr)

# Static timing of the assembled agent for the port budgets
BUDGET_TIMER := $(PNR_ROUTER) -exit $(CURDIR)/tools/port_budgets.tcl
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(2) \
  PRE_CTS_TCL=$(CURDIR)/tools/port_clock.tcl POST_SYNTH_TCL=$(CURDIR)/tools/keep_module_ports.tcl

# Equivalence of a netlist to its RTL: a flat reference of the RTL, then the
# job of tools/eqcheck.yaml. The checker refuses inputs in its own folder and
# paths through links, so each check runs in a real folder with its inputs in
# in/ below it. The sixth argument gives the top's parameters as NAME=VALUE.
equiv_reference = gatesyn ref --top $(1) --ignore-assertions --findings $(4).findings $(foreach define,$(2),-D $(define)) \
  $(foreach parameter,$(6),-G $(parameter)) $(foreach lib,$(3),--lib $(lib)) -o $(4) $(5)
EQUIV_JOB := tools/eqcheck.yaml
EQUIV_CHECK := eqcheck --config
# The same for a netlist with kept units, one job for each unit and one for
# the top's glue
EQUIV_BY_UNIT := python3 tools/equiv_units.py

# Gate-level simulation: the kit's cell models without their timing
gate_sim = poppy sim -nospecify -f $(1) --top tb --seed $(2) $(3)
