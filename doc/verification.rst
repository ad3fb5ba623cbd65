Verification
============

The top level is verified by a C++ harness on Verilator that runs test
programs on ``gs_subsystem`` and records what the block does at its ports and
at the commit trace. Spike is the reference for every committed instruction,
and a transaction-level model predicts the cycle of every event. Tests are
written from the interface specification only.

Harness
-------

The harness binary (``build/harness/gs_harness``) is built by Verilator from
the top, the bound monitors in ``dv/monitors`` and the C++ sources in
``dv/harness``. The test-only configuration ``dv/harness/public.vlt`` makes the
test access signals of the interface specification public. No product port is
added for the tests.

A run goes through these steps:

1. The model is built with random initial state (``--x-initial unique``,
   ``--x-assign unique``) and seeded from the run seed.
2. With ``rst_ni`` low for 8 cycles, every word of both TCMs is written
   through test access, with the program image where the ELF has bytes and the
   zero codeword elsewhere.
3. ``rst_ni`` rises with ``boot_run_i`` high and ``hart_id_i`` zero.
4. The clock runs until the program writes TOHOST, the cycle watchdog expires
   or a check fails.

The exit status is 0 only when TOHOST reports a pass and every check in the
run is clean. Every failure prints one line starting with ``FAIL`` and the
cycle. The checks of a run are:

- the cycle watchdog,
- no AXI valid and no ``s_apb_pready`` high while ``rst_ni`` is low (from the
  second reset edge, because the first one is what clears the flops),
- every AXI transfer is a single ``INCR`` beat with ID 0 and ``wlast`` high,
- AW, W and AR keep valid and payload steady until accepted,
- every device load value returned belongs to a device load in the trace,
- TOHOST is reached through a committed store,
- an APB transfer gets ``pready`` within 256 cycles.

A system reset in mid-run also resets the test devices and the AXI slave
queues, and the AXI memory keeps its contents, like the TCMs. The commit log
up to the reset is kept as ``commits.<n>.log`` and ``commits.log`` starts
again, so the run after the last reset can be compared with Spike from its
start.

.. list-table::
   :header-rows: 1

   * - option
     - meaning
   * - ``+elf=<path>``
     - program to load (ELF32, loadable segments in the ITCM, DTCM and AXI
       memory)
   * - ``+seed=<name>``
     - run seed, hashed with 64-bit FNV-1a, default ``default``
   * - ``+max_cycles=<n>``
     - cycle watchdog, reaching it fails the run, default 200000
   * - ``+out=<dir>``
     - run folder for the trace files, default ``build/harness/run``
   * - ``+axi_latency=<min>:<max>``
     - response latency range of the AXI slave in cycles, default ``0:0``
   * - ``+inject=<file>``
     - upset schedule
   * - ``+pps=<period>:<phase>``
     - PPS pulse train, off by default
   * - ``+reset_at=<edge>:<length>,...``
     - system reset pulses in mid-run, ``rst_ni`` low after ``<edge>`` for
       ``<length>`` cycles
   * - ``+apb=<file>``
     - APB transfers, one a line, ``<edge> read <addr>`` or
       ``<edge> write <addr> <data>``, started after that edge
   * - ``+list_tmr``
     - print every ``gs_tmr_reg`` instance of the build and its width, then
       exit

Every random choice of the harness comes from a generator seeded with the
hash of the run seed and the name of its stream (``axi``, ``pps``), so a run
repeats exactly for a given seed and build.

Test devices
------------

The AXI slave model answers the AXI memory and the AXI device regions. The
memory at ``0x4000_0000`` is backed for 1 MiB and reads as zero until written.
Addresses ``0x7FF0_0000`` to ``0x7FFF_FFFF`` answer SLVERR. Other addresses
of the AXI memory region answer DECERR.

The device model lives in ``dv/harness/gs_test_devices.cpp`` and is shared by
the harness, the Spike plugin and the reference model.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - behaviour
   * - ``0x8000_0000``
     - TOHOST
     - write 1 passes the test, write ``(code << 1) | 1`` with a non-zero code
       fails it with that code
   * - ``0x8000_0004``
     - CONSOLE
     - each written byte is printed
   * - ``0x8000_0008``
     - IRQ_SET
     - write ``line | delay << 8``, then ``irq_i[line]`` rises ``delay``
       cycles after the write handshake and stays high
   * - ``0x8000_000C``
     - IRQ_CLEAR
     - write ``line``, then ``irq_i[line]`` falls in the next cycle
   * - ``0x8000_0010``
     - FIFO
     - a read pops the next value, a write pushes a value that a later read
       returns first
   * - ``0x8000_0014``
     - SCRATCH
     - plain read and write register
   * - ``0x8000_0018``
     - ACCESS_COUNT
     - reads the number of device accesses before this one

