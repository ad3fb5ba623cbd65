Verification
============

The block is verified at two levels. The hardest units have a testbench of
their own, and the whole subsystem runs test programs in a C++ harness on
Verilator. Spike is the reference for every committed instruction, and the
transaction-level model in ``dv/model`` predicts the commit stream, every
rollback and the cycle of every time-tagged output and interrupt entry. Tests
and model are written from the interface and unit specifications. Expected
values come from the model, Spike, NumPy or a reference written into the
checking script, never from the design.

CI runs six targets in this order, and each fails on its own:

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang ``-Wextra`` on the whole design
   * - ``make elab``
     - Yosys elaboration, which must find no latch, combinational loop,
       undriven or multiply driven net
   * - ``make test``
     - the unit and top-level tests below, in coverage-instrumented builds
   * - ``make coverage``
     - merge of the coverage data that ``make test`` wrote, and the report
   * - ``make formal``
     - the SymbiYosys proofs
   * - ``make mutants``
     - the mutation table

Harness
-------

The harness (``$(BUILD)/harness/obj/gs_harness``) is built from
``gs_subsystem``, the bound monitors in ``dv/monitors`` and the C++ sources in
``dv/harness``. Every flop and array word starts random (``--x-initial
unique``) and assertions are on. Test access goes through
``dv/harness/public.vlt``, never through a product port.

A run holds ``rst_ni`` low for 8 cycles, waits for the TCM initialization,
places the program through test access or over the APB window, and runs until
the program writes TOHOST, the cycle watchdog expires or a check fails. It
passes only when TOHOST reports a pass and every check is clean. The checks of
every run are:

- no AXI valid and no ``s_apb_pready`` while ``rst_ni`` is low,
- every AXI transfer is a single ``INCR`` beat with ID 0 and ``wlast`` high,
  and AW, W and AR hold valid and payload until accepted,
- every device load value belongs to a device read seen at the port,
- TOHOST is reached through a committed store,
- every APB transfer gets ``pready`` within 256 cycles,
- the timebase equals the value that the timebase specification gives in
  every cycle,
- every granted scrub request is the TCM port request of that cycle, and the
  initialization writes word *i* in cycle *i* after each reset,
- ``gs_tmr_reg_checker`` compares every voted value with a fault-free shadow.

The AXI slave answers ``0x4000_0000`` with 1 MiB of memory and the test
devices at ``0x8000_0000`` (TOHOST, CONSOLE, IRQ_SET, IRQ_CLEAR, FIFO,
SCRATCH, ACCESS_COUNT), as ``dv/tests/cases/common/gs_test.h`` lists them.
The ranges ``0x7FF0_0000`` and ``0x8FFF_F000`` answer SLVERR. With
``+axi_latency=<min>:<max>`` each response waits a uniform number of cycles,
and every ready and response valid is also held low on one cycle in four.
Every random choice comes from a generator seeded with the hash of the run
seed, so a run repeats exactly. Each run writes ``commits.log`` in Spike's
``--log-commits`` format and ``events.log`` with one line per port event.

``dv/scripts/run_top_test.sh`` runs the harness, then the model on the run's
``events.log``, then Spike through ``dv/spike/run_spike.sh``, and compares
the commits line by line with ``compare_commits.py``. Values read from
``mcycle``, ``cycle``, ``time`` and their high halves are masked. Spike runs
with ``--isa=rv32imc`` and a device plugin built from the harness's device
model. Its extension ``gs_hart`` takes every interrupt at the instruction
where the design took it, returns the device and local-port values seen at
the ports, and gives data accesses to the ITCM an access fault. It also
takes a load access fault with a DTCM address at the instruction where the
design took it, and fails when that instruction is not a load of that
address. Spike has no Zicntr under ``--isa=rv32imc``, so the extension
supplies ``cycle``, ``time``, ``instret`` and their high halves, with
``instret`` read from Spike's own ``minstret``. The interrupt cycle, the
values of ``mip``, ``mxip``, ``mcounteren``, ``mbuserr`` and
``mbuserraddr``, and device and timebase values are therefore checked
against the model only. A run with a rollback is checked by Spike on the
edited commit stream (see the rollback campaign).

Upsets are given as a schedule (``+inject``) of cycle, ``gs_tmr_reg`` path,
replica and bit, inverted right after the edge. Array paths (register file,
TCMs, journal, checkpoint banks) take a word index and no replica. The list
of replicas comes from the build itself (``+list_tmr``).

