Reference model
===============

The reference model (``gs_ref_model``) is an instruction-set model of the
hart written from the interface specification. It executes RV32IMC with
Zicsr in M and U modes, with the CSRs, the 16-region PMP, the custom
interrupt CSRs, the memory map and the test devices. It is not cycle
accurate. Where timing matters it takes the cycle of each event from the
harness and predicts the cycle of the events that follow from it.

Trap causes, ``mtval`` values and interrupt enables follow the writeback
specification (Traps, Interrupts, CSR map), the decode specification (Illegal
instructions), the front end specification (Access faults) and the load-store
unit specification (Access rules).

We build it with ``make model-build`` into ``build/model-ref/gs_ref_model``.
The test devices are the shared model in ``dv/harness/gs_test_devices.cpp``,
so the model, Spike and the harness see the same device behaviour.

Standalone runs
---------------

Given only an ELF file, the model runs the program until it writes TOHOST and
exits with the program's verdict. One step is one cycle of model time, which
is used only to place IRQ_SET requests. A line requested with delay ``d`` in
step ``t`` is high from step ``t + d + 1``, and WFI skips model time to the
next rising line. ``make model-selfcheck`` runs every program this way, and
every program must pass.

.. list-table::
   :header-rows: 1

   * - option
     - meaning
   * - ``--log <file>``
     - commit log in the harness format of ``commits.log``
   * - ``--dump <symbol>``
     - print the bytes of an ELF symbol at the end of the run, as 32-bit words
   * - ``--dump-file <file>``
     - write the dumps to a file instead of standard output
   * - ``--max-steps <n>``
     - step limit, default 5,000,000
   * - ``--pps <period>:<phase>``
     - PPS pulse train of a standalone run, 16 cycles high from each
       ``phase + k * period``, as the harness drives it
   * - ``--quiet``
     - no console echo and no trap notes in the log

.. list-table::
   :header-rows: 1

   * - exit status
     - meaning
   * - 0
     - TOHOST pass, or every check of a harness run clean
   * - 1
     - TOHOST fail code, or at least one mismatch
   * - 2
     - step limit reached, or WFI with no interrupt left to wake it
   * - 3
     - usage or input file error

Checking a harness run
----------------------

With ``--events <run>/events.log`` the model replays the run and checks it
event by event. It reports the first ten mismatches, each with the cycle, the
expected value and the seen value, and exits with status 1 on any.

- Every ``commit`` is executed by the model and compared for PC, instruction,
  mode, register write and store address, data and strobes. The data of a
  device load is taken from the next ``devret`` event. A store is compared in
  the form the trace carries it: the byte address, the lane strobes and the
  value in the low bytes, as many as the store has.
- Every ``trap`` that is an exception must be the model's own exception for
  that instruction, with the same cause, ``mepc`` and ``mtval``.
- Line interrupts are predicted from the ``irq`` events. A line driven after
  edge ``e`` is sampled at edge ``e + 1``. The model samples lines at every
  edge with the enables as they are after the commit of that same edge, and
  expects the trap at the sampling edge plus the trap delay (``--trap-delay``,
  default 1). A commit at or after the predicted edge, a trap at another edge
  or another cause is a mismatch. The cause is compared as the full
  ``mcause``, interrupt bit included.
- A ``rollback`` must follow a double-bit upset of an array (two ``inject``
  events with replica ``-`` on one path). The candidates are the commit
  boundaries no more than 128 commits back whose next PC is the rollback PC,
  that lie after the last device load and that keep every device access
  already on AXI before the rollback. For each, from the latest back, the
  model replays the commits and traps that follow the rollback, up to the
  next rollback or 128 of them, on a copy restored to that boundary. The
  latest candidate whose replay matches is taken, and the model restores its
  registers, CSRs, memory and device state to it, except for the bus error
  state (see Bus errors). A rollback that no
  candidate explains is a mismatch. A rollback and a trap in the same cycle
  are taken in that order. An interrupt due at the edge of a rollback is
  predicted again from the lines sampled at the edge before, under the
  enables of the restored state, so it is expected in the rollback cycle
  only when the restored state takes it.
