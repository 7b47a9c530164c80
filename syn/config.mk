# =============================================================================
# config.mk : OpenROAD flow configuration for pnc_top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Design and unit
# -----------------------------------------------------------------------------
# UNIT names one module instantiated in pnc_top, laid out alone with its
# submodules. Without it the whole block is built.
UNIT                      ?=
export PLATFORM            = asap7
export DESIGN_NAME         = $(if $(UNIT),$(UNIT),pnc_top)
export DESIGN_NICKNAME     = $(DESIGN_NAME)

export SYN_ROOT           := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export REPO_ROOT          := $(abspath $(SYN_ROOT)/..)
export VERILOG_FILES       = $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/pnc.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export SDC_FILE            = $(SYN_ROOT)/constraint.sdc

# The sequencer is built for an L2 domain (cluster 0), the kind with the most
# logic, with the parameter pnc_top gives that instance.
ifeq ($(UNIT),pnc_domain_seq)
export VERILOG_TOP_PARAMS  = DOM 16
endif

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_DEFINES     = -D SYNTHESIS -D PNC_MACROS

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# Used by the wrappers when PNC_MACROS is defined. Units without a RAM simply
# do not instantiate them.
MACROS                     = fakeram_512x8 fakeram7_256x32 fakeregfile_32x46 fakeregfile_128x64
export ADDITIONAL_LEFS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# The whole block packs twelve macros, and at a 2 um halo the placer left two
# of them 4.4 um apart, a 0.4 um channel that the power grid cannot repair.
# The wider halo of the whole-block run keeps every channel at 2 um or more.
ifeq ($(UNIT),)
export MACRO_PLACE_HALO    = 3 3
else
export MACRO_PLACE_HALO    = 2 2
endif
export GDS_ALLOW_EMPTY     = fake.*
export ADDER_MAP_FILE      :=

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION    = 45

# The register file's boundary carries the whole configuration and every
# event source, 4,157 pins, which do not fit the perimeter of a die above
# about 34 % at the pin pitch of the flow.
ifeq ($(UNIT),pnc_regs)
export CORE_UTILIZATION    = 32
endif

# The domain tree's 1,235 boundary pins need a die perimeter of about
# 125 um at the pin pitch of the flow, which a die above about 27 % lacks.
ifeq ($(UNIT),pnc_dep)
export CORE_UTILIZATION    = 25
endif
export PLACE_DENSITY       = 0.55
export PDN_TCL             = $(SYN_ROOT)/pdn.tcl

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired 20 ps past zero, because detailed routing moved the
# register-file data pins of the idle monitor by up to 8 ps after the repair
# made them just pass at the fast corner.
export HOLD_SLACK_MARGIN   = 20

# The event log's register file in the register unit ended 3.4 ps short at
# the fast corner after detailed routing with 20 ps, on its address and data
# pins, so that unit is repaired 40 ps past zero.
ifeq ($(UNIT),pnc_regs)
export HOLD_SLACK_MARGIN   = 40
endif