Unit tests
----------

Each bench runs with random initial state on named seeds. The unit's bound
checker is compiled in, so its assertions and cover properties count.

.. list-table::
   :header-rows: 1

   * - target
     - bench and cases
   * - ``test-tmr``
     - voted register from random state: one upset in every replica and bit
       with the enable low and high, two replicas of one bit in successive
       cycles, every bit at once, reset with an upset pending, and a
       two-replica upset in one cycle that must move the vote
   * - ``test-secded``
     - word and journal SEC-DED codes: encoding against the specified
       columns, every single and double error
   * - ``test-decode``
     - decoder against an expected-control table (compressed forms, illegal
       encodings, fetch faults), register file with upsets and corrected
       write-back, and the stage with random traffic, hazards and forwarding
   * - ``test-execute``
     - ALU, multiplier and divider against a reference, and the stage with
       random stimulus and replica upsets
   * - ``test-frontend``
     - front end against a reference stream and predictor with an ITCM model,
       branch target buffer replica upsets, and restart against the scrub
       phase
   * - ``test-lsu``
     - 14 directed sequences (store and load, device order, rollback with a
       device access, controlled reset, quiesce, DTCM correction, window
       writes, bus reports in every slot, responses inside a core reset) and 8 random
       streams with backpressure and upsets, plus the report stage alone on
       two seeds
   * - ``test-writeback``
     - PMP against a reference with directed and random regions, interrupt
       priority and entry with random lines and enables, and commit cases
   * - ``test-checkpoint``
     - ten seeds: store bursts, device load rollback, interval closes,
       journal, bank and restore upsets, controlled reset, a walker read
       beside an overwrite report, three readers of bad bank words, and three
       reports in one cycle
   * - ``test-scrubber``
     - power-up, full pass, slots under busy owners, write-back races, reports
       of both TCMs, double errors listed once, window loads, and the port
       trace with replica upsets equal to the trace without
   * - ``test-timebase``
     - registers, queues full and empty, late and overflow flags, PPS steps
       at and around a match, PPS phase and drift, random streams, upsets
       around a match and a step
   * - ``test-safety``
     - 22 cases: APB timing, counters, log overflow, fatal latency, the
       watchdog window, controlled reset drain, boot strap, window, replica
       upsets, same-cycle events and random mixes

Top-level tests
---------------

