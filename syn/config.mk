# Rakvere-SMT OpenROAD flow configuration

RKS_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Build, top and source tree (synth.sh points RKS_ROOT at a copy of the sources)
export RKS_BUILD ?= full
export RKS_TOP   ?= rks_top
export RKS_ROOT  ?= $(abspath $(RKS_SYN_DIR)/..)

# Part of a unit run, named by blackbox.tcl (empty for the unit itself)
export RKS_PART ?=

RKS_FILELIST := $(shell cat $(RKS_ROOT)/rtl/rks_$(RKS_BUILD).f)

export DESIGN_NAME     = $(RKS_TOP)
export DESIGN_NICKNAME = $(RKS_BUILD)_$(or $(RKS_PART),$(RKS_TOP))
export PLATFORM        = asap7

export VERILOG_FILES        = $(addprefix $(RKS_ROOT)/,$(filter %.sv,$(RKS_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(RKS_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(RKS_FILELIST))))
export VERILOG_DEFINES      = $(patsubst +define+%,-D %,$(filter +define+%,$(RKS_FILELIST)))
export SDC_FILE             = $(RKS_SYN_DIR)/rks.sdc

# Front end and mapping. -noabc drops only the generic ABC pass inside Yosys's
# synth, so that adders keep their parallel-prefix carry tree. The flow's own
# ABC pass still maps every module against the clock period. Full adders are
# left to ABC instead of the weak ASAP7 full-adder cell.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Synthesize one unit flat, or the top with every unit as a black box, so that
# no single run holds the whole design. make synth links the netlists for timing.
RKS_UNITS = prf rob iq exu rename disp replay ckpt free regs alloc

export SYNTH_HIERARCHICAL = 0
ifeq ($(RKS_TOP),rks_top)
export SYNTH_BLACKBOXES = $(addprefix rks_,$(RKS_UNITS))
endif

# Split these storage, queue and bit-slice modules off their unit run into a
# flat run of their own, one run for each parameter set, so that the parts are
# mapped side by side and each is laid out once however many instances use it.
# synth.sh times the unit with its parts linked.
export RKS_PARTS = rks_prf_regfile_slice rks_prf_opnd_slice rks_prf_ready \
  rks_iq_queue rks_rob_entries rks_rob_cmap \
  rks_rename_map rks_rename_buffer rks_ckpt_vec
export SYNTH_CANONICALIZE_TCL = $(RKS_SYN_DIR)/blackbox.tcl

# Yosys infers memories from the ROB payload and from small arrays in
# rks_rename, and memory_map turns them into flops because no RAM macro is
# listed. Raise the guard above the full ROB payload so that they pass.
export SYNTH_MEMORY_MAX_BITS = 32768

# Corners: map at the slow corner, check hold at the fast one
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout (make pnr): every unit of the layout build alone. A unit above
# RKS_PNR_MAX_CELLS is laid out with the flow's BLOCKS option: its parts are
# placed and routed alone and hardened into macros, and the unit is then laid
# out around them. pnr.sh refuses any run above that size, which needs about
# 15 GB and more than three hours on two cores.
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT   = 100
export RKS_PNR_MAX_CELLS ?= 50000

# Port budgets of a layout run, written by make pnr (empty in make synth)
export RKS_BUDGET_SDC ?=

# The floorplan step first writes the slack of the synthesized netlist under
# the port budgets, and the final report the slack of each corner and the
# unrouted nets. Repair after global route and the last-gasp repair are
# skipped to bound the run time, so setup and hold are repaired after
# placement and clock tree synthesis only. Hold is repaired there with 10 ps
# to spare, because the routed wires took up to 7 ps from the hold slack
# estimated after clock tree synthesis (rks_regs reset removal).
ifeq ($(RKS_BUILD),layout)
export PRE_FLOORPLAN_TCL       = $(RKS_SYN_DIR)/pnr_synth.tcl
export POST_FINAL_REPORT_TCL   = $(RKS_SYN_DIR)/pnr_corners.tcl
export SKIP_INCREMENTAL_REPAIR = 1
export SKIP_LAST_GASP          = 1
export HOLD_SLACK_MARGIN       = 10
endif


# A part hardened for its unit (RKS_MACRO=1, set by pnr.sh) keeps M6 and M7
# free for the unit, which straps the part's M5 power grid from M6
ifeq ($(RKS_MACRO),1)
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# A part has M2 to M5 only and up to about 2,200 pins. At the unit's 45%
# utilization, global route of a rename map left 3 overflowing edges of
# 328,000 at the platform's 25% capacity adjustment, and a rename buffer had
# more pins than places on its edge. A part therefore gets 40% and 20%.
ifeq ($(RKS_MACRO),1)
export CORE_UTILIZATION         = 40
export ROUTING_LAYER_ADJUSTMENT = 0.20
export FASTROUTE_TCL            = $(RKS_SYN_DIR)/pnr_fastroute.tcl
endif

# A unit laid out around its hardened parts (BLOCKS, set by pnr.sh), with room
# outside the core for the platform's M5 and M6 rings. The flow lists one
# model a block for every corner, <block>_typ.lib, which pnr.sh links to the
# model of CORNER. Each corner gets the model that the abstract step wrote
# for it instead.
ifneq ($(BLOCKS),)
export MACRO_PLACE_HALO = 2 2
export CORE_MARGIN      = 2
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(filter-out %_typ.lib,$(ADDITIONAL_LIBS)) \
  $(patsubst %_typ.lib,%_WC.lib,$(BLOCK_TYP_LIBS))
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(filter-out %_typ.lib,$(ADDITIONAL_LIBS)) \
  $(patsubst %_typ.lib,%_BC.lib,$(BLOCK_TYP_LIBS))
endif
