# Igil-PUF layout settings for IHP SG13G2

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
IGP_ROOT := $(abspath $(PNR_DIR)/../..)

export DESIGN_NAME = igp_top
export DESIGN_NICKNAME = igp_top
export PLATFORM = ihp-sg13g2

# Netlist from synthesis, given on the command line
export SYNTH_NETLIST_FILES ?= $(IGP_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(IGP_ROOT)/syn/igp_top.sdc

# Work RAM macro
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELL := RM_IHPSG13_1P_256x64_c2_bm_bist
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_CELL).lef
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_CELL).gds
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_fast_1p32V_m55C.lib

# Time at the slow and the fast corner
export CORNERS = slow fast

# Floorplan
export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.62
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macro.tcl
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PNR_DIR)/pdn.tcl

# Keep the gated key share nets through timing repair
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/share_nets.tcl

# Pad hold repair beyond the clock uncertainty
export HOLD_SLACK_MARGIN = 0.2

# Fill with plain fillers only, because the decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Sign-off figures for the report check
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