- A DTCM rollback marks the word of the load address it reports. An
  exception trap of a load access fault is the model's own when the load
  reads exactly the address in ``mtval``, that word is marked, and it still
  holds two upset bits from ``inject`` events. A word store clears the upset
  bits of its word. The mark is cleared by the fault, by a committed load of
  the word and by the next DTCM rollback.
- A committed instruction that reads a register holding a double-bit upset
  is reported as a missed rollback when the third commit before it came after
  the upset. Decode reads the operands once, in the cycle before the
  instruction enters X, and X takes an instruction only after the third older
  one has committed, so such a reader has read the bad word. A reader whose
  third older commit came at or before the upset may have read its operands
  first, for example while held behind a device load waiting in W, and may
  then commit or roll back. Compressed instructions are checked in their
  expanded form. A register written after its upset is clean again.
- The register file writes a commit or a device load return into the array
  one edge after the edge that ends its cycle, and in the cycle between it
  serves every read of that register from its write-behind register. An upset
  of the word right after the write edge is therefore overwritten and never
  read, so the model drops it. A device load writes its register at its
  ``devret``, which also cleans the word. The model prints how many register
  file upsets it saw and how many of them it dropped.
- At the end, the device accesses on the AXI ``aw``, ``w`` and ``ar``
  handshakes in the device region must equal the model's device accesses in
  order and number. Write data is compared on the bytes its strobes enable.
  A run that ended in a pass must have reached TOHOST in the model too.

Once the model has seen the TOHOST store, the commits that follow (the loop
that waits for the harness to stop) are not checked.

The timebase unit is checked as the section below describes. Its port
accesses must equal the model's own local device accesses in program order,
with the same offset, strobes and written bytes, and a rollback drops the
accesses of the discarded interval like the device accesses on AXI.
The model then prints the number of device accesses on both ports and how
many of them are reads or writes beyond the model's own (``devices: N
accesses on AXI and the local port, M duplicated``). ``campaign-rollback``
adds up the second figure.

Values the model cannot know are taken from the run. These are the register
writes of reads of ``time``, ``timeh``, ``mip``, ``mxip`` and ``mhartid``,
loads from the local device region, and the first reads of ``mcycle`` that
the next section names. The model still checks the ``MEIP`` bit of a ``mip``
read. It is set when a line enabled in ``mxie`` is high as the commit edge
samples it, and a pending bus error never sets it.

Counters
--------

``minstret`` counts commits from the first commit after reset, so every read
of it and of ``instret`` is predicted and checked. A rollback restores it
with the other snapshot fields.

``mcycle`` counts every cycle and is never restored, so the model keeps it
apart from the restorable state. In a checked run the value read by an
instruction that commits at edge *e* is *e* plus an offset. The model does
not know the offset at reset. It learns the low half from the first read of
``mcycle`` or ``cycle`` that it cannot predict, and the high half from the
first read of ``mcycleh`` or ``cycleh`` once the low half is known. Every
later read is predicted and checked. A standalone run reads model time.

A write to a counter replaces its increment in that cycle. We apply this to
the whole 64-bit counter, whichever half is written:

- A write of the low half at edge *t* makes the next cycle read the written
  value, so a read at edge *t + k* returns the value plus *k - 1*.
- A write of the high half keeps the low half as it was in the writing
  cycle, without the increment.
- The instruction that writes ``minstret`` or ``minstreth`` is not counted.

A ``csrrw`` gives the model the whole written value. A ``csrrs`` or
``csrrc`` with ``rd`` zero of a half that the model does not know yet gives
only the bits of its operand, set or cleared, so that half stays unknown. A
write of ``mcycleh`` while the low half is unknown leaves the high half
unknown too, because a carry out of the low half cannot be ruled out. In
these cases the model keeps the known bits of the write for that half. When
it later learns the half from a read, it works back to the value of the
cycle after the write and reports a mismatch if a kept bit differs.

Each half keeps its own bits until the half is learned or written again.
A write of the other half keeps them as follows:

- A write of ``mcycleh`` keeps the kept low bits, because it only takes one
  increment from the low half and carries run upwards only.
- A write of ``mcycle`` keeps the kept high bits when the low half is known,
  because the carry out of the low half up to the write is then known too.
