# Thisted-L2C: lint, synthesis checks, tests and mutants

SHELL := bash
.SHELLFLAGS := -o pipefail -c
BUILD := build
JOBS ?= $(shell nproc)
SYNTH_THREADS ?= 4

include tools/tools.mk
include syn/asap7.mk

# Sources
PKG := rtl/pkg/tst_pkg.sv
LIB := $(sort $(wildcard rtl/lib/*.sv))
TOP_FILE := rtl/top/tst_l2c.sv
TOP_LIST := rtl/tst_l2c.f
# Every build of the agent by ring count, exclusive grant and size. Lint and
# the synthesis checks run on all eight
CONFIGS := default one_ring no_exclusive one_ring_no_exclusive \
  small small_one_ring small_no_exclusive small_one_ring_no_exclusive
UNITS := ring snoop mshr core evict tag data regs

unit_top.ring := tst_ring_stop
unit_top.snoop := tst_snoop_engine
unit_top.mshr := tst_mshr_file
unit_top.core := tst_core_port
unit_top.evict := tst_evict
unit_top.tag := tst_tag_array
unit_top.data := tst_data_array
unit_top.regs := tst_l2c_regs

# A unit's own packages go first
unit_files = $(if $(filter regs,$(1)),$(wildcard rtl/top/tst_l2c_regs.sv), \
  $(sort $(wildcard rtl/$(1)/*_pkg.sv)) $(filter-out %_pkg.sv,$(sort $(wildcard rtl/$(1)/*.sv))))

# The whole top level once it exists, each unit alone before that or with
# CHECK_SCOPE=units
CHECK_SCOPE ?= $(if $(wildcard $(TOP_FILE)),top,units)
ifeq ($(CHECK_SCOPE),top)
CHECK_ITEMS := $(addprefix cfg_,$(CONFIGS))
else
CHECK_ITEMS := $(addprefix unit_,$(UNITS))
endif

# One top serves every build: small_one_ring is built with the define
# TST_L2C_BUILD=BuildSmallOneRing from lint/tst_l2c_builds_pkg.sv
BUILD_FILES := -f $(TOP_LIST) lint/tst_l2c_builds_pkg.sv lint/tst_l2c_build.sv
build_define = -DTST_L2C_BUILD=Build$(shell echo $(1) | sed -E 's/(^|_)([a-z])/\U\2/g')

# Lint: waivers live in lint/verilator.vlt, each with its reason. The
# formatter's flags are shared with editors through lint/verible_format.flags
RTL_SOURCES := $(sort $(wildcard rtl/*/*.sv))
FORMAT_CHECK := verible-verilog-format --flagfile=lint/verible_format.flags --verify
VERILATOR_LINT := verilator --lint-only -Wall --quiet-stats lint/verilator.vlt
SLANG_LINT := slang --quiet -Werror

# Simulation in Verilator, the other simulator comes from tools/tools.mk
# Unique X values let a test start from a random state with +verilator+rand+reset+2.
# The test build is also the coverage build: every run writes its line, branch
# and covergroup counts to {coverage}, and make coverage merges them. The
# testbench is left uninstrumented (dv/coverage/coverage.vlt) because its
# classes dominate the C++ build.
# The C++ is built at -O1 rather than Verilator's -Os to shorten the build
VERILATOR_COVERAGE := dv/coverage/coverage.vlt --coverage-line --coverage-user
VERILATOR_CXX_OPT := -MAKEFLAGS 'OPT_FAST=-O1 OPT_GLOBAL=-O1'
VERILATOR_COMPILE := verilator --binary --assert --timing -Wno-fatal -O2 --x-assign unique --x-initial unique \
  $(VERILATOR_COVERAGE) $(VERILATOR_CXX_OPT) -f {files} --top-module tb -Mdir {out}/obj -j {jobs}
VERILATOR_RUN := {out}/obj/Vtb +verilator+coverage+file+{coverage} {plusargs}
VERILATOR_ERROR_RE := ^(\[[^]]*\] )?%(Error|Fatal)
VERILATOR_SIM := verilator "$(VERILATOR_COMPILE)" "$(VERILATOR_RUN)" "$(VERILATOR_ERROR_RE)"
# The second simulator goes by the name "second" in the test lists and results
TEST_SIMS := --sim $(VERILATOR_SIM) --sim second "$(SIM_COMPILE)" "$(SIM_RUN)" "$(SIM_ERROR_RE)"

