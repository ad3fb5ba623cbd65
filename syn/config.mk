# OpenROAD flow configuration for the whole subsystem (synthesis and timing).
export PLATFORM           = asap7
export DESIGN_NAME        = gs_subsystem
export DESIGN_NICKNAME    = gs_subsystem

export VERILOG_FILES      = $(shell sed -e '/^-f /d' -e '/_checker\.sv$$/d' $(REPO)/rtl/gs_common.f | sed 's#^#$(REPO)/#') \
                            $(shell cat $(REPO)/rtl/core/*.f $(REPO)/rtl/lsu/lsu.f $(REPO)/rtl/ckpt/checkpoint.f \
                                        $(REPO)/rtl/timebase/timebase.f $(REPO)/rtl/scrub/scrub.f $(REPO)/rtl/safety/safety.f | \
                                    grep -v '_checker\.sv$$' | sed 's#^#$(REPO)/#') \
                            $(REPO)/rtl/core/gs_pipe_ctrl.sv $(REPO)/rtl/core/gs_core.sv $(REPO)/rtl/top/gs_subsystem.sv
export SDC_FILE           = $(REPO)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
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
