# ============================================================================
# config.mk : ORFS design configuration for ASAP7
# ============================================================================

ifeq ($(SBR_ROOT),)
  SBR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
export SBR_ROOT

# Build sizes as defines, for example SBR_SLOTS=128 SBR_GROUPS=128
SBR_DEFINES ?=

# ============================================================================
# Design
# ============================================================================

export PLATFORM        = asap7
export DESIGN_NAME    ?= sbr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Source list, with nested -f lists expanded
SBR_FILES := $(shell cd $(SBR_ROOT) && awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' syn/sbr_syn.f | grep -v '^ *$$')

export VERILOG_FILES   = $(addprefix $(SBR_ROOT)/,$(SBR_FILES))
export VERILOG_DEFINES = -D SBR_ASAP7_MACROS $(addprefix -D ,$(SBR_DEFINES))
export SDC_FILE        = $(SBR_ROOT)/syn/constraints.sdc

# The netlist's build and revision are stored in its database for the checks
export POST_SYNTH_TCL  = $(SBR_ROOT)/syn/build_stamp.tcl

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ============================================================================
# Macros
# ============================================================================

# Every macro the RAM wrappers can choose; the flow ignores those not placed
SBR_MACROS = fakeram7_2048x39 \
             fakeram7_256x256 \
             fakeram7_256x34 \
             fakeram7_256x32 \
             fakeram7_64x256 \
             fakeram7_64x28 \
             fakeram7_64x25 \
             fakeram7_64x21 \
             fakeregfile_128x64 \
             fakeregfile_64x64 \
             fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(SBR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SBR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# The automatic placer packs the aggregation buffer's macros into arrays whose
# only gaps are the halos, which hold no rows, so buffers on the nets that cross
# them cannot be legalized. Its macros are placed in columns with channels.
ifeq ($(DESIGN_NAME),sbr_agg_buffer)
  export MACRO_PLACEMENT_TCL  ?= $(SBR_ROOT)/syn/macros_agg_buffer.tcl
  export PRE_IO_PLACEMENT_TCL ?= $(SBR_ROOT)/syn/pins_agg_buffer.tcl
endif

# The buffer's clock tree is deeper than the minimum input budget of
# constraints.sdc allows for, so its minimum input delays follow its own tree
# from the flop of register res_macro_valid, which takes res_rd_valid straight
# in. The clock tree step repairs timing once, after the delays are measured
# on the built tree (port_hold_cts.tcl). Every other unit keeps the budget.
ifeq ($(DESIGN_NAME),sbr_agg_buffer)
  export SBR_HOLD_REF           ?= res_macro_valid
  export SKIP_CTS_REPAIR_TIMING  = 1
  export POST_CTS_TCL           ?= $(SBR_ROOT)/syn/port_hold_cts.tcl

  # With macro insertion delay balanced, the clock tree step gives the
  # buffer's 148 macros a tree of their own, which reached them from 570 to
  # 886 ps at WC, up to 180 ps after the flops that drive their write pins.
  # One tree over every sink keeps the macros among the flops.
  export CTS_ARGS               ?= -sink_clustering_enable -repair_clock_nets -no_insertion_delay

  # The global route step repairs on parasitics of the global routes, where
  # the tree's latencies have moved from the clock tree estimate, so the
  # delays are measured again there, just before its repair
  # (port_hold_grt.tcl).
  export PRE_GLOBAL_ROUTE_TCL   ?= $(SBR_ROOT)/syn/port_hold_grt.tcl

  # From the clock tree step to the routed design of the second layout, the
  # latencies moved by up to 142 ps, the minimum input delay by 12 ps, and one
  # endpoint repaired to the 20 ps margin after global routing ended at
  # -30.0 ps at BC. The repair works to 50 ps here to cover that loss.
  # Recovery and removal checks on the reset pins are hold repair endpoints
  # of the flow (a four-flop block showed hold buffers inserted on its reset
  # port path to the margin), so the margin covers the reset removal too.
  export HOLD_SLACK_MARGIN       = 50
endif

# The macro placer rings the die edge with the ingress payload RAM's macros,
# and their clock then arrives after that of the write register that drives
# them. They are placed in one block at the centre.
ifeq ($(DESIGN_NAME),sbr_ingress)
  export MACRO_PLACEMENT_TCL ?= $(SBR_ROOT)/syn/macros_ingress.tcl
endif

# The macro placer left narrow strips of rows between the result builder's
# macros, which the power grid could not reach. They are placed in stacks
# with full channels between them.
ifeq ($(DESIGN_NAME),sbr_result_builder)
  export MACRO_PLACEMENT_TCL ?= $(SBR_ROOT)/syn/macros_result_builder.tcl
endif

# ============================================================================
# Corners
# ============================================================================

# The macros have one Liberty view, which serves both corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

# Units that carry a whole stream on their ports need a longer die edge for
# their pins than their cells would give at the default utilization
ifeq ($(DESIGN_NAME),sbr_egress_sched)
  export CORE_UTILIZATION ?= 10
else ifeq ($(DESIGN_NAME),sbr_ingress)
  export CORE_UTILIZATION ?= 25
else
  export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY     ?= 0.55

# Hold is repaired with margin, because extraction after routing shifts it by
# a few picoseconds at the fast corner
export HOLD_SLACK_MARGIN ?= 20
