# Goldsinny-TMR

Goldsinny-TMR is a radiation-tolerant RV32IMC control processor subsystem in
SystemVerilog. Every flip-flop outside the memory arrays is triplicated with
feedback voting, so a single upset is masked without costing a cycle. The
register file, the two 64 KiB TCMs, the checkpoint journal and the checkpoint
register file carry SEC-DED codes. An uncorrectable error in the register file,
the DTCM load data or the journal rolls the core back to its last committed
checkpoint in a constant number of cycles.

```
                 +-----------------------------------------------------------+
  irq_i[31:0] -->|  F1 -> F2 -> F3 -> D -> X -> M -> W        gs_core        |
  hart_id_i   -->|  PC,BTB  ITCM  align  dec  ALU  DTCM  commit              |
  boot_run_i  -->|  RAS     ECC   RVC    RF   mul  mul   CSR, traps, PMP     |
                 |                      fwd  div  SB    journal             |
                 |   |                   |          |        |               |
                 |  ITCM 64 KiB        regfile    DTCM     checkpoint unit   |
                 |  SEC-DED           32x39      64 KiB   journal, 2 banks   |
                 |                    SEC-DED    SEC-DED  rollback sequencer |
                 |                                  |                        |
                 |                         store buffer, AXI4 master  ------>|--> m_axi_*
  pps_i ------->|  timebase, time tags (not built)                --------->|--> tt_o[7:0]
  s_apb_* <---->|  safety manager (not built)                     --------->|--> fatal_o
                 +-----------------------------------------------------------+
```

## Features

Built and tested:

- Seven-stage in-order RV32IMC pipeline with Zicsr, M and U modes, precise
  traps, `mret`, `wfi`, `fence` and `fence.i`.
- Voted register `gs_tmr_reg` for every pipeline and architectural flop, with
  per-stage and per-unit disagreement flags. The replicas survive synthesis
  (keep attributes on the registers and their processes).
- Front end with a 64-entry BTB (2-bit counters), a 4-entry return stack, ITCM
  fetch with in-line SEC-DED correction and write-back, and compressed
  instructions across word boundaries.
- 32x39 SEC-DED register file corrected on read, with the corrected word
  written back through a second port.
- Three-stage multiplier and a divider with one fixed latency (34 cycles in X).
- Load-store unit with a SEC-DED DTCM, a 16-entry store buffer that holds
  stores until their interval commits, byte-wise load forwarding, an AXI4
  master and strongly ordered device accesses that are issued exactly once.
- 16-region PMP, 32 level-sensitive interrupt lines with fixed priority, a bus
  error interrupt and a constant interrupt entry latency.
- Checkpoint unit: intervals of at most 64 commits, a SEC-DED journal, a
  two-bank checkpoint register file, snapshots of PC, mode and the restorable
  CSRs, and a rollback that always takes 33 cycles.

Not built yet: the memory scrubber (with the power-on TCM initialization), the
64-bit timebase with its time-tagged outputs, mtime and the timer interrupt, and
the APB4 safety manager with its counters, watchdog, fatal output and controlled
reset. Until they are, `tt_o` and `fatal_o` stay low, `s_apb_pready` stays low,
`pps_i` is ignored, local device accesses answer with an error, and a test
environment loads both TCMs through the test access path during reset. The
interface specification lists these fixed values.

## Repository

| folder | content |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `gs_subsystem.f` (design) and `gs_sim.f` (with the RAM simulation model) |
| `rtl/sim/` | simulation model of the ASAP7 `fakeram7_2048x39` macro |
| `dv/tb/` | unit testbenches |
| `dv/harness/`, `dv/monitors/` | top-level C++ harness on Verilator and bound monitors |
| `dv/model/` | C++ transaction-level reference model |
| `dv/spike/` | Spike runner and its device plugin |
| `dv/tests/cases/` | test programs written for this block |
| `dv/murphi/` | Murphi models of the checkpoint protocol and the W stage |
| `dv/formal/` | SymbiYosys proof of the voted register |
| `dv/mutants/` | mutation table, draw and run scripts |
| `doc/` | interface specification, microarchitecture, verification and design review notes |
| `syn/` | elaboration checks, synthesis configuration and constraints |
| `sw/include/gs_regs.h` | software view: memory map, custom CSRs, interrupt causes |

## Build and test

The test command is:

```
make lint elab test
```

`.ci/run` installs the packages the tests use and runs it. The tools are
Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, `gcc-riscv64-unknown-elf`
and Spike. Spike comes from the PyPI package `spike`, which ships the simulator
binary; the harness runs it with `--isa=rv32imc --log-commits`, the block's
memory map and a device plugin built from the same C++ device model as the
harness, so device reads agree between the two.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the whole design, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests, the voted-register proof, the mutation table and the top-level tests |
| `make model` | Murphi models (outside CI, needs the `rumur` package) |
| `make campaign-upsets` | single-replica upset campaign (outside CI) |
| `make campaign-rollback` | double-bit error campaign (outside CI) |
| `make measure-ckpt-stalls` | checkpoint stall share on the DCT program (outside CI) |
| `make synth` | OpenROAD flow synthesis of the whole block, replica count and timing (outside CI) |

## Measured results

RESULTS

## Known issues

KNOWN_ISSUES
