# Synthesis and layout through the OpenROAD flow scripts, outside CI.

FLOW_HOME ?= /opt/orfs/flow
SCN_ROOT := $(abspath ..)
WORK := $(SCN_ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
export TMPDIR := /tmp

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SCN_ROOT)/syn/config.mk SCN_ROOT=$(SCN_ROOT) \
	NUM_CORES=$(NUM_CORES) WORK_HOME=$(WORK)/$(1) FLOW_VARIANT=$(1)

.PHONY: synth pnr budgets

# Both builds at full size, timed at the slow corner before placement. Units stay separate blocks so
# that ABC maps one at a time; the flattened tile, about 475,000 gates in one network, had not finished
# mapping after half an hour. SYNTH_SETS smaller than 512 keeps the logic and shrinks the RAMs.
BUILDS ?= cache spm
TOP_cache := scn_cache_top
TOP_spm := scn_spm_top
SYNTH_SETS ?= 512
VARIANT := $(if $(filter 512,$(SYNTH_SETS)),full,sets$(SYNTH_SETS))
FULL = $(call FLOW,$(VARIANT)) DESIGN_NAME=$(TOP_$(1)) SCN_BUILD=$(1) SCN_SETS=$(SYNTH_SETS) SYNTH_HIERARCHICAL=1
REPORTS = $(WORK)/$(VARIANT)/reports/asap7/$(TOP_$(1))/$(VARIANT)/synth_stat.txt
TIMING = $(WORK)/$(VARIANT)/logs/asap7/$(TOP_$(1))/$(VARIANT)/1_3_synth_timing.log

# The flow makes 1_2_yosys.v and 1_2_yosys.sdc by one rule that is not grouped, so a single make that
# needs both runs Yosys twice. The netlist is made by a make of its own first, which writes both.
NETLIST = $(WORK)/$(VARIANT)/results/asap7/$(TOP_$(1))/$(VARIANT)/1_2_yosys.v

define SYNTH_RUN
	$(call FULL,$(1)) $(call NETLIST,$(1))
	$(call FULL,$(1)) synth
	$(call FULL,$(1)) run RUN_SCRIPT=$(SCN_ROOT)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing
endef

.PHONY: synth-cache synth-spm

synth: $(addprefix synth-,$(BUILDS))
	$(foreach build,$(BUILDS),python3 $(SCN_ROOT)/syn/synth_summary.py $(TOP_$(build)) $(call REPORTS,$(build)) \
	  $(call TIMING,$(build)) &&) true

synth-cache:
	$(call SYNTH_RUN,cache)

synth-spm:
	$(call SYNTH_RUN,spm)

# LAYOUT
# Unit by unit at 128 KiB, each in a flow folder of its own named UNIT-BUILD. The top is the flat-port
# wrapper scn_UNIT_pnr in wrappers/ where the unit has interfaces or parameters that differ from the tile's,
# and scn_UNIT itself otherwise. Units that are the same in both builds run once, in the cache build.
# The crossbar, the network output, the network input, the event unit and the miss unit are past the
# 40,000-cell limit, so they are laid out as their submodules. Smallest first; a failed unit does not stop
# the others.
# PNR_STEP=synth stops every unit after synthesis, for its size.
PNR_UNITS ?= xbar_steer-spm xbar_steer-cache xbar_queue-cache xbar_queue_plain-cache xbar_arbiter-spm \
	xbar_arbiter-cache xbar_return-cache event_claims-cache mem_isolator-cache reconfig-cache \
	ni_in_err-cache ni_in_arbiter-cache ni_out_arbiter-spm ni_out_arbiter-cache ni_out_dma_burst-cache \
	ni_out_packetizer-cache ni_out_notifier-cache ni_out_core-cache ni_out_source-cache \
	ni_out_dma_write-cache ni_out_dma_direct-cache ni_out_table-spm ni_out_table-cache csr-spm csr-cache \
	counter_slots-cache queue_follow-cache ni_in_follow-cache ni_in_request-cache ni_in_reply-cache noc_if-cache \
	art-cache core_port-spm core_port-cache bank-spm bank-cache miss_maint-cache miss_axi-cache miss_ops-cache \
	miss_memory-cache miss_slice-cache miss_answers-cache
