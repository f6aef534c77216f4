# Layout of one shipped build on ASAP7

PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM    = asap7
export DESIGN_NAME ?= cur_build_reduced

# Netlist from synthesis and the constraints of synthesis
export SYNTH_NETLIST_FILES ?= $(PNR_HOME)/build/pnr/$(DESIGN_NAME)/synth/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(PNR_HOME)/syn/constraints.sdc

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers
PNR_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 10 10

# Floorplan and placement
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Give a unit whose cells need less room than its pins a fixed die. The job table alone takes
# about 4,400 pins, and at two M4 or M5 tracks a pin they need about 160 um of each edge.
PNR_WIDE_UNITS = cur_unit_glue cur_unit_regs cur_unit_split cur_unit_gather cur_unit_post \
                 cur_unit_reduce cur_unit_out_stream cur_unit_train_regs cur_unit_train_out_axi \
                 cur_unit_train_update_front cur_unit_train_update_grad cur_unit_train_update_read \
                 cur_unit_train_update_write cur_unit_train_update_row_ctl cur_unit_core_merge
ifneq ($(filter $(DESIGN_NAME),$(PNR_WIDE_UNITS)),)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 170 170
export CORE_AREA = 2 2 168 168
endif

# Give the update unit's control between its parts a larger die, since its 5,850 pins, the job
# table among them, need about 210 um of each edge
PNR_WIDER_UNITS = cur_unit_train_update_job
ifneq ($(filter $(DESIGN_NAME),$(PNR_WIDER_UNITS)),)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 220 220
export CORE_AREA = 2 2 218 218
endif

# Give a unit of many small RAM macros room for every macro with its halo. At 50% the index
# unit's 97 register files, each 10 um clear of the next, did not fit, and the router stopped
# at 11,018 violations, 7,052 of them M4 spacing.
PNR_MACRO_UNITS = cur_unit_idx cur_unit_train_idx
ifneq ($(filter $(DESIGN_NAME),$(PNR_MACRO_UNITS)),)
export CORE_UTILIZATION = 20
endif

# Repair hold in both index units to 20 ps over the library's figure. Repaired to 0 ps after
# global routing, their register files' write data pins lost up to 6 ps at BC to the detailed
# routes.
ifneq ($(filter $(DESIGN_NAME),$(PNR_MACRO_UNITS)),)
export HOLD_SLACK_MARGIN = 20
endif

# Keep 40 ps of setup slack through the hold repair of the row path control. Its hold buffers on
# the lane inputs, which share a path with the output queue's data, left WC setup at -17 ps after
# routing with no margin.
ifeq ($(DESIGN_NAME),cur_unit_train_update_row_ctl)
export SETUP_SLACK_MARGIN = 40
endif

# Time data pins only until placement buffers the resets in its repair, and the reset
# pins too from that stage on
export PRE_FLOORPLAN_TCL                = $(PNR_HOME)/syn/pnr/data_pins.tcl
export PRE_MACRO_PLACE_TCL              = $(PNR_HOME)/syn/pnr/data_pins.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL     = $(PNR_HOME)/syn/pnr/data_pins.tcl
export PRE_IO_PLACEMENT_TCL             = $(PNR_HOME)/syn/pnr/data_pins.tcl
export PRE_GLOBAL_PLACE_TCL             = $(PNR_HOME)/syn/pnr/data_pins.tcl
export PRE_RESIZE_TCL                   = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_DETAIL_PLACE_TCL             = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_CTS_TCL                      = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_GLOBAL_ROUTE_TCL             = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_DETAIL_ROUTE_TCL             = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_FILLCELL_TCL                 = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_DENSITY_FILL_TCL             = $(PNR_HOME)/syn/pnr/reset_pins.tcl
export PRE_FINAL_REPORT_TCL             = $(PNR_HOME)/syn/pnr/reset_pins.tcl

# Keep vias off the RAM macros' pin edges, which routed clean only where the router entered the
# pins along M4 from outside the macro
export POST_PDN_TCL = $(PNR_HOME)/syn/pnr/macro_pin_edges.tcl

# Summary for the layout report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/syn/pnr/summary.tcl

export NUM_CORES ?= 3
