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
2. ``rst_ni`` is held low for 8 cycles, then rises with ``boot_run_i`` high
   and ``hart_id_i`` zero.
3. Once the scrubber has initialized both TCMs, the program image is placed,
   by default through test access and optionally over the APB window (see
   "Scrubbing, resets and the safety manager").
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
queues. The AXI memory keeps its contents, while the TCMs are initialized again
and the program is placed again. The commit log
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
       ``<edge> write <addr> <data> [strb=<mask>]``, started after that
       edge. A write drives ``pstrb`` with the mask, 4'hF without one, and a
       read drives it zero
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
   * - ``apb``
     - ``write``, ``addr``, ``data`` (read or written), ``strb`` (as
       driven), ``slverr``
     - each completed transfer at the edge that sampled ``pready``
   * - ``checker``
     - ``path``, ``fired``
     - the voted-register checker of a register that a run upsets in two
       replicas on purpose, after the edge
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
fault-free one. A run is identical when ``commits.log`` and ``tt.log`` match
byte for byte and the ``commit``, ``devret``, ``trap``, ``rollback``, ``axi``,
``tt``, ``fatal``, ``irq``, ``check`` and ``end`` lines of ``events.log``
match with their cycles. With ``--apb-dump`` every run, the fault-free one
included, dumps the safety manager's counters and log over APB after TOHOST
(``+apb_dump``), and ``dv/scripts/check_safety_counts.py`` must find them
equal to the run's injection record. The dump takes longer when the log holds
more entries, so with it the three traces are compared up to the AXI write of
TOHOST, and the run must still end in a pass.

Random upsets are drawn from a generator seeded with the hash of the campaign
seed. Each picks a register with a weight equal to its width, then a bit, a
replica and a cycle between the release of ``rst_ni`` and the end of the
fault-free run, all uniform. The corner cases are drawn from the fault-free
run of the corner program, which must take interrupts and program time tags:

- a PC replica upset (a ``gs_tmr_reg`` with ``pc`` in its instance name) in
  each of the seven cycles up to the commit of a taken branch while an
  ``irq_i`` line is high,
- two replicas of one bit upset in successive cycles, in the core and four
  times each in the timebase, the scrubber and the safety manager,
- an upset of the timebase or of the firing channel's registers in each of
  the four cycles before a time-tag edge, at four edges,
- with ``--apb-dump``, a safety manager upset in the three cycles up to an
  APB read of the dump, at twelve reads,
- a scrubber lane upset in each cycle of one 16-cycle port window, twice.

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

The harness build binds ``gs_tmr_reg_checker`` to every ``gs_tmr_reg``, so
each voted value is compared with a fault-free shadow in every run, and a
checker that fires ends the run as a failure. The harness turns off
Verilator's abort on a failed assertion, so such a run still closes its trace
files.

Four control runs flip two replicas of one PC bit in the same cycle, which
defeats the vote on purpose. The harness raises the assertion limit by one for
that register and expects its checker to fire at the next edge. It then
clears the checker's ``shadow_valid_q`` (public through
``dv/monitors/gs_tmr_checker.vlt``), which silences that checker until the
next system reset, and writes a ``checker`` event with the path. A checker
that does not fire fails the run, and every other checker keeps stopping it.
The campaign fails when a control run has no ``checker`` event, and also
when none of the four changes the run, because the upsets would then not be
reaching the design. Every miss is printed with its program, its upsets
(cycle, register, replica, bit) and the first differing line.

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
     - 60 random single upsets over the smoke, ``isa_irq`` and control loop
       programs, the corner cases on the control loop and the controls
     - every run is identical to its fault-free run
   * - ``campaign-upsets``
     - 20,000 random single upsets over the DCT, the control loop and the
       device exerciser, the corner cases on the control loop
     - at least 99.9% identical and every corner case identical

``campaign-upsets`` is not part of ``make test``. A DCT run takes about 7 s
from reset. With forked runs the whole campaign took 82 minutes at six jobs on
eight cores that were also running a synthesis and the CI tests.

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

A DTCM load data error in the directed cases is an upset of the word from
five cycles before the load commits in the fault-free run to one cycle after,
so the replayed load reads the word clean.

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
   * - checkpoint bank word, six places, 10 to 160 cycles after the first
       commit
     - ``rollback-bank``
     - ``ERR_FATAL`` from the checkpoint unit with ``{b, r}`` and ``fatal_o``
       within 64 cycles, the core stopped before TOHOST, every commit before
       the stop one of Spike's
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
wanted offset. The run is checked by the reference model, because Spike
follows the design's interrupts only in a run without rollbacks. The test also edits the last interrupt run twice, a
register value of the first commit after the rollback and the rollback PC
moved back one commit, and the model must report a rollback target mismatch
on both.

``campaign-rollback`` draws 2,001 double-bit errors on the seed
``rollback-reads``, one third each in the register file, DTCM load data and
the journal. The DCT is checked against Spike, and the control loop and the
device exerciser against the reference model, because Spike follows the
design's interrupts only in a run without rollbacks. Every run is checked, and
a run that ends without a rollback counts against the share. A rollback never
moves the timebase, so a run whose time-tag pushes at the local port equal
those of the fault-free run must give the same ``tt.log``. A program that
computes its times from a timebase read pushes later times after a rollback,
and each edge of its ``tt.log`` must then fire at exactly a time pushed for
that output and level, with as many edges as in the fault-free run. With
``--apb-dump`` the APB counters and log of every run must also pass
``dv/scripts/check_safety_counts.py``.

Every error is drawn into a word that the fault-free run reads before anything
writes it again, so a rollback is due in every run. The bounds come from the
events of the fault-free run. An instruction reaches D only after the fourth
older instruction has committed and X only after the third, which bounds its
reads from below.

- A register error goes to a source register of a committed instruction
  (``x0`` excluded). The last write of that register before the commit, at W
  or by a device load return, must lie at least four cycles before the commit
  of the fourth older instruction. The upset cycle is drawn uniformly from two
  cycles after that write to two cycles before that commit, so the read comes
  after the upset and no write comes between them.
