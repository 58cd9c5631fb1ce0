# Angler-HN on ASAP7 in the OpenROAD flow

export PLATFORM = asap7
export DESIGN_NAME ?= ahn_top

AHN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources
# The flow takes plain file names, so the nested lists are expanded here with
# each -F entry relative to the list that names it.
ahn_list = $(foreach entry,$(subst -F ,-F:,$(file <$(1))),$(if $(filter -F:%,$(entry)),$(call ahn_list,$(dir $(1))$(patsubst -F:%,%,$(entry))),$(dir $(1))$(entry)))

export VERILOG_FILES := $(call ahn_list,$(AHN_ROOT)/rtl/ahn.f)
undefine ahn_list
export VERILOG_DEFINES = -D AHN_ASAP7_MACROS
export SDC_FILE = $(AHN_ROOT)/syn/ahn.sdc

# Reduced sizes for the layout of make pnr
# The whole design is about a million cells, too many to place and route on
# our machines, so the layout takes the same RTL at these sizes. The filter
# keeps its two banks and moves to the 64x28 macro. The ID count is 15 rather
# than 16 because MEM_SLOTS resets to the ID count in an ID-wide field, which
# would read 0 at a power of two.
ifeq ($(AHN_SIZE),reduced)
  VERILOG_DEFINES += -D AHN_NUM_RN=4 -D AHN_NUM_ID=15 -D AHN_NUM_REQ_ID=11 \
                     -D AHN_REQ_QUEUE_DEPTH=4 -D AHN_SF_SETS=128 -D AHN_SF_WAYS=4

  # Each synchronous reset that Yosys recognizes stays a gate in front of its
  # flop, which a gate-level run from X can resolve. The product synthesis
  # keeps the flow's own flop mapping.
  export DFF_MAP_FILE = $(AHN_ROOT)/syn/dff_map.v
endif

# Build variant, given to the modules that take it
ifeq ($(AHN_VARIANT),AXI)
  ifneq ($(filter ahn_top ahn_databuf ahn_tracker,$(DESIGN_NAME)),)
    export VERILOG_TOP_PARAMS = MEM_PORT ahn_pkg::MEM_PORT_AXI
  endif
endif

# Synthesis
# FSM extraction is turned off because it stalls on the hazard CAM's pick
# pointer, whose next value comes from a 96-way pick. Our state machines are
# encoded by hand, so nothing is lost. The platform's full-adder map is left
# empty so that adders keep the parallel-prefix carry tree from generic
# mapping.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -nofsm
export ADDER_MAP_FILE =

# Submodules kept, see keep.tcl. Source locations are left out of the
# canonical netlist, so a run that finds its unit unchanged can keep its
# results.
export SYNTH_CANONICALIZE_TCL = $(AHN_ROOT)/syn/keep.tcl
export SYNTH_REPEATABLE_BUILD = 1

# RAM macros
ifeq ($(AHN_SIZE),reduced)
  AHN_FILTER_MACRO = fakeram7_64x28
else
  AHN_FILTER_MACRO = fakeram7_2048x39
endif
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(AHN_FILTER_MACRO).lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/$(AHN_FILTER_MACRO).lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# The macros come with one Liberty view, so both corners share it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export POST_FINAL_REPORT_TCL = $(AHN_ROOT)/syn/signoff.tcl

ifeq ($(AHN_SIZE),reduced)
  # Repair past zero at clock tree and global route. Nothing repairs timing
  # after detailed routing, and the earlier filter run ended global routing
  # with hold at BC only 1.3 ps clear.
  export SETUP_SLACK_MARGIN = 20
  export HOLD_SLACK_MARGIN = 20

  # Filter floorplan
  # The macro placer packed the 16 RAMs so that some pin sides faced another
  # macro across a 4 um channel with no rows. The macros now stand in two
  # columns with pins towards the core (filter_macros.tcl), 4 um of empty rows
  # in front of each pin wall, and no I/O pins on the sides behind the
  # columns. The lower utilization and density leave room for the columns and
  # spread the parked-lookup muxes.
  ifeq ($(DESIGN_NAME),ahn_sf)
    export CORE_UTILIZATION = 35
    export PLACE_DENSITY = 0.50
    export MACRO_PLACEMENT_TCL = $(AHN_ROOT)/syn/filter_macros.tcl
    export MACRO_PLACE_HALO = 4 2
    export MACRO_ROWS_HALO_X = 4
    export MACRO_ROWS_HALO_Y = 2
    export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
  endif
endif