.PHONY: all lint elab test regress coverage formal model synth budgets pnr pnr-whole pnr-small equiv equiv-whole gates mutants
.PHONY: mutants-draw check-budgets check-budgets-test budget-slack
.PHONY: versions clean FORCE

all: lint elab test

# Each item writes its log and a result word (pass, fail or absent)
record = echo $(2) > $(BUILD)/$(1).result

$(BUILD)/lint/cfg_%.result: FORCE
	@mkdir -p $(@D)
	@if [ ! -f $(TOP_LIST) ]; then \
	  echo "$(TOP_LIST) is missing" > $(@D)/cfg_$*.log; $(call record,lint/cfg_$*,fail); exit 0; fi; \
	if $(VERILATOR_LINT) $(call build_define,$*) $(BUILD_FILES) --top-module tst_l2c_build \
	     > $(@D)/cfg_$*.log 2>&1 && \
	   $(SLANG_LINT) $(call build_define,$*) $(BUILD_FILES) --top tst_l2c_build \
	     >> $(@D)/cfg_$*.log 2>&1; \
	then $(call record,lint/cfg_$*,pass); else $(call record,lint/cfg_$*,fail); fi

$(BUILD)/lint/unit_%.result: FORCE
	@mkdir -p $(@D)
	@if [ -z "$(call unit_files,$*)" ]; then $(call record,lint/unit_$*,absent); exit 0; fi; \
	if $(VERILATOR_LINT) $(PKG) $(LIB) $(call unit_files,$*) --top-module $(unit_top.$*) \
	     > $(@D)/unit_$*.log 2>&1 && \
	   $(SLANG_LINT) $(PKG) $(LIB) $(call unit_files,$*) --top $(unit_top.$*) \
	     >> $(@D)/unit_$*.log 2>&1; \
	then $(call record,lint/unit_$*,pass); else $(call record,lint/unit_$*,fail); fi

# Every RTL file as the formatter would write it
$(BUILD)/lint/format.result: FORCE
	@mkdir -p $(@D); : > $(@D)/format.log; result=pass; \
	for file in $(RTL_SOURCES); do \
	  $(FORMAT_CHECK) $$file >> $(@D)/format.log 2>&1 || { echo "$$file needs formatting" >> $(@D)/format.log; result=fail; }; \
	done; $(call record,lint/format,$$result)

$(BUILD)/elab/cfg_%.result: FORCE
	@mkdir -p $(@D)
	@if [ ! -f $(TOP_LIST) ]; then \
	  echo "$(TOP_LIST) is missing" > $(@D)/cfg_$*.log; $(call record,elab/cfg_$*,fail); exit 0; fi; \
	if $(call elab_command,tst_l2c_build,$(call build_define,$*) $(BUILD_FILES)) > $(@D)/cfg_$*.log 2>&1 \
	   && ! grep -qE '$(ELAB_FINDING_RE)' $(@D)/cfg_$*.log; \
	then $(call record,elab/cfg_$*,pass); else $(call record,elab/cfg_$*,fail); fi

$(BUILD)/elab/unit_%.result: FORCE
	@mkdir -p $(@D)
	@if [ -z "$(call unit_files,$*)" ]; then $(call record,elab/unit_$*,absent); exit 0; fi; \
	if $(call elab_command,$(unit_top.$*),$(PKG) $(LIB) $(call unit_files,$*)) > $(@D)/unit_$*.log 2>&1 \
	   && ! grep -qE '$(ELAB_FINDING_RE)' $(@D)/unit_$*.log; \
	then $(call record,elab/unit_$*,pass); else $(call record,elab/unit_$*,fail); fi