- A write of ``mcycle`` while the low half is unknown drops the kept high
  bits, unless it comes in the cycle right after the ``mcycleh`` write, when
  no cycle has been counted in between.

``minstret`` is always known, so a set or clear of it or of ``minstreth`` is
predicted in full.

The performance counters, their events and ``mconfigptr`` read zero as the
CSR map gives them. A U-mode read of ``hpmcounter3`` to ``hpmcounter31`` or
of their high halves traps, because their ``mcounteren`` bits are always
zero.

Bus errors
----------

An AXI error response to a store or a device load, and an error on the local
device port, is a bus error. Its cycle depends on the response latency, so
the model records it at the commit of the access. The first error sets the
pending bit (``mbuserr[1]``) and places its address in ``mbuserraddr``. A
later error while the bit is set is not recorded, and the address of the
first one stays.

The pending bit is cleared by a ``csrrw`` or ``csrrs`` whose source (register
or immediate) has bit 1 set. A ``csrrs`` whose source has bit 1 clear keeps
the pending bit, even though the old value that it writes back has bit 1
set, and ``csrrc`` never clears it. The enable bit (``mbuserr[0]``) is an
ordinary read-write bit.

A rollback restores the enable bit with the other snapshot fields and keeps
the pending bit and the address. Only the error of a store that the rollback
discards is dropped, because such a store never reaches AXI. The pending bit
and the address then return to their values before that error.

Lines rank above the bus error, and the bus error ranks above the timer. The
model predicts line and timer interrupts whether or not a bus error is
pending. A bus-error trap is accepted at any edge before a predicted trap and
at the predicted edge of a timer trap, provided that the model holds the error
pending and enabled.

What is not modelled
--------------------

- Cycle timing of commits, stalls and checkpoint intervals. Interval
  boundaries are not predicted, so a rollback target is checked against the
  window and the replay above.
- The cycle of a bus error and of its interrupt (see Bus errors).
- The value of a ``time`` or ``timeh`` CSR read, which depends on the cycle
  of the read in W.
- The scrubber and the safety manager.
- Single-replica upsets need no rule of their own, because the run must
  then match the fault-free prediction exactly.

Timebase and time tags
----------------------

The timebase unit is modelled cycle by cycle in ``gs::TimebaseModel``
(``dv/harness/gs_timetag_model.cpp``), which the harness also uses to write
the timebase value into ``tt.log``. It holds the timebase, the step value and
its armed bit, PPS count and capture, mtime, mtimecmp, the registered timer
interrupt, the output levels, the late and overflow flags and the eight
queues, each entry with its time, level and the first cycle it may fire. It
follows the unit's specification as written, without any timing of its own.

In a standalone run the unit advances with model time and answers the
program's local device accesses, so a time-tag program can pass on the model
alone. In a checked run the model replays the unit over the whole run from
``events.log`` alone, independently of the hart:

- ``reset`` and ``pps`` events give the levels of ``rst_ni`` and ``pps_i`` in
  every cycle. Each ``ldev`` event is an access accepted in the cycle before
  its edge, applied to the unit in that cycle.
- Every ``ldevrsp`` must come exactly one edge after its ``ldev``, with the
  predicted error flag, and a read with the predicted data. This checks every
  register read, so the timebase value itself is checked wherever a program
  reads it.
- Every predicted change of a ``tt_o`` bit must appear as a ``tt`` event at
  the edge after its fire cycle, and no other ``tt`` event may appear. A
  fire that keeps the level of its output gives no event.
- Every line of ``tt.log`` must be a predicted change, with the level and
  the timebase of its fire cycle, and an entry that is not late must carry
  its programmed time.
- ``timer_irq`` of every cycle is known, so timer interrupts are predicted
  like line interrupts: sampled at edge *k* from the level of cycle *k - 1*,
  with the enables after the commit of that edge, and trapped one edge later.
  A timer trap at any other edge is a mismatch.

Rollbacks are not seen by the unit and need no rule here. The model prints
one summary line per run, which ``test-top-timetag`` reads:

