# Unit layout with the OpenROAD flow (ASAP7)
BUILD     ?= build
JOBS      ?= $(shell nproc)

# Stable units first, so a layout of a unit under change starts from newer RTL
PNR_UNITS := gs_tcm gs_execute gs_decode gs_regfile gs_timebase gs_scrubber \
             gs_frontend gs_writeback gs_lsu gs_checkpoint gs_safety
PNR_DIR    = $(BUILD)/pnr/$(UNIT)
PNR_LIB   := $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
PNR_FLOW   = cd $(PNR_DIR) && TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) REPO=$(CURDIR) NUM_CORES=$(JOBS)

.PHONY: pnr pnr-check-unit pnr-synth pnr-all pnr-table pnr-ports pnr-sta

pnr-check-unit:
	@test -n "$(UNIT)" || { echo "name the unit: make pnr UNIT=<module>, one of $(PNR_UNITS)"; exit 1; }

# One unit through route and final reports, then its figures and replica count
pnr: pnr-check-unit
	mkdir -p $(PNR_DIR)
	git rev-parse --short HEAD > $(PNR_DIR)/commit.txt
	git status --porcelain --untracked-files=no -- rtl syn >> $(PNR_DIR)/commit.txt
	($(PNR_FLOW)) > $(PNR_DIR)/flow.log 2>&1
	set -o pipefail; python3 syn/tmr_count.py --top $(UNIT) \
	    $(PNR_DIR)/results/asap7/$(UNIT)/base/6_final.v $(PNR_LIB) | tee $(PNR_DIR)/tmr_count.log
	python3 syn/pnr_figures.py $(PNR_DIR)

# Synthesis of one unit only, to size it before a layout
pnr-synth: pnr-check-unit
	mkdir -p $(PNR_DIR)
	($(PNR_FLOW) synth) > $(PNR_DIR)/synth.log 2>&1
	grep -E 'cells$$|Chip area' $(PNR_DIR)/reports/asap7/$(UNIT)/base/synth_stat.txt

# The layouts run one after another, because one unit can take 18 GB
pnr-all:
	status=0; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr UNIT=$$unit || status=1; \
	done; exit $$status

pnr-table:
	python3 syn/pnr_figures.py $(wildcard $(addprefix $(BUILD)/pnr/,$(PNR_UNITS)))

# Port arrivals and input windows of a unit, for the budgets of its neighbours,
# from its routed netlist or with PNR_STAGE=synth from make pnr-synth
PNR_STAGE   ?= final
PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(UNIT)/base
PNR_NETLIST  = $(PNR_RESULTS)/$(if $(filter synth,$(PNR_STAGE)),1_2_yosys.v,6_final.spef)

pnr-ports: pnr-check-unit
	@test -f $(PNR_NETLIST) || { echo "FAIL no $(PNR_NETLIST)"; exit 1; }
	UNIT=$(UNIT) PNR_STAGE=$(PNR_STAGE) RESULTS_DIR=$(PNR_RESULTS) sta -no_init -exit syn/pnr_ports.tcl 2>&1 | \
	    grep -v '^Warning'; test $${PIPESTATUS[0]} -eq 0

# Setup timing of a unit after make pnr-synth, before placement, with the
# budgets of the current SDC, register and port paths listed apart
PNR_SDC ?= syn/constraints.sdc

pnr-sta: pnr-check-unit
	@test -f $(PNR_RESULTS)/1_2_yosys.v || { echo "FAIL no $(PNR_RESULTS)/1_2_yosys.v"; exit 1; }
	UNIT=$(UNIT) RESULTS_DIR=$(PNR_RESULTS) PNR_SDC=$(PNR_SDC) sta -no_init -exit syn/pnr_sta.tcl 2>&1 | \
	    grep -v '^Warning'; test $${PIPESTATUS[0]} -eq 0

# Whole-block timing of the routed units (6_final.v, 6_final.spef and
# 6_final.sdc) with the synthesized glue of gs_core and gs_subsystem, with
# BLOCK_STAGE=synth of the units from make pnr-synth before placement, or with
# BLOCK_STAGE=mixed of the routed units where they exist and the synthesized
# ones elsewhere
BLOCK_STAGE ?= final
BLOCK_DIR   := $(BUILD)/block
BLOCK_GLUE  := results/asap7/gs_subsystem/glue/1_2_yosys.v