# Runs every item, prints one line each, keeps the named results for CI and
# fails if any item failed
define check_summary
	@rm -f $(BUILD)/$(1)/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix $(BUILD)/$(1)/,$(addsuffix .result,$(2)))
	@mkdir -p $(BUILD)/checks; : > $(BUILD)/checks/$(1).txt; failed=0; \
	for item in $(2); do \
	  result=$$(cat $(BUILD)/$(1)/$$item.result 2>/dev/null || echo fail); \
	  case $$result in \
	    pass) echo "$(1) $$item: pass";; \
	    absent) echo "$(1) $$item: not present (no RTL yet)"; continue;; \
	    *) echo "$(1) $$item: FAIL, see $(BUILD)/$(1)/$$item.log"; failed=1; result=fail;; \
	  esac; \
	  echo "$(1):$$item $$result" >> $(BUILD)/checks/$(1).txt; \
	done; exit $$failed
endef

lint:
	$(call check_summary,lint,$(CHECK_ITEMS) format)

elab:
	$(call check_summary,elab,$(CHECK_ITEMS))

test:
	python3 dv/run_tests.py --jobs $(JOBS) $(TEST_SIMS) $(addprefix --only ,$(TEST_DIRS))

# The release regression: every test of make test and those of the regress.list
# files (more seeds, long soaks, the full-size option builds), each in both
# simulators whatever ci_simulator.list says, in its own folder
regress:
	python3 dv/run_tests.py --jobs $(JOBS) $(TEST_SIMS) --lists tests.list regress.list --every-simulator \
	  --build $(BUILD)/regress $(addprefix --only ,$(TEST_DIRS))

# Merges the coverage of make test's Verilator runs and reports it per unit.
# Directories whose runs are missing or older than their sources are run
# first. Exclusions and unhit cover points are in dv/coverage/exclusions.txt.
# With TEST_DIRS the figures cover those directories only and the target fails.
coverage:
	python3 dv/coverage/report_coverage.py --jobs $(JOBS) --sim $(VERILATOR_SIM) $(addprefix --only ,$(TEST_DIRS))

# Formal proofs, one .sby file each under formal/. A proof passes when its prove
# task passes and its cover task reaches every cover statement. Each solver
# process may use 300 CPU seconds. The wall-clock limit is only a backstop,
# because on a loaded machine the wall time says little. Yosys's abc can hang
# on a long TMPDIR, so it gets /tmp.
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_CPU_LIMIT := 300
FORMAL_WALL_LIMIT := 1800

$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(@D)
	@result=pass; : > $(@D)/$*.log; \
	for task in prove cover; do \
	  start=$$SECONDS; \
	  (ulimit -t $(FORMAL_CPU_LIMIT); TMPDIR=/tmp timeout $(FORMAL_WALL_LIMIT) \
	    sby -f -d $(@D)/$*_$$task formal/$*.sby $$task) > $(@D)/$*_$$task.log 2>&1; \
	  grep -q 'DONE (PASS, rc=0)' $(@D)/$*_$$task.log || result=fail; \
	  grep -E 'summary|DONE' $(@D)/$*_$$task.log >> $(@D)/$*.log; \
	  echo "$$task took $$((SECONDS - start)) s" >> $(@D)/$*.log; \
	done; $(call record,formal/$*,$$result)

formal:
	$(call check_summary,formal,$(FORMAL_PROOFS))

model:
	$(MAKE) -C model

# Full size by default; SYNTH_TOP, SYNTH_FILES, SYNTH_DEFINES and
# SYNTH_PARAMETERS pick another top, file list, build and top parameters,
# SYNTH_DIR the output folder. SYNTH_SUMMARY empty skips the summary, for a
# netlist of wiring only.
SYNTH_TOP ?= tst_l2c
SYNTH_FILES ?= $(TOP_LIST)
SYNTH_DEFINES ?=
SYNTH_PARAMETERS ?=
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_SUMMARY ?= yes

synth:
	@mkdir -p $(SYNTH_DIR)
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_FILE_LIST=$(SYNTH_FILES) SYNTH_DEFINES="$(SYNTH_DEFINES)" \
	SYNTH_PARAMETERS="$(SYNTH_PARAMETERS)" SYNTH_SDC=syn/tst_l2c.sdc \
	SYNTH_OUT=$(SYNTH_DIR) SYNTH_LIBS="$(SLOW_CELL_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH_TOOL) > $(SYNTH_DIR)/synth.log 2>&1 || (tail -20 $(SYNTH_DIR)/synth.log; exit 1)
	@$(if $(SYNTH_SUMMARY),$(call synth_summary,$(SYNTH_DIR)) | tee $(SYNTH_DIR)/summary.txt)

