# Gate-level checks of both builds at 128 KiB, outside CI: the flow's synthesis, then Icarus.

FLOW_HOME ?= /opt/orfs/flow
SCN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
WORK := $(SCN_ROOT)/build/gates
NUM_CORES ?= 2
GATE_BUILDS ?= cache spm
export FLOW_HOME
export TMPDIR := /tmp

TOP_cache := scn_cache_top
TOP_spm := scn_spm_top

.PHONY: gates $(addprefix gates-,$(GATE_BUILDS))

# Netlists first, one synthesis at a time, then the simulations
gates: $(foreach build,$(GATE_BUILDS),$(WORK)/$(build)/netlist.v) $(addprefix gates-,$(GATE_BUILDS))

# SYNTHESIS
# Same configuration and hierarchy as make synth, stopped at the Yosys netlist
REPORTS = $(WORK)/$(1)/reports/asap7/$(TOP_$(1))/gates
NETLIST = $(WORK)/$(1)/results/asap7/$(TOP_$(1))/gates/1_2_yosys.v

$(WORK)/%/netlist.v: $(wildcard $(SCN_ROOT)/rtl/*.f $(SCN_ROOT)/rtl/*/*.sv) $(SCN_ROOT)/syn/config.mk
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SCN_ROOT)/syn/config.mk SCN_ROOT=$(SCN_ROOT) \
	  NUM_CORES=$(NUM_CORES) WORK_HOME=$(WORK)/$* FLOW_VARIANT=gates DESIGN_NAME=$(TOP_$*) SCN_BUILD=$* \
	  SCN_SETS=128 SYNTH_HIERARCHICAL=1 $(call NETLIST,$*)
	ln -sf $(call NETLIST,$*) $@

# SIMULATION
# The reset check from X and one top-level test share one Icarus build of the netlist. A static pattern,
# because make searches no pattern rule for a phony target and would skip the simulation.
$(addprefix gates-,$(GATE_BUILDS)): gates-%: $(WORK)/%/netlist.v
	python3 $(SCN_ROOT)/dv/gates/run_gates.py --build $* --netlist $< --stat $(call REPORTS,$*)/synth_stat.txt \
	  --out $(WORK)/$*/sim
