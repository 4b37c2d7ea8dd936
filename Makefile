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

.PHONY: all lint test coverage elab formal model mutants mutants-all synth pnr clean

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
# Coverage: the same tests with the top level built for line, branch and cover
# point coverage, then the merged figures checked against the targets
# ----------------------------------------------------------------------------

# The figures are reported even when a test fails, and either failure fails the target
coverage:
	@status=0; \
	SBR_COVERAGE=1 $(PYTHON) -m pytest -q -p no:cacheprovider dv || status=1; \
	$(PYTHON) dv/cover/report.py || status=1; \
	exit $$status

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

# The whole engine is far past what the flow routes here, so layout runs unit by unit
PNR_UNITS ?= sbr_tracker sbr_lane sbr_group_table sbr_regs

pnr:
	set -e; for unit in $(PNR_UNITS); do bash syn/pnr.sh $$unit; done

clean:
	rm -rf $(BUILD)