# Layout unit by unit. The full size is far past the 40,000 cells that the
# requirements let one layout take, so make pnr lays out every part of the
# agent at full size, each in its own folder, from the one config and SDC,
# then prints one table and fails if any part misses or left no report.
# Before the layouts it checks the port budgets against the whole agent's
# netlist, which it synthesizes when the RTL is newer.
# ring0 and snoop0 are ring 0's stop and snoop engine, ring1 and snoop1 ring
# 1's. The top adds wires and a reset synchronizer of two flops.
PNR_UNITS := snoop0 snoop1 mshr data core tag ring0 ring1 evict regs
BUDGET_DIR := $(BUILD)/budgets
BUDGET_NETLIST := $(BUDGET_DIR)/wiring/tst_l2c.v
PNR_LAYOUTS ?= $(PNR_UNITS)
PNR_CORES ?= 2
PNR_JOBS ?= 3
layout_unit = $(patsubst %0,%,$(patsubst %1,%,$(1)))
layout_parameters.ring0 := RING=0
layout_parameters.ring1 := RING=1
layout_parameters.snoop0 := RING=0
layout_parameters.snoop1 := RING=1
layout_dir = $(BUILD)/pnr_$(1)
layout_top = $(unit_top.$(call layout_unit,$(1)))

# The table of a layout and the time of each step. Either fails the target
# when a figure is missing, and the table also when a criterion is not met.
pnr_table = status=0; python3 syn/pnr_report.py $(1) | tee $(2)/table.txt || status=1; \
  python3 syn/pnr_report.py --steps $(1) > $(2)/steps.txt || status=1; exit $$status

pnr: $(BUDGET_NETLIST)
	@test -n "$(strip $(PNR_LAYOUTS))" && test -z "$(filter-out $(PNR_UNITS),$(PNR_LAYOUTS))" || \
	  { echo "PNR_LAYOUTS must name some of: $(PNR_UNITS)"; exit 1; }
	$(MAKE) --no-print-directory check-budgets
	@mkdir -p $(BUILD)/pnr
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-layout-,$(PNR_LAYOUTS)); \
	  status=$$?; ( $(call pnr_table,$(foreach layout,$(PNR_LAYOUTS),$(call layout_dir,$(layout))/flow:$(layout)),$(BUILD)/pnr) ) \
	  || status=1; exit $$status

# One part: its own synthesis and layout, the flow's log in flow/flow.log.
# A netlist that synthesis built for a slower clock is laid out all the same,
# so that the layout's report gives the part's figure.
# The flow's make runs serially, because its steps are not safe in parallel.
pnr-layout-%:
	@rm -rf $(call layout_dir,$*)/flow; mkdir -p $(call layout_dir,$*)/flow
	@printf '%s\n' $(PKG) $(LIB) $(call unit_files,$(call layout_unit,$*)) > $(call layout_dir,$*)/files.f
	rm -f $(call layout_dir,$*)/synth/$(call layout_top,$*).v
	UNIT_BUDGETS=$(CURDIR)/syn/budgets/$*.sdc $(MAKE) --no-print-directory synth SYNTH_TOP=$(call layout_top,$*) \
	  SYNTH_FILES=$(call layout_dir,$*)/files.f SYNTH_PARAMETERS="$(layout_parameters.$*)" SYNTH_DIR=$(call layout_dir,$*)/synth \
	  || test -f $(call layout_dir,$*)/synth/$(call layout_top,$*).v
	cd $(call layout_dir,$*)/flow && MAKEFLAGS= $(call pnr_flow,$(CURDIR)/syn/config.mk,$(PNR_CORES)) \
	  DESIGN_NAME=$(call layout_top,$*) DESIGN_NICKNAME=$* OPENROAD_HIERARCHICAL=0 \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(call layout_dir,$*)/synth/$(call layout_top,$*).v \
	  > flow.log 2>&1 || (echo "$*: the flow stopped, see $(call layout_dir,$*)/flow/flow.log"; tail -5 flow.log; exit 1)

