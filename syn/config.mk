# OpenROAD flow configuration, shared by every unit. DESIGN_NAME selects the unit.
export PLATFORM = asap7
export DESIGN_NAME ?= bv_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export FLOW_VARIANT ?= base

BV_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export VERILOG_FILES = $(addprefix $(BV_ROOT)/,$(shell grep -E '\.v$$' $(BV_ROOT)/rtl/bv_top_default.f))
export VERILOG_INCLUDE_DIRS = $(BV_ROOT)/rtl/include
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(BV_ROOT)/syn/bv.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL ?= 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The load reorder buffer maps to four register-file macros
ifneq ($(filter bv_lsu bv_lsu_lrb bv_top,$(DESIGN_NAME)),)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP ?= 1
