# Goldsinny-TMR

Goldsinny-TMR is a radiation-tolerant RV32IMC control processor subsystem in
SystemVerilog. Every flip-flop outside the memory arrays is triplicated with
feedback voting, so a single upset is masked without costing a cycle. The
register file, the two 64 KiB TCMs, the checkpoint journal and the checkpoint
register file carry SEC-DED codes. An uncorrectable error in the register file,
the DTCM load data or the journal rolls the core back to its last committed
checkpoint in a constant number of cycles.

This version is not yet a release. Every feature is built and tested, but
`gs_checkpoint` does not yet meet timing at 425 MHz after layout (see the
known issues).

```
                +--------------------------------------------------------------+
 irq_i[31:0] -->|  F1 --> F2 --> F3 --> D --> X --> M --> W      gs_core       |
 hart_id_i   -->|  PC     ITCM   align  dec   ALU   DTCM  commit               |
                |  BTB    ECC    RVC    RF    mul   mul   CSR, traps, PMP      |
                |  RAS                  fwd   div   SB    journal              |
                |                                                              |
                |  ITCM 64 KiB   register file   DTCM 64 KiB   checkpoint unit |
                |  SEC-DED       32x39 SEC-DED   SEC-DED       journal, 2 banks|
                |  scrubber (power-on init, background scrub, load window)     |
                |  store buffer, AXI4 master                                   |--> m_axi_*
                |  timebase, mtime, eight time-tag channels                    |--> tt_o[7:0]
 pps_i -------> |  PPS synchronizer, phase step                                |
 boot_run_i --> |  safety manager: counters, log, watchdog, controlled reset,  |--> fatal_o
 s_apb_* <----> |  run control, TCM load window                                |
                +--------------------------------------------------------------+
```

## Features

Built and tested:

- Seven-stage in-order RV32IMC pipeline with Zicsr, M and U modes, precise
  traps, `mret`, `wfi`, `fence` and `fence.i`. DTCM load data reaches the
  X operands from the M-to-W register, so a load costs its consumer one
  bubble whatever the consumer is.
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
  CSRs, and a rollback that always takes 33 cycles. The journal drain decodes
  its head a cycle ahead, so the rollback, discard and release decisions
  leave the unit from voted registers.
- 64-bit voted mission timebase, phase-stepped at a synchronized PPS edge,
  with the PPS capture and edge count, `mtime` and `mtimecmp` with the timer
  interrupt, and eight time-tagged outputs with 4-deep queues, late and
  overflow flags. Nothing in it is touched by a rollback or a controlled
  reset.
- Scrubber: power-on zero initialization of both TCMs in 16,384 cycles, then a
  background scrub that takes one port slot in 16 on each TCM and writes back
  corrected words, and the path of the APB load window.
- Safety manager on APB4: per-unit saturating counters for corrected, rolled
  back, fatal and bus-error events, a 16-entry event log stamped with the
  timebase, `fatal_o`, a windowed watchdog with lock, the controlled reset of
  the core, core run control and whole-word access to both TCMs while the core
  is held.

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
| `dv/formal/` | SymbiYosys proofs of the voted register, the TCM port owners, the store buffer and AXI path, the checkpoint restore and journal upsets, the time-tag channel, the safety manager's APB slave and the TCM wrapper's read select |
| `dv/coverage/` | coverage exclusions with their reasons |
| `dv/mutants/` | mutation table, draw and run scripts |
| `doc/` | interface specification, microarchitecture, verification and design review notes |
| `syn/` | elaboration checks, synthesis configuration and constraints |
| `sw/include/gs_regs.h` | software view: memory map, custom CSRs, interrupt causes, timebase and safety manager registers |

## Build and test

The test command is:

```
make lint elab test coverage formal mutants
```

`.ci/run` installs the packages the tests use and runs it. The Python
packages (`spike`, whose wheel is built for CPython 3.11 only, and `numpy`)
go into a virtual environment in `build/venv`, made with `python3.11 -m
venv`, which the Makefile puts first on the PATH.

At 41f8590, `.ci/run` on a clean clone with an empty home folder passed in
48.3 minutes on two cores (`taskset -c 6,7`, so that `make` runs two jobs),
while other runs used the other six cores of the machine. `mutants` took
562 s of it. That is past the half-hour aim for CI (see the known issues).