# Port budgets of the units. The agent is assembled from its units as make
# pnr builds them, each synthesized alone under the budgets of syn/budgets
# (a third of the cycle each way where it has none), on the top's wiring,
# and timed. Every link between two units is then split between sender and
# receiver, and syn/budgets gets one file of port delays for each layout.
# Each run starts from the last one's budgets, so a second run fits the
# splits to units built under the first. The files are committed, so make
# pnr needs no run of this.
BUDGET_UNITS := ring0=g_ring[0].g_present.u_ring_stop ring1=g_ring[1].g_present.u_ring_stop \
  snoop0=g_ring[0].g_present.u_snoop_engine snoop1=g_ring[1].g_present.u_snoop_engine mshr=u_mshr_file \
  data=u_data_array core=u_core_port tag=u_tag_array evict=u_evict regs=u_regs
BUDGET_JOBS ?= 4
budget_unit_dir = $(BUDGET_DIR)/unit_$(1)
budget_unit_netlist = $(call budget_unit_dir,$(1))/synth/$(call layout_top,$(1)).v

$(BUDGET_NETLIST): $(shell cat $(TOP_LIST)) $(TOP_LIST) syn/tst_l2c.sdc
	@mkdir -p $(BUDGET_DIR)
	@cat $(TOP_LIST) > $(BUDGET_DIR)/files.f
	UNIT_BUDGETS= $(MAKE) --no-print-directory synth SYNTH_TOOL="$(SYNTH_WIRING_TOOL)" SYNTH_KEEP_MODULES="$(WHOLE_KEEP)" \
	  SYNTH_FILES=$(BUDGET_DIR)/files.f SYNTH_DIR=$(BUDGET_DIR)/wiring SYNTH_SUMMARY=

# A unit alone, as pnr-layout-% synthesizes it. A missed clock is no stop
# here, because the assembled agent's timing is what the budgets need.
budget-unit-%:
	@mkdir -p $(call budget_unit_dir,$*)
	@printf '%s\n' $(PKG) $(LIB) $(call unit_files,$(call layout_unit,$*)) > $(call budget_unit_dir,$*)/files.f
	rm -f $(call budget_unit_netlist,$*)
	UNIT_BUDGETS=$(wildcard $(CURDIR)/syn/budgets/$*.sdc) $(MAKE) --no-print-directory synth \
	  SYNTH_TOP=$(call layout_top,$*) SYNTH_FILES=$(call budget_unit_dir,$*)/files.f \
	  SYNTH_PARAMETERS="$(layout_parameters.$*)" SYNTH_DIR=$(call budget_unit_dir,$*)/synth || \
	  test -f $(call budget_unit_netlist,$*)

budgets: $(BUDGET_NETLIST)
	$(MAKE) --no-print-directory -j $(BUDGET_JOBS) $(addprefix budget-unit-,$(PNR_UNITS))
	python3 syn/compose_agent.py --wiring $(BUDGET_NETLIST) --out $(BUDGET_DIR)/agent.v \
	  $(foreach pair,$(BUDGET_UNITS),--unit '$(pair)=$(call budget_unit_netlist,$(firstword $(subst =, ,$(pair))))=$(call \
	  layout_top,$(firstword $(subst =, ,$(pair))))')
	UNIT_BUDGETS= BUDGET_LEFS="$(ASAP7_LEFS)" BUDGET_LIBS="$(SLOW_CELL_LIBS) $(MACRO_LIBS)" \
	  BUDGET_NETLIST=$(BUDGET_DIR)/agent.v BUDGET_SDC=syn/tst_l2c.sdc BUDGET_OUT=$(BUDGET_DIR) \
	  $(BUDGET_TIMER) > $(BUDGET_DIR)/timing.log 2>&1 || (tail -20 $(BUDGET_DIR)/timing.log; exit 1)
	python3 syn/port_budgets.py --timing $(BUDGET_DIR) --out syn/budgets --detail $(BUDGET_DIR)/links.tsv \
	  --origin "the RTL of commit $$(git rev-parse --short HEAD)" $(addprefix --unit ,$(BUDGET_UNITS))
	$(MAKE) --no-print-directory check-budgets

