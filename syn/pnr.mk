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

.PHONY: pnr pnr-check-unit pnr-synth pnr-all pnr-table pnr-ports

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

# Gate-level run of the full-block netlist from make synth in Icarus
RV_PREFIX   ?= riscv64-unknown-elf-
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/synth/results/asap7/gs_subsystem/base/1_2_yosys.v
GLS_CELLS   := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
               AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
               SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)

.PHONY: gls

$(GLS_DIR)/smoke.hex: dv/tests/cases/smoke/smoke.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $(GLS_DIR)/smoke.elf $<
	$(RV_PREFIX)objcopy -O binary $(GLS_DIR)/smoke.elf $(GLS_DIR)/smoke.bin
	od -An -v -tx4 -w4 $(GLS_DIR)/smoke.bin > $@

gls: $(GLS_DIR)/smoke.hex
	@test -f $(GLS_NETLIST) || { echo "FAIL no netlist $(GLS_NETLIST), run make synth first"; exit 1; }
	iverilog -g2012 -o $(GLS_DIR)/gls.vvp -s gs_gls_tb dv/gls/gs_gls_tb.sv rtl/sim/fakeram7_2048x39.sv \
	    $(GLS_NETLIST) $(GLS_CELLS) > $(GLS_DIR)/build.log 2>&1 || { tail -20 $(GLS_DIR)/build.log; exit 1; }
	set -o pipefail; cd $(GLS_DIR) && /usr/bin/time -f "wall time %e s" vvp -n gls.vvp +image=smoke.hex 2>&1 | tee gls.log
	grep -q '^PASS' $(GLS_DIR)/gls.log
