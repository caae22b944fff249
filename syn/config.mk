# OpenROAD flow settings for esk_aia_top on ASAP7, read by the flow as DESIGN_CONFIG. syn/synth.sh
# sets ESK_CFG (the esk_pkg configuration constant) and ESK_CONFIG (its short name); ESK_TOP and
# ESK_EXTRA_FILES let a unit be synthesized alone through a wrapper. syn/pnr.sh lays out a unit
# from its module in the block's netlist: ESK_TOP names the module and ESK_NETLIST holds it.
# Outputs go to WORK_HOME.

ESK_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ESK_CFG         ?= esk_pkg::EskCfgTensorArray
ESK_CONFIG      ?= tensor
ESK_TOP         ?= esk_aia_top
ESK_EXTRA_FILES ?=

export PLATFORM        = asap7
export DESIGN_NAME     = $(ESK_TOP)
export DESIGN_NICKNAME = $(ESK_TOP)_$(ESK_CONFIG)

# The whole-design file list, expanded: the sources of every nested list in rtl/esk_aia.f, in
# order, with the include directories of its +incdir+ lines.
ESK_FLISTS := $(addprefix $(ESK_ROOT)/,$(shell sed -n 's/^-f[[:space:]]*//p' \
    $(ESK_ROOT)/rtl/esk_aia.f))
export VERILOG_FILES = $(addprefix $(ESK_ROOT)/,$(shell grep -hEv \
    '^[[:space:]]*($$|//|[-+])' $(ESK_FLISTS))) $(ESK_EXTRA_FILES)
export VERILOG_INCLUDE_DIRS = $(addprefix $(ESK_ROOT)/,$(shell sed -n \
    's/^+incdir+//p' $(ESK_FLISTS)))
# The configuration, and the RAM wrapper's macro mapping (the flow refuses larger memories).
export VERILOG_DEFINES = -D ESK_DEFAULT_CFG=$(ESK_CFG) -D ESK_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang

# The units of the top level stay separate modules in the netlist (everything inside a unit is
# flattened), so that the timing and area reports attribute every cell to its unit. The list is
# read from the top level's instances: "<module>$<top>.<instance>" is the name the front end
# gives a unit's module. Optimization does not cross a unit boundary, which costs little: the
# units register their outputs.
ifeq ($(ESK_TOP),esk_aia_top)
ESK_UNITS := $(shell awk '/^  esk_[a-z0-9_]+ #/ { m = $$1 } \
    /^  esk_[a-z0-9_]+ i_[a-z0-9_]+ / { print $$1 ":" $$2 } \
    /^  [^ a-z.] i_[a-z0-9_]+ / { print m ":" $$2 }' $(ESK_ROOT)/rtl/top/esk_aia_top.sv)
export SYNTH_KEEP_MODULES = $(foreach u,$(ESK_UNITS),$(word 1,$(subst :, ,$(u)))$$esk_aia_top.$(word 2,$(subst :, ,$(u))))
endif

export SDC_FILE ?= $(ESK_ROOT)/syn/esk_aia.sdc
# ABC maps for the fabric period, the shortest of the three clocks (picoseconds).
export ABC_CLOCK_PERIOD_IN_PS = 2000

# Corners: timing at the slow (WC: SS, 0.63 V, 100 C) and the fast (BC: FF, 0.77 V, 25 C)
# corner of the standard cells, each with the RAM macros' libraries added; OpenSTA times every
# path at both, so hold is checked at the fast corner too (syn/pnr_report.tcl reads the slack
# per corner). CORNER = WC is the corner of synthesis and of the single-corner steps.
# What the platform's fakeram models lack:
# their Liberty files (lib/NLDM/fakeram*.lib) have one typical operating point only (process
# 1, 0.70 V, 25 C), with no slow or fast variant, and their delay and constraint tables hold one
# value whatever the input slew and output load. The same macro timing is therefore used at
# both corners: a macro's clock-to-output and setup figures are not those of the slow corner,
# nor its hold figures those of the fast one. The bring-up configuration has no macro.
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The one-port macros that rtl/common/esk_ram_sp.sv instantiates with ESK_ASAP7_MACROS.
ESK_MACROS              = fakeram_256x64 fakeram7_128x64 fakeram7_256x32
export ADDITIONAL_LEFS  = $(foreach m,$(ESK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(ESK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
# The platform's adder map does not run here; Yosys maps adders itself.
export ADDER_MAP_FILE   =

# The machine is shared: at most three cores for synthesis; syn/pnr.sh sets its own count.
export NUM_CORES ?= 3

# make pnr: a unit laid out alone, from its module in the block's netlist (no synthesis step).
# 35% core utilization and a placement density of 0.50 leave the router room: the bring-up
# block placed and global-routed with them without overflow. The hold repair after clock-tree
# synthesis and after global route aims 10 ps above zero slack: the extracted parasitics of the
# detailed route, which no later step repairs, cost the repaired port paths up to about 2 ps.
# syn/pnr_report.tcl writes the routed-net count and the worst slack per corner and clock
# after the final report.
ifneq ($(ESK_NETLIST),)
export SYNTH_NETLIST_FILES  = $(ESK_NETLIST)
export CORE_UTILIZATION     = 35
export PLACE_DENSITY        = 0.50
export HOLD_SLACK_MARGIN    = 10
export POST_FINAL_REPORT_TCL = $(ESK_ROOT)/syn/pnr_report.tcl
endif
