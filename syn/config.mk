# OpenROAD flow configuration of the whole subsystem (make synth) or of one
# unit named by UNIT (make pnr).
UNIT ?= gs_subsystem

export PLATFORM           = asap7
export DESIGN_NAME        = $(UNIT)
export DESIGN_NICKNAME    = $(UNIT)
export FLOW_VARIANT       = base

export VERILOG_FILES      = $(shell sed -e '/^-f /d' -e '/_checker\.sv$$/d' $(REPO)/rtl/gs_common.f | sed 's#^#$(REPO)/#') \
                            $(shell cat $(REPO)/rtl/core/*.f $(REPO)/rtl/lsu/lsu.f $(REPO)/rtl/ckpt/checkpoint.f \
                                        $(REPO)/rtl/timebase/timebase.f $(REPO)/rtl/scrub/scrub.f $(REPO)/rtl/safety/safety.f | \
                                    grep -v '_checker\.sv$$' | sed 's#^#$(REPO)/#') \
                            $(REPO)/rtl/core/gs_pipe_ctrl.sv $(REPO)/rtl/core/gs_core.sv $(REPO)/rtl/top/gs_subsystem.sv
export SDC_FILE           = $(REPO)/syn/constraints.sdc

# Unit tops keep their interface ports, which become flat ports of the netlist
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# FLOORPLAN
# The TCM wrapper is eight 20 x 167 um macros with little logic, so it gets a
# fixed die and a fixed macro placement. The macros stand in two rows of four
# around a 30 um logic channel, which holds the read mux and the bank select
# and keeps the address and clock fan-out short, and the ports are kept to
# the ends of that channel. Two macros whose pins face each other keep 12 um
# apart, because with 4 um channels the detailed router still had 195
# violations partway through its second pass. Every other unit is sized from
# its cell area.
ifeq ($(UNIT),gs_tcm)
export DIE_AREA            = 0 0 140 378
export CORE_AREA           = 5 5 135 373
export MACRO_PLACE_HALO    = 6 2
export MACRO_PLACEMENT_TCL = $(REPO)/syn/gs_tcm_macros.tcl
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:* -exclude left:0-176 -exclude left:202-378 \
                             -exclude right:0-176 -exclude right:202-378
export PLACE_DENSITY       = 0.40
else
export CORE_UTILIZATION   = 45
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY      = 0.60
endif

# Per-corner slack and unrouted nets for the figures table
export POST_FINAL_REPORT_TCL = $(REPO)/syn/pnr_corners.tcl
