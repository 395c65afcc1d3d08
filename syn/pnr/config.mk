# =============================================================================
# config.mk
# Layout settings of one unit at the ASAP7 corners
# =============================================================================

# The unit comes from the command line: make ... UNIT=urn_seq
UNIT ?= urn_seq

export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)

PNR_HOME      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_HOME      := $(abspath $(PNR_HOME)/../../rtl)

# -----------------------------------------------------------------------------
# Sources and constraints
# -----------------------------------------------------------------------------

# Every unit reads the sources of the build file lists, in their order and
# without the tops, so a module added to a list reaches the layout with it.
BUILD_LISTS   := $(RTL_HOME)/urn_tdmr3.f $(RTL_HOME)/urn_tdmr2.f
RTL_TOPS      := $(RTL_HOME)/urn_tdmr_core.sv $(RTL_HOME)/urn_tdmr3.sv $(RTL_HOME)/urn_tdmr2.sv
RTL_SOURCES   := $(shell awk '/^\$$\{URN_ROOT\}\/.*\.sv$$/ && !seen[$$0]++ { sub(/^\$$\{URN_ROOT\}/, "$(abspath $(RTL_HOME)/..)"); print }' $(BUILD_LISTS))

ifneq ($(shell grep -l '^-f' $(BUILD_LISTS)),)
  $(error a build file list includes another list, which the layout does not read)
endif

export VERILOG_FILES        = $(filter-out $(RTL_TOPS),$(RTL_SOURCES))
export VERILOG_INCLUDE_DIRS = $(RTL_HOME)
export SDC_FILE             = $(PNR_HOME)/urn_unit.sdc

# -----------------------------------------------------------------------------
# Corners: slow and fast, each timed for setup and hold
# -----------------------------------------------------------------------------

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------

MACROS                  = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = $(or $(HALO_$(UNIT)),2 2)
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan and repair
# -----------------------------------------------------------------------------

export CORE_UTILIZATION   ?= $(or $(UTIL_$(UNIT)),45)
export CORE_ASPECT_RATIO  ?= 1
export CORE_MARGIN        ?= 2
export PLACE_DENSITY      ?= 0.60
export HOLD_SLACK_MARGIN  ?= 10
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT    ?= 100
export SKIP_LAST_GASP     ?= 1

# hold repair without the cap on buffers, after the clock tree
export POST_CTS_TCL          = $(PNR_HOME)/hold.tcl

# slack per corner and unrouted nets, after the final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/corners.tcl

# Units with macros get a lower utilization, so the macros and their halo fit
# beside the standard-cell rows.
UTIL_urn_mon  = 25
UTIL_urn_obuf = 25
UTIL_urn_zone = 35

# The input register takes the reader samples straight from the block's ports,
# and the delay buffers that their hold needs outgrow the unit's own cells.
UTIL_urn_inreg = 20

# The register file brings over 200 pins out on one edge, and the router
# leaves shorts beside it unless the halo gives it room to fan them out.
HALO_urn_obuf = 6 6
