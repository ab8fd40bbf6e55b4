# Oribi-MACsec block configuration for ASAP7

export PLATFORM = asap7

# Set by scripts/run_synth.sh and scripts/run_pnr.sh
export DESIGN_NAME = $(ORB_DESIGN)
export DESIGN_NICKNAME = $(ORB_NICKNAME)
export VERILOG_FILES = $(ORB_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(ORB_INCLUDE_DIR)
export VERILOG_TOP_PARAMS = $(ORB_TOP_PARAMS)
export SDC_FILE = $(ORB_ROOT)/syn/constraint.sdc

# Read through slang and leave mapping to the flow's own ABC pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The replay tables are flops by design and hold up to 32,768 bits each
export SYNTH_MEMORY_MAX_BITS ?= 65536

# Map adders in yosys
export ADDER_MAP_FILE =

# Time at the slow corner and sign off at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros. Listing any macro also switches the RAM wrappers from their
# array models to macro tiles.
export VERILOG_DEFINES = $(if $(strip $(ORB_RAMS)),-D ORB_FAKERAM,)
export ADDITIONAL_LEFS = $(foreach ram,$(ORB_RAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(ORB_RAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
# Macro halo in um, widened for a block whose macros crowd its die
ORB_MACRO_HALO ?= 2
export MACRO_PLACE_HALO = $(ORB_MACRO_HALO) $(ORB_MACRO_HALO)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Allow more hold buffers in the repair after clock tree synthesis and after
# global routing (syn/repair_hold.tcl)
export ORB_HOLD_BUFFER_PERCENT ?= 60
export PRE_CTS_TCL = $(ORB_ROOT)/syn/repair_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ORB_ROOT)/syn/repair_hold.tcl

# A block row may set ORB_M6_ADJUSTMENT to give M6 its own global-routing
# adjustment (syn/fastroute.tcl) in place of the platform's 0.25
ifneq ($(strip $(ORB_M6_ADJUSTMENT)),)
export FASTROUTE_TCL = $(ORB_ROOT)/syn/fastroute.tcl
endif

# Let timing repair use the ASAP7 hold buffers (HB1xp67 to HB4xp67), which the
# platform leaves out with every other xp cell. HB4xp67 gives 34 ps at the
# fast corner against 13 ps for BUFx2, so a hold chain needs a third of the
# cells. Every other xp cell stays out.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* I*xp*_ASAP7* \
  M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*