.PHONY: block-glue block-sta

block-glue:
	mkdir -p $(BLOCK_DIR)
	(cd $(BLOCK_DIR) && TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=gs_subsystem REPO=$(CURDIR) NUM_CORES=$(JOBS) \
	    FLOW_VARIANT=glue SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/block_glue.tcl GLUE_UNITS="$(PNR_UNITS)" \
	    $(BLOCK_GLUE)) > $(BLOCK_DIR)/glue.log 2>&1 || { tail -20 $(BLOCK_DIR)/glue.log; exit 1; }

block-sta: block-glue
	set -o pipefail; BLOCK_STAGE=$(BLOCK_STAGE) BLOCK_UNITS="$(PNR_UNITS)" PNR_ROOT=$(BUILD)/pnr \
	    GLUE=$(BLOCK_DIR)/$(BLOCK_GLUE) SDC=syn/constraints.sdc sta -no_init -exit syn/block_sta.tcl 2>&1 | \
	    tee $(BLOCK_DIR)/sta_$(BLOCK_STAGE).log | grep -v '^Warning'

# Gate-level run of the full-block netlist from make synth in Icarus
RV_PREFIX   ?= riscv64-unknown-elf-
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/synth/results/asap7/gs_subsystem/base/1_2_yosys.v
GLS_CELLS   := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
               AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
               SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
GLS_RTL     := $(GLS_DIR)/rtl/gls_rtl
GLS_PROGRAM := dv/tests/cases/gate_level/gate_level.S
GLS_ARGS    ?=  # plusargs of the run, such as +dump_from=<cycle> +dump_to=<cycle>

# Planted programs, each a one-line edit of the gate-level program: it fails
# its own check, passes with a wrong bus result, passes with a wrong product
# that reaches no bus access, or never writes tohost
GLS_CONTROLS := fail wrong mul hang
gls_control_edit_fail  := s/^  bne   s6, s4, fail/  beq   s6, s4, fail/
gls_control_edit_wrong := s/^  li    s1, 0x12345678/  li    s1, 0x12345679/
gls_control_edit_mul   := s/^  mul   a3, a0, a1$$/  mul   a3, a0, a0/
gls_control_edit_hang  := s/^  sw    a0, 0(s5)$$/  nop/
gls_control_fail_fail  := FAIL tohost = 3
gls_control_fail_wrong := FAIL device access 0:
gls_control_fail_mul   := FAIL result word 0 at
gls_control_fail_hang  := FAIL time-out

.PHONY: gls gls-check-netlist gls-rtl gls-controls gls-xcontrol

define gls_image
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $(basename $@).elf $<
	$(RV_PREFIX)objcopy -O binary $(basename $@).elf $(basename $@).bin
	od -An -v -tx4 -w4 $(basename $@).bin > $@
endef

$(GLS_DIR)/gate_level.hex: $(GLS_PROGRAM)
	@mkdir -p $(@D)
	$(gls_image)

$(GLS_DIR)/controls/%.S: $(GLS_PROGRAM)
	@mkdir -p $(@D)
	sed -e '$(gls_control_edit_$*)' $< > $@
	! cmp -s $< $@

$(GLS_DIR)/controls/%.hex: $(GLS_DIR)/controls/%.S
	$(gls_image)

# Icarus build of the testbench on a netlist: $(1) netlist, $(2) folder
define gls_compile
	iverilog -g2012 -o $(2)/gls.vvp -s gs_gls_tb dv/gls/gs_gls_tb.sv rtl/sim/fakeram7_2048x39.sv \
	    $(1) $(GLS_CELLS) > $(2)/build.log 2>&1 || { tail -20 $(2)/build.log; exit 1; }
endef

gls-check-netlist:
	@test -f $(GLS_NETLIST) || { echo "FAIL no netlist $(GLS_NETLIST), run make synth first"; exit 1; }