- A DTCM error goes to the word of a committed DTCM load when no store to that
  word commits from 300 cycles before the window to 60 cycles after the load.
  The word is upset two cycles before the commit of the third older
  instruction and restored one cycle after the load commits, so the replayed
  load reads it clean, as after an upset of the read data. A double-bit error
  that stays in the word takes a load access fault on the replay, which Spike
  does not do.
- A journal error goes to the entry of a committed register write. The
  ``journal_q[*]`` path is given the cycle before that commit, and the entry
  of a commit is written at its own edge, so the upset lands in it. Device
  loads are left out, because their slot is reserved at issue and written
  again by the return, and so are commits in a cycle with a device load return
  and commits after the TOHOST store, whose entries are never drained.

The first rule placed a register error four cycles before the reader
committed and a journal error in the next entry written after a uniform cycle.
On the seed ``rollback-campaign`` 1,891 of 2,001 runs (94.50%) rolled back and
matched, and the other 110 errors landed in state that was written again
before any read. A register was rewritten by a device load return (``ctrl_loop``
run 21, ``x14`` upset at cycle 8410 and written by a return at 8419), because
a device load reads its base long before it issues from W, or a journal slot
reserved for a device load was written again by its return (``ctrl_loop`` run
29, entry 3 at cycle 1617). The source decoder also took ``c.addi4spn`` as a
reader of ``rs1'`` instead of ``sp``.

``measure-ckpt-stalls`` runs the DCT on the seed ``ckpt-stalls`` and reports
the ``stats`` share.

Time tags and PPS
-----------------

The harness drives ``pps_i`` right after a rising edge, like ``irq_i``, so
the block samples a level driven after edge *d* at edge *d + 1*, and the
synchronized edge cycle is *d + 2*. A pulse is 16 cycles high. With
``+pps=<period>:<phase>`` the pulses start at ``phase + k * period``. With
``+pps=<period>:<phase>:<jitter>`` each start moves by a uniform draw of at
most ``jitter`` cycles either way, taken from the run's ``pps`` stream, and
the period must exceed twice the jitter by at least 40 cycles.

``gs_timetag_monitor`` is bound into ``gs_subsystem`` and reads the test
access signals ``dev`` (the local device port) and ``timebase``. In every
cycle with ``rst_ni`` high the harness compares ``timebase`` with TB as the
unit's specification gives it, and fails the run on a difference. The
monitor adds two kinds of ``events.log`` lines:

.. list-table::
   :header-rows: 1

   * - kind
     - fields
     - recorded
   * - ``ldev``
     - ``write``, ``offset``, ``data`` (zero for a read), ``strb``
     - an access accepted in the cycle before the edge
   * - ``ldevrsp``
     - ``data``, ``err``
     - a response in the cycle before the edge

``tt.log`` in the run folder has one line per change of a ``tt_o`` bit,
``<cycle> <output> <level> <timebase>``, in the order of the ``tt`` events
of ``events.log``. The cycle is the first cycle in which the output shows the
new level (one less than the edge of its ``tt`` event), and the timebase is
its value in that cycle as the unit's specification defines it. The harness
computes it from the reset, the PPS levels and the port accesses with the
same ``gs::TimebaseModel`` as the reference model, so the file does not
depend on any signal inside the unit. A forked upset run continues its own
copy of ``tt.log``.

The time-tag programs in ``dv/tests/cases/timetag`` are C programs built as
``timetag_<name>``. They include ``gs_tt.h``, which reaches the registers
through the register header. Each checks its own results and fails through
TOHOST, and each passes on the reference model alone with the pulse train
``--pps 4000:3000``.

.. list-table::
   :header-rows: 1

   * - program
     - what it does
   * - ``registers``
     - reset values, every register read, the read and write registers
       written with four patterns and read back, and the accesses that get
       an error (sub-word, unlisted offset, write of a read-only register)
       with ``mbuserr`` checked after each
   * - ``queues``
     - one entry per channel, a full queue and an overflow on one and on
       every channel, flags cleared one at a time, entries already past,
       times T to T+3 back to back, one time on every channel, and an
       earlier time queued behind a later one
   * - ``timer``
     - mtimecmp set 40 to 1,000 cycles ahead in a spin loop and in ``wfi``,
       32 compares written from zero to 31 cycles after the mtime they were
       computed from so that some land in their match cycle, MTIP pending
       with MTIE clear, and the ``time`` CSR against MTIME
   * - ``pps_step``
     - PPS count and capture, a forward step across the low word, a step
       over one pending entry and short of another, a backward step that
       delays an entry, a step armed and disarmed before its edge, and a step
       to the top of the range with entries on both sides of the wrap
   * - ``pps_sync``
     - 20 steps, each armed one cycle later when the last one was taken at
       its edge and one cycle earlier when it missed it, so the arming
       settles on the cycles in which the edge is being synchronized. A nop
       slide takes out the overshoot of the polling loop, so the arming write
       moves by exactly one cycle per round
   * - ``rollback_pending``
     - entries pending on three channels, one of them skipped by the step,
       and a step armed, while the harness upsets ``s2`` before
       ``rollback_use`` reads it
   * - ``rollback_timer``
     - a timer match ``timer_delay`` cycles after an mtime read, and the
       same ``s2`` upset before ``rollback_use``. The test writes
       ``timer_delay`` into a copy of the program for each run

The DCT, the control loop and the device exerciser also program the outputs,
so every campaign run has a non-empty time-tag trace. The DCT schedules two
edges on each output at fixed times, without reading the timebase back. The
control loop takes 16 timer interrupts, 1,100 cycles apart, alongside its
line interrupts, and each schedules one edge. The device exerciser pushes
two entries on each output between AXI device accesses.