Every top-level program run passes when the harness passes, the model reports
no mismatch and the commits match Spike, unless the row says otherwise.

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
     - passes when
   * - ``test-top-smoke``
     - the smoke program, AXI latency 0 to 6
     - the run passes
   * - ``test-top-isa``
     - every program of ``dv/tests/cases/isa`` (RV32I, M, C, branches, CSRs,
       exceptions, interrupts, PMP and U mode)
     - every run passes
   * - ``test-top-directed``
     - 18 runs of the directed programs (store and load, CSR read into a
       branch, AXI load use, device order, fence and WFI order, interrupt
       latency) at AXI latencies from 0 to 60
     - every run passes, and the fence, WFI and interrupt runs reach their
       fewest event counts in ``check_events.py``
   * - ``test-model-checks``
     - edited copies of five clean directed runs
     - the model and the event checks fail every edit
   * - ``test-top-workloads``
     - the DCT, the control loop and the device exerciser
     - every run passes, and the DCT output equals a NumPy DCT
   * - ``test-top-counter-csr``
     - ``dv/tests/cases/counter_csr``: ``mcounteren`` read back, low and high
       word writes of ``minstret`` and ``mcycle`` with the carry between them,
       ``instret`` in M mode, and the user counters in U mode with and
       without their enable bit
     - the run passes
   * - ``test-top-reset``
     - six system resets of the smoke program, and system, command and
       watchdog resets of the traffic program at quiet points, AXI
       outstanding, a full store buffer, a device read, an APB access and a
       pending scrub write-back, the drain time-out and the restart latency
     - every segment matches Spike, the rules of a controlled reset hold,
       and the counters and log survive a controlled reset
   * - ``test-spec-reset``
     - one-cycle system reset, release by RUN, fatal then system reset,
       timebase across a controlled reset, a double-bit error in the first
       interval after a reset, controlled reset with AXI transfers owed
     - each case gives the values the interface specification states
   * - ``test-spec-axi-order``
     - partial stores and whole-word loads of one AXI word at four latencies
     - no read of a word is sent while an older store to it waits for its
       response, with at least 24 such meetings per run
   * - ``test-spec-irq-wait``
     - an interrupt line swept over AXI stores, device stores and PMP writes
     - every trap two edges after the line, at least 10 meetings with a
       store and 4 with a PMP write
   * - ``test-spec-fetch-scrub``
     - ``isa_branch`` and the control loop with the TCM trace
     - every ITCM walk slot granted within its window, at least 10 delayed by
       a fetch
   * - ``test-top-upset-slice``
     - 60 random single upsets, the corner cases and four two-replica controls
     - every single upset gives traces identical to the fault-free run, and
       each control fires its checker
   * - ``test-top-rollback``
     - double-bit errors in a register operand, the first interval, DTCM load
       data, a journal entry, the checkpoint commit cycle, a device base
       register, behind an outstanding device read, around a PMP write, in a
       checkpoint bank, and a line interrupt swept over the restore
     - every case rolls back and matches, every restore takes the same time,
       and a bank error ends in ``fatal_o``
   * - ``test-top-timetag``, ``-corner``, ``-rollback``
     - the time-tag programs, upsets of the timebase at a PPS step, and a
       rollback with entries pending, a step armed or a timer match near it
     - every edge and step at its programmed value as the model predicts,
       every timer entry 3 cycles from match to fetch, and every edited log
       rejected
   * - ``test-top-apb-load``
     - programs loaded over the APB window with error probes
     - every probe answered as specified and the program matches Spike
   * - ``test-top-apb-regs``
     - four register walks (core held, core running, resets in traffic,
       partial strobes)
     - every transfer equals the register-map reference
   * - ``test-top-safety-counts``
     - replica upsets in every unit, TCM errors, a watchdog fatal and eight
       checkpoint bank errors
     - the counters and log equal the injection record, and ``fatal_o``
       within 66 cycles of a bank error
   * - ``test-top-counter-saturation``
     - COUNTER(6, 0) driven past 0xFFFF
     - the counter saturates and every read equals the prediction
   * - ``test-top-scrub-slice``
     - scrub rate on the DCT, again across six controlled resets, and 29
       single-bit errors ahead of the walk
     - one slot per window, the walk order kept, every error counted

``check_safety_counts.py`` predicts every event the safety manager takes from
the run's injection record, its ``error`` events, the watchdog writes and the
drain rule, with the timing of the safety manager specification, and
compares the prediction with the APB dump.

Campaigns
---------

The acceptance runs are too long for CI and run on their own targets on the
default seeds.

.. list-table::
   :header-rows: 1

   * - target
     - runs
     - passes when
   * - ``campaign-upsets``
     - 20,000 single-replica upsets on seed ``upset-campaign``, one third
       each on the DCT, the control loop and the device exerciser, drawn by
       register width, bit, replica and cycle, and the corner cases on the
       control loop
     - at least 99.9% give identical commit, AXI and time-tag traces, cycle
       for cycle, and APB counters equal to the injection record
   * - ``campaign-rollback``
     - 2,001 double-bit errors on seed ``rollback-reads``, one third each in
       the register file, DTCM load data and the journal, each placed in a
       word that the fault-free run reads before writing it again
     - at least 99.5% roll back and then match Spike (DCT) or the model, no
       store of a dropped interval reaches AXI, every device access appears
       once, and the time-tag trace is unchanged
   * - ``measure-ckpt-stalls``
     - the DCT on seed ``ckpt-stalls``
     - checkpoint stalls under 4% of cycles
   * - ``measure-scrub``
     - 17 rounds of ``scrub_load`` with eight controlled resets, seed
       ``scrub-measure``
     - every TCM word revisited within 2^19 cycles, one slot in 16
   * - ``campaign-scrub``
     - a single-bit TCM error every 1,000 cycles over two million cycles of
       ``scrub_load``, seed ``scrub-campaign``
     - traces identical to the fault-free run and every error corrected and
       counted

A campaign compares each upset run with its fault-free run. Runs are forked
from the fault-free run at their first upset, which gives the same files as
a run from reset. A miss is printed with program, register, replica, bit
and cycle. The reference model checks the timebase reads, phase steps and
time-tag edges of every double-bit error run, and of every upset run whose
local port traffic or ``tt.log`` differs from the fault-free run. The pulses
seen at ``pps_i`` must follow the programmed train. Each campaign first shows
that these checks fail on a copy of the fault-free run with one ``tt.log``
edge a cycle late and on a run whose train starts a cycle late.