.. list-table::
   :header-rows: 1

   * - figure
     - meaning
   * - reads, writes
     - port accesses whose response was checked
   * - entries fired, late
     - entries that fired in the replay, and of those the late ones
   * - tt edges match
     - predicted output changes seen at their edge
   * - PPS edges, steps, overflows
     - synchronized edges, applied phase steps, dropped pushes
   * - tt.log lines checked
     - lines of ``tt.log`` found among the predicted changes, or ``no
       tt.log`` when the file is missing, as for a copy of ``events.log``
       in another folder
   * - arms while an edge is synchronized
     - writes that arm a step accepted from two cycles before an edge cycle
       up to the edge cycle itself
   * - compare writes landing on their match
     - mtimecmp writes whose new value equals mtime in the cycle it is first
       compared
   * - timer entries
     - cycles from the first cycle with mtime at or above mtimecmp to the
       handler fetch, one cycle after the trap, for each timer interrupt

Top-level flow
--------------

The verification notes give the top-level flow (Harness) and its pass rule
(Top-level tests). ``dv/scripts/run_top_test.sh`` needs the model binary in
``GS_REF_MODEL``, which ``make`` sets, and fails when it is missing.

Spike runs with ``--isa=rv32imc``, which does not name Zicntr. Spike then
builds ``mcounteren`` as a read-only zero and leaves ``cycle``, ``time``,
``instret`` and their high halves out of its CSR map, so it cannot hold the
enable bits that the design keeps. The Spike extension keeps them itself:

- ``mcounteren`` holds bits 2:0 as written, and every read returns them, so
  Spike checks the design's reads.
- A U-mode read of ``cycle``, ``time`` or ``instret`` (or a high half) traps
  as an illegal instruction when its bit is clear.
- ``instret`` and ``instreth`` read Spike's own ``minstret`` and
  ``minstreth``, so Spike checks them. ``cycle`` and ``time`` return the
  design's value.

Spike has no ``mbuserr`` either. The extension keeps its enable bit, which
decides whether a bus-error trap that the design took was allowed, and takes
the pending bit from the design's read, because it depends on the cycle of
the error. Both CSRs are kept in the extension because a ``csrs`` or ``csrc``
with ``rd`` zero commits no register value. The old value that such a set or
clear starts from, as in ``csrsi mbuserr, 2`` at the end of a bus-error
handler, must therefore come from the extension and not from the design.

Rollback runs
-------------

A run with rollbacks is checked by ``dv/scripts/compare_commits.py`` against
both references:

- Spike follows an edited copy of ``events.log`` (``events.spike.log``)
  without the commits and traps of the discarded intervals and without the
  ``rollback`` events. Interrupts are therefore taken at their instruction of
  the edited stream. A restore point never lies before a device load, so every
  device and local port read of the run belongs to a load of the edited
  stream and is fed to Spike once, in order.
- The Spike extension refuses a trace that still holds a ``rollback`` event,
  because its commit numbers would count the discarded intervals.
- Spike takes a load access fault with a DTCM ``mtval`` where the design
  took it (verification notes, Harness), and the model decides whether the
  fault was due.
- A restore point is a commit boundary whose next PC is the rollback PC. For
  the latest boundary the next PC is the PC that a register file rollback
  reports, or else the successor of the last commit, computed from its
  instruction and the register values of the stream. A DTCM rollback reports
  the load address, not a PC. After ``mret`` or a trap the next PC of the
  latest boundary is left to Spike.
- The first commit after a rollback, or the ``mepc`` of a trap taken before
  it, must be at the rollback PC.
- The restore points whose dropped commits the replay repeats are ranked by
  the length of that repeat, the latest first among equals. When Spike does
  not follow the first choice, the next ones are tried one rollback at a time,
  at most six Spike runs in all.
- The model checks the same run with ``--events``, so the interrupt entry
  cycles, the rollback targets and the missed rollback rule above apply too.

``test-top-rollback`` requires each of these edits of a copy of a passing run
to fail the check it aims at: a register value of the first commit after a
rollback, an interrupt trap moved behind the next commit, a rollback event
removed, a device read beat with one bit flipped, a device read made twice,
and a double-bit error of ``x18`` one edge before the third older commit of
its reader. The same error one edge later must move the reported missed
rollback to the next reader of ``x18``, a compressed ``c.add``. Spike must also
refuse the unedited ``events.log`` of a rollback run.

