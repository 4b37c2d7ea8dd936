# ============================================================================
# Makefile : lint, test, elab and model targets
# ============================================================================

SHELL        := /bin/bash
PYTHON       ?= python3
RTL_F        := rtl/sbr.f
TOP          := sbr_top
BUILD        := build

# Builds and their defines come from the build table, which the top-level tests read too
BUILD_TABLE  := dv/builds.txt
hash         := \#
BUILDS       := $(shell awk '/^$(hash)/ || !NF {next} seen++ {print $$1}' $(BUILD_TABLE))
build_defs    = $(shell awk -v build=$(1) '/^$(hash)/ || !NF {next} \
                  !seen++ {for (i = 2; i <= NF; i++) define[i] = $$i; next} \
                  $$1 == build {for (i = 2; i <= NF; i++) if ($$i != "-") print define[i] "=" $$i}' \
                  $(BUILD_TABLE))
$(foreach b,$(BUILDS),$(eval DEFS_$(b) := $(call build_defs,$(b))))
ifeq ($(strip $(BUILDS)),)
$(error no build read from $(BUILD_TABLE))
endif

define newline


endef

.PHONY: all lint test coverage elab $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) formal model mutants mutants-all synth pnr gate clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every build of the table
# ----------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator $*"
	verilator --lint-only -Wall rtl/sbr_lint.vlt $(addprefix +define+,$(DEFS_$*)) -f $(RTL_F) --top-module $(TOP)
	@echo "lint: slang $*"
	slang --quiet $(addprefix -D ,$(DEFS_$*)) -f $(RTL_F) --top $(TOP)

# ----------------------------------------------------------------------------
# Test: unit and top-level cocotb tests
# ----------------------------------------------------------------------------

# The unit testbenches run one after another beside the top-level runner, so
# they never wait for its longest simulation. Their output follows its own.
test:
	@mkdir -p $(BUILD); \
	$(PYTHON) -m pytest -q -p no:cacheprovider --ignore=dv/test_top.py dv > $(BUILD)/unit_tests.log 2>&1 & \
	units=$$!; \
	status=0; \
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/test_top.py || status=1; \
	wait $$units || status=1; \
	cat $(BUILD)/unit_tests.log; \
	exit $$status

# ----------------------------------------------------------------------------
# Coverage: the same tests with the top level built for line, branch and cover
# point coverage, then the merged figures checked against the targets
# ----------------------------------------------------------------------------

# The figures are reported even when a test fails, and either failure fails the target
coverage:
	@status=0; \
	SBR_COVERAGE=1 $(MAKE) --no-print-directory test || status=1; \
	$(PYTHON) dv/cover/report.py || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Elab: Yosys reads the whole design and checks structure
# ----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: yosys $*"
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang $(addprefix -D ,$(DEFS_$*)) -D SYNTHESIS -f $(RTL_F) --top $(TOP); hierarchy -check -top $(TOP); proc; opt_clean; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"

# ----------------------------------------------------------------------------
# Formal: SymbiYosys proofs at 8 slots and 4 children, and the same properties
# as concurrent SVA in Verilator
# ----------------------------------------------------------------------------

formal:
	bash formal/run.sh

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run against its test on a copy
# ----------------------------------------------------------------------------

mutants:
	bash dv/mutants/run.sh

mutants-all: mutants

# ----------------------------------------------------------------------------
# Model: Murphi protocol models under rumur (outside CI)
# ----------------------------------------------------------------------------

model:
	bash model/run.sh

# ----------------------------------------------------------------------------
# Synthesis at full size and layout at 128 slots and 128 groups (outside CI)
# ----------------------------------------------------------------------------

# Full size at one stream and at two, each in its own work folder. Both run
# even when the first fails, and either failure fails the target.
synth:
	@status=0; \
	bash syn/synth.sh || status=1; \
	SYNTH_BUILD=dual bash syn/synth.sh || status=1; \
	exit $$status

# The whole engine is far past what the flow routes here, so layout runs unit
# by unit. Units above 40,000 cells at 128 slots and 128 groups are laid out at
# the smallest build, and the accumulator as its control and one lane.
PNR_UNITS ?= sbr_lane sbr_agg_buffer sbr_regs sbr_counters sbr_event_queue \
             sbr_group_table sbr_tracker sbr_op_issue sbr_ingress \
             sbr_egress_sched sbr_slot_alloc sbr_cmd_engine sbr_reliability \
             sbr_result_builder sbr_accum_ctrl
PNR_SMALL ?= sbr_agg_buffer sbr_slot_alloc sbr_cmd_engine sbr_reliability \
             sbr_result_builder
PNR_DEFS  := SBR_SLOTS=128 SBR_GROUPS=128

# A unit whose layout fails is marked by the report and the others go on
define pnr_unit
	-SBR_DEFINES="$(if $(filter $(1),$(PNR_SMALL)),$(DEFS_small),$(PNR_DEFS))" bash syn/pnr.sh $(1)
endef

pnr:
	$(foreach unit,$(PNR_UNITS),$(call pnr_unit,$(unit))$(newline))
	bash syn/pnr_report.sh $(PNR_UNITS)

# Synthesized netlist of the smallest build under Icarus: reset from X and one
# main-path test
gate:
	bash syn/gate.sh

clean:
	rm -rf $(BUILD)
