# Synthesis and layout through the OpenROAD flow scripts, outside CI.

FLOW_HOME ?= /opt/orfs/flow
SCN_ROOT := $(abspath ..)
WORK := $(SCN_ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SCN_ROOT)/syn/config.mk SCN_ROOT=$(SCN_ROOT) \
	NUM_CORES=$(NUM_CORES) WORK_HOME=$(WORK)/$(1) FLOW_VARIANT=$(1)

.PHONY: synth pnr

# Whole design at full size: synthesis and timing before placement
synth:
	$(call FLOW,full) DESIGN_NAME=scn_cache_top SCN_SETS=512 synth
	$(call FLOW,full) DESIGN_NAME=scn_cache_top SCN_SETS=512 floorplan

# Unit by unit at 128 KiB, every net routed, both corners
PNR_UNITS ?= scn_art scn_bank_xbar scn_core_port scn_csr
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(call FLOW,$$unit) DESIGN_NAME=$$unit SCN_SETS=128 || exit 1; \
	done