In ``dtcm_persistent`` the DTCM word keeps its double-bit error. The replayed
load must take the load access fault with the load address in ``mtval``, and
the model and Spike must follow the run up to the fetch fault loop that
follows, since the program has no trap handler. The model must reject the
same fault on the replay of ``dtcm_load_data``, whose word is clean again,
and a fault whose ``mtval`` names the next word, which Spike must refuse too.

The DTCM rollback is also moved to the boundary just before its load, with
the replayed commits up to the load removed, which the check must accept.
On top of that copy, a rollback PC set to the last commit before it and a
changed load value of the replay must each fail. The successor rule must
give the next PC of every commit pair without a trap between in the
fault-free runs of the DTCM and interrupt seeds.

Directed programs
-----------------

The programs in ``dv/tests/cases/directed`` are built as ``directed_<name>``
and run by ``make test-top-directed`` on named seeds, several of them under
more than one ``+axi_latency`` range. Each program checks its own results and
fails through TOHOST. The model and Spike check every commit.

.. list-table::
   :header-rows: 1

   * - program
     - what it does
     - latency ranges
   * - ``store_load``
     - a word is written, then a byte, halfword or word is stored at every
       aligned offset and read back by every load size and offset of the same
       word, back to back and with one to three instructions between, in the
       DTCM and in AXI memory (728 cases)
     - ``0:0``, ``0:6``, ``4:24``
   * - ``csr_branch``
     - a CSR read feeds a branch, a jump or an add with zero to two
       instructions between, including ``mcause`` after an ``ecall``
     - ``0:6``
   * - ``axi_load_use``
     - an AXI memory load feeds a branch, the ALU, a store, a multiply, a
       divide, a pointer load and a jump in the next instruction
     - ``0:0``, ``0:6``, ``5:30``, ``0:60``
   * - ``device``
     - device writes followed by reads of the same and of other registers,
       ``ACCESS_COUNT`` after writes, and a device load followed by younger
       writes of its destination (ALU, multiply, divide, DTCM and AXI loads)
     - ``0:0``, ``0:6``, ``3:40``
   * - ``fence_order``
     - a store to AXI memory, ``fence``, then a device write, 27 times
     - ``0:6``, ``8:40``
   * - ``wfi_order``
     - a line requested through ``IRQ_SET`` with a delay of 150 cycles or
       more, a store to AXI memory, then ``wfi``, 12 times
     - ``0:6``, ``10:50``
   * - ``irq_latency``
     - one line interrupt per ``IRQ_SET`` delay from 0 to 47, landing in a
       spin loop, in ``wfi``, in a divide chain, in a chain of AXI memory
       loads and on device loads waiting in W (240 traps)
     - ``0:0``, ``0:6``, ``4:30``

``dv/model/check_events.py`` adds checks on ``events.log`` that the model
does not make. Each fails when it checks fewer cases than the make target asks
for.

- ``fence-order``: the write response of every AXI memory store committed
  before a ``fence`` comes before the AW and W handshakes of the next device
  store. The read of every AXI memory load committed after the ``fence`` (up
  to the next one) is also raised after the response of every AXI write
  committed before it. A load is matched with its read through its address,
  which comes from register values kept from the commits, and a load whose
  base register is unknown there fails the check. A read is timed from the
  edge that raised it when the run has ``+axi_wait``, and from its handshake
  otherwise. Its count is the fences with an older write and a younger
  device store or read.
- ``wfi-order``: the write response of every AXI memory store committed
  before the line that wakes a ``wfi`` rises is at or before the edge after
  which the line is driven.
- ``irq-latency``: every rise of a line gets its trap, and the edges from
  the drive to the trap are counted for the latency figure. The model
  checks the entry cycle of every trap.
- ``axi-order``: no AXI memory read of a word is raised in or after the edge
  in which an older store to that word raised its AW or W, until the edge
  after that store's write response. Any write raised by then is older than
  the load, because a younger store commits only after the load's R data.
  Its count is the reads whose youngest older store to the word is already
  on the bus. A read raised before the write may be accepted beside it, so
  the check takes the raising edges from the ``wait`` fields and fails a run
  made without ``+axi_wait``.
