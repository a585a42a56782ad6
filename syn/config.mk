# OpenROAD flow configuration for sd_bdm on IHP SG13G2.
SD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# SD_TOP selects a unit for a unit-by-unit run. SD_NICK names the run when
# SD_PARAMS or SD_DEFINES size it. SD_BLACKBOXES keeps modules as black boxes,
# so that the glue of sd_bdm can be synthesized around the units.
# SD_LEAVE_OUT removes the instances of modules that have runs of their own
# and makes their connections pins of this run (syn/leave_out.tcl).
SD_TOP ?= sd_bdm
SD_NICK ?= $(SD_TOP)
SD_PARAMS ?=
SD_BLACKBOXES ?=
SD_DEFINES ?=
SD_LEAVE_OUT ?=
export DESIGN_NAME = $(SD_TOP)
export DESIGN_NICKNAME = $(SD_NICK)
export PLATFORM = ihp-sg13g2
export VERILOG_TOP_PARAMS = $(SD_PARAMS)
export SYNTH_BLACKBOXES = $(strip $(SD_BLACKBOXES) $(SD_LEAVE_OUT))
export VERILOG_DEFINES = $(SD_DEFINES)
export SD_ROOT
export SD_LEAVE_OUT
ifneq ($(strip $(SD_LEAVE_OUT)),)
  export SYNTH_CANONICALIZE_TCL = $(SD_ROOT)/syn/leave_out.tcl
endif

# SOURCES
SD_FILES := $(shell $(SD_ROOT)/syn/flist.sh rtl/sd_bdm.f || echo FLIST_FAILED)
ifneq ($(filter FLIST_FAILED,$(SD_FILES)),)
  $(error syn/config.mk: rtl/sd_bdm.f could not be expanded)
endif
export VERILOG_FILES = $(SD_FILES)
export SDC_FILE = $(SD_ROOT)/syn/constraint.sdc

# SYNTHESIS
# Hierarchy is kept so that cells and area can be reported per unit. FSM
# extraction is left to the first, hierarchical pass, because a second run
# of it in Yosys 0.69 leaves flops with unconnected outputs (sd_est_post)
# and then crashes in opt_clean.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -nofsm
export SYNTH_HIERARCHICAL = 1

# The correlator history in sd_det (8 x 4096 bits per lane) is read in
# parallel, so it is built from flops by design and is over the flow's
# default limit of 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 32768

# SRAM MACROS
# Every macro that the RAM wrappers can map to.
SD_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SD_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_2P_64x32_c2 \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach m,$(SD_MACROS),$(SD_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SD_MACROS),$(SD_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SD_MACROS),$(SD_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SD_MACROS),$(SD_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SD_MACROS),$(SD_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# CORNERS
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Wire RC of the estimates fitted to OpenRCX, because the platform's is about
# five times the extracted resistance and left output ports under the hold
# margin after extraction (doc/units/syn.rst, Parasitic estimates).
export LAYER_PARASITICS_FILE = $(SD_ROOT)/syn/layer_rc.tcl

# LAYOUT
# The core ring sits in a 20 um margin inside the die.
export CORE_UTILIZATION ?= 40
export CORE_MARGIN = 20

export PLACE_DENSITY ?= 0.60
export PDN_TCL = $(SD_ROOT)/syn/pdn.tcl
export MACRO_PLACE_HALO = 20 20
# The 22 SRAM macros of sd_dma_rest are 703 um wide and leave no routing
# layer across them that global routing can use, and the macro placer
# stacks them in rows through the core. That run stacks them in two columns
# at the core edges instead, keeps its ports off the die edges beside the
# columns, and sizes its core for 30 % utilization, because the cells that
# the macro pins draw into the channels between the macros fill them close
# to their routing capacity at 40 %.
SD_MACRO_COLUMNS = sd_dma_rest
ifneq ($(filter $(SD_NICK),$(SD_MACRO_COLUMNS)),)
  export CORE_UTILIZATION = 30
  export MACRO_PLACEMENT_TCL = $(SD_ROOT)/syn/macro_columns.tcl
  export PRE_IO_PLACEMENT_TCL = $(SD_ROOT)/syn/macro_columns_io.tcl
endif
export TNS_END_PERCENT = 100
export PRE_CTS_TCL = $(SD_ROOT)/syn/repair_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SD_ROOT)/syn/repair_hold.tcl