``dv/model/timetag_test.py`` runs the three targets below on the harness and
the reference model. None of the time-tag programs runs on Spike, because
they read the timebase registers, which Spike does not have. A run passes
when the harness passes, the model reports no mismatch and the run reaches
the figures its case asks for.

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
     - passes when
   * - ``test-top-timetag``
     - the six programs on eight runs, ``queues`` and ``pps_step`` also
       under a jittered PPS, AXI latency 0 to 6
     - every run matches the model with at least one predicted edge, step,
       arm while an edge is synchronized, arm in the edge cycle or compare
       landing on its match where the program aims at one, every timer
       entry of ``timer`` takes 3 cycles from the match to the handler fetch
       (``timer_irq`` one cycle after the match, the trap one cycle later
       and the fetch one after that), and every edited copy of a clean run
       fails the model
   * - ``test-top-timetag-corner``
     - ``rollback_pending`` once without upsets, then one replica of every
       bit of the timebase and step registers flipped in the step cycle, the
       cycle before and the cycle after, forked from the fault-free run,
       and two controls that flip two replicas of one timebase bit in the
       step cycle
     - every single-replica run gives the same ``commits.log``,
       ``events.log`` (apart from the ``inject`` lines) and ``tt.log`` as
       the fault-free run, and at least one control changes the run
   * - ``test-top-timetag-rollback``
     - ``rollback_pending`` without upsets, then with a double-bit error in
       the register file word of ``s2`` four cycles before ``rollback_use``
       commits
     - the run rolls back while pushed entries have not yet fired and the
       step has not yet been applied, matches the model, and gives the same
       ``tt.log``, ``tt`` and ``pps`` events and PPS captures as the
       fault-free run
   * - ``test-top-timetag-rollback`` (timer)
     - ``rollback_timer`` 25 times with the match placed from 6 cycles
       before to 42 cycles after the commit of ``rollback_use`` in the
       fault-free run, in steps of 2, with the upset
     - every run rolls back, takes one timer interrupt and matches the
       model, at least one trap falls between the rollback and its first
       commit, and every timer entry takes 3 cycles from match to fetch

The edited copies come from the ``queues``, ``pps_step`` and ``timer`` runs.
One moves a ``tt`` event one edge late, one adds a ``tt`` event on the next
output, one drops the last ``tt`` event, one flips a bit of a read response,
one delays a response by an edge, one drops a push, one moves every PPS pulse
one cycle earlier, and one delays a timer trap by an edge.

These are the results of the three targets on the top with the timebase,
run with the default seeds:

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - ``test-top-timetag``
     - 8 of 8 runs pass and all 8 edited logs fail their check. The runs
       check 22,957 port responses, fire 134 entries (11 late, all of them
       by intent), match 122 output edges and apply 29 steps. ``pps_sync``
       arms 9 steps from two cycles before an edge cycle to the edge cycle,
       3 of them in the edge cycle itself, and ``timer`` lands one compare
       on its match
   * - timer interrupt entry latency
     - 3 cycles from the first cycle with mtime at or above mtimecmp to the
       handler fetch in 43 of 43 timer entries (``timer_irq`` in the next
       cycle, the trap one cycle later). The fetch is not visible at the top
       level, so it is taken as one cycle after the measured trap
   * - ``test-top-timetag-corner``
     - 774 of 774 single-replica upsets around the step at edge cycle 23002
       give identical traces, and both two-replica controls change the run
   * - ``test-top-timetag-rollback``
     - passes. The rollback comes 4 cycles after the upset with four
       entries pending and the step armed, and the four edges and the step
       are those of the fault-free run. With the timer, 25 of 25 runs pass,
       18 of them trap between the rollback and its first commit, and all 25
       timer entries take 3 cycles from match to fetch
   * - ``test-top-workloads``
     - the DCT, the control loop and the device exerciser each give 16
       output edges, none late, all predicted by the model. The control
       loop's 16 timer entries take 3 to 5,965 cycles from match to fetch,
       because its handlers run with interrupts disabled, and each entry is
       at the predicted edge

The step cycle of the corner case is the first cycle that holds the step
value, one after the edge cycle of the first PPS edge that follows the
arming write. The registers are taken from ``+list_tmr`` by name: the
timebase and its increment (``u_tb_q``, ``u_tb_inc_q``), the step value and
its increment, the armed bit and the registered PPS level, 258 bits in all,
so the case has 774 upset runs. The replica rotates over ``a``, ``b`` and
``c`` with the bit and the cycle.

Scrubbing, resets and the safety manager
----------------------------------------

Every system reset is followed by the power-on initialization, which writes
the zero codeword into all 16,384 words of both TCMs, one word a cycle. A
program can therefore no longer be written during reset. The harness places
the TCM image after every system reset in one of two ways:

- Test access (``+load=access``, the default). ``boot_run_i`` is high. The
  image is written through test access right after edge *R* + 16,384, where
  *R* is the edge after which ``rst_ni`` rose. That edge ends the last
  initialization write, and the core can fetch from the next one. Two edges
  later the harness reads both TCMs back and fails the run on any word that
  differs from the image, which catches a zero write that comes late.
- APB window (``+load=apb``). ``boot_run_i`` is low. The harness reads STATUS
  every 64 cycles until bit 2 (``init_done``) is set, writes every non-zero
  word of the image through the ITCM and DTCM windows, checks both TCMs
  through test access, and then writes COMMAND RUN. STATUS bit 2 set within
  16,384 cycles of the release, or still clear 8 cycles after it, fails the
  run. The ``load`` event records the release edge and the edge of the RUN
  command.

A build without a scrubber (no scope with ``scrub`` in its name) has no
initialization, and the harness writes the image during the first reset as
before.

The APB master sits outside the subsystem's reset. A transfer that is in
flight when ``rst_ni`` falls stays on the bus, with the bound of 256 cycles
on ``pready`` counted without the reset cycles. Transfers from the ``+apb``
schedule start on their edge ahead of the loader and the dump.

.. list-table::
   :header-rows: 1

   * - option
     - meaning
   * - ``+load=access|apb``
     - how the TCM image is placed after each system reset
   * - ``+apb_dump``
     - once TOHOST is written, read the registers and drain the log into
       ``apb_dump.log``, then end the run
   * - ``+apb_dump_at=<edge>``
     - start the dump at that edge whether or not TOHOST was written, and end
       the run with status ``dumped`` (for runs that stop on a fatal error)
   * - ``+tcm_trace``
     - write ``tcm.log``