# The assembled agent of the last make budgets timed again, without writing
# syn/budgets: its worst slack and latest path before any wire.
budget-slack:
	@test -f $(BUDGET_DIR)/agent.v || { echo "no $(BUDGET_DIR)/agent.v: run make budgets first"; exit 1; }
	@mkdir -p $(BUDGET_DIR)/slack
	UNIT_BUDGETS= BUDGET_LEFS="$(ASAP7_LEFS)" BUDGET_LIBS="$(SLOW_CELL_LIBS) $(MACRO_LIBS)" \
	  BUDGET_NETLIST=$(BUDGET_DIR)/agent.v BUDGET_SDC=syn/tst_l2c.sdc BUDGET_OUT=$(BUDGET_DIR)/slack \
	  $(BUDGET_TIMER) > $(BUDGET_DIR)/slack/timing.log 2>&1 || (tail -20 $(BUDGET_DIR)/slack/timing.log; exit 1)
	@grep -m1 '^worst slack max' $(BUDGET_DIR)/slack/timing.log || { echo "no worst slack in $(BUDGET_DIR)/slack/timing.log"; exit 1; }
	@grep -m1 -A1 '^Startpoint' $(BUDGET_DIR)/slack/timing.log; grep -m1 '^Endpoint' $(BUDGET_DIR)/slack/timing.log

# The whole agent in one layout, with the units kept as modules, and the
# 16-set build flat. Neither is a release criterion, and neither has met it.
WHOLE_DIR := $(BUILD)/pnr_whole
WHOLE_TOP := tst_l2c
WHOLE_KEEP := tst_ring_stop tst_snoop_engine tst_tag_array tst_data_array tst_mshr_file tst_core_port \
  tst_evict tst_l2c_regs
WHOLE_CORES ?= 5

pnr-whole:
	@mkdir -p $(WHOLE_DIR)/flow
	@cat $(TOP_LIST) > $(WHOLE_DIR)/files.f
	$(MAKE) --no-print-directory synth SYNTH_TOOL="$(SYNTH_KEPT_TOOL)" SYNTH_KEEP_MODULES="$(WHOLE_KEEP)" \
	  SYNTH_FILES=$(WHOLE_DIR)/files.f SYNTH_DIR=$(WHOLE_DIR)/synth
	cd $(WHOLE_DIR)/flow && $(call pnr_flow,$(CURDIR)/syn/config.mk,$(WHOLE_CORES)) OPENROAD_HIERARCHICAL=1 \
	  CORE_UTILIZATION=40 SYNTH_NETLIST_FILES=$(CURDIR)/$(WHOLE_DIR)/synth/$(WHOLE_TOP).v > flow.log 2>&1 \
	  || (tail -30 flow.log; exit 1)
	$(call pnr_table,$(WHOLE_DIR)/flow:tst_l2c,$(WHOLE_DIR))

SMALL_DIR := $(BUILD)/pnr_small
SMALL_TOP := tst_l2c_build
SMALL_BUILD := BuildSmall

pnr-small:
	@mkdir -p $(SMALL_DIR)/flow
	@{ cat $(TOP_LIST); echo lint/tst_l2c_builds_pkg.sv; echo lint/tst_l2c_build.sv; } > $(SMALL_DIR)/files.f
	$(MAKE) --no-print-directory synth SYNTH_TOP=$(SMALL_TOP) SYNTH_FILES=$(SMALL_DIR)/files.f \
	  SYNTH_DEFINES=TST_L2C_BUILD=$(SMALL_BUILD) SYNTH_DIR=$(SMALL_DIR)/synth
	cd $(SMALL_DIR)/flow && $(call pnr_flow,$(CURDIR)/syn/config.mk,$(WHOLE_CORES)) DESIGN_NAME=$(SMALL_TOP) \
	  DESIGN_NICKNAME=tst_l2c_small CORE_UTILIZATION=45 \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SMALL_DIR)/synth/$(SMALL_TOP).v > flow.log 2>&1 || (tail -30 flow.log; exit 1)
	$(call pnr_table,$(SMALL_DIR)/flow:tst_l2c_small,$(SMALL_DIR))