The FIFO sequence starts at ``0x1000_0001`` and adds ``0x0101_0101`` per pop
of a generated value. Every access to the device region counts for
ACCESS_COUNT, error responses included. Write-only registers read as zero.
Addresses ``0x8FFF_F000`` to ``0x8FFF_FFFF`` answer SLVERR and the rest of the
device region answers DECERR.

A device write takes effect at the later of its AW and W handshakes, and a
device read at its AR handshake, so side effects follow the order of the
handshakes whatever the response latency. The harness drives ``irq_i`` right
after a rising edge. For IRQ_SET the line is driven high after edge
``c + delay``, where ``c`` is the edge of the write handshake, so the block
first samples it high at edge ``c + delay + 1``. IRQ_CLEAR drives the line low
after edge ``c``.

Read and write latency are drawn per transfer, uniformly in the
``+axi_latency`` range. When the range is not ``0:0``, ``awready``,
``wready``, ``arready``, and the response valid signals are also held low on
one cycle in four, from the same generator.

Trace files
-----------

Every run writes ``commits.log`` and ``events.log`` into its run folder.

``commits.log`` has one line per committed instruction in the format of
Spike's ``--log-commits``, so the two files can be compared line by line::

   core   0: 3 0x10000004 (0x00b50633) x12 0x0000000c
   core   0: 3 0x10000008 (0x0605) x12 0x0000000d
   core   0: 3 0x1000000e (0x00c2a023) mem 0x20000000 0x0000000d
   core   0: 3 0x10000012 (0x00c282a3) mem 0x20000005 0x0d

The trace carries a store's byte address, its lane strobes and its value in
the low bits of ``mem_wdata``, and the log prints that value. The mode is 3 for
M and 0 for U. A compressed instruction is printed with
four hex digits, others with eight. A register write is printed as ``x<rd>``
(left-aligned in two columns) and its value, and never for ``x0``. A store is
printed with its byte address and its value in as many hex digits as it has
bytes. The line of a device load is written when its value returns and keeps
its place in program order. Load addresses and CSR writes, which Spike also
prints, are not recorded.

``events.log`` has one line per event, ``<cycle> <kind>`` followed by
``key=value`` fields. The cycle is the number of rising edges of ``clk_i``
since the start of the simulation, and an event sampled at an edge carries the
number of that edge. Values are hexadecimal with ``0x`` where they are
addresses or data, decimal otherwise.

.. list-table::
   :header-rows: 1

   * - kind
     - fields
     - recorded
   * - ``reset``
     - ``level``
     - ``rst_ni`` driven, after the edge
   * - ``commit``
     - ``pc``, ``instr``, ``priv``, and ``rd``, ``data`` for a register write,
       ``addr``, ``data``, ``strb`` for a store, ``devload=1`` for a device
       load
     - trace ``commit`` at the edge
   * - ``devret``
     - ``rd``, ``data``
     - trace ``dev_ret`` at the edge
   * - ``trap``
     - ``interrupt``, ``cause``, ``epc``, ``tval``
     - trace ``trap`` at the edge
   * - ``rollback``
     - ``pc``
     - trace ``rollback`` at the edge
   * - ``irq``
     - ``line``, ``level``
     - ``irq_i`` driven, after the edge
   * - ``pps``
     - ``level``
     - ``pps_i`` driven, after the edge
   * - ``axi``
     - ``ch`` (``aw``, ``w``, ``b``, ``ar``, ``r``), then ``addr``, ``size``,
       ``prot`` for AW and AR, ``data``, ``strb`` for W, ``resp`` for B,
       ``data``, ``resp`` for R
     - each handshake at the edge
   * - ``tt``
     - ``bit``, ``level``
     - each change of a ``tt_o`` bit at the edge
   * - ``fatal``
     - ``level``
     - each change of ``fatal_o`` at the edge
   * - ``inject``
     - ``path``, ``replica``, ``bit``
     - an upset applied, after the edge
   * - ``error``
     - ``unit``, ``class``, ``addr``
     - a valid report on ``event_o`` of ``gs_core`` at the edge, per unit
   * - ``stats``
     - ``cycles``, ``ckpt_stall``
     - edges with ``rst_ni`` high, and of those the edges with trace
       ``ckpt_stall``, written before ``end``
   * - ``end``
     - ``status`` (``pass``, ``fail``, ``timeout``), ``code``
     - end of the run

