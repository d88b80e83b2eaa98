export PLATFORM = asap7

DZH_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DZH_BUILD ?= small
DZH_UNIT  ?=
DZH_FILE_LIST := $(shell cat $(DZH_ROOT)/rtl/dzh_t2t_$(DZH_BUILD).f)

export VERILOG_FILES   = $(addprefix $(DZH_ROOT)/,$(filter %.sv,$(DZH_FILE_LIST)))
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(DZH_FILE_LIST)))
export SDC_FILE        = $(DZH_ROOT)/syn/constraints.sdc

# a unit instance has interface ports, so it starts from its make synth netlist
ifeq ($(DZH_UNIT),)
export DESIGN_NAME     = dzh_t2t
export DESIGN_NICKNAME = dzh_t2t_$(DZH_BUILD)
else ifeq ($(DZH_BUILD),large)
export DESIGN_NAME         = dzh_t2t_$(DZH_UNIT)
export SYNTH_NETLIST_FILES = $(DZH_ROOT)/build/syn/$(DESIGN_NAME)/netlist.v
else
export DESIGN_NAME         = dzh_t2t_$(DZH_UNIT)
export DESIGN_NICKNAME     = dzh_t2t_$(DZH_BUILD)_$(DZH_UNIT)
export SYNTH_NETLIST_FILES = $(DZH_ROOT)/build/syn-$(DZH_BUILD)/$(DESIGN_NAME)/netlist.v
endif

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 3103
export ADDER_MAP_FILE =

# macros
DZH_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach m,$(DZH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DZH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2

# unit instances bring thousands of interface pins, more than two-track spacing fits on the die edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# these blocks have more ports than one-track spacing fits on the edge of a 40 % die, so they get
# a larger die at a lower utilisation
DZH_UTILIZATION_u_host_u_tbl          = 12
DZH_UTILIZATION_u_host_rest           = 25
DZH_UTILIZATION_u_ord_g_port_0_u_port = 0.8
# upsized flops beside the line buffer macros found no legal site at 40 %
DZH_UTILIZATION_g_venue_0_u_feed_u_line_a = 35
# The walker's 2,158 pins packed at one-track spacing filled one die edge, and the global route
# overflowed beside them once the hold buffers of its input-to-flop paths were placed there.
DZH_UTILIZATION_g_venue_0_u_feed_u_walk = 30
DZH_DENSITY_g_venue_0_u_feed_u_walk     = 0.50
DZH_PINS_g_venue_0_u_feed_u_walk        = -min_distance 4 -min_distance_in_tracks
ifneq ($(DZH_UTILIZATION_$(DZH_UNIT)),)
export CORE_UTILIZATION = $(DZH_UTILIZATION_$(DZH_UNIT))
endif
ifneq ($(DZH_DENSITY_$(DZH_UNIT)),)
export PLACE_DENSITY = $(DZH_DENSITY_$(DZH_UNIT))
endif
ifneq ($(DZH_PINS_$(DZH_UNIT)),)
export PLACE_PINS_ARGS = $(DZH_PINS_$(DZH_UNIT))
endif

# the bank and hash lookup blocks get a die sized to their macro columns, so each macro sits
# beside its logic
DZH_DIE_g_venue_0_u_book_unit_g_bank_0_u_bank          = 0 0 278.3 373.2
DZH_CORE_g_venue_0_u_book_unit_g_bank_0_u_bank         = 5 5 273.3 368.2
DZH_DIE_u_risk_unit_g_venue_0_u_instr_g_bank_0_u_bank  = 0 0 224.6 373.2
DZH_CORE_u_risk_unit_g_venue_0_u_instr_g_bank_0_u_bank = 5 5 219.6 368.2
DZH_DIE_g_venue_0_u_book_unit_u_lookup                 = 0 0 332.0 373.2
DZH_CORE_g_venue_0_u_book_unit_u_lookup                = 5 5 327.0 368.2
ifneq ($(DZH_DIE_$(DZH_UNIT)),)
export CORE_UTILIZATION =
export DIE_AREA            = $(DZH_DIE_$(DZH_UNIT))
export CORE_AREA           = $(DZH_CORE_$(DZH_UNIT))
export MACRO_PLACEMENT_TCL = $(DZH_ROOT)/syn/pnr_bank_macros.tcl
endif

# A fakeram clock pin loads 25 fF. In one tree a leaf took up to six macros across the columns
# and reached them 400 ps after the flops, so the blocks with macro columns keep the flow's macro
# tree and give each of its leaves the two macros that face each other across a channel.
DZH_CTS_ARGS_COLUMNS = -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_size 2 -macro_clustering_max_diameter 15 \
  -sink_clustering_size 10 -sink_clustering_max_diameter 25
DZH_CTS_ARGS_g_venue_0_u_book_unit_g_bank_0_u_bank         = $(DZH_CTS_ARGS_COLUMNS)
DZH_CTS_ARGS_u_risk_unit_g_venue_0_u_instr_g_bank_0_u_bank = $(DZH_CTS_ARGS_COLUMNS)
DZH_CTS_ARGS_g_venue_0_u_book_unit_u_lookup                = $(DZH_CTS_ARGS_COLUMNS)
ifneq ($(DZH_CTS_ARGS_$(DZH_UNIT)),)
export CTS_ARGS = $(DZH_CTS_ARGS_$(DZH_UNIT))
endif

# blocks whose repair may use the library's hold buffers
DZH_HOLD_BUFFERS = HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R
DZH_HOLD_BUFFERS_u_ord_g_session_0_u_queue = $(DZH_HOLD_BUFFERS)
DZH_HOLD_BUFFERS_g_venue_0_u_book_unit_u_lookup = $(DZH_HOLD_BUFFERS)
DZH_HOLD_BUFFERS_g_venue_0_u_book_unit_g_bank_0_u_bank = $(DZH_HOLD_BUFFERS)
DZH_HOLD_BUFFERS_u_risk_unit_g_venue_0_u_instr_g_bank_0_u_bank = $(DZH_HOLD_BUFFERS)
export DZH_HOLD_BUFFERS_UNIT = $(DZH_HOLD_BUFFERS_$(DZH_UNIT))

# timing repair before CTS and global route may insert more buffers than the flow's default
export PRE_CTS_TCL          = $(DZH_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DZH_ROOT)/syn/pnr_repair.tcl

# sign-off figures per corner, read by scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(DZH_ROOT)/syn/pnr_final.tcl