The dump reads ID, STATUS, FATAL_CAUSE, the 36 counters, LOG_LOST and
LOG_COUNT. While LOG_COUNT is not zero it reads LOG_INFO, LOG_ADDR and both
stamp words, writes LOG_POP and reads LOG_COUNT again, at most 64 times. It
ends with LOG_INFO and LOG_LOST of the empty log. Each line of
``apb_dump.log`` is one transfer, ``cycle=<edge> reg=<name> [entry=<n>]
addr=<offset> data=<value> slverr=<0|1>``, where the edge is the one that
sampled ``pready``. An error response on a dump read fails the run.

Scrubber monitor
~~~~~~~~~~~~~~~~

``gs_scrub_monitor`` is bound to ``gs_scrubber`` and reads only its ports.
Every valid report on ``event_o`` becomes an ``error`` event, like the
reports of the core. From each release of ``rst_ni`` it checks that both
scrub ports request and are granted a write of ``ZERO_CODEWORD`` to word *i*
in cycle *i* for *i* up to 16,383, and that ``init_done`` is low in those
cycles and high from cycle 16,384 on.

``gs_tcm_monitor`` is bound to ``gs_subsystem`` and reads the TCM ports
(``itcm``, ``dtcm``) and the scrub ports (``itcm_scrub``, ``dtcm_scrub``). It
checks that every granted scrub request is the port request of that cycle,
with the same address and write enable. With ``+tcm_trace`` it writes one
line of ``tcm.log`` per port request after the initialization,
``<edge> <i|d> <scrub|core> <r|w> <word address>``, where ``scrub`` marks a
granted scrub request. Window accesses reach the port through the scrubber,
so they are marked ``scrub`` too.

Counts against the injection record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/scripts/check_safety_counts.py <run folder>`` predicts every event the
safety manager takes after the last system reset and compares the prediction
with ``apb_dump.log``: every counter, FATAL_CAUSE, LOG_COUNT and LOG_LOST at
each read, and each drained entry. The events are:

- every ``error`` event, one event of its own unit and class,
- one ERR_CORRECTED event per unit for each edge that had a replica upset in
  that unit, however many upsets that edge had,
- each watchdog fault, from a model of the watchdog driven by the WDT writes
  of the run that completed without an error response,
- a drain time-out for a COMMAND reset that completes while an AXI write
  response is owed until after drain cycle DRAIN_LIMIT. A drain held up by
  anything not seen at the ports is not predicted, and the check then fails.

Timing follows the safety manager specification. A report sampled at edge
*n* reaches the counters and the log at edge *n + 1*. A read answers with the
register as it was in its setup cycle, so the report is seen by a read that
samples ``pready`` at edge *n + 3* or later. The unit flag of an upset
applied after edge *n* is sampled at edge *n + 2*. FATAL_CAUSE follows an
ERR_FATAL report without the intake stage. The log takes, of the events of
one cycle, the watchdog fault first, then the drain time-out, then the reports
by unit and slot, then the flags by unit. Only the first two are offered, a LOG_POP that completes
at the same edge is applied first, and every other event counts in LOG_LOST.
The stamps of the drained entries must differ from the arrival edges by one
constant, because no timebase step is made in these runs.

A replica upset is assigned to the unit of its instance path:

.. list-table::
   :header-rows: 1

   * - instance path under ``gs_subsystem``
     - unit
   * - ``u_core.u_frontend``
     - ``UNIT_FRONTEND``
   * - ``u_core.u_decode``, ``u_core.u_regfile``
     - ``UNIT_DECODE``
   * - ``u_core.u_execute``
     - ``UNIT_EXECUTE``
   * - ``u_core.u_lsu``
     - ``UNIT_LSU``
   * - ``u_core.u_writeback`` (CSRs and PMP included)
     - ``UNIT_CSR``
   * - ``u_core.u_checkpoint``
     - ``UNIT_CHECKPOINT``
   * - ``u_scrub*``, ``u_timebase``, ``u_safety*``
     - ``UNIT_SCRUBBER``, ``UNIT_TIMEBASE``, ``UNIT_SAFETY``

The read bank registers of the ITCM and the DTCM count under
``UNIT_FRONTEND`` and ``UNIT_LSU``. An upset in the unit flag registers of
``gs_core`` or of the top counts one event in every unit, and one in the
per-stage flag register of ``gs_core`` counts in no unit, as the README's
known issues say. An upset in any other register fails the check.

The script also checks the reports against the injection record. A report
of a TCM word needs an earlier error in that word, a corrected register file
report an error in that register, a checkpoint report an error in the journal
or the banks, and a rollback report any array error. Bus error reports must match,
one for one, the AXI error responses to stores and device reads and the error
responses of the local device port. A memory read error is a precise load
access fault and is not counted, and a response in the last eight cycles of a
trace may still be queued, so it is not required. A TCM word that took an error and was
neither reported nor stored to within 2^19 cycles fails the check.

Scrub rate and error campaign
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/scripts/scrub_measure.py`` takes ``tcm.log`` of one run and, for each
TCM, checks that the walk reads word 0 first and then consecutive word
addresses. It counts the granted slots in each 16-cycle scrub window, the
windows being the scrubber's own from the end of the initialization, and
requires at most one per window, no window without one, and no more slots in
the run than scrub windows begun. Any 16 consecutive cycles can hold two grants, one
late in a window and one early in the next, so that count is printed but not
checked. With ``--full`` the run must read every word twice, and the longest
time between two reads of one word (from the end of the initialization for the
first read) and the longest time any word has gone unread at the end of the
run must both stay under 2^19 cycles. Without it the script projects the
revisit interval as a pass at the measured read rate plus one window.

With ``--controlled-resets <n>`` the run also gets *n* COMMAND resets, spaced
by ``--reset-every`` cycles from the end of the initialization. Each must be
accepted and restart the program at the reset PC. Because the walk order is
checked from word 0 over the whole run, a walk that started again at a
controlled reset fails, and so does a revisit interval stretched by it.