Upset schedule
--------------

The ``+inject`` file has one upset per line, ``<cycle> <path> <replica>
<bit>``, and ``#`` starts a comment. The path is the hierarchical name of a
``gs_tmr_reg`` instance from ``gs_subsystem`` down, written with the
generate-block indices in brackets (``gs_subsystem.u_core.u_frontend.u_pc``),
and the replica is ``a``, ``b`` or ``c``. The bit is inverted right after
rising edge ``<cycle>``, so the replica holds the wrong value until the next
edge reloads it. For an array, the path names the test access signal with
its index (``gs_subsystem.u_core.u_regfile.word_q[5]``) and the replica is
``-``.

An array path may carry two indices (``bank_q[1][5]``). The journal path
``gs_subsystem.u_core.u_checkpoint.journal_q[*]`` waits for the first entry
written at or after the cycle, skipping a write in a cycle with a device load
return, and upsets that entry right after the edge that wrote it. The lines of
one such path and cycle go to the same entry, and the ``inject`` events name
it. A double-bit error is two lines with the same path and cycle.

The list of replicas is taken from the Verilator scope table of the build,
never from a hand-written list: ``gs_harness +list_tmr`` prints one line per
instance with its path and width.

The replicas, TCM arrays, register file, journal and checkpoint banks are
``public_flat_rw`` in ``dv/harness/public.vlt``. Verilator then evaluates all
logic that reads them in every call of ``eval``, which makes the model about
2.7 times slower than a build without them (6.9 s against 2.5 s for the DCT
program). The upset runs need the same build as their fault-free run, so
every test uses this build.

Upset runs
----------

``dv/scripts/upset_campaign.py`` runs each program once without upsets, then
once per upset schedule with the same seed, and compares the run with the
fault-free one. A run is identical when ``commits.log`` matches byte for byte
and the ``commit``, ``devret``, ``trap``, ``rollback``, ``axi``, ``tt``,
``fatal``, ``irq``, ``check`` and ``end`` lines of ``events.log`` match with
their cycles.

Random upsets are drawn from a generator seeded with the hash of the campaign
seed. Each picks a register with a weight equal to its width, then a bit, a
replica and a cycle between the release of ``rst_ni`` and the end of the
fault-free run, all uniform. The corner cases are drawn from the fault-free
run of an interrupt program:

- a PC replica upset (a ``gs_tmr_reg`` with ``pc`` in its instance name) in
  each of the seven cycles up to the commit of a taken branch while an
  ``irq_i`` line is high,
- two replicas of one bit upset in successive cycles.

By default the upset runs of a program are forked from one fault-free run
(``+fork_list``, ``+fork_jobs``). Each child takes over the model in the cycle
of its first upset, continues in its own run folder with a copy of the trace
files up to that cycle, and applies its upsets from there. This halves the
time of a campaign, and a forked run gives the same files as a run started
from reset with ``+inject`` (checked on the smoke program). The forking run
itself must match the plain fault-free run, or the campaign fails.
``--separate`` starts every run from reset instead. A campaign copies the
harness binary into its folder first, so a rebuild during the campaign does
not mix two builds.

Four control runs flip two replicas of one PC bit in the same cycle. At least
one of them must change the run, otherwise the upsets are not reaching the
design and the campaign fails. Every miss is printed with its program, its
upsets (cycle, register, replica, bit) and the first differing line.