Formal proofs
-------------

``make formal`` runs every proof target. ``test-formal-tmr`` proves by
k-induction that a voted register equals its fault-free value under at most
one upset per bit per cycle, and its ``double_upset`` task must fail, which
shows the property can. Every other proof adds its target to ``formal`` from
its own fragment ``dv/mk/formal_<name>.mk``. An undecided proof fails.

Mutation table
--------------

``dv/mutants/table.csv`` holds one-line RTL faults, each as file, line, old
text, new text and the test that catches it. ``make mutants`` first builds and
passes every bench unmodified, then applies each row to a copy of the tree
and runs its test there without coverage. A row passes when its test fails
through a check, or when it survives and its equivalence proof in
``dv/mutants/proofs.csv`` passes. A build error, a time-out or a survivor
without a proof fails, unless the row is one of at most two in
``dv/mutants/waivers.csv`` with a reason.

Coverage
--------

Every test of ``make test`` runs in a build with ``--coverage-line`` and
``--coverage-user`` and writes one coverage file per simulation into
``$(BUILD)/coverage/data/<target>``. The harness writes its file from a bound
module's final block, because its forked runs share one command line.
``make coverage`` merges these files with ``verilator_coverage`` and runs
``dv/scripts/coverage_report.py``. No test runs again. It fails when:

- ``make test`` has not run or did not finish,
- a test left no coverage file or an empty one,
- the report totals differ from the summary of ``verilator_coverage``, or a
  record cannot be read,
- a waiver matches no source line, more than one, no coverage point, or a
  point that was reached,
- a cover property is neither reached nor waived,
- RTL changed after ``make test`` started,
- line or branch coverage of the design files is below 90%.

The design files are ``rtl/`` without the bound checkers and the simulation
RAM model. Verilator counts statement blocks and the arms of ``if``, ``case``
and ``?:``, so continuous assignments have no points. Points of one source
line reached through a unit bench and the harness are merged by file and
line.

Exclusions are written in ``dv/coverage/waivers.txt``, one block each with
the file, the text of its first line, a line count and the reason. A waiver
follows its line by text, so it survives edits above it. A line whose text
repeats in the file is found as the next such line after a unique one, and a
waiver can be limited to line, branch or cover points. The exclusions are
two decoder defaults whose case lists every value, the SEC-DED mask
functions that run only during elaboration, the return-only case items of
the ``gs_lsu`` access functions (Verilator 5.052 places their counters after
the return), one training arm of the BTB and the three cover properties
below, none of which can be reached.

Cover points
~~~~~~~~~~~~

The cover properties sit in the bound checkers, one group per unit. Each must
be reached by a test or carry a waiver.

.. list-table::
   :header-rows: 1

   * - checker
     - cover properties
     - reached by
   * - ``gs_frontend_checker``
     - ``cover_predicted_taken``, ``cover_scrub_refused``,
       ``cover_scrub_refused_on_restart``, ``cover_write_back``,
       ``cover_queue_full``
     - ``test-frontend``, top-level programs
   * - ``gs_decode_checker``
     - ``cover_forward_x``, ``cover_load_use_stall``,
       ``cover_device_stall``, ``cover_illegal``
     - ``test-decode``, ``test-top-isa``
   * - ``gs_regfile_checker``
     - ``cover_write_back_cancelled``, ``cover_upset_after_write``,
       ``cover_both_ports_correct``
     - ``test-decode``
   * - ``gs_execute_checker``
     - ``divide_completed``, ``divide_aborted``, ``redirect_accepted``,
       ``redirect_waits_in_x``
     - ``test-execute``
   * - ``gs_writeback_checker``
     - ``interrupt_kills_waiting_instruction``,
       ``interrupt_with_rollback``, ``pmp_write_applied``
     - ``test-writeback``, ``test-top-rollback``
   * - ``gs_lsu_checker``
     - ``cover_full``, ``cover_refusal``, ``cover_rmw``,
       ``cover_idle_under_quiesce``, ``cover_bus_event_in_first_slot``
     - ``test-lsu``
   * - ``gs_lsu_checker``
     - ``cover_bus_event``
     - ``test-lsu`` (``slot_report``)
   * - ``gs_lsu_checker``
     - ``cover_read_in_core_reset``, ``cover_write_in_core_reset``
     - ``test-lsu`` (``reset_response``)
   * - ``gs_lsu_checker``
     - ``cover_write_response_held``, ``cover_read_response_held``,
       ``cover_error_while_held``
     - cannot be reached, waived
   * - ``gs_checkpoint_checker``
     - ``cover_device_load_rollback``, ``cover_rollback_at_release``,
       ``cover_full_journal``, ``cover_fatal``, ``cover_restore_report``
     - ``test-checkpoint``, ``test-top-rollback``
   * - ``gs_checkpoint_checker``
     - ``cover_three_reports``
     - ``test-checkpoint`` (``three-reports``)
   * - ``gs_scrubber_checker``
     - ``cover_corrected``, ``cover_uncorrectable``, ``cover_listed_again``,
       ``cover_window_read``, ``cover_refused_walk``
     - ``test-scrubber``
   * - ``gs_safety_checker``
     - ``cover_log_full``, ``cover_timeout``, ``cover_reset_pulse``,
       ``cover_window_read``
     - ``test-safety``

