# Synthesis and layout through the OpenROAD flow scripts, outside CI.

FLOW_HOME ?= /opt/orfs/flow
SCN_ROOT := $(abspath ..)
WORK := $(SCN_ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
export TMPDIR := /tmp

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SCN_ROOT)/syn/config.mk SCN_ROOT=$(SCN_ROOT) \
	NUM_CORES=$(NUM_CORES) WORK_HOME=$(WORK)/$(1) FLOW_VARIANT=$(1)

.PHONY: synth pnr

# Whole cache build at full size, timed at the slow corner before placement. Units stay separate
# blocks so that ABC maps one at a time; the flattened tile, about 475,000 gates in one network, had
# not finished mapping after half an hour.
FULL = $(call FLOW,full) DESIGN_NAME=scn_cache_top SCN_BUILD=cache SCN_SETS=512 SYNTH_HIERARCHICAL=1
FULL_REPORTS = $(WORK)/full/reports/asap7/scn_cache_top/full
FULL_LOGS = $(WORK)/full/logs/asap7/scn_cache_top/full

synth:
	$(FULL) synth
	$(FULL) run RUN_SCRIPT=$(SCN_ROOT)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing
	python3 $(SCN_ROOT)/syn/synth_summary.py $(FULL_REPORTS)/synth_stat.txt $(FULL_LOGS)/1_3_synth_timing.log

# Unit by unit at 128 KiB behind the flat-port tops in wrappers/, every net routed, both corners
PNR_UNITS ?= scn_art_pnr scn_csr_pnr scn_bank_pnr
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(call FLOW,$$unit) DESIGN_NAME=$$unit SCN_BUILD=cache SCN_SETS=128 || exit 1; \
	done
