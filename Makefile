# Thisted-L2C: lint, synthesis checks, tests and mutants

SHELL := bash
.SHELLFLAGS := -o pipefail -c
BUILD := build
JOBS ?= $(shell nproc)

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
# Unique X values let a test start from a random state with +verilator+rand+reset+2
VERILATOR_COMPILE := verilator --binary --assert --timing -Wno-fatal -O2 --x-assign unique --x-initial unique \
  -f {files} --top-module tb -Mdir {out}/obj -j {jobs}
VERILATOR_RUN := {out}/obj/Vtb {plusargs}
VERILATOR_ERROR_RE := ^(\[[^]]*\] )?%(Error|Fatal)
VERILATOR_SIM := verilator "$(VERILATOR_COMPILE)" "$(VERILATOR_RUN)" "$(VERILATOR_ERROR_RE)"
TEST_SIMS := --sim $(VERILATOR_SIM) --sim $(SIM_NAME) "$(SIM_COMPILE)" "$(SIM_RUN)" "$(SIM_ERROR_RE)"

.PHONY: all lint elab test formal model synth mutants mutants-draw versions clean FORCE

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

# Full size by default; SYNTH_TOP and SYNTH_FILES pick another top and file list
SYNTH_TOP ?= tst_l2c
SYNTH_FILES ?= $(TOP_LIST)

synth:
	@mkdir -p $(BUILD)/synth
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_FILE_LIST=$(SYNTH_FILES) SYNTH_SDC=syn/tst_l2c.sdc SYNTH_OUT=$(BUILD)/synth \
	SYNTH_LIBS="$(SLOW_CELL_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" SYNTH_THREADS=$(JOBS) \
	  $(SYNTH_TOOL) > $(BUILD)/synth/synth.log 2>&1 || (tail -20 $(BUILD)/synth/synth.log; exit 1)
	@$(call synth_summary,$(BUILD)/synth/results.txt) | tee $(BUILD)/synth/summary.txt

# Mutants run for the units whose tests passed in the last make test, or for
# the units named in MUTANT_UNITS. Each mutant builds its own model to run one
# test, so they run in the second simulator, whose build takes about a second
# where a Verilator build of a unit testbench takes minutes.
MUTANT_SIM := $(SIM_NAME) "$(SIM_COMPILE)" "$(SIM_RUN)" "$(SIM_ERROR_RE)"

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
