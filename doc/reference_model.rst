Reference model
===============

The reference model (``gs_ref_model``) is an instruction-set model of the
hart written from the interface specification. It executes RV32IMC with
Zicsr in M and U modes, with the CSRs, the 16-region PMP, the custom
interrupt CSRs, the memory map and the test devices. It is not cycle
accurate. Where timing matters it takes the cycle of each event from the
harness and predicts the cycle of the events that follow from it.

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
  device load is taken from the next ``devret`` event.
- Every ``trap`` that is an exception must be the model's own exception for
  that instruction, with the same cause, ``mepc`` and ``mtval``.
- Line interrupts are predicted from the ``irq`` events. A line driven after
  edge ``e`` is sampled at edge ``e + 1``. The model samples lines and enables
  at every edge with the architectural state after the commits of earlier
  edges, and expects the trap at the sampling edge plus the trap delay
  (``--trap-delay``, default 1). A commit at or after the predicted edge, a
  trap at another edge or another cause is a mismatch.
- A ``rollback`` must follow a double-bit upset of an array (two ``inject``
  events with replica ``-`` on one path). Its PC must be the PC of a commit
  boundary no more than 128 commits back and after the last device access.
  The model then restores its registers, CSRs and memory to that boundary and
  checks the commits that follow. A committed instruction that reads a
  register holding a double-bit upset, more than eight cycles after the
  upset, is reported as a missed rollback.
- At the end, the device accesses on the AXI ``aw``, ``w`` and ``ar``
  handshakes in the device region must equal the model's device accesses in
  order and number, and a run that ended in a pass must have reached TOHOST
  in the model too.

Values the model cannot know are taken from the run. These are the register
writes of reads of ``mcycle``, ``minstret``, ``cycle``, ``time``,
``instret`` and their high halves, ``mip``, ``mxip``, ``mhartid`` and loads
from the local device region.

What is not modelled
--------------------

- Cycle timing of commits, stalls and checkpoint intervals. Interval
  boundaries are not predicted, so a rollback target is checked only against
  the window above, and the latest boundary with that PC is taken.
- The timer interrupt and the bus-error interrupt are accepted when the run
  takes them and the model has them enabled, since their cycle depends on
  mtime and on the AXI response latency.
- The timebase, the time-tag outputs, PPS, the scrubber and the safety
  manager. The local device region answers with a bus error, as the
  specification states while the timebase is not built.
- Single-replica upsets need no rule of their own, because the run must
  then match the fault-free prediction exactly.

Assumptions still open in the specification
-------------------------------------------

The model and the ISA programs assume these points, which the specification
does not state yet:

- ``mtval`` holds the instruction bits for an illegal instruction (16 bits
  for a compressed one), the PC for a breakpoint, the address for a fetch,
  load or store fault, and zero for an environment call.
- Misaligned loads and stores trap with the address in ``mtval``.
- The bus-error interrupt is gated by ``mie.MEIE`` like the lines,
  ``mip.MEIP`` is set while an enabled line or the bus error is pending, and
  an unsupported ``mstatus.MPP`` value is written as U.
- A write to a read-only CSR is an illegal instruction.

DCT check
---------

``dv/scripts/dct_check.py`` takes the coefficients of the DCT program from
the stores in a commit log, from the model by default or from a harness or
Spike run with ``--commits``. The reference is the orthonormal 2-D DCT-II in
NumPy, rounded half away from zero and clipped to 12 bits, and every program
output must be within one unit of it. The input blocks are drawn by
``dv/scripts/gen_dct_inputs.py`` from named seeds, each hashed with SHA-256.