`make test` runs
the unit and top-level tests in coverage-instrumented builds on one job
server: the harness, the reference model and the programs first, then the
longest top-level tests, with the unit bench builds filling the free jobs.
`make coverage` merges the data those runs wrote, so no test runs twice. Every
Verilator build goes through `ccache`, and each mutation bench is built and
passed unmodified before its rows, so a row compiles only the files that its
mutation changes. The tools are Verilator 5, slang, Yosys with `read_slang`,
SymbiYosys, eqy, `gcc-riscv64-unknown-elf` and Spike. Spike comes from the
PyPI package `spike`, which ships the simulator binary; the harness runs it
with `--isa=rv32imc --log-commits`, the block's memory map, a device plugin
built from the same C++ device model as the harness, and an extension that
takes each interrupt at the instruction where the design took it (from the
run's `events.log`) and returns the device and local-port read values seen at
the ports, so every program except the time-tag programs is checked by Spike.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the whole design, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit and top-level tests in coverage-instrumented builds, each writing its coverage data under `$(BUILD)/coverage/data` |
| `make coverage` | merge of that data, one table per design file; fails below 90% of lines or branches, on a missed cover property without a waiver, and on missing data (exclusions with reasons in `dv/coverage/waivers.txt`) |
| `make formal` | SymbiYosys proofs, the voted register and every `dv/mk/formal_<name>.mk` fragment |
| `make mutants` | the mutation table, each row on a copy of the tree against its test |
| `make model` | Murphi models (outside CI, needs the `rumur` package) |
| `make campaign-upsets` | single-replica upset campaign (outside CI) |
| `make campaign-rollback` | double-bit error campaign (outside CI) |
| `make measure-ckpt-stalls` | checkpoint stall share on the DCT program (outside CI) |
| `make measure-scrub` | longest scrub revisit interval and scrubber port share from the TCM port trace (outside CI) |
| `make campaign-scrub` | single-bit TCM errors every 1,000 cycles for two million cycles (outside CI) |
| `make synth` | OpenROAD flow synthesis of the whole block, replica count and timing (outside CI) |
| `make pnr-ports UNIT=<module>` | port arrival times and required times of a laid-out unit at the slow corner, or of its synthesized netlist with `PNR_STAGE=synth`, for the budgets of its neighbours, with the earliest output arrival at the fast corner from the unit's reference register (outside CI) |
| `make pnr-sta UNIT=<module>` | setup timing of a unit's synthesized netlist (`make pnr-synth`) before placement with the current SDC, register and port paths listed apart (outside CI) |
| `make block-sta` | setup timing at the slow corner and hold timing at the fast corner of the whole block, from every unit's routed netlist and parasitics with the synthesized glue of `gs_core` and `gs_subsystem` and a top-level clock tree balanced at each corner, with `BLOCK_STAGE=mixed` from the routed units that exist and the `make pnr-synth` netlists of the others, or with `BLOCK_STAGE=synth` from the `make pnr-synth` netlists before placement (outside CI) |
| `make pnr UNIT=<module>` | layout of one unit through the OpenROAD flow, its figures and its replica count on the routed netlist (outside CI); `make pnr-all` lays out every unit one after another, `make pnr-table` prints the figures |
| `make gls` | Icarus run of the `make synth` netlist with the ASAP7 cell models from unknown state through reset, an APB program load and the gate-level program, which runs the smoke program's steps and stores thirteen result words that the testbench checks (outside CI); `gls-rtl` runs the same testbench on the RTL, `gls-controls` its planted programs and `gls-xcontrol` planted netlist copies |

## Layout

The block synthesizes to 275,439 cells (`make synth` at cd6515d), and a
layout of 60,000 cells on ASAP7 takes about 18 GB, so `make pnr` lays the
block out one unit at a time from one configuration (`syn/config.mk`, the
unit's module as `UNIT`, which `make synth` uses for the whole block) and one
SDC (`syn/constraints.sdc`). A unit top keeps its interface ports, which
become flat ports of its netlist. The register file is a run of its own
because it sits beside `gs_decode` in `gs_core`. The TCM wrapper with its
eight RAM macros is one run and serves both TCMs. The glue logic of `gs_core`
and `gs_subsystem` is not laid out.

Every port has a maximum and a minimum delay. By default a unit port gets the
block's budget of 40% of the cycle for the logic on its other side. A port on
a combinational path that runs on through the neighbouring unit in the same
cycle takes the neighbour's own figure instead, measured on its layout or its
synthesized netlist by `make pnr-ports`, plus a margin, and both units use the
same split. Each such budget and its reason are in the SDC (register file read
and write ports, restore port, execute issue and forwarding ports, redirect
PC, writeback results, fetch packet, TCM read data, PMP configuration, the
M-stage flags into `gs_execute`, the W-stage inputs of `gs_writeback`, the
packet leaving M into the W flags, the W stall and redirect, the X stall, divider stall and X redirect with the hold, bubble and redirect decisions formed from them, the W commit, the decode stall, the BTB training, the X request into the load-store unit (split between the word address and the region bits), the
architectural state and restore target, the checkpoint status and commit ports, the scrubber's `init_done`,
the core run control). Every port delay counts from the clock at one
register of the unit, which after CTS arrives at the unit's own insertion
delay at each corner. A unit's budgets then assume that its neighbour's
reference register sees the edge at the same time, which a top-level clock
tree balanced at each corner gives, so each unit is charged only for the skew
of its own tree. Before CTS the clock is ideal with no latency, because
OpenSTA gives a reference pin no ideal latency, so the reference register and
every other register see the edge at zero. `make pnr-sta UNIT=<module>` times a unit's
synthesized netlist with the current SDC before placement, which is how a
unit is checked before it is queued for a layout.

The pipeline decisions that `gs_pipe_ctrl` and `gs_core` form from the W
stall, the X stall and the X redirect take the latest of their requests plus
100 ps for the glue. Before placement (`make pnr-sta UNIT=<module>` on the
`make pnr-synth` netlist, RTL and SDC of 1fce555) every unit but
`gs_scrubber` meets:

| unit | worst setup slack before placement (ps) | worst path |
| --- | --- | --- |
| `gs_lsu` | +101.5 | `lsu.m_region` from its voted register |
| `gs_execute` | +95.1 | `pipe.hold_w` to `wb.m_take` |
| `gs_decode` | +79.0 | the issue packet from the D-to-X register |
| `gs_writeback` | +70.9 | `lsu.w_wait` to `lsu.w_commit` |
| `gs_frontend` | +88.9 | `fetch.ready` into the parcel queue |
| `gs_checkpoint` | +71.0 | `ckpt.commit` into the journal (register to register +901.2, from the walker into a bank word) |
| `gs_regfile` | +100.1 | `rf.wdata` into the write-behind register |
| `gs_safety` | +217.1 | the reset sequencer to `safety.quiesce` |
| `gs_timebase` | +255.8 | `pps_i` into the first synchronizer flops, under its spread bound |
| `gs_scrubber` | -43.9 | the initialization timer to `init_done` of the ITCM scrub port and both window ports (-10.3 to the DTCM scrub port) |
| `gs_tcm` | +447.0 | RAM macro read data to `port.rdata` |

The `init_done` budget of `gs_scrubber` comes from its routed figure, and its
layout meets (table below). `make pnr-sta` prints the slack and does not fail
on a negative one.

Once every unit is routed, `make block-sta` times the whole block in OpenSTA.
It links the routed netlist of each unit with the glue of `gs_core` and
`gs_subsystem`, which the flow synthesizes with the units as black boxes,
reads each unit's parasitics onto its instance and applies the SDC of
`gs_subsystem`. The report lists the worst setup paths at the slow corner and
the worst hold paths at the fast corner with the units each one crosses and
the commit each unit was laid out from. The top-level clock tree is
modelled as balanced at each corner. At each corner the clock input of every
unit is delayed so that its reference register (the `-reference_pin` of its
routed SDC) sees the edge together with the latest one, and the flag
registers of the glue see that same edge. The report lists the delay added
to each unit at each corner. The wires between units have no parasitics,
because the glue is not laid out, and neither has a unit's own wire between
its port buffer and its port. A unit without a routed result or reference
register fails the run with its name, and so do a link warning (a glue port
that a unit netlist lacks) and a warning or an unannotated net of a SPEF
read. With `BLOCK_STAGE=mixed` the run takes the routed units that exist and
the `make pnr-synth` netlists of the others. Its synthesized units have no
tree, so the edge is balanced at the clock root, and its summary names the
routed and the synthesized units and never goes into the layout table. With
`BLOCK_STAGE=synth` the run takes the `make pnr-synth` netlists without
parasitics and with ideal clocks, and marks its summary as a pre-placement
run. Every figure is OpenSTA's own worst slack at the corner, and the run
fails when it finds no path with that slack.

With `BLOCK_STAGE=synth` (RTL and SDC of 1fce555) the whole block meets
before placement with +255.8 ps of setup slack at the slow corner and
+8.5 ps of hold slack at the fast corner, both on `pps_i` into the first
synchronizer flops under its maximum and minimum delays. Its worst
register-to-register path, from the D-to-X register of `gs_decode` into the
multiplier of `gs_execute`, has +613.6 ps. The run took 45 s.

`make block-sta` on the routed units (every unit at the commit of its row in
the layout tables, `gs_checkpoint` at d9cd6df, with the SDC of d9af66d)
misses at the slow corner by -56.8 ps of setup, with 194 failing endpoints,
all bank words of `gs_checkpoint` on the walker path that its own layout
misses. The worst path that does not start at that walker has +4.5 ps, from
`rst_ni` through the scrubber's `init_done`, `gs_lsu`, the glue and
`gs_decode` into the return stack of `gs_frontend`. Hold slack is +68.6 ps at
the slow corner and +14.0 ps at the fast corner (from `pps_i` into the second
synchronizer flop of one chain), and setup slack at the fast corner is
+258.4 ps. The balance delays each unit's clock input by up to 107.1 ps at
the slow corner (`gs_decode`, whose tree is the shallowest). The run took
110 s and 4.1 GB. Its summary came from a search of one path per group,
which can miss the `pps_i` paths under their minimum delay, so its hold
figures can be higher than the worst (see the known issues).

| unit | cells after synthesis (`make pnr-synth`, 1fce555) |
| --- | --- |
| `gs_checkpoint` | 50,239 |
| `gs_safety` | 47,134 |
| `gs_frontend` | 42,111 |
| `gs_lsu` | 38,306 |
| `gs_timebase` | 37,319 |
| `gs_writeback` | 24,239 |
| `gs_execute` | 23,099 |
| `gs_regfile` | 15,278 |
| `gs_scrubber` | 6,635 |
| `gs_decode` | 5,358 |
| `gs_tcm` | 459, eight of them `fakeram7_2048x39` macros |

The rows below were laid out with the port budgets counted from each unit's
reference register (`make pnr UNIT=<unit>`, figures by `syn/pnr_figures.py`).
Each meets every criterion at 425 MHz: every net routed, no DRC violation, no
negative setup or hold slack at either corner, and every protected bit three
flops in the routed netlist. The RTL of each unit is that of its row. Where
the SDC differs from that of a layout, the timing columns come from the
routed netlist re-timed in OpenSTA at both corners with the SDC of d9af66d
(its own parasitics and propagated clocks, every budget read from
`syn/constraints.sdc`). Given the SDC of its layout, that re-time gives the
flow's own four figures within 0.1 ps.

| unit | commit | cells | area (um2) | utilization | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | unrouted nets | replicas | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `gs_decode` | 53c9a4c | 6,100 | 946 | 49.9% | +13.9 | +52.4 | +73.5 | +31.5 | 0 | 0 | 383 x 3 | met |
| `gs_scrubber` | 1aa8ac3 | 6,937 | 1,165 | 48.6% | +18.4 | +69.8 | +139.4 | +47.0 | 0 | 0 | 571 x 3 | met |
| `gs_tcm` | 1aa8ac3 | 1,077 and eight RAM macros | 27,617 | 57.8% | +88.8 | +36.0 | +203.9 | +10.7 | 0 | 0 | 24 x 3 | met |
| `gs_execute` | 53c9a4c, re-timed | 23,188 | 3,359 | 46.9% | +1.8 | +10.0 | +48.9 | +10.0 | 0 | 0 | 1,074 x 3 | met |
| `gs_regfile` | 1aa8ac3 | 14,495 | 1,880 | 45.5% | +55.2 | +45.9 | +99.5 | +34.1 | 0 | 0 | 82 x 3 | met |
| `gs_frontend` | 43ce11e, re-timed | 42,189 | 6,489 | 47.1% | +12.8 | +51.1 | +132.4 | +35.5 | 0 | 0 | 2,669 x 3 | met |
| `gs_writeback` | 53c9a4c, re-timed | 26,079 | 4,052 | 48.9% | +14.1 | +41.4 | +161.1 | +29.1 | 0 | 0 | 1,770 x 3 | met |
| `gs_safety` | fee34f5 | 46,961 | 7,240 | 46.9% | +85.1 | +46.1 | +273.1 | +35.1 | 0 | 0 | 2,934 x 3 | met |
| `gs_timebase` | 53c9a4c | 36,469 | 6,050 | 46.7% | +206.1 | +40.0 | +256.2 | +12.6 | 0 | 0 | 2,709 x 3 | met |
| `gs_lsu` | 53c9a4c, re-timed | 39,062 | 6,027 | 47.7% | +8.6 | +28.4 | +150.9 | +26.7 | 0 | 0 | 2,341 x 3 | met |

Four rows are re-timed. The current SDC gives `ctrl.redirect_from_x` of
`gs_frontend` 1,423.9 ps where its layout had 1,300 ps, and the other three
follow the splits of the M stage flags and `lsu.w_wait`. With the SDC of its
own commit the `gs_lsu` layout missed by -66.3 ps on the DTCM load data and
the exception and uncorrectable flags. The routed `gs_lsu` delivers the load
data 1,724.6 ps after the edge at its reference register and the routed
`gs_execute` takes it up to 1,964.9 ps, so the split lies halfway between,
at 1,844.8 ps. The exception and uncorrectable flags take 200 ps for
placement, and the packet flags into `gs_writeback` move with them.
`lsu.w_wait` runs on through `gs_writeback` into `lsu.w_commit`, and its
split lies halfway between the routed `gs_lsu` (657.6 ps) and the routed
`gs_writeback` (685.8 ps). The worst setup path of the re-timed `gs_lsu` is
`lsu.m_data_ready`, and that of `gs_writeback` is `lsu.w_wait` into
`lsu.w_commit`.

`gs_checkpoint` misses (table below) by -56.8 ps of setup at the slow corner,
on a path inside the unit: from the voted walker index (`u_walk_q`) through
the binary select of the bank read, whose voter output reaches the 2,496 mux
inputs through a buffer chain about 685 ps long, the SEC-DED check of the
walker's word and the walker's repair decision, then through the fan-out of
that decision to the write enable of every bank word. The walker reads a
word that still owes the restore write-back with the bit inverted, which
adds one XOR to this path. A walker index held one-hot in a register, as the
restore copy's bank word already is, would remove the buffer chain. This is
the better of the unit's two layouts, so it is listed in the known issues.
Its hold slack, DRC, routing and replica count meet.

| unit | commit | cells | area (um2) | utilization | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | unrouted nets | replicas | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `gs_checkpoint` | d9cd6df | 48,545 | 6,750 | 46.3% | -56.8 | +44.0 | +91.4 | +30.8 | 0 | 0 | 1,119 x 3 | missed (current RTL) |

## Measured results

All figures come from runs of the full block on the default named seeds with
the make target given. A row names the commit it was measured at, and the
rows without one were measured at 1fce555, outside CI and in builds without
coverage instrumentation. Every commit named in this section has the logic
of this version's RTL. Later commits change documents, one RTL comment, test
programs, the reference model, the Spike extension and the report scripts.
The synthesis
figures are from the OpenROAD flow's Yosys synthesis and OpenSTA on the
synthesized netlist, before placement, with ideal clocks.

| figure | result | target | make target |
| --- | --- | --- | --- |
| single-replica upsets with identical commit, AXI and time-tag traces, APB counters and log equal to the injection record | 20,000 of 20,000 (100%) on seed `upset-campaign` (6,667 on the DCT, 6,667 on the control loop, 6,666 on the device exerciser) over the 15,727 bits of the 362 voted registers, with the PPS train 2500:1000 and the phase steps of the three programs, corner cases 164 of 164 (48 upsets of the timebase and step registers at a step, 16 at a time-tag edge, 8 at the register file write-behind), the PPS controls of the three programs caught, and the four double-upset controls caught by the voted-register checker (three of them also changed their run). 9,034 s with two jobs on eight shared cores, builds included | at least 99.9% of at least 20,000 | `campaign-upsets` |
| timebase upset at a PPS step (one replica, every bit slice of the 6 timebase and step registers, the step cycle and one either side) | 774 of 774 runs with commits, events and time-tag trace identical to the fault-free run; both two-replica controls changed the run | identical | `test-top-timetag-corner` |
| double-bit errors that roll back and then match the reference (ab90c7e) | 2,001 of 2,001 (100.00%; register file 669 of 669, DTCM 666 of 666, journal 666 of 666), seed `rollback-reads`, PPS train 2500:1000 with phase steps armed by the programs; every run and each fault-free run checked against Spike on the edited commit stream and against the reference model, APB counters, PPS steps and every time-tag edge checked in every run, and the PPS controls of the three programs caught. The harness skips the journal entry that a device load reserves and fails a run whose upset it never placed. About 7 minutes with four jobs on eight shared cores, harness build included | at least 99.5% of at least 2,000 | `campaign-rollback` |
| stores of a discarded interval seen on AXI, device accesses duplicated beyond the reference model's own (ab90c7e) | 0 and 0 (same run as above), no fatal report, 36 cycles from the rollback to the first commit in every run whose first instruction after the rollback can be timed | 0 and 0 | `campaign-rollback` |
| restore time | 33 cycles from every state in which a rollback starts (proved in `test-formal-ckpt`); 36 cycles from the rollback cycle to the first commit in every rollback of `test-top-rollback` and in 8 of 8 restore cases (journal, register file, kept device load), and a rollback one cycle early (37) is caught | one value, at most 128 | `test-formal-ckpt`, `test-top-rollback`, `test-top-restore-time` |
| restart after a controlled reset | the reset PC commits 6 cycles after `quiesce` falls in 12 of 12 controlled resets (six by COMMAND, six by the watchdog, with the core quiet, an AXI access outstanding, the store buffer full, a device read, an APB access or a scrub write-back at the reset) | | `test-top-reset` |
| checkpoint stalls on the DCT program | 0 of 46,202 cycles (0.00%) | under 4% | `measure-ckpt-stalls` |
| divider latency for every operand | 34 cycles between back-to-back divides in 52 of 52, with zero, overflow and extreme operands; a divide moved one cycle later is caught | one latency | `test-top-div-latency` |
| single-bit errors in the register file, journal and checkpoint banks | 134 of 134 upsets (register file 45, checkpoint banks 45, journal 44) with traces identical to the fault-free run and one correction report each | corrected, no cycle lost | `test-top-ecc-single` |
| uncorrectable ITCM word | `fatal_o` one cycle after the first fatal report, nothing from the word commits, and `FATAL_CAUSE` from the reports (bit 0 for a fetched word and a second parcel, bit 6 for a word found by the walk); the trap of an instruction from the word carries its fetch address in `mtval` (the instruction's own PC when its second parcel is in the word). The walked word is never fetched, so its run has no trap | | `test-top-itcm-fatal`, `test-top-itcm-fatal-mtval` |
| random RV32IMC programs | 50 of 50 seeds (`random-0` to `random-49`) match Spike commit for commit and pass the reference model; a draw of 400 seeds (`RANDOM_COUNT=400`) 400 of 400; an edited Spike log is rejected | | `test-top-random` |
| external interrupt entry latency | 2 cycles: a line high in cycle t gives the trap in cycle t+1 (720 of 720 entries over three AXI latency settings, and 5,981 checks in the unit bench) and the ITCM request for the handler in cycle t+2 | one constant | `test-top-directed`, `test-writeback` |
| timer interrupt entry latency | 3 cycles from the cycle in which `mtime` equals `mtimecmp` to the handler fetch request, in 43 of 43 entries and in 25 of 25 runs with a rollback around the match (18 of them trap between the rollback and its first commit) | one constant | `test-top-timetag`, `test-top-timetag-rollback` |
| time-tagged edges | every fired entry at exactly its programmed timebase value, or flagged late when that value had passed: 122 edges and 29 phase steps in the directed programs (11 of 134 entries late), 2 edges in the DCT run without PPS and 16 in the control loop and in each device exerciser run, and identical traces across a rollback with 4 edges pending and a step armed | exact | `test-top-timetag`, `test-top-workloads`, `test-top-timetag-rollback` |
| scrub revisit interval and port share | longest 262,147 cycles (DTCM word 38; ITCM 262,146, word 1197), one walk slot per 16-cycle window on each TCM (share 0.0625, slot gaps of at most 19 cycles), 76,998 walk reads on each, across eight controlled resets, with the PPS train 2500:1000 | under 2^19 cycles, one slot in 16 | `measure-scrub` |
| single-bit TCM errors, one per 1,000 cycles for two million cycles | 2,000 injected (1,008 ITCM, 992 DTCM) into the DCT and control loop program of 56 rounds with the PPS train 2500:1000; commit, AXI, trap, interrupt and time-tag traces identical to the fault-free run up to TOHOST, 1,998 corrected reports (scrubber 1,925, front end 39, load-store unit 34) of 1,986 distinct words, 12 words found twice by the scrubber a pass apart after a write-back slot, and 14 errors without a report, all in DTCM stack words between 0x2000fc88 and 0x2000fe78 that a full-word store rewrote before any read; no rollback or fatal error, counters and log equal to the injection record. The split of the reports and the 14 were read from the injection file, the event log and the commit records, because the target prints only the totals | no uncorrected read | `campaign-scrub` |
| APB counters and log against the injection record | exact in 13 of 13 runs, and in every run of the `campaign-rollback` and `campaign-scrub` rows | exact | `test-top-safety-counts` |
| checkpoint register file double-bit error to `fatal_o` | 10 to 66 cycles after the upset in the 8 random runs (66 in two of them), and 66 in 4 of 4 runs of the worst case (a walker read beside an overwrite report); the checkpoint specification states one bound of 66 cycles | constant bound | `test-top-safety-counts`, `test-top-ckpt-fatal-bound` |
| APB window writes after a fatal error around store drains and a scrub read of the same DTCM word | 180 runs at 180 distinct first-write starts (15 listed starts for each of 2 words and 6 watchdog kick positions), 2 first writes accepted and 178 refused until the core has drained, 88 runs with a drain to the word between the scrub read and the end of the first write; every accepted write reaches the DTCM at its grant, no store drains to the word after it, and the read returns the written data; a planted late kick that starts two writes at one edge is reported | performed or refused, never lost | `test-top-window-write` |
| APB window write after a fatal error with a `wfi` in W and a later interrupt with `mstatus.MIE` clear | fatal at edge 17013, write accepted at 17105, interrupt at 18439, read at 19507 returns the write, the `wfi` never commits | performed, never overwritten | `test-top-window-wfi` |
| APB window accesses around a fatal error against the drained-core rule | 100 runs over six store patterns, double-bit ITCM words, the window write kicks and six ITCM window races: every access answered by the rule as seen at the ports, each window opening at the first access at or after its bound, no commit, drain, release or AXI write after the first acceptance, no ITCM fetch after the fatal error, and eight planted copies reported | opens only once drained, never late | `test-top-window-race` |
| APB window accesses with a `wfi` on its way to W at the fatal error | 85 of 85 checks (70 runs with the fatal error on a range of edges in five nap builds, 5 ITCM races, the `wfi` position check and nine planted controls), with the `wfi` not fetched, in flight 1 to 8 cycles from W, in W, flushed by a trap after the fatal error, or woken or trapped before it; the window never opened before the `wfi` reached W, nothing behind it committed, and the `wfi` reached W within 11 cycles of the last ITCM request | W within the front end's empty bound (8 cycles) + 3 | `test-top-window-nap` |
| gate-level run of the synthesized netlist (cd6515d) | pass: from unknown state every control output (AXI valids and readies, `pready`, `pslverr`, `tt_o`, `fatal_o`) is known from cycle 4 to the end; initialization seen at cycle 16,431, 70-word APB load, RUN at cycle 16,988, the gate-level program passed at cycle 17,497 with its expected bus traffic and results; 1,442 s of Icarus on a shared machine. The four planted programs (`gls-controls`) and the two planted netlist copies (`gls-xcontrol`) were run on the same netlist and all failed as they must | every control output known after reset, one top-level program | `gls` |
| replicas after synthesis (cd6515d) | 15,428 of 15,727 protected bits survive, each as three flops; the other 299 (report registers of the checkpoint unit, the front end, the scrubber lanes and the safety manager's intake, and flag bits that no unit drives, all constant) are removed from all three replicas and named in the synthesis log | three flops for every protected bit | `synth` |
| cells, flops, area (cd6515d) | 275,439 cells, 50,355 flops, 93,781 um2 with the sixteen RAM macros; 1,578 s on a shared machine | | `synth` |
| worst setup slack at 425 MHz, slow corner (cd6515d) | +183.7 ps, no failing endpoint, worst path from `boot_run_i` through the safety manager to `s_apb_prdata` | 0 | `synth` |
| worst hold slack, fast corner (cd6515d) | +8.5 ps, from `pps_i` into the first synchronizer flops under its minimum delay | 0 | `synth` |
| coverage of the design files from the runs of `make test` (41f8590) | 543 of 543 line points and 674 of 674 branch points after the line exclusions, 77 of the 80 cover properties of the bound checkers reached and 3 excluded as unreachable; every exclusion with its reason in `dv/coverage/waivers.txt` | 90% of lines and of branches | `coverage` |
| mutation table (41f8590) | 49 rows. Each of the ten unit benches first passed unmodified, then 46 rows were killed by their unit tests, M42 was proved equivalent by eqy inside the target, and M18 and M28 survived as waived equivalents (out-of-range loop bound), in 562 s for the whole table on two cores | every row killed or proved equivalent, at most two waived | `mutants` |
| voted register proof | proved by k-induction at depth 20; the same harness fails when two replicas of one bit flip in one cycle | | `test-formal-tmr` |
| TCM port owner proofs | ITCM and DTCM owners, each with a real scrubber lane: one access per cycle, scrubber grant within its bound, one walk slot per 16-cycle scrub window, granted window writes performed, and no scrub write-back on a word written since its scrub read (DTCM) or since its scrub read by the window (ITCM); k-induction at depth 20, five must-fail tasks fail; the wrapper's read select by k-induction at depth 6 | | `test-formal-tcm` |
| front end empty signal proof | k-induction at depth 10 on `gs_frontend` alone with every input free: while empty, no fetch read in flight or sent while held, nothing loaded into D and D kept while held, empty stays high while held, and empty rises within 8 cycles of the last F1 request when D was not held; five covers reached, four planted copies each fail their assertion | | `test-formal-frontend` |
| store buffer and AXI path proofs | bounded: store buffer at 4 entries to depth 7 and at 2 entries to depth 10 (release after commit, program order, rollback keeps exactly the released stores, nothing lost or duplicated), load-store bus with a 4-entry buffer to depth 11 (valid and payload held until ready, one device access outstanding, each issued once, across rollbacks and controlled resets); three must-fail tasks fail | | `test-formal-lsu` |
| checkpoint proofs | k-induction at depth 4: the restore takes 33 cycles from every state in which a rollback starts. With journal upsets, by k-induction at depth 3: an entry with one flipped bit changes no output against a second instance without upsets, apart from its correction report; an entry with two flipped bits rolls back p + 1 cycles after the error first appears, with no bank write, release or interval end, and is reported once; an entry that a W rollback drops is never reported, a filled device load entry is applied as fatal, and the restore takes 33 cycles after a journal rollback too; 13 covers reached, and ten planted copies of `gs_checkpoint.sv` each fail their assertion (`test-formal-ckpt-planted`). A cone check of the flattened block finds no path from the rollback into the timebase's registers except the committed device requests, and finds the planted one | | `test-formal-ckpt` |
| time-tag channel proof | k-induction at depth 4: the head fires in exactly the cycle the timebase reaches its time, late only when past, push order, no loss without the overflow flag; a timebase that skips a value fails it | | `test-formal-timetag` |
| safety manager APB proof | bounded at depth 32: every transfer is answered within 7 access cycles, and a write is performed or refused with `pslverr`, never both and never neither; a must-fail task with an unstable transfer fails | | `test-formal-safety` |

## Known issues

- `gs_checkpoint` misses timing at 425 MHz by -56.8 ps of setup at the slow
  corner, the better of its two layouts (d9cd6df, the current RTL), on the
  path from the walker index through the bank read, the walker's SEC-DED
  check and repair decision into the write enable of every bank word (see
  Layout). The block is therefore not released. A walker index held one-hot
  in a register would remove the buffer chain of the binary bank select.
  Every other unit meets every criterion with the current RTL and SDC, four
  of them on routed netlists re-timed with the current SDC, and the routed
  `make block-sta` fails only on the `gs_checkpoint` walker path. A layout
  of a 47,000-cell unit takes 16 GB here, so two large units cannot route
  side by side.
- A scrub correction write-back never lands on a DTCM word written after
  its scrub read, and never on an ITCM word written through the window after
  it (proved in `test-formal-tcm`). On the ITCM a scrub write-back after a
  fetch correction of the same word is allowed, because both store the same
  codeword. That rule is asserted in simulation only
  (`write_back_matches_fetch_fix`), and no cover shows that a test reaches
  it. `test-top-window-race` races the DTCM window and six ITCM words, and
  sees releases only through the traced release port.
- A `wfi` parked in W makes the core quiet with instructions still in the
  front end, D, X and M. If the strap releases the core after a window
  write, they run as fetched before it, and a DTCM load in M returns the
  word it read before the window opened (interface specification, Where
  requests meet). No top-level test writes the window under a parked `wfi`
  and then releases the core. The reference model applies a window write
  before every load that commits after it, so it expects the window's word
  from that load too. Scratch runs outside the repository (strap fall 30 to
  60 cycles after a device marker, two seeds, zero to three instructions
  between the `wfi` and the load) showed the outcome that the interface
  specification states, and the model reported a mismatch for the load
  right behind the `wfi`. A test of the case needs that rule in the model
  first. The path from the front
  end's empty signal through `core_quiet` into the safety manager is timed
  only in the routed `make block-sta` run, where it meets.
- `test-top-run-hold` drops the strap for 1 to 8 cycles at every edge of a
  program window and checks the commits against Spike and the fault-free
  run, with lone first parcels of 32-bit instructions dropped and fetched
  again. Every run commits the fault-free stream and every AXI access once,
  but in nine timed runs of seed `run-hold-calm` (holds after edges 16429,
  16651, 16669 and 16670) the first instruction after the restart commits
  one to three cycles later than the test's cycle rule, mostly behind a
  device load waiting in W. The specification gives no rule for the restart
  timing into a stalled pipeline, so the test's rule is our own reading. The
  test runs as a known issue. Holds through the RUN command or a controlled
  reset are not swept.
- The unit layouts and the routed `make block-sta` run took their worst
  slack from a search of one path per group, which can miss a path under a
  minimum or maximum delay. Only `pps_i` has such delays, so the hold
  figures of `gs_timebase` (+40.0 and +12.6 ps) and of the routed block
  (+68.6 and +14.0 ps) can be higher than the worst. On the pre-placement
  block the same search gave +34.9 ps of fast-corner hold where OpenSTA's
  worst slack is +8.5 ps. `syn/pnr_corners.tcl` and `syn/block_sta.tcl`
  take OpenSTA's own worst slack, but the routed results were not read
  again with them.
- The neighbour budgets of the unit layouts come from one layout or
  synthesized netlist of the neighbour and go stale when it changes. `make
  block-sta` shows a budget that does not compose once every unit is routed.
  Its routed run fails only on the `gs_checkpoint` walker path. The load
  data, the late M flags and `lsu.w_wait` take splits between the routed
  figures of the two units, which go stale when either is laid out again.
  The redirect PC and
  checkpoint commit budgets come from netlists before placement with 100 ps
  added.
- The port budgets assume a top-level clock tree that balances the units'
  reference registers at each corner, which `make block-sta` models but no
  layout builds yet. The reference register is whichever register comes
  first in the unit (a RAM macro clock pin in `gs_tcm`, a checkpoint bank
  flop at the top level). The issue packet leaves `gs_decode` 201.3 ps
  after its own clock (a voted register whose replicas each drive three
  voters and the port), so no single arrival of the X request leaves both
  `gs_execute` and `gs_lsu` their placement margin. The request is split
  between the word address with the request controls (728.5 ps) and the
  region bits with the store data (794.9 ps). The split relies on `gs_lsu`
  using `x_addr[31:16]` only for the DTCM base compare within the cycle.
- `make gls` runs the netlist in zero-delay Icarus with the typical-corner
  cell models and no timing checks, so it shows reset, unknown values and
  function, not timing. Its AXI slave takes one transaction at a time with a
  fixed latency and no error response. The data outputs are checked for
  unknown values only through the handshakes and the traces. The RAM macros are our own simulation model,
  unknown until the scrubber writes them.
- Every voted register has one voter and one next-state net feeding its three
  flops, so a single flop upset is masked but a transient in that shared
  logic reaches all three replicas.
- `syn/sta.tcl` reports only the worst path of the whole block, so the worst
  register-to-register slack is not reported when a port path is worse.
- Spike checks every program except the time-tag programs, which the
  reference model checks alone. Spike does not check the interrupt cycles,
  the reads of `mip`, `mxip` and `mbuserraddr`, the pending bit of
  `mbuserr`, or device and timebase values, and the reference model copies
  the `MTIP` bit of `mip` and the value of `mxip` from the run and accepts a
  bus-error interrupt in any cycle in which it holds the error pending, so
  only the programs' own checks cover those (verification notes, Harness).
  Runs with a rollback are checked by Spike on the edited commit stream, in
  which the restore point is chosen among at most six candidates ranked by
  the length of the repeated commits, and `minstret` is not compared there.
  The reference model does not follow a reset after the first commit, so
  such runs are compared with Spike one segment at a time from the reset
  PC. Spike has no Zihpm and traps `hpmcounter3` to `hpmcounter31`, so the
  random programs do not read them, and the design's zero reads there are
  not checked at the top level.
- The reference model records a bus error when its access commits, where
  the design records it at the AXI response, and it has no rollback program
  with a bus error, so its rules for a bus error dropped by a rollback and
  for a timer trap beside a pending bus error are reached by no test.
- The handler fetch request is not visible in the top-level traces, so the top
  level measures the trap cycle, and the fetch one cycle later is measured in
  the writeback and front-end unit tests.
- The return stack repairs only its pointer on a misprediction and is not
  repaired on a trap, so a return can mispredict once after such a path.
- One fault can give more than one event in the counters. A double-bit ITCM
  word is reported on every fetch of it, a single-bit ITCM word whose
  correction write-back finds the buffer busy is reported again on its next
  read, a word that the scrubber finds right after one of its write-backs is
  reported again on its next pass, and a word read by a fetch or load and by
  the scrubber before its write-back is reported by both. The unit
  specifications state these rules, and `check_safety_counts.py` predicts
  them.
- Verilator's line coverage counts statement blocks and branch arms, not
  continuous assignments, so the line figure says nothing of `assign`
  statements.
- The store buffer proofs are bounded (k-induction and PDR did not finish),
  at 7 cycles for 4 entries and 10 cycles for 2 entries, so they do not reach
  every fill, drain and rollback order. The safety manager's APB proof is
  bounded at 32 cycles and covers the APB block alone with free inputs.
- The scrubber takes one walk slot in every aligned 16-cycle window of each
  TCM, proved and asserted per window. Two walk slots can fall closer than 16
  cycles apart, one late in a window and one early in the next (1 cycle apart
  on the ITCM, 13 on the DTCM).
- The ITCM owner proof assumes no redirect and fetch held while a window
  request waits, which holds because the window is only open while the core
  is held or stopped.
- The load-store unit itself does not keep a controlled reset away from an
  owed device write. The safety manager's reset sequence waits for
  `stores_idle`, and a drain that does not finish ends in a fatal error
  instead, so this meeting cannot happen in the block.
- After a fatal error with an AXI write that never completes, the TCM window
  stays closed, because it opens only once every released store has drained.
  Only `rst_ni` opens it then.
- Single-replica upsets of the three flag registers are counted as corrected
  events of the safety manager's unit, not of the unit whose flags they hold.
- The reference model drops the bits made known by a set or clear of an
  unknown `mcycleh` when `mcycle` is written while its low half is still
  unknown (except in the very next cycle), because a carry out of the low
  half cannot be ruled out, so those bits go unchecked.
- A change of `boot_run_i` while `init_done` is high reaches `core_run` one
  cycle after it reaches `STATUS` bit 0 and the load window, because the
  strap is registered before `core_run` and read directly by the other two.
  `test-safety` seldom tells the registered strap from the strap itself
  (about 1% of its resets leave `init_done` high in the first cycle).
- The proof of the TCM wrapper's read select uses our own model of the RAM
  macro and reaches into `gs_tcm` by hierarchical names. Its target has no
  must-fail task. Four faults planted in copies of `gs_tcm.sv` were caught
  by it in a run that no make target repeats.
- The checkpoint unit's rollback, discard and release ports are copies of
  its internal signals. The restore proof shows they are equal under the
  rule that the writeback stage never requests a rollback during a restore,
  which only the checker and the proof's assumption cover.
- The reference model prints its count of device accesses only for runs it
  follows to the end. A run that diverges still fails, but adds nothing to
  the duplicated-access figure of `campaign-rollback`.
- `dv/scripts` holds about 7,700 lines of Python and `dv/model` about
  1,300 more, `top_tests.py` about 3,550 of them. The scripts share one
  harness runner, event reader and command table, and the bulk is the test
  rules themselves: the drain, access and branch checks, the rollback window
  tests, the window race and nap tests, and the core hold test
  (`run_hold.py`, about 330 lines). Moving the rollback edit of the commit
  stream for Spike into the reference model would be the next large cut.
- The reference model's rule for an interrupt in a rollback cycle (design
  review, row 45) follows the writeback specification and is checked
  against Spike, but it was not written from an independent reading of the
  specification.
- `measure-ckpt-stalls` reads the stall count of `campaign.py` only, and no
  test shows that the count can be non-zero, so its 0.00% cannot be shown to
  fail. `campaign-rollback` counts a run that matches without a rollback as
  matched, not as a miss, so such a run lowers the rolled-back count without
  failing.
- `.ci/run` takes 48.3 minutes on two cores (41f8590), past the half-hour
  aim for CI. It was not timed on idle cores in this version.
- `make test` runs the top-level tests on one job server of `$(JOBS)` jobs,
  and several of them start `$(JOBS)` runs of their own, so up to the square
  of the job count of harness processes can run at once. Memory stayed
  within the machine on two and eight cores, but it is not bounded.
- A marked consumer waits in D while M or W holds. With the current pipeline
  control every hold of M or W also holds X, so at the top level this wait
  never changes a cycle, and only `test-decode` drives it apart from the X
  hold.
- An AXI memory load whose bytes all come from the store buffer is not
  forwarded from M, so its consumer waits until the load reaches W. The
  hazard table allows it.
- A journal entry with a double-bit error that a rollback requested by W
  drops at its decode is not reported, as the checkpoint specification
  states. No top-level test places such an entry at its decode in a W
  rollback cycle, because the decode cycle is not seen at the ports. The
  `double` task of `test-formal-ckpt` proves that such an entry is never
  reported, and `cover_double_dropped_at_decode` reaches one.
  `check_safety_counts.py` refuses a checkpoint report of an entry that such
  a rollback dropped, and a journal report later than the checkpoint
  specification's window, which only the planted controls of
  `test-top-ecc-single` show.
- The journal upset proofs of `test-formal-ckpt` upset journal entries only,
  never bank words. They replace the journal entry decoders with a contract
  that the `decoder` task proves, and the single-bit task also replaces the
  bank coders of both instances. The double-bit task allows one upset per
  trace. `test-formal-ckpt` takes about four minutes on two jobs, and
  `test-formal-ckpt-planted` runs outside `make formal`.
- The balance of `make block-sta` aligns only the reference registers,
  assumes equal early and late
  arrivals at a corner, and replaces each unit's wire from its clock port to
  its first clock buffer.
- A unit asks its outputs to hold 20 ps past its reference edge, while its
  neighbours assume 30 ps, so the two hold budgets of a port differ by 10
  ps. The routed outputs arrive at least 51.6 ps after the edge at the fast
  corner (`make pnr-ports`).
- `test-top-window-write` sweeps its first window write over 180 starts,
  but only 2 of them are accepted (word 193, at two kick edges). The other
  178 are refused until the core has drained, so its checks of an accepted
  write against a later drain rest on those 2 runs and on
  `test-top-window-race`.
- `test-top-scrub-drain` counts walk reads that meet a drain coarsely:
  moving the walk by one window still gives 36 meetings, and only a shift of
  two windows is caught.
- `test-top-strap-window` stops the core on the strap in eight rounds,
  reads and writes one DTCM word over the window and runs the core again
  without a reset. The test does not show whether a load was held in the
  buffer at any of its holds, so a load meeting a word that the window
  changed after the load was buffered is checked only by the unit case
  `window_held` of `test-lsu`.
- The PPS synchronizer does not flag a second-stage split while the first
  stage already agrees on a level other than the last synchronized one,
  which is how a `pps_i` change in the aperture of the three first flops
  looks. An upset that looks the same is not counted: for a clean change
  first sampled at edge k, an upset of a first-stage flop in cycle k-1 or k,
  or of a second-stage flop in cycle k or k+1. After a split at edge k, a
  first-stage upset in cycle k+1 can be counted twice, and a pulse or gap of
  one sample whose change splits the first flops raises one flag with no
  upset. The voted level and the edge cycle are right in every case
  (timebase specification, synchronizer error flag). Synthesis also puts one
  reset gate in front of the three first flops.
- `syn/tmr_count.py` counts only the replicas of `gs_tmr_reg`, so it does
  not check the three chains of the PPS synchronizer. The routed netlist of
  the `gs_timebase` layout (53c9a4c) holds six synchronizer flops, but no
  make target counts them.
- The SDC bounds the spread of `pps_i` over the three first synchronizer
  flops to 300 ps with a maximum and a minimum delay, which OpenSTA accepts.
  The layout of `gs_timebase` meets with them at both corners.
- After a drain time-out the store buffer has forgotten the AXI writes that
  are still owed, so a later read of the same word is not held behind them.
  Only a fatal error leads there, and the core does not run again before
  `rst_ni`. `read_apart_from_write` leaves such writes out too.
- The pipeline decisions in the glue of `gs_core` get 100 ps before
  placement and take up to 95.4 ps (`pipe.hold_x`) and 149.4 ps
  (`pipe.hold_d`, inside the decode stall budget), with no wire, and the W
  redirect drives every flush port and the redirect PC select, which no unit
  SDC loads as it is loaded in the block. `ckpt.close_req`, `event_o` and
  `lsu.bus_error_ack` keep the default 40% budget on both sides although
  they run through a unit in one cycle. Each arrives before 941.2 ps before
  placement, but no budget holds it there.
- The split ports `redirect_o` and `stall_o` of `gs_execute` and
  `lsu.x_stall` of `gs_lsu` have exactly +100.0 ps before placement, the
  margin that their budgets add.
- An interrupt trap taken with W empty after a fatal error, with fetch
  stopped, leaves the core quiet. It writes no memory and closes no
  interval, and `test-top-window-nap` follows that rule (writeback
  specification, interrupts). The test sees W only through fetch requests
  and commits, so an instruction that waits in W and is then killed by a
  trap is not seen as activity.
- The `axi-order` check pairs stores with AW handshakes in commit order,
  which a rollback that discards stores would break, and the `fence-order`
  runs of `test-top-directed` time reads by their handshake, not by the edge
  their valid rose. The harness's AXI latency applies to reads and writes
  alike. In `test-top-axi-release` one case of the sweep reaches the read
  decided beside the write, and a change of pipeline timing could move it
  out of the sweep without the test noticing.
- The reference model applies accepted window writes to the DTCM only, and
  a rollback does not undo them. It does not model strap holds. The holds of
  `test-top-strap-window` are placed at fixed cycles taken from runs of the
  same program, and the test fails when its store has not committed before
  the first window read.
- The restore copy writes its correction back a cycle after the read. A
  second single-bit upset of the word in that cycle is tested
  (`restore-writeback-upset` of `test-checkpoint`), a two-bit upset there is
  not, and the formal proofs of `test-formal-ckpt` never upset bank words.
- The harness sees a journal entry as written only when its contents change,
  so a journal upset of `campaign-rollback` can land a few cycles after the
  drawn cycle (656 of 666 one cycle late, one 19 cycles late). Only the
  campaigns fail a run whose upset the harness never placed.
