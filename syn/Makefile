# Implementation on ASAP7 with the OpenROAD flow.
#   make synth            synthesizes and times the whole default build
#   make pnr              takes each unit of PNR_UNITS through placement and routing
ROOT := $(abspath ..)
NUM_CORES ?= $(shell nproc)
PNR_UNITS ?= bv_vrf bv_seq bv_disp bv_fma bv_lsu
WORK := $(ROOT)/build/orfs
FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES)

.PHONY: synth pnr $(addprefix pnr-,$(PNR_UNITS))

synth:
	$(FLOW) DESIGN_NAME=bv_top synth
	$(FLOW) DESIGN_NAME=bv_top floorplan
	@grep -h -A3 -E "^(tns|wns)" $(WORK)/reports/asap7/bv_top/base/2_floorplan_final.rpt 2>/dev/null || \
	  (echo "synth: no timing report" && exit 1)

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(FLOW) DESIGN_NAME=$* finish
	bash $(ROOT)/scripts/pnr_check.sh $(WORK) $*