``dv/scripts/scrub_campaign.py`` runs a program once without errors and once
with a single-bit error in a TCM word every 1,000 cycles, from 1,000 cycles
after the initialization up to the end of the program. Words are drawn
without repetition over both TCMs, so no word ever holds two errors, and the
bit is uniform over the 39 code bits. The run with errors must give the same
``commit``, ``devret``, ``trap``, ``rollback``, ``axi``, ``tt``, ``fatal``,
``irq`` and ``end`` lines, cycles included, up to TOHOST, no report other
than ERR_CORRECTED and no rollback, and its dump must pass the count check.
In the CI slice on the DCT (``--ahead``) every error goes a few words ahead
of the walk, so the walk meets each one before the program ends.

The long runs use ``scrub_load``, which runs the DCT and the control loop in
turn for a number of rounds set at build time (about 37,000 cycles a round).
Each round restarts the control loop's counters. The device FIFO continues
from the last round and across a controlled reset, so the sum of the pops is
not checked.

Reset cases
~~~~~~~~~~~

``test-top-reset`` keeps the six system resets of the smoke program and adds
the traffic program ``dv/tests/cases/scrub/reset_traffic.S`` under AXI
latency 30 to 40 with backpressure. Each of its 24 rounds makes 16 AXI memory
stores, a device store and read, two AXI loads and DTCM traffic. Its first
instructions load a run marker word in the DTCM, add one and store it back, so
a second run after a controlled reset reads one.

Each reset is placed at a point of the run without reset where one condition
holds:

.. list-table::
   :header-rows: 1

   * - condition
     - how it is found or made
   * - quiet
     - 100 cycles into a loop of about 400 cycles without bus traffic that
       follows the run marker
   * - AXI outstanding
     - a write and a read both waiting for their response
   * - buffer full
     - at least 15 committed AXI stores not yet on AW
   * - device read outstanding
     - halfway through a device read that waits more than 8 cycles
   * - APB access phase
     - for the system reset, a window write of the APB load (``+load=apb``)
       waiting for its TCM, and for a controlled reset, the STATUS read whose
       access phase is the first cycle of the reset
   * - scrub write-back pending
     - a single-bit error placed in a DTCM word 8 cycles before the walk reads
       it, and the reset 2 cycles after the read

For the three reset kinds:

- System reset, ``rst_ni`` low for 3 cycles. An ID read starts in the first
  cycle after the reset and must complete two edges later with
  ``SM_ID_VALUE``. The window write held through the reset in the APB case
  must instead complete in the first cycle after it, with ``pslverr``
  because ``init_done`` is low again. The commits after the reset must match
  Spike, and the first commit must come as many cycles after the release as
  in the run without reset.
- Controlled reset by COMMAND, written so that ``quiesce`` rises at the
  chosen edge.
- Controlled reset by the watchdog, enabled 200 cycles after the release with
  WDT_OPEN zero, action controlled reset and WDT_CLOSE set so that the late
  fault falls on the chosen edge. Kicks follow from 40 cycles after it.

After a controlled reset these must hold:

- ``safety.quiesce`` rises in the cycle after the COMMAND write completes,
  ``safety.ctrl_reset`` is high for 4 cycles after it, and ``quiesce`` falls
  as ``ctrl_reset`` ends (from the run control lines of ``tcm.log``).
- No ITCM fetch is made while ``quiesce`` is high, and the first fetch after
  it reads word 0 in the cycle ``quiesce`` falls, also when a scrub slot is
  due in that cycle, because the front end puts its first fetch after a reset
  ahead of the scrubber. The reset PC then commits the same number of cycles
  after ``quiesce`` falls in every controlled reset of the run.
- The STATUS reads, back to back from the start of the reset, complete
  without a wait state and show bit 3 set for one unbroken stretch.
- The core commits from the reset PC again and from there matches Spike with
  the run marker at one, which shows that both TCMs were kept.
- The AXI writes are the committed AXI stores in order, and the DTCM port
  writes the committed DTCM stores in order, each less at most 16 stores of
  the interval open at the reset. Every AW, W and AR has its response.
- The write-back of the scrub case happens exactly once.

Every case carries a replica upset 100 cycles before the reset and must pass
the count check on its dump, so the counters and the log survive a controlled
reset and start from zero after a system reset.

One more case sets DRAIN_LIMIT to 4 and completes a COMMAND reset two cycles
after an AXI write address whose response comes more than 24 cycles later.
``fatal_o`` must rise in the cycle after drain cycle 4, ``quiesce`` must stay
high with no ``ctrl_reset`` pulse and no commit, and the dump must show
FATAL_CAUSE bit 17 alone and STATUS bits 1 and 3.

An AXI handshake in the first cycle after a reset cannot be forced from the
slave, because the core makes no request until it has fetched. The slave is
ready from that cycle, and the port monitor checks every handshake that
follows.

Interface rules
~~~~~~~~~~~~~~~

Four more targets check rules of the interface specification that the tests
above reach without asserting them. Every expected value comes from the
specification.

