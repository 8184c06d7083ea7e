# Synthesis and layout through the OpenROAD flow scripts, outside CI.

FLOW_HOME ?= /opt/orfs/flow
SCN_ROOT := $(abspath ..)
WORK := $(SCN_ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
export TMPDIR := /tmp

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SCN_ROOT)/syn/config.mk SCN_ROOT=$(SCN_ROOT) \
	NUM_CORES=$(NUM_CORES) WORK_HOME=$(WORK)/$(1) FLOW_VARIANT=$(1)

.PHONY: synth pnr

# Whole cache build at full size, timed at the slow corner before placement
synth:
	$(call FLOW,full) DESIGN_NAME=scn_cache_top SCN_BUILD=cache SCN_SETS=512 synth
	$(call FLOW,full) DESIGN_NAME=scn_cache_top SCN_BUILD=cache SCN_SETS=512 run \
	  RUN_SCRIPT=$(SCN_ROOT)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing

# Unit by unit at 128 KiB behind the flat-port tops in wrappers/, every net routed, both corners
PNR_UNITS ?= scn_art_pnr scn_csr_pnr scn_bank_pnr
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(call FLOW,$$unit) DESIGN_NAME=$$unit SCN_BUILD=cache SCN_SETS=128 || exit 1; \
	done