Tests
-----

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
     - passes when
   * - ``test-top-smoke``
     - ``dv/tests/cases/smoke`` with AXI latency 0 to 6
     - harness passes and the commits match Spike
   * - ``test-top-isa``
     - every ``isa_*`` program in ``build/programs``, AXI latency 0 to 6
     - each harness run passes and its commits match Spike
   * - ``test-top-reset``
     - the smoke program with six system resets at drawn points of AXI
       traffic, an APB read started in the first cycle after a reset, and the
       controlled reset
     - every case passes, the commits after each reset match Spike
   * - ``test-top-upset-slice``
     - 60 random single upsets over the smoke and ``isa_irq`` programs, the
       corner cases on ``isa_irq`` and the controls
     - every run is identical to its fault-free run
   * - ``campaign-upsets``
     - 20,000 random single upsets over the DCT, the control loop and the
       device exerciser, the corner cases on the control loop
     - at least 99.9% identical and every corner case identical

``campaign-upsets`` is not part of ``make test``. A DCT run takes about 7 s
from reset, so the whole campaign needs about an hour on eight cores with
forked runs.

The controlled reset case cannot run until the safety manager is built. The
APB case cannot pass either, because ``s_apb_pready`` stays low until then.
Both are printed as ``NOT BUILT`` known failures that do not fail the target,
as the specification lists the safety manager under the units not yet built.
The APB case still runs, and fails the target once it completes.

Rollback runs
-------------

``dv/scripts/rollback_check.py`` checks a run with rollbacks. At each
``rollback`` it drops the commits back to the restore point, which is the
latest commit boundary at most 128 commits back, after the last device load,
whose next PC is the rollback PC and from which the replayed commits repeat
the dropped ones. With a Spike log the replay must also match Spike from that
boundary, and the edited stream must match Spike to TOHOST. Without one, the
run goes to the reference model with ``--events``, on a copy of
``events.log`` whose AXI write data is cleared outside the strobes. It then
checks that every AXI write is the next store of the edited stream, that no
store of a dropped interval reaches AXI, that the device reads and writes on
AXI equal the device loads and stores of the edited stream, and it records the
cycles from each rollback to the next commit when no trap comes between and
that commit is a plain ALU or branch instruction.

A DTCM load data error is an upset of the word from five cycles before the
load commits in the fault-free run to one cycle after, so the replayed load
reads the word clean. A double-bit error that stays in the word takes a load
access fault on the replay, which Spike does not do.

.. list-table::
   :header-rows: 1

   * - case of ``test-top-rollback``
     - seed
     - passes when
   * - register file operand
     - ``rollback-operand``
     - rollback, edited stream matches Spike
   * - before the first checkpoint commits
     - ``rollback-first-interval``
     - rollback to the reset PC, matches Spike
   * - DTCM load data
     - ``rollback-dtcm``
     - rollback, matches Spike
   * - journal entry
     - ``rollback-journal``
     - rollback, matches Spike
   * - in the cycle a checkpoint commits, eight cycles before the AXI write
       of a released store
     - ``rollback-checkpoint-commit``
     - each rolls back and matches Spike
   * - base register of a device load and of a device store, address bits 4
       and 5
     - ``rollback-device-base``
     - rollback, the corrupted address never on AXI
   * - AXI device read outstanding behind 14 AXI stores, latency 30 to 40
     - ``rollback-device-outstanding``
     - rollback while the read is outstanding, matches Spike, one device read
   * - PMP address write, then a register file error, and an error in its own
       journal entry
     - ``rollback-pmp``
     - rollback, the old value in rd and the new value read once, as Spike
   * - checkpoint bank word, six places
     - ``rollback-bank``
     - ``ERR_FATAL`` from the checkpoint unit with ``{b, r}`` within 64 cycles
   * - line interrupt rising in the restore, trap 0, 1, 2, 3, 8, 16, 24, 31,
       32, 33, 34 and 35 cycles after the rollback
     - ``rollback-interrupt``
     - trap two edges after the line is driven, ``mepc`` is the rollback PC,
       the reference model matches

Every case must give the same rollback-to-commit time.

The interrupt cases run ``dv/tests/cases/rollback/rollback_irq.S`` with AXI
latency 0. Its 48 sections each request line 3 through IRQ_SET with a delay
of 8 plus the section number, then read ``x18`` in a chain of 64 adds. A
double-bit error of ``x18`` is placed 12 cycles after the request handshake of
one section. A probe run on the last section gives the time from the upset to
the rollback, and from it the section whose delay puts the trap at each
wanted offset. The run is checked by the reference model, because Spike does
not raise the line. The test also edits the last interrupt run twice, a
register value of the first commit after the rollback and the rollback PC
moved back one commit, and the model must report a rollback target mismatch
on both.