.. list-table::
   :header-rows: 1

   * - target and case
     - stimulus
     - passes when
   * - ``test-spec-reset`` ``release_strap_one_cycle``
     - smoke program, ``rst_ni`` low at one edge in mid-traffic, ID read
       started in the first cycle after it
     - after each release the first fetch reads word 0 and ``core_run``
       rises in cycle 16,384 after it, the ID read completes two edges
       later, and the commits before and after the reset match Spike
   * - ``release_run_command``
     - smoke program loaded over the window with the strap low
     - the first fetch and ``core_run`` come in the cycle after the RUN
       command completes
   * - ``fatal_then_system_reset``
     - watchdog enabled with action fatal and WDT_CLOSE set so that the late
       fault falls halfway through the program, then ``rst_ni`` low for 2
       cycles
     - ``fatal_o`` and the fall of ``core_run`` in the cycle after the fault,
       no TOHOST before the reset, STATUS, FATAL_CAUSE, WDT_COUNT, the log
       entry and COUNTER(8, 2) as specified, a later kick without error, then
       in the first cycle after the reset FATAL_CAUSE, STATUS, WDT_CTRL,
       LOG_COUNT, LOG_LOST and the counter at zero, DRAIN_LIMIT at 4096, no
       second rise of ``fatal_o``, and a run that passes and matches Spike
   * - ``ctrl_reset_timebase``, ``ctrl_reset_timebase_late``
     - ``dv/tests/cases/reset_edge/timebase_keep.S``: each run reads TB and
       ``mtime``, the first queues a rising edge on output 0, a COMMAND reset
       restarts the core, the second queues a falling edge
     - both reads differ by the cycles between them, and both edges lag their
       programmed TB by the same number of cycles
   * - ``first_interval_system``, ``first_interval_system_late``,
       ``first_interval_controlled``
     - ``dv/tests/cases/reset_edge/first_interval.S``: a system or COMMAND
       reset in mid-run, then a double-bit error in the zero codeword of
       x31 before its first read after the restart
     - one rollback, to the reset PC, after the error, and x31 reads zero
       after it
   * - ``ctrl_reset_axi_outstanding``, ``ctrl_reset_device_read``,
       ``ctrl_reset_buffer_full``
     - traffic program with a COMMAND reset at a point with AXI transfers
       owed, STATUS read back to back through the sequence
     - every AW has its W and B and every AR its R before ``ctrl_reset``
       rises, no AXI handshake while it is high, and the STATUS reads
       complete without wait state or error
   * - ``test-spec-axi-order``
     - ``dv/tests/cases/axi_order/partial_store_load.S`` (partial stores to
       AXI memory words and a whole-word load 0 to 3 instructions later,
       with and without a device read between them) at AXI latency 0, 0 to
       6, 4 to 24 and 0 to 60
     - harness, model and Spike pass, and no AR to a word is sent while an
       older store to it is on AW without its write response, with at least
       24 such meetings per run
   * - ``test-spec-irq-wait``
     - ``dv/tests/cases/irq_wait/irq_wait.S``: an interrupt line swept over
       bursts of 20 AXI stores, device stores and PMP address writes, at AXI
       latency 0 to 6, 4 to 24 and 10 to 60
     - harness, model and Spike pass, every trap comes two edges after the
       line, the instruction at ``mepc`` commits after the handler, and at
       least 10 interrupts meet a store and 4 a PMP write held in W
   * - ``test-spec-fetch-scrub``
     - ``isa_branch`` and the control loop with the TCM trace
     - every ITCM walk slot is granted within its window, every cycle it
       waits carries a core fetch, and at least 10 slots per run wait

A load behind a store that is not yet on AW takes the store's bytes from the
buffer and may send its read, because the rule covers a write that waits for
its response. Such reads are counted but not checked.

Safety counts and the fatal output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test-top-safety-counts`` runs the smoke program with a dump:

- without upsets, where every counter reads zero and the log is empty,
- with 30 replica upsets over every unit that has a rule, on 29 flag cycles
  (two in one unit on one edge, two units on one edge, one unit on two
  successive edges), which fills the log and loses the rest,
- with single-bit errors in ITCM words 4 and 9 and DTCM words 2 and 6 at the
  start of the walk, each of which must be reported as corrected,
- with the watchdog enabled with WDT_CLOSE 150 and action fatal and never
  kicked in time, where ``fatal_o`` must rise in the cycle after WDT_COUNT
  reaches 150, FATAL_CAUSE must read bit 16 alone, and the kicks that follow
  must add no event,
- eight times with a double-bit error in a checkpoint bank word at a drawn
  register, bit pair and cycle, dumped 200 cycles later.

A bank error must give an ERR_FATAL report of the checkpoint unit naming the
word, ``fatal_o`` at the next edge, STATUS bit 1 and FATAL_CAUSE bit 5. The
bound is 66 cycles from the upset edge to the edge that first samples
``fatal_o`` high: the error is present from the next cycle, the checkpoint
unit reports it within 64 cycles, and ``fatal_o`` follows the report by one.

``test-top-counter-saturation`` drives COUNTER(6, 0), the scrubber's
corrected count, past 0xFFFF. It runs ``dv/tests/cases/counters/spin.S``, an
ALU loop without memory traffic, and upsets one replica bit of the scrubber
timer in every cycle from edge 100 to 65,633, which leaves the counter at
0xFFFE. Both scrub lanes then report word 3080, given a single-bit error in
each TCM, at edge 65,675, so the counter takes two events at 0xFFFE. The
timer upsets start again for 1,000 cycles, a second word pair is reported,
and replicas of the counter itself and of LOG_LOST are upset while it holds
0xFFFF. The case file also gives every other unit one to eight flag cycles
and upsets each flag register once. The schedule reads the counter before,
across and after the crossing (back to back around it), LOG_LOST and the
other counters, and once no event arrives it writes LOG_POP with nine
partial or zero strobes and two full ones. The dump starts at edge 67,200.

The test runs ``check_safety_counts.py`` with ``--bus``, which also checks
every read of the counters and the log on the bus, takes the pops from the
bus and fails any write with a partial strobe that got no error response.
``--saturated 6,0 --step-over`` further requires that the counter take more
than 0xFFFF events, that it be read below 0xFFFF and twice past saturation
with events taken in between, and that the edge on which it reaches 0xFFFF
carry it past that value. The harness run must end with status ``dumped``
and no failure.

``test-top-apb-load`` loads ``dv/tests/cases/apb_load/apb_load.S``, which
keeps code at the top of the ITCM and a table in the DTCM, over the window
with ``boot_run_i`` low and checks it against Spike. Its schedule adds
transfers with known answers: a window read before ``init_done``, RUN with a
wrong key, a write to ID, an unmapped offset, an unaligned window read during
the load, and a window write and read while the core runs, all with
``pslverr``, and ID and STATUS reads. During the load it also reads DTCM word
``0x3000``, given two bad bits after the initialization (``pslverr`` and
``prdata`` zero), word ``0x3001``, given one bad data bit (the corrected
zero), and ITCM word 0 once it is written (the image word). The smoke program is then loaded the
same way, once plainly and once with a system reset after it runs, which must
load it again.

