# OpenROAD flow configuration for qd_top on ASAP7

# Layout runs unit by unit
# make synth takes qd_top whole (252,276 cells), more than five times the
# 40,000 cells that one layout may hold. make pnr therefore sets DESIGN_NAME to
# one layout unit at a time with this file and constraint.sdc unchanged.
# qd_dpwm (52,935) is over the limit itself and is laid out by its submodules,
# as the synthesis document lists.

export PLATFORM           = asap7
export DESIGN_NAME        = qd_top
export DESIGN_NICKNAME    = qd_top

QD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES       = $(addprefix $(QD_ROOT)/,$(shell grep -v '^+' $(QD_ROOT)/rtl/qd_top.f))
export VERILOG_INCLUDE_DIRS = $(QD_ROOT)/rtl/lib
export VERILOG_DEFINES     = -D QD_ASAP7 -D QD_NO_ASSERT
export SDC_FILE            = $(QD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

# The Vin ratio and slope tables of qd_comp are constant arrays of up to 4,608
# bits, which Yosys reads as ROMs and maps to logic. Every RAM goes through
# qd_ram_1p and its macro, so the limit only has to pass these tables.
export SYNTH_MEMORY_MAX_BITS = 8192
export ADDER_MAP_FILE      =

# Unit boundaries kept through synthesis, constants and unused ports
# still pushed across them
export SYNTH_CANONICALIZE_TCL = $(QD_ROOT)/syn/keep_units.tcl
export SYNTH_OPT_HIER      = 1

# Bank store macros
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# Slow and fast corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold to 10 ps rather than 0. Repair works on estimated parasitics,
# and the extracted ones after routing can take a few picoseconds off a path
# that it left at zero. A margin of 20 ps doubled the hold delay to be added
# in qd_fault and ran into the buffer limit of repair_timing, because the
# 50 ps clock uncertainty also applies to hold and leaves nearly every flop
# that holds its value through an enable select within 20 ps of its limit.
export HOLD_SLACK_MARGIN   = 10

# The hold repair of clock tree synthesis and of global routing aims 30 ps
# further on the paths into a macro (see macro_hold.tcl).
export PRE_CTS_TCL         = $(QD_ROOT)/syn/macro_hold.tcl
export POST_CTS_TCL        = $(QD_ROOT)/syn/macro_hold.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(QD_ROOT)/syn/macro_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(QD_ROOT)/syn/macro_hold.tcl

export CORE_UTILIZATION    = 40

# The matrix store macro of qd_regs is 166.6 um tall, more than the side of a
# square core at this utilization, so that unit gets a tall core of the same area.
ifeq ($(DESIGN_NAME),qd_regs)
export CORE_ASPECT_RATIO   = 2
endif
export PLACE_DENSITY       = 0.55