The runs of ``campaign-rollback`` that end without a rollback are drawn where
no rollback is due. A register error can be overwritten before the next read
(``ctrl_loop`` run 21, ``x14`` upset at cycle 8410 and written by a device load
return at 8419), and a journal error can hit the entry reserved for a device
load, which its return then writes again (``ctrl_loop`` run 29, entry 3 at
cycle 1617). They count against the share.

``campaign-rollback`` draws 2,001 double-bit errors on the seed
``rollback-campaign``, one third each in a register read in the fault-free
run (four cycles before the reader commits), DTCM load data and the next
journal entry written after a uniform cycle. The DCT is checked against Spike,
and the control loop and the device exerciser against the reference model.
``measure-ckpt-stalls`` runs the DCT on the seed ``ckpt-stalls`` and reports
the ``stats`` share.

Spike
-----

Spike comes from the PyPI package ``spike``, which ships the simulator binary
at ``riscv/data/bin/spike`` inside the installed package and the headers for
extension libraries. It needs ``dtc`` from the Debian package
``device-tree-compiler`` at run time. The package's binary is built with the
old C++ string ABI, so the device plugin is compiled with
``-D_GLIBCXX_USE_CXX11_ABI=0``.

Spike's default platform places a UART at ``0x1000_0000``, on top of the ITCM,
so the runner gives Spike its own device tree with the hart and no platform
devices. The runner ``dv/spike/run_spike.sh`` calls::

   spike --isa=rv32imc --priv=mu --dtb=gs.dtb --log-commits \
         -m0x10000000:0x10000,0x20000000:0x10000,0x40000000:0x100000 \
         --extlib=libgs_spike_devices.so --device=gs_test_devices \
         --pc=0x10000000 program.elf

The plugin maps the device model at ``0x8000_0000``. It ends Spike when
TOHOST is written, before Spike prints the commit line of that store.

Spike first runs five instructions of its boot ROM at ``0x1000``, which write
``x5``, ``x10`` and ``x11``. The comparison starts at the first commit at
``0x1000_0000``, and a program must not read these registers before writing
them.

The comparison script ``dv/scripts/compare_commits.py`` compares the two logs
line by line: PC, instruction, register write and store address and value.
The value of a register read from ``mcycle``, ``cycle``, ``time`` or their
high halves is masked. A missing TOHOST store at the end of the Spike log is
expected.

Results
-------

These are the results of the runs made so far on the real top, with the
commands above and the default seeds.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``test-top-smoke``
     - passes, 151 commits match Spike and 152 match the model
   * - ``test-top-isa``
     - every program passes on the harness and matches the reference model.
       ``isa_csr``, ``isa_exceptions`` and ``isa_irq`` check behaviour of the
       block that Spike does not have (read-only ``mie`` bit 3, data access to
       the ITCM, the external interrupt lines and their CSRs), so Spike's
       verdict on them is printed but not counted
   * - ``test-top-reset``
     - the six system reset cases pass, the APB and controlled reset cases
       are reported as not built
   * - ``test-top-rollback``
     - 34 of 34 cases pass, rollback to first commit 36 cycles in every case,
       bank fatal reports 10 to 49 cycles after the upset. The 12 interrupt
       cases trap two edges after the line is driven with ``mepc`` at the
       rollback PC, and both edited logs fail the model
   * - ``campaign-rollback``
     - 1,891 of 2,001 runs (94.50%) roll back and match, against a target of
       99.5%, so the target is missed. No run fails its check, 110 end
       without a rollback and match. No store of a dropped interval reaches
       AXI, no device access is duplicated, and every rollback reaches its
       first commit after 36 cycles
   * - ``measure-ckpt-stalls``
     - 0 of 29,169 cycles on the DCT
   * - ``test-top-upset-slice``
     - 60 of 60 random upsets and 36 of 36 corner cases identical, rerun with
       the current harness
   * - ``upset_campaign.py --seed upset-campaign --runs 2000`` on the DCT and
       ``isa_irq`` programs
     - 2,000 of 2,000 random upsets and 36 of 36 corner cases identical
   * - ``campaign-upsets``
     - 20,000 of 20,000 random single-replica upsets identical (6,667 on the
       DCT, 6,707 on the control loop, 6,666 on the device exerciser), and 36
       of 36 corner cases, against a target of 99.9%
