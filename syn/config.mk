# One flow configuration for every block: DESIGN_NAME, SCN_BUILD and SCN_SETS come from syn/Makefile.
export PLATFORM = asap7
export DESIGN_NAME ?= scn_cache_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SCN_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export SCN_BUILD ?= cache
export SCN_SETS ?= 128

# SOURCES
# The macro models in rtl/ram/model are for simulation only; the macros come from the platform.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(shell sed -e 's://.*::' -e '/^\s*$$/d' -e 's:^:$(SCN_ROOT)/rtl/:' $(SCN_ROOT)/rtl/$(SCN_BUILD).f) \
                       $(wildcard $(SCN_ROOT)/syn/wrappers/*.sv)
export VERILOG_DEFINES = -D SCN_SETS=$(SCN_SETS) -D SCN_PNR_SPM=$(if $(filter spm,$(SCN_BUILD)),1,0)
export SDC_FILE = $(SCN_ROOT)/syn/constraint.sdc
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# These units have more ports than a die at the usual utilization has pin slots on its edge.
UTILIZATION_scn_xbar_arbiter_pnr = 5
UTILIZATION_scn_ni_in_follow = 5
UTILIZATION_scn_miss_axi_pnr = 5
UTILIZATION_scn_miss_maint = 5
UTILIZATION_scn_miss_slice_pnr = 15
# Set from the port count against the bank arbiter's die at 5%.
UTILIZATION_scn_event_claims_pnr = 3
UTILIZATION_scn_miss_ops_pnr = 8
UTILIZATION_scn_mem_isolator = 15
# The miss unit's memory and answer units have 11,128 and 8,701 ports. With pins on M4 and M5 alone
# their dies came to 303 and 249 um a side. The detailed router's memory grows with the die's area, and runs
# on 157 um dies already peaked at 12 GB, so those dies were not routed. Pins also go on M6 and M7 for these
# two, which gives the answers a die of 153 um at the same two-track spacing. The memory side's die would
# still be 192 um, so its pins go on every track, for a die of 97 um. No signal pin was placed within 96 nm
# of a power stripe on M6.
UTILIZATION_scn_miss_answers_pnr = 8
# At 20% with a pin on every track the memory side's detailed router kept two shorts, one on M4 and one on
# M6, from its 26th pass to its 58th, where it was stopped. The die is set to 15%, about 15% more edge.
UTILIZATION_scn_miss_memory_pnr = 15
# With pins on M4 and M5 alone the network output's notifier and shared ports had dies of 83 and 128 um,
# and their paths between ports on opposite edges missed setup. With pins on M4 to M7 two tracks apart, the
# notifier's 1,118 ports take 38% of the 2,960 slots of a 42 um die at 20%, and the shared ports' 3,883 take
# 77% of the 5,040 slots of a 71 um die at 10%. The network input's arbiter (2,418 ports) and the miss
# unit's bank ops (4,539 ports) take pins on M4 to M7 as well, at 15% and 8%, for dies of about half the
# side they had with pins on M4 and M5 at 5% and 3%.
UTILIZATION_scn_ni_out_notifier = 20
UTILIZATION_scn_ni_out_arbiter_pnr = 10
UTILIZATION_scn_ni_in_arbiter = 15
ifneq ($(filter $(DESIGN_NAME),scn_miss_answers_pnr scn_miss_memory_pnr scn_xbar_return_pnr scn_ni_out_notifier \
  scn_ni_out_arbiter_pnr scn_ni_in_arbiter scn_miss_ops_pnr),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
ifneq ($(filter $(DESIGN_NAME),scn_miss_memory_pnr scn_xbar_return_pnr),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The return arbiter has 2,468 ports for about 2,500 cells. Its path from a bank row through the round-robin
# pick and the row mux of every bit has 531 ps, 466 of them before placement, and its select nets reach all
# 272 bits of the row, so the die's size decides the rest. At 10% and 12% (dies of 56 and 51 um) the path
# missed by 48 and 54 ps. At 30% the die is 33 um, and its edge takes the pins only on every track of M4 to
# M7 (4,560 slots). The pin hook (return_pins.tcl) puts each bit's pins side by side and the arbiter's in
# the middle of one edge. Its ports stay unbuffered, because a buffer at each end of the path would take
# 50 ps of it.
UTILIZATION_scn_xbar_return_pnr = 30
ifeq ($(DESIGN_NAME),scn_xbar_return_pnr)
export DONT_BUFFER_PORTS = 1
export PRE_IO_PLACEMENT_TCL = $(SCN_ROOT)/syn/return_pins.tcl
endif
# The shared ports' flit path runs through the grant decode, a buffer tree for the select of about 260
# multiplexer bits and the multiplexer. On the 71 um die it missed setup by 41 ps with port buffers, which
# took 48 ps of it, so these ports are unbuffered. Unbuffered, it still missed by 5 ps, because the global
# route's parasitics took about 30 ps off the slack reached after clock tree synthesis, so setup is repaired
# to a margin of 30 ps.
ifeq ($(DESIGN_NAME),scn_ni_out_arbiter_pnr)
export DONT_BUFFER_PORTS = 1
export SETUP_SLACK_MARGIN = 30
endif

# The reconfiguration unit's register path from csr_config_read_index_i to art_config_read_index_o is one gate
# between port buffers. After routing it missed setup by 0.7 ps, where the slack reached before routing had
# been met, so setup is repaired to a margin of 20 ps.
ifeq ($(DESIGN_NAME),scn_reconfig_pnr)
export SETUP_SLACK_MARGIN = 20
endif

export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(DESIGN_NAME)),35)
export PLACE_DENSITY ?= 0.55

# TIMING REPAIR
# Hold is repaired to 10 ps above zero, because the extracted parasitics after routing took the crossbar
# queue 1.2 ps below zero at the fast corner where the estimate before routing had been met.
export HOLD_SLACK_MARGIN ?= 10

# A unit laid out alone sees its input ports 20 ps after the clock at its own flops, against a hold
# uncertainty of 50 ps, so every input bit that reaches a flop needs hold buffers. Units with wide data
# ports need more than the resizer's default limit of a fifth of the instances (the crossbar queue about
# 1,600 for 5,375 cells, the NI-out source buffer over 2,878 for 12,572), so the repair after clock tree
# synthesis runs from a hook with a higher limit, for every unit.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SCN_ROOT)/syn/cts_repair.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(SCN_ROOT)/syn/pnr_report.tcl
