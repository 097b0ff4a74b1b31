# OpenROAD flow configuration shared by every unit, DESIGN_NAME selects the unit
export PLATFORM = asap7
export DESIGN_NAME ?= bv_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export FLOW_VARIANT ?= base

BV_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Sources
# The top level reads its build file list. A unit reads its own folder and the
# shared wrappers, so it builds before the top-level list names it.
ifeq ($(DESIGN_NAME),bv_top)
BV_FILELIST ?= $(BV_ROOT)/rtl/bv_top_default.f
export VERILOG_FILES = $(addprefix $(BV_ROOT)/,$(shell grep -E '^[^-+/#].*\.v$$' $(BV_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(BV_ROOT)/,$(shell sed -n 's/^+incdir+//p' $(BV_FILELIST)))
else
# A bv_perm submodule (for example bv_perm_red) is timed alone from rtl/perm
BV_UNIT_DIR = $(BV_ROOT)/rtl/$(firstword $(subst _, ,$(patsubst bv_%,%,$(DESIGN_NAME))))
export VERILOG_FILES = $(sort $(wildcard $(BV_UNIT_DIR)/*.v $(BV_ROOT)/rtl/lib/*.v))
export VERILOG_INCLUDE_DIRS = $(BV_ROOT)/rtl/include $(BV_UNIT_DIR)
endif
# The register file and the sequencer are built with the ports of the default build
# (NUM_RD, NUM_WR, NUM_RDB, NUM_WRB and NUM_CMP of bv_top), because their arbitration
# and scoreboard grow with them and make synth links these netlists into bv_top
ifeq ($(DESIGN_NAME),bv_vrf)
export VERILOG_TOP_PARAMS ?= NRD 19 NWR 7
endif
ifeq ($(DESIGN_NAME),bv_seq)
export VERILOG_TOP_PARAMS ?= NRDB 8 NWRB 7 NCMP 8 NRDP 19 NWRP 7
endif
export SDC_FILE = $(BV_ROOT)/syn/bv.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL ?= 1

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros
# Under SYNTHESIS the load reorder buffer maps to fakeregfile_128x64, because the
# flow refuses memories over 4,096 bits. Every unit reads the macro views so that
# the shared wrappers elaborate everywhere, and units without one stay macro free.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP ?= 1
# Hold is repaired to 5 ps above zero at both corners, because a repair to zero left
# bv_disp 1.3 ps short at the fast corner after routing
export HOLD_SLACK_MARGIN ?= 5

# Reports for make synth and scripts/pnr_check.sh
export POST_SYNTH_TCL = $(BV_ROOT)/syn/synth_timing.tcl
export POST_GLOBAL_ROUTE_TCL = $(BV_ROOT)/syn/corner_report.tcl
export POST_FINAL_REPORT_TCL = $(BV_ROOT)/syn/corner_report.tcl
