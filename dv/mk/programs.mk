# Test programs, built into build/programs/<name>.elf with a .dis listing
RV_PREFIX     ?= riscv64-unknown-elf-
RV_CC         := $(RV_PREFIX)gcc
RV_OBJDUMP    := $(RV_PREFIX)objdump
PROG_DIR      := dv/tests/cases
PROG_BUILD    := $(BUILD)/programs
PROG_CFLAGS   := -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -nostartfiles -ffreestanding \
                 -O2 -g -Wall -Wextra -fno-builtin -fno-common -msmall-data-limit=8 \
                 -I$(PROG_DIR)/common -I$(PROG_DIR)/timetag -Isw/include
PROG_LDFLAGS  := -T $(PROG_DIR)/common/link.ld -Wl,--no-relax-gp -static
PROG_COMMON   := $(PROG_DIR)/common/crt0.S
PROG_HEADERS  := $(wildcard $(PROG_DIR)/common/*.h) $(PROG_DIR)/common/link.ld

# One program per ISA source, one per workload folder
ISA_PROGRAMS  := $(patsubst $(PROG_DIR)/isa/%.S,isa_%,$(wildcard $(PROG_DIR)/isa/*.S))
DIRECTED_PROGRAMS := $(patsubst $(PROG_DIR)/directed/%.S,directed_%,$(wildcard $(PROG_DIR)/directed/*.S))
TIMETAG_PROGRAMS := $(patsubst $(PROG_DIR)/timetag/%.c,timetag_%,$(wildcard $(PROG_DIR)/timetag/*.c))
WORK_PROGRAMS := dct ctrl_loop dev_exerciser
PROGRAMS      := $(ISA_PROGRAMS) $(DIRECTED_PROGRAMS) $(TIMETAG_PROGRAMS) $(WORK_PROGRAMS)
PROGRAM_ELFS  := $(addprefix $(PROG_BUILD)/,$(addsuffix .elf,$(PROGRAMS)))

# One program per requirement test folder, from the source named after it
CASE_PROGRAMS := div_latency ecc_single interval irq_priority load_ecc load_use pmp_regions rollback_full rollback_window \
                 write_behind

DCT_INPUTS    := $(PROG_DIR)/dct/dct_inputs.h

.PHONY: programs programs-toolchain

programs: programs-toolchain $(PROGRAM_ELFS) $(PROGRAM_ELFS:.elf=.dis)

programs-toolchain:
	@command -v $(RV_CC) >/dev/null || { echo "error: $(RV_CC) not found (apt-get install gcc-riscv64-unknown-elf)"; exit 1; }

$(PROG_BUILD)/isa_%.elf: $(PROG_DIR)/isa/%.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

$(PROG_BUILD)/directed_%.elf: $(PROG_DIR)/directed/%.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

# Time-tag programs and the workloads see the register header through gs_tt.h
TT_HEADERS    := $(PROG_DIR)/timetag/gs_tt.h sw/include/gs_regs.h

$(PROG_BUILD)/timetag_%.elf: $(PROG_DIR)/timetag/%.c $(PROG_COMMON) $(PROG_HEADERS) $(TT_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

$(DCT_INPUTS): dv/scripts/dct.py
	python3 dv/scripts/dct.py inputs -o $@

$(PROG_BUILD)/dct.elf: $(wildcard $(PROG_DIR)/dct/*.c) $(DCT_INPUTS)
$(PROG_BUILD)/ctrl_loop.elf: $(wildcard $(PROG_DIR)/ctrl_loop/*.[cS] $(PROG_DIR)/ctrl_loop/*.h)
$(PROG_BUILD)/dev_exerciser.elf: $(wildcard $(PROG_DIR)/dev_exerciser/*.[cS] $(PROG_DIR)/dev_exerciser/*.h)

$(addprefix $(PROG_BUILD)/,$(addsuffix .elf,$(WORK_PROGRAMS))): $(PROG_BUILD)/%.elf: $(PROG_COMMON) $(PROG_HEADERS) $(TT_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) -I$(PROG_DIR)/$* $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) \
	    $(wildcard $(PROG_DIR)/$*/*.c $(PROG_DIR)/$*/*.S)

# The folder and the source share the stem, which only a second expansion can repeat
.SECONDEXPANSION:
$(addprefix $(PROG_BUILD)/,$(addsuffix .elf,$(CASE_PROGRAMS))): $(PROG_BUILD)/%.elf: $(PROG_DIR)/%/$$*.S \
    $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

$(PROG_BUILD)/%.dis: $(PROG_BUILD)/%.elf
	$(RV_OBJDUMP) -d -S $< > $@