gls: gls-check-netlist $(GLS_DIR)/gate_level.hex
	$(call gls_compile,$(GLS_NETLIST),$(GLS_DIR))
	set -o pipefail; cd $(GLS_DIR) && /usr/bin/time -f "wall time %e s" stdbuf -oL vvp -n gls.vvp +image=gate_level.hex $(GLS_ARGS) 2>&1 | tee gls.log
	grep -q '^PASS' $(GLS_DIR)/gls.log

# Planted netlist copies for the unknown-value check. In noreset no cell
# sees rst_ni, and in fatal the three replicas of the fatal register hold
# their own value instead of taking the reset. Each must report an unknown
# control output within 64 cycles and never pass.
GLS_XCONTROLS := noreset fatal
gls_xcontrol_edit_noreset := sed -e "s/\.\([A-Z0-9]*\)(rst_ni)/.\1(1'b1)/g"
gls_xcontrol_edit_fatal   := perl -0pe 's/(\\u_safety\.u_fatal_q\.rep_([abc])_q\$$_DFF_P_\s*\(\s*\.CLK\(clk_i\),\s*\.D\()[^)]*\)/$$1\\u_safety.u_fatal_q.rep_$$2_q )/g'

gls-xcontrol: gls-check-netlist $(GLS_DIR)/gate_level.hex
	status=0; \
	$(foreach control,$(GLS_XCONTROLS), \
	    folder=$(GLS_DIR)/xcontrol/$(control); mkdir -p $$folder; \
	    $(gls_xcontrol_edit_$(control)) $(GLS_NETLIST) > $$folder/netlist.v; \
	    if cmp -s $(GLS_NETLIST) $$folder/netlist.v; then echo "FAIL control $(control) changed nothing"; exit 1; fi; \
	    $(call gls_compile,$$folder/netlist.v,$$folder); \
	    (cd $$folder && vvp -n gls.vvp +image=$(CURDIR)/$(GLS_DIR)/gate_level.hex +max_cycles=64 > gls.log 2>&1); \
	    if grep -q '^FAIL cycle [0-9]*: control output unknown' $$folder/gls.log && ! grep -q '^PASS' $$folder/gls.log; then \
	      echo "control $(control) caught: $$(grep -m1 '^FAIL' $$folder/gls.log)"; \
	    else echo "FAIL control $(control) not caught"; status=1; fi;) \
	exit $$status

# The same testbench on the RTL in Verilator, two-state, so it checks the
# program and the bus traffic but cannot see an unknown value
$(GLS_RTL): dv/gls/gs_gls_tb.sv $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv)
	@mkdir -p $(GLS_DIR)/rtl
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --top-module gs_gls_tb \
	    -Mdir $(GLS_DIR)/rtl/obj -o $(CURDIR)/$@ dv/gls/gs_gls_tb.sv -f $(SIM_F) > $(GLS_DIR)/rtl/build.log 2>&1 \
	    || { tail -20 $(GLS_DIR)/rtl/build.log; exit 1; }

gls-rtl: $(GLS_RTL) $(GLS_DIR)/gate_level.hex
	cd $(GLS_DIR) && $(CURDIR)/$(GLS_RTL) +image=gate_level.hex > rtl/gls.log 2>&1; grep -E '^(PASS|FAIL)' rtl/gls.log
	grep -q '^PASS' $(GLS_DIR)/rtl/gls.log

# Every planted program must end in its own failure and never in a pass
gls-controls: $(GLS_RTL) $(addprefix $(GLS_DIR)/controls/,$(addsuffix .hex,$(GLS_CONTROLS)))
	status=0; \
	$(foreach control,$(GLS_CONTROLS), \
	    (cd $(GLS_DIR)/controls && $(CURDIR)/$(GLS_RTL) +image=$(control).hex > $(control).log 2>&1); \
	    if grep -q '^$(gls_control_fail_$(control))' $(GLS_DIR)/controls/$(control).log && \
	       ! grep -q '^PASS' $(GLS_DIR)/controls/$(control).log; then \
	      echo "control $(control) caught: $(gls_control_fail_$(control))"; \
	    else echo "FAIL control $(control) not caught"; status=1; fi;) \
	exit $$status