``test-top-apb-regs`` walks the register map with four schedules in
``dv/tests/cases/apb/`` and checks every APB transfer of the run (the
schedule, the loader's polls and window writes, and the dump) against a
reference of the register map in ``dv/scripts/apb_regs_check.py``, written
from the interface and safety manager specifications. ``core_held`` loads the
smoke program over the window with ``boot_run_i`` low, ``core_running`` runs
the DCT with the strap high, and ``reset_traffic`` adds two system resets,
the first one in the access phase of a write. ``strobes`` loads the DCT over
the window with the strap low and writes with partial and zero strobes,
first with the core held and again while the program runs. The other three read every
register after reset, write every writable register with all ones, zeros and
both alternating patterns and read it back at once, write every read-only and
16 unmapped or unaligned offsets, send eleven bad COMMAND words, kick the
watchdog while disabled, with a wrong key and at WDT_COUNT equal to WDT_OPEN,
lock it, pop an empty log, and invert every ``paddr`` and ``pwdata`` bit from
one transfer to the next. Most transfers follow each other with no idle
cycle. The reference also requires two edges for every register transfer and
no ``fatal_o``. Every write with ``pstrb`` other than 4'hF must be answered
with ``pslverr`` and change nothing, which ``strobes`` checks with all 15
such masks on DRAIN_LIMIT and with each single byte lane, its complement and
zero on WDT_OPEN and WDT_CLOSE, each write read back at once. It also sends
an enabling WDT_CTRL word, RUN and controlled-reset commands, watchdog kicks
(enabled and disabled), LOG_POP, and window writes while the core is held,
all with partial strobes, and reads STATUS, WDT_COUNT or the word after
them. The reference checks that the logged ``pstrb`` is the one the schedule
gives. Watchdog faults and non-empty logs are left to
``test-top-safety-counts`` and ``test-top-counter-saturation``.

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``test-top-reset``
     - the cases above
   * - ``test-top-safety-counts``
     - the count runs and the bank errors
   * - ``test-top-apb-load``
     - the APB load runs
   * - ``test-top-apb-regs``
     - the register walk, seeds ``apb-regs-core-held``,
       ``apb-regs-core-running``, ``apb-regs-reset-traffic`` and
       ``apb-regs-strobes``
   * - ``test-top-counter-saturation``
     - the saturation run, seed ``counter-saturation``
   * - ``test-top-scrub-slice``
     - the rate check on the DCT (projected revisit), again with six
       controlled resets 5,000 cycles apart, and the error run on the DCT with
       every error placed ahead of the walk and the count check, seeds
       ``scrub-slice``, ``scrub-slice-resets`` and ``scrub-campaign-slice``
   * - ``measure-scrub``
     - the rate check with ``--full`` on 17 rounds of ``scrub_load`` with
       eight controlled resets 50,000 cycles apart, seed ``scrub-measure``
       (outside CI)
   * - ``campaign-scrub``
     - 2,000 single-bit errors over two million cycles of 56 rounds of
       ``scrub_load``, seed ``scrub-campaign`` (outside CI)

Results of these runs on the default seeds:

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``test-top-reset``
     - 26 of 26 cases pass: six system resets of the smoke program, the 18
       cases of the traffic program, the drain time-out and the restart
       latency. In all 12 controlled resets the first fetch reads word 0 in
       the cycle ``quiesce`` falls (in one of them a scrub slot was due in
       that cycle), and the reset PC commits 6 cycles after ``quiesce``
       falls
   * - ``test-top-apb-load``
     - 3 of 3 runs pass, the twelve probes included
   * - ``test-top-apb-regs``
     - 4 of 4 schedules pass, 1,182 schedule transfers and 1,181 loader and
       dump transfers checked, 167 writes with a partial or zero strobe among
       them, each refused
   * - ``test-top-counter-saturation``
     - passes. COUNTER(6, 0) takes 66,538 events and reads 0xFFFE up to edge
       65,676, then 0xFFFF in 12 reads while 1,002 more events arrive. The
       other counters, LOG_LOST (66,577 at the dump) and the 14 drained
       entries match the prediction. Run and check take 13 s with the
       harness built at -O2 and 38 s with its C++ built at -O0
   * - ``test-top-safety-counts``
     - 12 of 12 runs pass. A checkpoint bank double-bit error raised
       ``fatal_o`` 7 to 52 cycles after the upset over 8 runs, against the
       bound of 66
   * - ``test-top-scrub-slice``
     - one slot per scrub window on both TCMs and a projected revisit of
       262,027 cycles on the DCT, the walk order kept across six controlled
       resets, and 29 of 29 errors reported and counted exactly
   * - ``measure-scrub``
     - longest revisit 262,146 cycles on the ITCM and 262,147 on the DTCM
       over 75,013 walk reads each (more than four passes) across eight
       controlled resets, one slot per scrub window, against 2^19 (524,288)
   * - ``campaign-scrub``
     - 2,000 errors from cycle 17,393 to 2,016,393 of a 2,649,190-cycle run.
       Commit, AXI, trap, time-tag and interrupt traces identical to the
       fault-free run, only corrected reports (frontend 30, load-store 41,
       scrubber 1,934), and the 2,005 events match the APB counters and log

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
         --device=gs_local_devices --extension=gs_hart --pc=0x10000000 program.elf

The plugin maps the device model at ``0x8000_0000``. It ends Spike when
TOHOST is written, before Spike prints the commit line of that store.

The same library holds the extension ``gs_hart``, which wraps every
instruction and gives Spike the block's view of the hart:

- A data access to the ITCM takes a load or store access fault, and a fetch
  outside the ITCM takes an instruction access fault.
- ``mie`` keeps only ``MTIE`` and ``MEIE`` writable, and ``mxie`` (``0x7C0``)
  is a plain read and write register.
- ``minstret`` and ``instret`` read without the boot ROM instructions, which
  Spike counts.
- In M mode ``wfi`` commits as a no-op, because Spike would otherwise sleep
  until its own ``mip`` wakes it, and nothing raises that.

Spike has no model of the interrupt lines, the bus error or the cycle, so
``run_top_test.sh`` hands it the ``events.log`` of the harness run in
``GS_SPIKE_EVENTS``, and Spike follows the design there:

- An interrupt is taken before the instruction at which the design took it,
  counted in commits from the reset PC, with the design's ``mcause``. Spike
  checks that the design's ``mepc`` is that instruction, that the interrupt
  was enabled (``mstatus.MIE`` in M mode, ``mie.MEIE`` and the ``mxie`` bit
  for a line, ``mbuserr[0]`` for the bus error, ``mie.MTIE`` for the timer),
  that the line was high in the cycle before the trap, and that no line of
  higher priority was high and enabled.
- A device read returns the data of the next device read beat seen at the
  AXI port, and an error response on a device access is no fault, because
  the design raises the bus error interrupt for it.
- A read of the local device region returns the next read response of the
  design's local port (``ldevrsp``), and a write there has no effect that
  Spike can see. Without a trace the region reads as zero.
- A read of ``mip``, ``mxip`` (``0xFC0``), ``mbuserr`` (``0x7C1``) or
  ``mbuserraddr`` (``0xFC1``) returns the value that the design committed for
  the same instruction.
- At TOHOST every interrupt of the trace must have been taken and every
  device read beat used, otherwise Spike fails.

The rollback runs call the runner without a trace, so Spike keeps its own
view there. A run with a system reset after its first commit cannot be
followed, and the runner refuses its trace.

Spike therefore checks where the interrupts are taken only against the
architectural rules above. These remain outside its reach:

- the cycle of an interrupt entry and its latency, and whether an interrupt
  that was pending and enabled was taken at all, which the reference model
  checks from the injection schedule and the line levels,
- the values of ``mip``, ``mxip``, ``mbuserr`` and ``mbuserraddr``, which
  depend on the cycle of a line change or of an AXI response,
- the device values themselves and the timebase, mtime and time-tag
  registers, which the harness's device model and the timebase produce and
  the reference model computes again,
- the commits of a run with rollbacks, which ``rollback_check.py`` compares
  with Spike after it has dropped the discarded intervals.

Spike first runs five instructions of its boot ROM at ``0x1000``, which write
``x5``, ``x10`` and ``x11``. The comparison starts at the first commit at
``0x1000_0000``, and a program must not read these registers before writing
them.

The comparison script ``dv/scripts/compare_commits.py`` compares the two logs
line by line: PC, instruction, register write and store address and value.
The value of a register read from ``mcycle``, ``cycle``, ``time`` or their
high halves is masked. A missing TOHOST store at the end of the Spike log is
expected.

Coverage
--------

``make coverage`` rebuilds every unit bench and the harness with Verilator's
``--coverage-line --coverage-user`` in ``$(BUILD)/coverage``, runs the unit
and top-level targets with one coverage file per simulation, merges them with
``verilator_coverage`` and prints line and branch points per RTL file from
``dv/scripts/coverage_report.py``. Points of one source line reached through
different hierarchies (unit bench and harness) are merged by file and line.
The script fails when its totals differ from the summary that
``verilator_coverage`` prints itself. Verilator counts statement blocks and
the arms of ``if``, ``case`` and ``?:``, so continuous assignments have no
points. The run is valid only on a tree that does not change while it runs,
and it fails when an RTL file is newer than its start.

Results
-------

These are the results of the runs made so far on the real top, with the
commands above and the default seeds. Runs marked "earlier design" were made
before the timebase, the scrubber and the safety manager were in the top and
were not repeated since. ``campaign-rollback`` was run before the restore copy
wrote corrected bank words back and before a store drain stopped reporting a
DTCM upset that a load had reported, and was not repeated after those
changes.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``test-top-smoke``
     - passes and matches Spike and the model
   * - ``test-top-isa``
     - 8 of 8 programs pass on the harness and match the reference model and
       Spike. ``isa_csr``, ``isa_exceptions`` and ``isa_irq`` are now counted
       against Spike through the block's Spike extension (see "Spike")
   * - ``test-top-directed``
     - 18 of 18 pass
   * - ``test-top-workloads``
     - 5 of 5 pass, with Spike, the model and NumPy for the DCT
   * - ``test-top-reset``
     - 26 of 26 cases pass: system reset, controlled reset by command and by
       the watchdog, each quiet and in mid-traffic, the drain time-out and
       the restart latency
   * - ``test-top-rollback``
     - every case passes, rollback to first commit 36 cycles in every case.
       The ``bank_*`` cases now end in the fatal stop of the safety manager
       within the bound
   * - ``campaign-rollback`` (seed ``rollback-reads``)
     - 2,000 of 2,001 runs (99.95%) roll back and match, against a target of
       99.5%, with the APB counters and the time-tag trace checked in every
       run. The one miss is a reference-model fault (listed in the README's
       known issues), the design rolled back correctly. No store of a dropped
       interval reaches AXI, no device access is duplicated, and every
       rollback reaches its first commit after 36 cycles. The earlier seed
       ``rollback-campaign`` with the old draw rule measured 1,891 of 2,001
       (94.50%) on the earlier design
   * - ``measure-ckpt-stalls``
     - 0 of 46,019 cycles on the DCT
   * - ``test-top-upset-slice``
     - 60 of 60 random upsets and 96 of 96 corner cases identical
   * - ``campaign-upsets`` (seed ``upset-campaign``)
     - 20,000 of 20,000 random single-replica upsets identical, with the
       commit, AXI and time-tag traces compared and the APB counters and log
       checked against the injection record (6,667 on the DCT, 6,667 on the
       control loop, 6,666 on the device exerciser), and 108 of 108 corner
       cases, against a target of 99.9%. The four controls changed the run and
       each fired its voted-register checker. The share of runs per unit
       follows its share of protected bits within 0.5 points
   * - ``upset_campaign.py`` with the campaign's options on seed
       ``upset-presweep``, 2,000 runs
     - 2,000 of 2,000 and 108 of 108 identical, on the design before the
       restart fetch priority, the restore-copy write-back and the single
       DTCM report of a store drain went in
