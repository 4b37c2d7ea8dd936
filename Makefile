# ============================================================================
# Makefile : lint, test, elab and model targets
# ============================================================================

SHELL        := /bin/bash
PYTHON       ?= python3
RTL_F        := rtl/sbr.f
TOP          := sbr_top
BUILD        := build

# Shipped builds: full size and the smallest one
BUILDS       := default small
DEFS_default :=
DEFS_small   := SBR_STREAM_BITS=512 SBR_SLOTS=64 SBR_GROUPS=16 SBR_MAX_CHILDREN=4

define newline


endef

.PHONY: all lint test elab formal model mutants mutants-all synth pnr gate clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# ----------------------------------------------------------------------------

define lint_build
	@echo "lint: verilator $(1)"
	verilator --lint-only -Wall rtl/sbr_lint.vlt $(addprefix +define+,$(DEFS_$(1))) -f $(RTL_F) --top-module $(TOP)
	@echo "lint: slang $(1)"
	slang --quiet $(addprefix -D ,$(DEFS_$(1))) -f $(RTL_F) --top $(TOP)
endef

lint:
	$(foreach b,$(BUILDS),$(call lint_build,$(b))$(newline))

# ----------------------------------------------------------------------------
# Test: unit and top-level cocotb tests
# ----------------------------------------------------------------------------

test:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv

# ----------------------------------------------------------------------------
# Elab: Yosys reads the whole design and checks structure
# ----------------------------------------------------------------------------

define elab_build
	@echo "elab: yosys $(1)"
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$(1).log -p "read_slang $(addprefix -D ,$(DEFS_$(1))) -D SYNTHESIS -f $(RTL_F) --top $(TOP); hierarchy -check -top $(TOP); proc; opt_clean; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"
endef

elab:
	$(foreach b,$(BUILDS),$(call elab_build,$(b))$(newline))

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
	bash dv/mutants/run.sh $$(awk -F'\t' 'NR > 1 && $$6 ~ /^dv\/unit\// {print $$1}' dv/mutants/table.tsv)

mutants-all:
	bash dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Model: Murphi protocol models under rumur (outside CI)
# ----------------------------------------------------------------------------

model:
	bash model/run.sh

# ----------------------------------------------------------------------------
# Synthesis at full size and layout at 128 slots and 128 groups (outside CI)
# ----------------------------------------------------------------------------

synth:
	bash syn/synth.sh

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