# Port budgets of the unit layouts against the agent's netlist with its units
# kept, by default that of make budgets. Over every link between units the
# sender's output delay and the receiver's input delay must leave one cycle
# to sender, wire and receiver together, and a unit port wired to an agent
# port must be as tight as the agent's. The check keeps its own list of
# layouts rather than BUDGET_UNITS, so that a wrong entry there shows.
# check-budgets-test runs the checker on a made-up agent of two units, once
# with budgets that close and once with each kind of open one.
CHECK_NETLIST ?= $(BUDGET_NETLIST)
CHECK_BUDGETS ?= syn/budgets
CHECK_LAYOUTS := ring0=g_ring[0].g_present.u_ring_stop ring1=g_ring[1].g_present.u_ring_stop \
  snoop0=g_ring[0].g_present.u_snoop_engine snoop1=g_ring[1].g_present.u_snoop_engine mshr=u_mshr_file \
  data=u_data_array core=u_core_port tag=u_tag_array evict=u_evict regs=u_regs

check-budgets:
	@test -f $(CHECK_NETLIST) || { echo "no netlist $(CHECK_NETLIST): run make budgets, or name one in CHECK_NETLIST"; \
	  exit 1; }
	python3 syn/check_budgets.py --netlist $(CHECK_NETLIST) --sdc syn/tst_l2c.sdc --budgets $(CHECK_BUDGETS) \
	  $(addprefix --liberty ,$(SLOW_CELL_LIBS)) $(foreach pair,$(CHECK_LAYOUTS),'$(pair)')

check-budgets-test:
	python3 syn/test_check_budgets.py

# Equivalence of every routed part of make pnr to its own RTL, with the
# synthesis stages as hints, one job each in build/equiv_<part>. EQUIV_LAYOUTS
# picks some parts, EQUIV_NETLIST another netlist of one part.
EQUIV_THREADS ?= 2
EQUIV_BUDGET ?= 3600
EQUIV_JOBS ?= 2
EQUIV_LAYOUTS ?= $(PNR_LAYOUTS)
equiv_netlist = $(or $(EQUIV_NETLIST),$(call layout_dir,$(1))/flow/results/asap7/$(1)/base/6_final.v)

equiv:
	$(MAKE) --no-print-directory -k -j $(EQUIV_JOBS) $(addprefix equiv-layout-,$(EQUIV_LAYOUTS)); status=$$?; \
	  for layout in $(EQUIV_LAYOUTS); do printf '%-8s %s\n' $$layout "$$(tail -1 $(BUILD)/equiv_$$layout/result.txt 2>/dev/null \
	  || echo 'no result')"; done; exit $$status

equiv-layout-%:
	@test -f $(call equiv_netlist,$*) || { echo "$*: no netlist $(call equiv_netlist,$*), run the layout first" \
	  | tee $(BUILD)/equiv_$*.missing; exit 1; }
	@rm -rf $(BUILD)/equiv_$*; mkdir -p $(BUILD)/equiv_$*/in
	$(call equiv_reference,$(call layout_top,$*),SYNTHESIS,$(SLOW_CELL_LIBS) $(MACRO_LIBS), \
	  $(BUILD)/equiv_$*/in/ref.v,$$(cat $(call layout_dir,$*)/files.f),$(layout_parameters.$*)) \
	  > $(BUILD)/equiv_$*/ref.log 2>&1 || (tail -20 $(BUILD)/equiv_$*/ref.log; exit 1)
	cp $(call equiv_netlist,$*) $(BUILD)/equiv_$*/in/netlist.v
	cp -r $(call layout_dir,$*)/synth/stages $(BUILD)/equiv_$*/in/stages
	sed -e 's|@REF_TOP@|$(call layout_top,$*)|' -e 's|@NETLIST_TOP@|$(call layout_top,$*)|' -e 's|@THREADS@|$(EQUIV_THREADS)|' \
	  -e 's|@BUDGET@|$(EQUIV_BUDGET)|' -e "s|@LIBS@|$$(printf "'%s', " $(SLOW_CELL_LIBS) $(MACRO_LIBS) | sed 's/, $$//')|" \
	  $(EQUIV_JOB) > $(BUILD)/equiv_$*/job.yaml
	cd $(BUILD)/equiv_$* && $(EQUIV_CHECK) job.yaml > run.log 2>&1; status=$$?; \
	  echo "equivalence exit $$status" > result.txt; echo "$*: equivalence exit $$status"; exit $$status

