export PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = thb_syn_top
export DESIGN_NICKNAME = thb

# the netlist of synthesis is handed in, so the sources only name the design
export VERILOG_FILES = $(PROJECT_DIR)/syn/thb_syn_top.sv
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export SDC_FILE = $(PROJECT_DIR)/syn/thb.sdc

# register-file macros
export ADDITIONAL_LEFS = $(foreach size,32x46 64x64 128x64,$(PLATFORM_DIR)/lef/fakeregfile_$(size).lef)
export ADDITIONAL_LIBS = $(foreach size,32x46 64x64 128x64,$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(size).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# figures for the report check
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/figures.tcl

# the SDC's layout timing: port delays from a register's clock pin, rst_n timed
export SDC_LAYOUT = 1
