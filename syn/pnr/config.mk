# ORFS design configuration shared by every make pnr block. PNR_ROOT is the
# repository and PNR_BLOCK names an entry of blocks.mk.
include $(PNR_ROOT)/syn/pnr/blocks.mk

ifeq ($($(PNR_BLOCK)_TOP),)
  $(error PNR_BLOCK '$(PNR_BLOCK)' is not in syn/pnr/blocks.mk)
endif

# Layout width, also set in the README and the architecture document. The
# Makefile keeps the same number in LAYOUT_MAX_WIDTH for lint and elaboration.
PNR_MAX_WIDTH ?= 512

export PLATFORM = asap7
export DESIGN_NAME = $($(PNR_BLOCK)_TOP)
export DESIGN_NICKNAME = $(PNR_BLOCK)

# Sources in file-list order, the macro tiling and its black boxes last
export VERILOG_FILES = \
  $(foreach list,$($(PNR_BLOCK)_LISTS),$(addprefix $(PNR_ROOT)/,$(shell cat $(PNR_ROOT)/$(list)))) \
  $(addprefix $(PNR_ROOT)/,rtl/common/cnk_ram_tiles.sv rtl/common/cnk_ram_2p_tiles.sv syn/fakeram7_bb.sv)
export VERILOG_DEFINES = -D CNK_RAM_MACROS -D CNK_LAYOUT_MAX_WIDTH=$(PNR_MAX_WIDTH) $($(PNR_BLOCK)_DEFINES)
export VERILOG_TOP_PARAMS = $($(PNR_BLOCK)_PARAMS)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/block.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Both corners, the fakeram macros have one liberty view for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
PNR_PLATFORM = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(foreach macro,$($(PNR_BLOCK)_MACROS),$(PNR_PLATFORM)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$($(PNR_BLOCK)_MACROS),$(PNR_PLATFORM)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = $($(PNR_BLOCK)_UTILIZATION)
export CORE_ASPECT_RATIO = $(or $($(PNR_BLOCK)_ASPECT_RATIO),1)
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Figures at both corners for syn/pnr/check.py
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/corners.tcl

# Macros in rows along the core edges, which RTLMP then leaves alone
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macro_place.tcl
export PNR_MACRO_GAP = $(or $($(PNR_BLOCK)_MACRO_GAP),6.0)
export PNR_MACRO_STYLE = $(or $($(PNR_BLOCK)_MACRO_STYLE),rows)
export PNR_MACRO_COLUMNS = $(or $($(PNR_BLOCK)_MACRO_COLUMNS),2)

# Pin placement options of a block that names them
export PLACE_PINS_ARGS = $($(PNR_BLOCK)_PLACE_PINS_ARGS)

# Clock tree options of a block that names them, else the flow's own
export CTS_ARGS = $($(PNR_BLOCK)_CTS_ARGS)

# Hold repair aims this many ps above zero in blocks that name a margin,
# because detailed route can still take a few ps off a fast-corner hold path
export HOLD_SLACK_MARGIN = $(or $($(PNR_BLOCK)_HOLD_MARGIN),0)