- ``irq-wait``: the instruction that an interrupt meets waiting in W commits
  after the handler, from ``mepc``. Its count is the interrupts that met a
  waiting store, and ``--min-pmp`` asks for a count of waiting PMP writes.
- ``fetch-scrub``: every 16-cycle window from the end of the power-on
  initialization holds exactly one ITCM walk slot, and a slot that is not in
  the first cycle of its window has an ITCM fetch in every cycle before it.
  It reads ``tcm.log`` beside the events, and its count is the slots moved by
  a fetch.
- ``apb-regs``: every APB transfer, from the schedule given with
  ``--schedule``, the loader and the dump, is answered as a model of the
  safety manager's register map predicts, at its timing, with the strap given
  with ``--boot-run``. Its count is the schedule transfers checked.

With ``--control`` the fetch-scrub and apb-regs checks also check a copy of
the run with one planted fault. For fetch-scrub a walk slot in mid-run is
moved one cycle later into a cycle without a fetch, and for apb-regs the
``pslverr`` of the middle APB transfer is inverted. The run fails unless the
copy gives an error that the run itself does not have.

``make test-model-checks`` edits copies of clean runs and requires each check
to fail on them: a register value, a store's data, strobes and address, the
PC, the instruction, the mode, a device load value, a dropped device read, a
missing end event, a cleared interrupt bit, a line driven one edge early or
late, a trap one edge late, a write response moved past the wake line and
one moved past a device write, an AXI memory read moved back to the write
response of an older store to its word, and an interrupt whose ``mepc``
never commits.

``make test-top-workloads`` runs the DCT, the control loop and the device
exerciser whole in the same way.

``make test-top-counter-csr`` runs the counter program and the counter
halves program and then edits copies of their runs. Each edit must be
reported at the PC it changed, so a run that already fails elsewhere cannot
hide a missed edit. The model must report a ``minstret`` read, an ``instret``
read, an ``mcycle`` read and the ``mcycleh`` read after the carry each made
one more, and an ``mcounteren`` read with bit 0 flipped. The Spike comparison
must report a ``minstret`` read made one more in ``commits.log``.

The counter halves program clears five bits of the unknown low half and
writes the high half twice before the first read of the low half. It then
sets bits 0 and 20 of the unknown high half, and a carry out of the low half
and a write of the low half pass before the first read of the high half. The
carry clears bit 0, so the clean run already fails a model that does not
work back across it, or across the increments taken by the two high writes.
In each of the two reads the edit flips the lowest bit that the set or clear
made known, and the model must report it as a kept bit.

Results
-------

These are the results of the runs made with the targets above.

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - ``test-top-smoke``
     - passes, model and Spike match
   * - ``test-top-isa``
     - 8 of 8 programs pass and match the model and Spike
   * - ``test-top-directed``
     - 18 of 18 runs pass, the event checks included
   * - ``test-top-rollback``
     - every case passes, each rollback run matching Spike on the edited
       stream and the model, all fifteen planted faults are caught, the
       DTCM rollback at the latest boundary is accepted and the successor
       rule holds for 229 and 3,956 commits
   * - ``test-model-checks``
     - 16 of 16 edited logs fail their check
   * - ``test-top-workloads``
     - 5 of 5 runs pass and match the model and Spike
   * - ``test-top-counter-csr``
     - both programs pass, model and Spike match, and all eight planted
       counter faults are caught
   * - ``test-top-random``
     - 50 of 50 seeds pass and match the model and Spike, and the edited
       Spike log is rejected. A draw of 400 seeds (``RANDOM_COUNT=400``)
       passes 400 of 400
   * - interrupt entry latency (``test-top-directed``, ``irq_latency`` on
       three seeds)
     - 720 of 720 traps two edges after the line was driven, one edge after
       it was first sampled high

DCT check
---------

``dv/scripts/dct.py check`` takes the coefficients of the DCT program from
the stores in a commit log of the harness, the model or Spike. The reference
is the orthonormal 2-D DCT-II in NumPy, rounded half away from zero and
clipped to 12 bits, and every program output must be within one unit of it.
The input blocks are drawn by ``dv/scripts/dct.py inputs`` from named seeds,
each hashed with SHA-256.
