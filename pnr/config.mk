# Layout of ipn_top on ASAP7 in OpenROAD-flow-scripts, from the synthesized netlist

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = ipn_top
export DESIGN_NICKNAME = ipn_top
export PLATFORM = asap7

export SDC_FILE = $(PNR_ROOT)/syn/ipn_top.sdc
# The port clock is generated at the AXI read valid register, which drives s_axil_rvalid
export PORT_CLOCK_PIN = u_ctrl_regs.u_read.rvalid_reg*/CLK

# Register-file macros of the RAM wrapper
PNR_MACROS ?= fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macros have one Liberty view, which both corners read.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The die is the one that 40% utilization gave the full-size build. It is given as an area
# because the kept macro arrangement must fit, and a netlist a few cells smaller shrinks a
# die drawn from utilization.
export DIE_AREA = 0 0 532.208 532.208
export CORE_AREA = 2.052 2.16 530.172 530.01
export PLACE_DENSITY_LB_ADDON = 0.10
# The register files have about 200 pins on M4 along one long side, and each macro
# keeps 6 um clear around it.
export MACRO_PLACE_HALO = 6 6
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/pnr/macro_placement.tcl

# The 128x64 register file's own M4 rails start 0.024 um past its pins, closer than a
# via's pad reaches, so vias are kept off its pin edge and its pins are reached on M4
export PRE_DETAIL_ROUTE_TCL = $(PNR_ROOT)/pnr/macro_pin_access.tcl

# The resets are timed from clock tree synthesis on, once placement has buffered them
export PRE_CTS_TCL = $(PNR_ROOT)/pnr/reset_timing.tcl

# Hold is repaired with 15 ps to spare, because routing took a register-file data pin from
# the 5 ps used before to 0.05 ps short at the fast corner
export HOLD_SLACK_MARGIN = 15
export SETUP_SLACK_MARGIN = 0