``gs_lsu_checker`` is listed in ``rtl/lsu/lsu.f``, so it is bound in
``test-lsu`` and in every top-level test. Two cases of ``test-lsu`` and one
seed of ``test-checkpoint`` reach the covers that no random stream aligns:

- ``slot_report`` drains a byte store onto a word with a single-bit error
  while a load of another such word, held in X, leaves for M in the read
  cycle of the read-modify-write. An AXI store error held back on B is let go
  at a swept offset, so that it leaves the queue in slot 2 next to both DTCM
  reports. Each round must give one report per upset word, and the case
  fails if no bus error ever takes slot 2.
- ``reset_response`` lets the held write beat and read response of
  ``ctrl_reset`` go while the core reset is low. Both responses must be
  accepted inside the reset, the write must land with its data, and the load
  issued after the reset must read its own word.
- ``three-reports`` runs the ``three-readers`` set-up with a single-bit error
  in the drained device load entry, so the journal, overwrite and walker
  reports fill all three slots in one cycle.

The bus error queue never fills inside ``gs_lsu``. It reaches four entries
only after two consecutive cycles that each bring a write error and a device
read error, and one device load cannot issue until the previous one has
returned and its slot has committed. The three held-response covers are
therefore waived with that reason. The report block alone reaches the full
queue in ``report-flood``, which checks the held cycles.

The BTB arm that invalidates a hit trained as a not-taken jump is waived as
well. Jumps are always taken, so only an instruction that is not a transfer
and was predicted taken could send that update from X, and F3 drops such a
prediction before the instruction leaves the front end.

Figures
-------

Every figure of the README is measured by one make target on the default
seeds:

.. list-table::
   :header-rows: 1

   * - figure
     - how it is measured
     - target
   * - identical single-upset runs
     - share of upset runs whose commit, AXI and time-tag traces equal the
       fault-free run's
     - ``campaign-upsets``
   * - double-bit errors rolled back
     - share of runs that roll back and then match Spike or the model
     - ``campaign-rollback``
   * - restore time
     - cycles from the rollback to the first commit after it, equal in every
       rollback case
     - ``test-checkpoint``, ``test-top-rollback``
   * - checkpoint stalls
     - edges with trace ``ckpt_stall`` over edges with ``rst_ni`` high
     - ``measure-ckpt-stalls``
   * - interrupt entry latency
     - cycles from the line, or the first cycle with ``mtime`` at or above
       ``mtimecmp``, to the trap, plus one cycle to the handler fetch
     - ``test-top-directed``, ``test-top-timetag``
   * - time-tag and PPS accuracy
     - each ``tt_o`` edge and step against its programmed timebase value
     - ``test-top-timetag``, ``test-top-timetag-corner``
   * - scrub revisit and port share
     - longest interval between two walk reads of a word, and grants per
       16-cycle window, from the TCM port trace
     - ``measure-scrub``
   * - TCM errors never read uncorrected
     - corrected reports and identical traces under one error per 1,000
       cycles
     - ``campaign-scrub``
   * - counters and log against the injection record
     - APB dump against the prediction of ``check_safety_counts.py``
     - ``test-top-safety-counts``
   * - bank error to ``fatal_o``
     - cycles from the upset edge to the edge that samples ``fatal_o`` high
     - ``test-top-safety-counts``
   * - line and branch coverage, cover points
     - the report of the merged data
     - ``coverage``
   * - mutation rows killed or proved
     - outcome of every row
     - ``mutants``
   * - replicas after synthesis
     - Yosys select count of flops per protected bit
     - ``synth``
