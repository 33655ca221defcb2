export PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = thb_lane_syn_top
export DESIGN_NICKNAME = thb_lane

# the netlist of synthesis is handed in, so the sources only name the design
export VERILOG_FILES = $(PROJECT_DIR)/syn/lane/thb_lane_syn_top.sv
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export SDC_FILE = $(PROJECT_DIR)/syn/lane/thb_lane.sdc

# lane results RAM in register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# The 16 macros are half of the cell area and carry their pins on M4 along one edge. With a halo
# of 2 um the router left 1,593 spacing violations at their pin edges, with 5 um 1,025, and with
# 8 um at 30% utilization it still had 1,295 after six rounds.
export MACRO_PLACE_HALO = 5 5

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# figures for the report check, shared with the controller
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/figures.tcl

# the SDC's layout timing: port delays from a register's clock pin, rst_n timed
export SDC_LAYOUT = 1
