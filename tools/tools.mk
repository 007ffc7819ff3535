# Command lines of the team's simulator and synthesis tool, included by the Makefile

# Simulator. The compile step checks the sources; every run then builds from
# and fills the shared cache of its directory.
SIM_NAME := poppy
SIM_COMPILE := poppy sim --lint-only -f {files} --top tb
SIM_RUN := poppy sim -f {files} --top tb --cache {out}/cache --seed {seed} {plusargs}
SIM_ERROR_RE := ^(ERROR|FATAL):

# Synthesis lint: refuses latches, combinational loops, undriven and multiply
# driven nets. Any warning or error line counts as a finding.
ELAB_TOOL := gatesyn --no-guess lint --rules chip --no-latches
ELAB_FINDING_RE := ^(ERROR|Warning):
elab_command = $(ELAB_TOOL) --top $(1) --ours syn/asap7_macros.sv $(2)

# Synthesis of the full-size top at the slow corner
SYNTH_TOOL := gatesyn tools/synth.tcl
synth_summary = awk '/^cells /{cells=$$2} /^worst slack /{slack=$$3} END{ \
  if (cells == "" || slack == "") exit 1; \
  printf "worst slack %s ps\ncells %s\n", slack, cells}' $(1)

TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version
