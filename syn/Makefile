# Implementation on ASAP7 with the OpenROAD flow
ROOT := $(abspath ..)
NUM_CORES ?= 4
PNR_UNITS ?= bv_vrf bv_seq bv_fma bv_disp bv_lsu
WORK ?= $(ROOT)/build/orfs
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES)

# Last flow step per unit
# The register file is too large to detail-route in about an hour, so it stops
# after global routing and its check fails.
PNR_STAGE ?= finish
PNR_STAGE_bv_vrf ?= grt
stage = $(or $(PNR_STAGE_$(1)),$(PNR_STAGE))

.PHONY: synth pnr $(addprefix pnr-,$(PNR_UNITS))

# Whole default build, timed at the slow corner before placement
synth:
	$(FLOW) DESIGN_NAME=bv_top clean_synth
	$(FLOW) DESIGN_NAME=bv_top synth
	cat $(WORK)/reports/asap7/bv_top/base/1_bv_synth_timing.rpt

# One unit, timed at the slow corner before placement (make synth-bv_perm), on the
# synthesized netlist as the whole build is. A floorplan with the synthesis buffers
# removed leaves wide multiplexer selects unbuffered, which puts nanoseconds of slew
# on every queue read, so that netlist is not timed.
synth-%:
	$(FLOW) DESIGN_NAME=$* clean_synth
	$(FLOW) DESIGN_NAME=$* synth
	cat $(WORK)/reports/asap7/$*/base/1_bv_synth_timing.rpt

# A submodule of bv_perm alone (make synth-bv_perm_red), timed at the slow corner
# right after synthesis with the unit's port budget, then per register group
synth-bv_perm_%:
	$(FLOW) DESIGN_NAME=bv_perm_$* clean_synth
	$(FLOW) DESIGN_NAME=bv_perm_$* synth
	cat $(WORK)/reports/asap7/bv_perm_$*/base/1_bv_synth_timing.rpt
	LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM DESIGN=bv_perm_$* \
	  RESULTS=$(WORK)/results/asap7/bv_perm_$*/base sta -no_splash -exit $(ROOT)/syn/perm_groups.tcl

# Units one by one, then one table for all of them
pnr:
	@status=0; \
	$(foreach unit,$(PNR_UNITS),$(FLOW) DESIGN_NAME=$(unit) $(call stage,$(unit)) || status=1;) \
	bash $(ROOT)/scripts/pnr_check.sh $(WORK) $(PNR_UNITS) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(FLOW) DESIGN_NAME=$* $(call stage,$*)
	bash $(ROOT)/scripts/pnr_check.sh $(WORK) $*