# The whole agent's routed netlist, unit by unit: each kept unit against its
# own RTL, then the top's glue with the units as boxes. EQUIV_PARTS picks some
# parts (top is the glue).
WHOLE_EQUIV_UNITS := regs=u_regs data=u_data_array tag=u_tag_array core=u_core_port evict=u_evict mshr=u_mshr_file \
  ring0=g_ring[0].g_present.u_ring_stop:RING=0 ring1=g_ring[1].g_present.u_ring_stop:RING=1 \
  snoop0=g_ring[0].g_present.u_snoop_engine:RING=0 snoop1=g_ring[1].g_present.u_snoop_engine:RING=1
EQUIV_PARTS ?=

equiv-whole:
	@test -f $(or $(EQUIV_NETLIST),$(WHOLE_DIR)/flow/results/asap7/tst_l2c/base/6_final.v) || \
	  { echo "no routed netlist, run make pnr-whole first"; exit 1; }
	$(EQUIV_BY_UNIT) --netlist $(or $(EQUIV_NETLIST),$(WHOLE_DIR)/flow/results/asap7/tst_l2c/base/6_final.v) \
	  --top $(WHOLE_TOP) --files $(WHOLE_DIR)/files.f \
	  $(foreach lib,$(SLOW_CELL_LIBS) $(MACRO_LIBS),--lib $(lib)) --stages $(WHOLE_DIR)/synth/stages \
	  --job $(EQUIV_JOB) --out $(BUILD)/equiv_whole --keep $(WHOLE_KEEP) $(addprefix --part=,$(WHOLE_EQUIV_UNITS)) \
	  $(if $(EQUIV_PARTS),--only $(EQUIV_PARTS)) --threads $(EQUIV_THREADS) --budget $(EQUIV_BUDGET)

# Gate-level run of a full-size netlist, by default that of make synth: one
# top-level test, with every control output checked for unknowns after a reset
# from X. GATE_NETLIST picks another, such as the routed one of make pnr.
GATE_NETLIST ?= $(BUILD)/synth/tst_l2c.v
GATE_DIR ?= $(BUILD)/gates
GATE_TEST ?= read_miss
GATE_MODELS := $(sort $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/*RVT*.v)) $(ASAP7_PLATFORM)/verilog/stdcell/empty.v

gates:
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST), run make synth or make pnr first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	sed 's/^module tst_l2c\b/module tst_l2c_netlist/' $(GATE_NETLIST) > $(GATE_DIR)/tst_l2c_netlist.v
	{ cat dv/gate/files.f; echo $(GATE_DIR)/tst_l2c_netlist.v; printf '%s\n' $(GATE_MODELS); } > $(GATE_DIR)/files.f
	$(call gate_sim,$(GATE_DIR)/files.f,1,+test=$(GATE_TEST) +seed=1) > $(GATE_DIR)/$(GATE_TEST).log 2>&1; \
	  status=$$?; grep -E '^X CHECK|TEST (PASSED|FAILED)' $(GATE_DIR)/$(GATE_TEST).log; \
	  grep -q 'TEST PASSED' $(GATE_DIR)/$(GATE_TEST).log && ! grep -qE '$(SIM_ERROR_RE)' $(GATE_DIR)/$(GATE_TEST).log \
	  && grep -q 'unknown on 0$$' $(GATE_DIR)/$(GATE_TEST).log && [ $$status -eq 0 ]

# Mutants run for the units whose tests passed in the last make test, or for
# the units named in MUTANT_UNITS. Each mutant builds its own model to run one
# test, so they run in the second simulator, whose build takes about a second
# where a Verilator build of a unit testbench takes minutes.
MUTANT_SIM := second "$(SIM_COMPILE)" "$(SIM_RUN)" "$(SIM_ERROR_RE)"

mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --sim $(MUTANT_SIM) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS),--passing $(BUILD)/test/results.tsv)
	python3 dv/mutants/prove_equivalent.py

mutants-draw:
	python3 dv/mutants/draw_mutants.py

versions:
	@verilator --version; slang --version; yosys -V; sby --version; $(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