PNR_STEP ?= finish

# Parents whose own logic was moved into submodules, the tile body and the tops are synthesized down to the
# laid-out units, which are black boxes (blackbox.tcl), and must come out with no cells of their own. One
# run per build from its top takes the tile, the crossbar, the event unit and the miss unit along. These
# runs stop at the netlist, as the black boxes have no layout views.
PNR_WIRING ?= cache_top-cache spm_top-spm
WIRING_BLACKBOXES = scn_csr scn_reconfig scn_art scn_core_port scn_xbar_queue scn_xbar_bank_arbiter \
	scn_xbar_return scn_xbar_steer scn_tag_pipe scn_data_bank scn_counter_slots scn_queue_follow scn_event_claims \
	scn_noc_if scn_ni_in_request scn_ni_in_reply scn_ni_in_follow scn_ni_in_err scn_ni_in_arbiter \
	scn_ni_out_table scn_ni_out_source scn_ni_out_packetizer scn_ni_out_notifier scn_ni_out_core \
	scn_ni_out_dma_write scn_ni_out_dma_direct scn_ni_out_dma_burst scn_ni_out_arbiter scn_miss_slice scn_miss_ops scn_miss_memory scn_miss_answers scn_miss_maint \
	scn_miss_axi scn_mem_isolator

# The flow of one run, in a shell loop over unit
UNIT_FLOW = top=scn_$${unit%-*}; test -f wrappers/$${top}_pnr.sv && top=$${top}_pnr; \
	$(call FLOW,$$unit) DESIGN_NAME=$$top SCN_BUILD=$${unit\#\#*-} SCN_SETS=128

pnr:
	@failed=; for unit in $(PNR_UNITS); do \
	  $(UNIT_FLOW) $(PNR_STEP) || failed="$$failed $$unit"; \
	done; \
	for unit in $(PNR_WIRING); do \
	  top=scn_$${unit%-*}; \
	  $(call FLOW,$$unit) DESIGN_NAME=$$top SCN_BUILD=$${unit##*-} SCN_SETS=128 \
	    SYNTH_CANONICALIZE_TCL=$(SCN_ROOT)/syn/blackbox.tcl SCN_BLACKBOXES="$(WIRING_BLACKBOXES)" \
	    $(WORK)/$$unit/results/asap7/$$top/$$unit/1_2_yosys.v || failed="$$failed $$unit"; \
	done; \
	python3 $(SCN_ROOT)/syn/pnr_summary.py --work $(WORK) --root $(SCN_ROOT) --wiring $(PNR_WIRING) \
	  --units $(PNR_UNITS) || failed="$$failed summary"; \
	test -z "$$failed" || { echo "make pnr failed:$$failed"; exit 1; }

# PORT BUDGETS
# Synthesizes every run, lists its port paths (port_paths.tcl), solves the shares and rewrites the table
# in constraint.sdc (budgets.py), then screens each run under the new table before placement.
BUDGET_RUN = $(UNIT_FLOW) run RUN_SCRIPT=$(SCN_ROOT)/syn/port_paths.tcl

budgets:
	for unit in $(PNR_UNITS); do \
	  ($(UNIT_FLOW) synth) && ($(BUDGET_RUN) RUN_LOG_NAME_STEM=port_paths) || exit 1; \
	done
	python3 $(SCN_ROOT)/syn/budgets.py --work $(WORK) --root $(SCN_ROOT) --units $(PNR_UNITS) \
	  --blackboxes $(WIRING_BLACKBOXES)
	for unit in $(PNR_UNITS); do \
	  ($(BUDGET_RUN) RUN_LOG_NAME_STEM=screen SCN_SCREEN=1) || exit 1; \
	done
	python3 $(SCN_ROOT)/syn/budgets.py --work $(WORK) --root $(SCN_ROOT) --units $(PNR_UNITS) --screen
