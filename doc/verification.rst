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
The ranges ``0x7FF0_0000`` and ``0x8FFF_F000`` answer SLVERR. A write to
``0x7FE0_0000`` to ``0x7FEF_FFFF`` is accepted and never answered, so every
later write response waits behind it. With
``+axi_latency=<min>:<max>`` each response waits a uniform number of cycles,
and every ready and response valid is also held low on one cycle in four.
``+b_hold=<address>:<edge>`` holds the write response of one AXI word until
the edge, and ``+pps_levels=<edge>:<level>,...`` drives ``pps_i`` from a
list of levels in place of the pulse train, edge 0 giving the level before
the reset. Every random choice comes from a generator seeded with the hash
of the run seed, so a run repeats exactly. Each run writes ``commits.log``
in Spike's ``--log-commits`` format and ``events.log`` with one line per
port event. AXI events are logged at the handshake edge. With ``+axi_wait``
the AW, W and AR lines also carry ``wait``, the number of edges the valid
was high before it, so the edge that raised it is the handshake edge minus
``wait``.

``dv/scripts/run_top_test.sh`` runs the harness, then the model on the run's
``events.log``, then Spike through ``dv/spike/run_spike.sh``, and compares
the commits line by line with ``compare_commits.py``. Values read from
``mcycle``, ``cycle``, ``time`` and their high halves are masked. Spike runs
with ``--isa=rv32imc`` and a device plugin built from the harness's device
model. Spike follows the run's ``events.log``, and its extension ``gs_hart``
takes every interrupt at the instruction where the design took it, returns
the device and local-port values seen at the ports, and gives data accesses
to the ITCM an access fault. Spike's memory has no check bits, so the
extension also takes a load access fault with a DTCM address at the
instruction where the design took it, and fails when that instruction is not
a load of exactly that address. Spike has no Zicntr under ``--isa=rv32imc``,
so the extension supplies ``cycle``, ``time``, ``instret`` and their high
halves as the reference model notes describe (Top-level flow). It keeps
``mcounteren`` and the enable bit of ``mbuserr`` itself, so Spike checks
their reads. Spike does not check the interrupt cycles, the reads of
``mip``, ``mxip`` and ``mbuserraddr``, the pending bit of ``mbuserr``, or
device and timebase values. The model checks the cycle of every line and
timer interrupt, the ``MEIP`` bit of ``mip``, ``mbuserr``, ``mbuserraddr``,
and the device and timebase register reads. It copies the ``MTIP`` bit of
``mip`` and the value of ``mxip`` from the run and accepts a bus-error
interrupt in any cycle in which it holds the error pending and enabled, so
only the programs' own checks cover these. A run with a rollback is checked
by Spike on the edited commit stream (reference model notes, Rollback runs).

Upsets are given as a schedule (``+inject``) of cycle, ``gs_tmr_reg`` path,
replica and bit, inverted right after the edge. Array paths (register file,
TCMs, journal, checkpoint banks) take a word index and no replica. An index
of ``[*]`` places the upset on the first word written at or after its cycle,
right after the write. A word rewritten with its old value is not seen as
written, and the journal entry that a device load reserves is skipped because
the load's return rewrites it. The list of replicas comes from the build
itself (``+list_tmr``).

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
       branch target buffer replica upsets, fetch holds against
       ``ctrl.empty``, and restart against the scrub phase
   * - ``test-lsu``
     - 14 directed sequences (store and load, device order, rollback with a
       device access, controlled reset, quiesce, DTCM correction, window
       writes, bus reports in every slot, responses inside a core reset) and 8 random
       streams with backpressure and upsets, plus the report stage alone on
       two seeds
   * - ``test-writeback``
     - PMP against a reference with directed and random regions, interrupt
       priority and entry with random lines and enables, a ``wfi`` woken in
       the first cycle of a park, interrupts at W and journal rollbacks that
       restore other enables, and commit cases
   * - ``test-checkpoint``
     - thirteen seeds: store bursts, device load rollback, interval closes,
       journal, bank and restore upsets, a second upset of a bank word before
       the restore copy writes its correction back
       (``restore-writeback-upset``), controlled reset, a walker read
       beside an overwrite report, three readers of bad bank words, three
       reports in one cycle, a W rollback request in the cycle the end
       entry of the closed interval is decoded, and closes of a stopped core
   * - ``test-scrubber``
     - power-up, full pass, slots under busy owners, write-back races, reports
       of both TCMs, double errors listed once, window loads, and the port
       trace with replica upsets equal to the trace without
   * - ``test-timebase``
     - registers, queues full and empty, late and overflow flags, PPS steps
       at and around a match, PPS phase and drift, PPS changes that split the
       synchronizer, flips of each synchronizer flop, ``pps_i`` high through
       reset, random streams, upsets around a match and a step
   * - ``test-safety``
     - 23 cases: APB timing, counters, log overflow, fatal latency, the
       watchdog window, controlled reset drain, boot strap, window, the strap
       raised while a window write waits, replica upsets, same-cycle events
       and random mixes
   * - ``test-core-quiet``
     - ``gs_core`` with TCM models: fetch stopped at each offset around a
       ``wfi`` reached by a redirect, and at each cycle from before the fetch
       to after the commit of a lone DTCM store, against the drained rule,
       with every committed DTCM store in the DTCM at the drained cycle.
       Fetch held for 1 to 12 cycles at 96 start cycles of a loop, with the
       commits equal to those of the run without a hold. A drain time-out
       with the write response of an AXI store owed, after which the core
       must count as drained once the response arrives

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
       exceptions, interrupts, PMP and U mode). The interrupt program takes
       AXI bus errors with ``mie.MEIE`` set and clear, reads ``mip`` while a
       bus error is pending and enabled under ``mstatus.MIE`` clear, and makes
       one with ``mbuserr[0]`` clear, which must record its address and not
       trap. A second error while one is pending must keep the first address.
       With the pending bit set, a ``csrrs`` or ``csrrc`` whose source has bit
       1 clear, a ``csrrc`` whose source has it set and a ``csrrwi`` of zero
       must keep the bit, which ``csrrsi mbuserr, 2`` then clears. The U-mode
       program sets and clears ``mcounteren`` bits with ``rd`` zero before
       U-mode reads of ``time`` and ``instret``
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
       without their enable bit, then ``dv/tests/cases/counter_halves``: a
       set or clear of an unknown ``mcycle`` half followed by a write of the
       other half before the first read, with a carry in between
     - both runs pass, and the model reports each of the eight planted
       counter faults at its PC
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
   * - ``test-top-axi-release``
     - ``dv/tests/cases/axi_release``: ``fence``, a byte store to AXI word
       ``0x4000_1034``, 52 to 71 ``c.nop`` and a load of the word, so the
       interval closes and the store drains while the load is near M, at
       latencies ``0:0``, ``0:6`` and ``4:24``
     - ``axi-order`` finds no read raised beside or after the write of an
       older store to its word before that write's response, with at least 4
       meetings per run
   * - ``test-top-fence-load``
     - ``dv/tests/cases/fence_load``: a store to AXI memory, ``fence`` and a
       load of another AXI word 0 to 8 instructions later, 8 rounds, with
       write responses 30 cycles late and 12 to 40 cycles late
     - ``fence-order`` finds every read of a load after a ``fence`` raised
       after the response of every write before it, in at least 8 fences
   * - ``test-spec-irq-wait``
     - an interrupt line swept over AXI stores, device stores and PMP writes
     - every trap two edges after the line, at least 10 meetings with a
       store and 4 with a PMP write
   * - ``test-spec-fetch-scrub``
     - ``isa_branch`` and the control loop with the TCM trace
     - every ITCM walk slot granted within its window, at least 10 delayed by
       a fetch, and a walk slot planted one cycle late must be reported
   * - ``test-top-upset-slice``
     - 60 random single upsets, the corner cases and four two-replica
       controls. The corner cases include eight replica upsets of the
       register file's write-behind register (``u_pending_q``) in the cycle
       a write waits in it
     - every single upset gives traces identical to the fault-free run, and
       each control fires its checker
   * - ``test-top-rollback``
     - double-bit errors in a register operand, the first interval, DTCM load
       data, a journal entry, the checkpoint commit cycle, a device base
       register, behind an outstanding device read, around a PMP write, in a
       checkpoint bank, a line interrupt swept over the restore, and a
       campaign run of the control loop replayed (seed ``ctrl_loop``) whose
       journal rollback restores MIE clear with the timer pending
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
   * - ``test-top-window-write``
     - a fatal error from an early watchdog kick, then two window writes and
       a window read of one DTCM word, on the first two words that a probe
       run shows drained right after a scrub read. The first write is listed
       from four edges before the scrub read to ten after, and the kick from
       two to twelve edges before the earliest write, so it has completed by
       every listed start
     - a write is refused while released stores drain, or it reaches the
       DTCM at its grant and no store drains to the word after it, the read
       returns the second write, at least one run drains to the word between
       the scrub read and the end of the first write, and every first write
       starts at its own listed edge. A planted kick one edge after a listed
       start makes two writes start at one edge, which must be reported
   * - ``test-top-window-race``
     - ``dv/tests/cases/window_race`` built as five store patterns on DTCM
       word 200 and its neighbours (a full buffer, a few stores per interval,
       one store per interval, device and AXI stores under write latencies of
       30 to 40 cycles, a ``wfi`` with stores behind it that line 5 wakes
       300 cycles after it is asked for, or never, and a full buffer behind
       an AXI write that is never answered). An early watchdog kick
       puts the fatal error on each cycle around a store commit to the word
       (or across the ``wfi`` wait), and six runs take it from a double-bit
       ITCM word of the loop instead. Window writes and reads of the word run
       back to back from before the kick until the stores have drained, then
       one write and reads of all three words, and an unaligned write and
       read. The window write program is
       also run on word 193 with three kicks of the
       ``test-top-window-write`` sweep.
       Six more runs of the full buffer take the fatal error every fourth
       cycle around a commit from ITCM word 6 while the same train races
       ITCM words 5 to 7 of the loop over the ITCM window. A run of each
       program without the kick gives the instruction that would commit
       next
     - ``core_quiet`` is not traced, so the drained rule of the load window
       is checked from the ports. An access to either window is refused in
       its first access cycle unless ``core_run`` is low in it,
       ``stores_idle`` is high in it and the cycle before,
       and neither cycle holds a commit, rollback, core DTCM access, AXI
       handshake, local device access or trap that may find an instruction
       in flight. After the fatal error a trap finds one only if every ITCM
       word of the instruction at its ``mepc`` was requested after the
       first request of the last commit's word since the last trap,
       rollback or rise of ``core_run``, because with W empty it commits
       nothing and only flushes the pipeline. Every aligned access is
       accepted from the latest of the fatal error, the last such
       event plus 2 and the last rise of ``stores_idle`` plus 1. When the
       next instruction is a ``wfi``, or the run without the kick stalls
       there, the monitor's trace of ``ckpt.close_req``, which W raises
       while a ``wfi`` waits there, gives its arrival in W. No access is
       accepted before the arrival, and the bound becomes the arrival plus
       1 if that is later. Without an arrival the cycles before the last
       ITCM request plus 12 may go either way, and the message says so. The
       monitor also traces ``ckpt.release_valid``, and no release, commit,
       store drain or AXI write comes in or after the first accepted
       access. No word gets more core drains than committed stores,
       ``core_run`` falls with ``fatal_o`` and stays low, no fetch follows,
       no ``wfi`` commits after the fatal error, ``stores_idle`` is high from 12 cycles
       after the last commit, drain or AXI handshake, and every accepted read
       returns the last accepted window write, or else the store of its last
       drain (the k-th drain being the k-th committed store to the word),
       or for an ITCM word the program word. Behind the unanswered AXI
       write every access is refused and ``stores_idle`` stays low. Five
       copies of a passing run without a ``wfi`` must each be reported: a
       drain, a commit and a release planted after the first accepted
       access, the accepted accesses up to the opening bound refused, and
       the last refused access before the first acceptance accepted. So
       must three copies of an ITCM run, with a fetch or a core write of the
       word planted after the first accepted access and with a flipped bit
       in an accepted read
   * - ``test-top-window-nap``
     - five builds of ``dv/tests/cases/window_race`` with ``NAP``, which
       stores to DTCM words 199 and 200 ahead of a ``wfi`` and to words 200
       and 201 behind it, and asks for line 5 fourteen instructions ahead of
       it. The line is never raised, or raised 8 cycles after the AXI write
       of the request (before the ``wfi`` reaches W) or 18 cycles after it
       (after every fatal error of the sweep), each with ``mstatus.MIE``
       clear and set. An early watchdog kick puts the fatal error on each
       of the 14 edges from 5 to 18 cycles after the commit
       of the request, from before the fetch of the ``wfi`` to three cycles
       after its arrival in W. Five more runs race ITCM words 23 to 25, the
       words around the ``wfi``, every third cycle
     - every check of ``test-top-window-race``. Each run is listed with
       the place of the ``wfi`` at the fatal error: not fetched, in flight
       with its arrival in W 1 to 8 cycles later (1 is M, 2 is X, 3 is D,
       more is the front end), in W, flushed by a trap after the fatal
       error, or woken or trapped before it, and each build must reach its
       own places (in flight and in W, or flushed by the trap). The
       ``wfi`` must reach W by the last ITCM request plus 11, because with D
       never held the front end is empty at most eight cycles after that
       request (front end specification, stopped fetch). A
       fetched ``wfi`` reaches W unless a trap flushes it, never commits,
       and nothing behind it commits. Once it is in W every committed
       store to the word drains. Copies of a run with the ``wfi`` in W
       must each be reported: a drain without a store, a lost drain, the
       rise of ``close_req`` moved past the fetch bound or after the first
       accepted access or removed, a commit behind the ``wfi``, a commit
       and a trap that kills the ``wfi`` in the first accepted access cycle,
       and a list of places with every run marked in W
   * - ``test-top-window-wfi``
     - a ``wfi`` in W with two stores to one DTCM word and a ``fence`` behind
       it when an early watchdog kick raises the fatal error, a window write
       of the word, then an interrupt with ``mstatus.MIE`` clear and a window
       read
     - the window write is accepted, the read returns it, and the run reaches
       its cycle limit, so the ``wfi`` never commits and no assertion fires.
       ``ckpt.close_req`` is high at the fatal error, which shows the ``wfi``
       waiting in W, and a copy of the trace without it must fail that check
   * - ``test-top-drain-window``
     - ``dv/tests/cases/drain_window``: an AXI store to ``0x4000_1100``
       whose response the slave holds, then a counted loop. DRAIN_LIMIT 0,
       1, 17 and 64 and a COMMAND reset, the response 200 edges later and
       a DTCM window read every 50 edges
     - ``fatal_o`` from the cycle after drain cycle DRAIN_LIMIT (1 for
       0), FATAL_CAUSE bit 17 alone, STATUS bits 1 and 3 held to the end,
       one ERR_FATAL event of UNIT_SAFETY stamped with the time-out cycle.
       Reads are refused before the response and return the DTCM word
       from 14 edges after it, which is the 12-cycle ``stores_idle`` bound
       of ``test-top-window-race`` and two cycles of ``core_quiet``
   * - ``test-top-strap-window``
     - ``dv/tests/cases/strap_window``: eight rounds of a device marker, a
       DTCM store of ``0x1000 + r`` to ``0x2000_0040``, 55 ``addi``, a
       load of the word and a device store of it. The strap falls four
       edges after each marker for 90 edges, with window reads of the word,
       a window write of ``0xAB00_0000 + r + 1`` and a read back
     - the store commits before the reads, every accepted read returns
       ``0x1000 + r``, the write is accepted and read back, and the program
       loads the written value. The model applies the window writes, and
       Spike is compared with the load and its device store taken from the
       window writes
   * - ``test-top-pps-reset``
     - ``dv/tests/cases/pps_reset``: ``pps_i`` high from before the
       power-up reset, PPS_COUNT and PPS_CAPTURE read, then one fall and
       rise while the program polls PPS_COUNT. Two runs place the count
       step on a poll read and one cycle after one
     - the first reads return zero, every PPS_COUNT read returns 1 from
       cycle *k+2* and 0 before it, and PPS_CAPTURE holds TB(*k+1*), with
       *k* the first edge that samples the rise
   * - ``test-top-apb-regs``
     - four register walks (core held, core running, resets in traffic,
       partial strobes)
     - every transfer equals the register-map reference, and an inverted
       ``pslverr`` planted in a copy of each run must be reported
   * - ``test-top-safety-counts``
     - replica upsets in every unit and in each voted register of
       ``gs_core`` itself, TCM errors, a watchdog fatal and eight checkpoint
       bank errors
     - the counters and log equal the injection record, and ``fatal_o``
       within 66 cycles of a bank error
   * - ``test-top-counter-saturation``
     - COUNTER(6, 0) driven past 0xFFFF
     - the counter saturates and every read equals the prediction
   * - ``test-top-scrub-slice``
     - scrub rate on the DCT, again across six controlled resets, and 29
       single-bit errors ahead of the walk
     - one slot per window, the walk order kept, every error counted
   * - ``test-top-branch-operands``
     - ``dv/tests/cases/rework/branch_operands.S`` at three AXI latencies.
       The six branch conditions on operand pairs that differ only in bit 31
       or bit 0, with operands loaded right before the branch, forwarded from
       an ALU result in X and read from the register file. JALR to targets
       with every value of the low two bits of ``rs1 + imm``, so one jump
       alternates between targets that differ in bit 1, and loops whose
       branches change direction
     - every run passes and each branch outcome equals the ALU compare of
       its operands. A planted copy with one wrong expectation must fail
   * - ``test-top-access-x``
     - ``access_x.S``: misaligned, PMA and PMP faults back to back and after
       taken branches, in M and U mode, right after an ``MPRV`` change and
       right after a locked region is written
     - every trap has the cause, ``mepc`` and ``mtval`` of the program's
       table, in order, and the faulting accesses change no register, word or
       device. A planted copy with one wrong ``mtval`` must fail
   * - ``test-top-subword-drain``
     - ``subword_drain.S``: byte and halfword stores to one word and to
       neighbouring words, mixed with word stores, each group followed at
       once by loads, on both sides of a branch
     - every run passes and every load equals a shadow copy kept with word
       stores. A planted copy with one wrong shadow merge must fail
   * - ``test-top-drain-order``
     - ``subword_drain.S`` with the TCM trace
     - DTCM writes follow the committed stores in order, every sub-word
       write comes two cycles after a read of its word with no other write in
       between, and at least 1,000 sub-word drains and 50 reads of a word
       beside its merge cycle are seen. A write half moved one cycle and two
       swapped writes must be caught
   * - ``test-top-regfile-reads``
     - ``regfile_reads.S`` with single-bit errors in register file words read
       by two instructions in a row, by both ports, by both ports on two
       upset words, during a load-use and a multiply stall, behind a divide
       and while X forwards the value
     - the commits equal the fault-free run and every upset word gives
       exactly one ``ERR_CORRECTED`` report, one cycle after its first read in
       D. A report moved one cycle and a second report of the marked word
       must be caught
   * - ``test-top-scrub-drain``
     - ``scrub_drain.S``, which reads the timebase and stores to the DTCM
       words the walk reads next, then six runs with a single-bit error put
       in the cycle before the walk reads a word that a drain writes before
       the next walk slot
     - at least 30 walk reads fall within two cycles of a drain access to
       their word. Each upset is reported once by the walk and at most once
       by the load-store unit, the walk does not write the word back, and the
       program's final compare passes. A planted write-back, the walk moved
       two windows and a planted copy of the program must be caught
   * - ``test-top-window-held``
     - ``window_held.S`` loaded over the DTCM window with the core held,
       under three AXI latencies, then loads of the window words after RUN
       and loads held behind slow AXI loads before and after stores to
       their words
     - every run matches Spike and the model, and a planted copy that
       expects another first window word stops with code 1. The core is
       never stopped on the strap during a run, so the unit case
       ``window_held`` of ``test-lsu`` is the test of the held-load buffer
       across a window write
   * - ``test-top-rollback-drain``
     - ``rollback_drain.S`` with a double-bit error in the word of one of 20
       loads, present only while that load reads it. The loop takes 25
       instructions, so that the rollbacks meet sub-word drains in their
       read, merge and write cycles
     - every run rolls back once, matches Spike and the model, and writes
       exactly the kept stores to the DTCM, and the rollbacks meet each of
       the three cycles
   * - ``test-top-load-use``
     - ``dv/tests/cases/load_use/load_use.S`` at AXI latencies 0, 0 to 6,
       4 to 30 and 30 to 40. Byte, halfword and word loads, signed and
       unsigned, from the DTCM, from a store still held in the store
       buffer and from the store in W, each followed at distance one, two
       and three by an ALU, branch, store data, multiply, divide and CSR
       consumer, and word loads by a load or store address. Then two loads
       and a use of both, both operands of a consumer from one load, a
       store whose address and data come from two loads in either order,
       consumers held in X or D by an AXI memory load, a device load and a
       PMP address write before or between load and consumer, a full store
       buffer and a full journal ahead of the load, a load that waits in W
       on the full journal with its consumer in X, register file
       double-bit errors in the base of a load, in the other operand of
       its consumer and in the old word of the register the load writes,
       and interrupts swept over a consumer held in X by a divide or an
       AXI load
     - every run passes. Each marked pair with no other stall commits two
       cycles after its load at distance one, and one cycle after the
       instruction before it at distance two or three, plus 33 cycles for
       a divide. Every held case waits in at least one run, an interrupt
       is taken within two cycles of the load's commit with the consumer
       in X, and the first two upset runs roll back once, with the reader
       of the bad word in W, and match Spike and the model. The third must
       not roll back and gives the commits of the fault-free run. A
       planted copy with one wrong expectation and one with a filler
       replaced by a multiply that the consumer reads must fail
   * - ``test-top-load-ecc``
     - ``dv/tests/cases/load_ecc/load_ecc.S`` with a single-bit error placed
       two edges before each of its 98 DTCM loads reads its own word. Every
       load form and offset feeds an ALU, branch and store data consumer at
       distance one and three, word loads also a load and store address,
       and 16 loads take some lanes from a byte or halfword store in W or in
       the store buffer. The errors cover all 32 data bits in loaded lanes
       and all 7 check bits
     - the commits equal the fault-free run cycle for cycle, every word gives
       exactly one ``ERR_CORRECTED`` report from the load-store unit by the
       load's commit and is written back, and the APB dump matches the
       injection record. A second bit in one word and a deleted report must
       be caught
   * - ``test-top-journal-positions``
     - ``dv/tests/cases/rollback_window`` at AXI latency 12 with a double-bit
       error in the journal entry written next: eight entries of a run of
       register writes, each at the head of an empty journal, the seven
       entries that fill the journal behind a device load slot while the read
       is owed, the end entry of a device store interval and the entries
       written two commits before and three after it
     - every run rolls back once, matches Spike and the model, and makes
       each device access exactly once. The head cases hit all eight slots
       and roll back two cycles after the upset edge, the end entry cases
       1 to 8 cycles after the error is first present, and the seven cases
       behind the device load hit seven slots and roll back to the device
       load's interval. A copy of a run without its upsets must be rejected
       by the model
   * - ``test-top-end-marker``
     - the same program with a double-bit error in the register read by one
       instruction, swept over the thirteen commits around the device store
       that ends an interval, so that W requests the rollback in each cycle
       from six before to six after the cycle the end entry is in the slot
     - every run rolls back in the cycle its reader reaches W, matches Spike
       and the model, and writes the device store to AXI exactly once, and
       the rollbacks cover every cycle from two before the decode of the end
       entry to three after the slot cycle. A copy with the device store
       written twice must be caught
   * - ``test-top-end-marker-target``
     - the seven runs of ``test-top-end-marker`` whose rollback falls from two
       cycles before the decode of the end entry to three after the slot
       cycle
     - a rollback up to the decode cycle takes a target before the device
       store, which is replayed, and one in the slot cycle or later takes a
       target after it, whose release stands. A copy in which the store's
       replay is missing must be caught
   * - ``test-top-device-return``
     - the same program with a double-bit error in the data of the store
       that waits in W behind sixteen held stores while a device read is
       owed, at fixed AXI latencies around the one at which the rollback
       meets the read's return, on the seeds ``device-return``,
       ``device-return-second``, ``device-return-third`` and
       ``device-return-fourth``. A second
       double-bit error, read long after the replay, rolls back past the
       load's reader, so the load's register is restored from the bank
     - every run rolls back twice, matches Spike and the model, makes each
       device access exactly once, the first reader of the load's register
       after the first restore sees the returned value, and the program
       finds it in the register after the second. The first rollbacks cover
       every cycle from the return handshake to the bank write two cycles
       after ``devret``, and each of those finds the buffer full and rolls
       back to the device load's interval. A copy whose reader sees another
       value must be caught
   * - ``test-top-restore-time``
     - one rollback of each kind on the same program: journal entries at the
       head, at the end of a device store interval and behind a device load
       slot, register file errors read before, at and after that device
       store, and a rollback that keeps an issued device load
     - the first commit after every rollback comes 36 cycles after it (the
       33-cycle restore of the checkpoint specification and three stages
       from decode to W), and a journal error in an empty journal rolls back
       two cycles after its upset edge. A copy with the rollback moved one
       cycle earlier must be caught

The rollback window tests follow the two-stage journal drain of the
checkpoint specification. An interval commits in the cycle its clean end
entry is in the slot, two cycles after a device store closes it into an
empty journal, and a request in the decode cycle before drops it. A device
load entry reaches the bank two cycles after ``devret``.

``check_safety_counts.py`` predicts every event the safety manager takes from
the run's injection record, its ``error`` events, the watchdog writes and the
drain rule, with the timing of the safety manager specification, and
compares the prediction with the APB dump. Its watchdog model is the one
that ``test-top-watchdog`` and ``test-top-apb-regs`` use. With action fatal
it stops at the first fault, early or late, and later kicks change nothing.

A register file correction report must come at least two edges after an
upset of its word. An upset right after the edge of a commit or device load
return that writes the register does not count, because the write-behind
register overwrites it.

It also ties every checkpoint unit report to an upset of its own word. A bank
word report must follow an upset of that word. A journal report must follow
an upset of its entry within 10 cycles, which is the checkpoint
specification's figure: the error is present one cycle after the upset, the
entry is applied at most 8 cycles later and reported in the cycle after. The
window grows by the cycles in which a device load entry holds the drain. A
corrected or rolled-back journal report is refused when a rollback requested
by W came between the upset and the entry's decode, two cycles before the
report, because that rollback drops the entry unreported.
``test-top-ecc-single`` takes its report windows from the same figures and
runs both rules on planted copies of its upset run.

Core held in mid-program
~~~~~~~~~~~~~~~~~~~~~~~~

``test-top-run-hold`` drops ``boot_run_i`` while a program runs and raises it
again without a reset. The program is placed through test access, so no RUN
command is given and the strap alone holds and releases the core. The harness
takes the hold as a schedule, ``+strap_low=<edge>:<length>,...``, which drives
the strap low after the edge for that many cycles and records a ``strap``
event at each change. A fork list line takes the same item, so one fault-free
run forks every held run at its edge. The forked run continues ``tcm.log`` in
its own folder.

``dv/tests/cases/run_hold/run_hold.S`` runs four rounds of a loop with a DTCM
load, a multiply, a DTCM store, a device store, a FIFO read and a taken
branch, then an AXI memory store and load, a divide and a line interrupt. The
line is raised before a ``wfi`` with ``mstatus.MIE`` clear, so the ``wfi``
falls through, and the trap is taken right after ``mstatus.MIE`` is set.
Each of the fourteen 32-bit instructions between ``hold_begin`` and
``hold_end`` starts at an address with bit 1 set, behind a compressed
instruction, and the program checks its results and the device access count.

We hold the core for 1, 2, 3 and 8 cycles after every edge from four edges
before the first fetch of ``hold_begin`` to the commit of ``hold_end``. Every
held run must:

- pass the harness, the reference model and Spike,
- commit the ``commits.log`` of the fault-free run up to the TOHOST store,
- give the fault-free sequence on each AXI channel, so every device access
  is made once and in order.

The reference model does not model the hold, so cycles are compared with the
fault-free run of the same seed. We do this on ``run-hold-calm`` only, at AXI
latency 0, because the slave draws its backpressure in every cycle and a
hold changes the draws. There the held run must also meet these rules, which
follow from the run control and the fetch timing of the specification:

- ``core_run`` is low from the second edge after the strap falls, for exactly
  the hold length, because the strap is registered first.
- No fetch is sent while ``core_run`` is low, and no instruction commits
  earlier than in the fault-free run.
- When the fault-free run fetched during the hold or in the restart cycle,
  the first fetch is sent in the restart cycle. A ``wfi`` that would have
  committed during the hold waits in W instead, which keeps the parcel queue
  fuller, so such holds are left out of this rule and the next.
- The first instruction that needs the restart word commits 6 cycles after
  the restart cycle (in D 3 cycles after the request, then X, M and W). It
  takes 1 more when it is a 32-bit instruction in the upper half of the word,
  and 1 more again when the scrub slot refused in the restart cycle takes the
  next cycle from its second word. It commits in its fault-free cycle instead
  when that is later, and a register write also waits for a cycle without a
  device return. Only instructions that wait for nothing themselves are
  timed, so loads, stores, system instructions and divides are not. When the
  restart word is the word fetched last before the hold, it holds the lone
  first parcel of a 32-bit instruction, and that instruction is timed.

``run-hold-busy`` runs the same sweep at AXI latency 0 to 6 with the first
list of checks only.

Each planted control must be caught. The last four are made on a copy of a
passing run held for 8 cycles whose first fetch came in the restart cycle, and
the restart fetch control runs on ``run-hold-calm`` only.

.. list-table::
   :header-rows: 1

   * - control
     - caught by
   * - the strap never raised again
     - the cycle watchdog of the harness
   * - the expected stream with the register value of the first straddling
       instruction inverted
     - the comparison with the fault-free stream
   * - the same value inverted in the held run's ``commits.log``
     - the comparison with Spike
   * - a device read made twice in ``events.log``
     - the AXI channel comparison
   * - the restart fetch moved one cycle later in ``tcm.log``
     - the restart cycle rule

Results
^^^^^^^

.. list-table::
   :header-rows: 1

   * - seed
     - AXI latency
     - hold edges
     - held runs passed
     - controls caught
   * - ``run-hold-calm``
     - 0
     - 16,425 to 16,679
     - 1,011 of 1,020
     - 5 of 5
   * - ``run-hold-busy``
     - 0 to 6
     - 16,425 to 16,730
     - 1,224 of 1,224
     - 4 of 4

``make test-top-run-hold`` takes about 13 minutes on two cores. Every held
run commits the fault-free stream and makes every AXI access of the
fault-free run once and in order. On ``run-hold-calm`` the restart rules
timed the held instruction in 375 runs, 55 of which fetched the word of a lone
first parcel again and 99 restarted in the upper half of a word.

The nine failing runs commit the held instruction later than the rule
allows. In eight of them a device load waits in W just ahead of it (the
``ACCESS_COUNT`` reads at ``0x1000_0220`` and ``0x1000_0102``), and by the
hold row of the fetch timing it reaches D in time to follow that load at
once, as it does in the fault-free run. In the ninth a DTCM load is two
instructions ahead. Either the design loses cycles after a restart into a
held pipeline, or the specification lacks a rule for it.

.. list-table::
   :header-rows: 1

   * - strap low after edge, cycles
     - restart cycle
     - held instruction
     - expected commit
     - seen
   * - 16,651, 1
     - 16,654
     - ``0x1000_0224``
     - 16,665
     - 16,666
   * - 16,651, 2
     - 16,655
     - ``0x1000_0224``
     - 16,665
     - 16,668
   * - 16,651, 3
     - 16,656
     - ``0x1000_0224``
     - 16,665
     - 16,668
   * - 16,669, 1
     - 16,672
     - ``0x1000_0106``
     - 16,680
     - 16,681
   * - 16,669, 2
     - 16,673
     - ``0x1000_0106``
     - 16,680
     - 16,683
   * - 16,669, 3
     - 16,674
     - ``0x1000_0106``
     - 16,681
     - 16,683
   * - 16,670, 1
     - 16,673
     - ``0x1000_010a``
     - 16,681
     - 16,682
   * - 16,670, 2
     - 16,674
     - ``0x1000_010a``
     - 16,681
     - 16,682
   * - 16,429, 8
     - 16,439
     - ``0x1000_00a4``
     - 16,445
     - 16,446

The end of the program moves by less than the hold in most runs, because a
device load that waits for its interval absorbs it, and by a few cycles more
than the hold in others, because the fetches then meet the walk slots of the
scrubber at other points of the program and a lone parcel fetched again
costs one cycle. We therefore time the first instruction after the restart,
not the end of the run. Holds through the RUN command and through a
controlled reset's ``quiesce`` are not swept here.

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
       word that the fault-free run reads before writing it again. A
       register file error comes at least two edges after the last write of
       its register, outside the write-behind cycle, where it would be
       overwritten
     - at least 99.5% roll back and then match Spike (DCT) or the model, no
       store of a dropped interval reaches AXI, every device access appears
       once in the order of the model, and the time-tag trace is unchanged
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

Gate-level run
--------------

``make gls`` runs ``dv/gls/gs_gls_tb.sv`` in Icarus on the netlist of ``make
synth`` with the ASAP7 cell models, and ``make gls-rtl`` runs the same
testbench on the RTL in Verilator. The testbench starts the block from
unknown state, waits for the scrubber initialization, loads the gate-level
program (``dv/tests/cases/gate_level``) over the ITCM window and releases the
core with RUN. From the fourth reset cycle on, every control output must be
known, and the AXI valids and ``pready`` must be low while ``rst_ni`` is low.

The program repeats the smoke program's arithmetic, DTCM, AXI, device and
loop steps, then stores thirteen result words to AXI memory from
``0x40000080``: the multiply, divide and remainder results, the four DTCM
loads, the loop sum, and ``mulh``, ``mulhu``, ``div``, ``rem`` and ``divu``
of a negative operand. Once tohost is written, the testbench compares the
device accesses, the rest of the AXI memory and each result word with values
computed from the program source, not from a run.

``make gls-controls`` runs four planted copies of the program on the RTL, and
each must end in its own failure: a reversed final check (tohost 3), a wrong
bus value (device access 0), a wrong multiply that only the result words show
(result word 0) and a missing tohost store (time-out). ``make gls-xcontrol``
runs two planted netlist copies that must report an unknown control output.

Formal proofs
-------------

``make formal`` runs every proof target. ``test-formal-tmr`` proves by
k-induction that a voted register equals its fault-free value under at most
one upset per bit per cycle, and its ``double_upset`` task must fail, which
shows the property can. Every other proof adds its target to ``formal`` from
its own fragment ``dv/mk/formal_<name>.mk``. An undecided proof fails.

Front end empty signal
~~~~~~~~~~~~~~~~~~~~~~

``make test-formal-frontend`` proves the rules of ``ctrl.empty`` in the front
end specification (stopped fetch) on ``gs_frontend`` alone. The harness
(``dv/formal/frontend/gs_frontend_fv.sv``) resets the unit on the first edge
and leaves every other input free:

- the core reset, redirects of any PC and metadata, from X or W, and
  predictor training,
- ``ctrl.fetch_enable``, ``scrub.init_done`` and ``fetch.ready``,
- scrubber requests in any order, reads and writes to any word,
- the PMP settings.

The ITCM model returns any codeword in the cycle after a read request, which
is the latency of the TCM port. The BTB lookup, the return stack top and
pointer and the fetch PMP decision are cut points, so the proof holds for any
prediction, return address and PMP answer. Without the cut points the
induction took about four minutes of wall time on the shared machine.

We take "held" as ``ctrl.fetch_enable`` or ``scrub.init_done`` low, and a
fetch read as a port read that is not granted to the scrubber. The bound
counts from the last F1 request, inside the ITCM or not, because a fetch
outside the ITCM fills F2 and the queue without using the port. The front end
specification gives no bound while D is held, so the bound is only claimed
when D was not held in any cycle from that request on.

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``empty_no_read_in_flight``
     - empty is low in the cycle after a fetch read, also one whose word a
       redirect dropped
   * - ``empty_no_read_while_held``
     - no fetch read is sent while empty is high and fetch is held
   * - ``empty_loads_nothing_into_d``
     - when empty is high and D takes an instruction or is redirected, D is
       empty in the next cycle
   * - ``empty_keeps_d``
     - when empty is high and D is held, D keeps the same packet
   * - ``empty_while_held``
     - empty stays high from a cycle in which it is high with fetch held,
       also through a reset
   * - ``empty_within_bound``
     - empty is high once the specification's bound has passed since the
       last F1 request, when fetch was held and D was held in no cycle since

All six are proved by k-induction at depth 10 in smtbmc with Yices, without
invariants of our own. The induction closes from depth 9, one cycle more than
the bound, and fails on ``empty_within_bound`` at depth 8. The ``cover`` task reaches, within 16 cycles, empty
rising exactly at the bound, a read in flight whose word a
redirect dropped, a dropped lone first parcel of a 32-bit instruction, a
halted empty front end and an empty front end with D held.

The same rules are concurrent assertions of the same names in
``gs_frontend_checker``, where ``empty_within_bound`` uses the same count,
so ``test-frontend`` and every top-level test run them. The checker also
restates the RTL expression of empty (``empty_has_nothing_left`` and
``empty_moves_nothing``), and these two fail first on the
``read_in_flight_ignored`` and ``last_parcel_ignored`` copies below. In a run
of ``test-frontend`` with those two removed, ``empty_no_read_in_flight`` and
``empty_loads_nothing_into_d`` failed on the same copies.

``dv/formal/frontend/planted.tsv`` lists planted copies of
``gs_frontend.sv``, each with one line of the empty logic changed. The target
writes each copy under ``$(BUILD)/formal/frontend`` and runs a bounded check
to depth 16 with every other assertion removed, and the named assertion must
fail. The target fails if a copy passes.

.. list-table::
   :header-rows: 1

   * - copy
     - change
     - assertion that fails
   * - ``read_in_flight_ignored``
     - empty does not wait for a read that a redirect dropped
     - ``empty_no_read_in_flight``
   * - ``f2_word_ignored``
     - empty does not wait for the word in F2
     - ``empty_while_held``
   * - ``last_parcel_ignored``
     - empty is high with one parcel left in the queue
     - ``empty_loads_nothing_into_d``
   * - ``stranded_parcel_kept``
     - a lone first parcel of a 32-bit instruction is never dropped
     - ``empty_within_bound``

With ``JOBS=2`` on the shared eight-core machine at a load average of about
21, ``make test-formal-frontend`` passed in 2 min 24 s of wall time and 40 s
of processor time.

TCM write-back order
~~~~~~~~~~~~~~~~~~~~

The two owner proofs of ``make test-formal-tcm`` (``dv/formal/tcm``) also
prove the write-back order of the scrubber specification. The harness
watches one word, whose address is free and fixed for the whole trace, and
keeps a flag that another requester has written it since its last walk read.
The flag is set from reset until the first walk read, so a write-back without
a read fails as well.

- On the DTCM every write except a walk write sets the flag: store drains,
  read-modify-write writes, correction write-backs and window writes. A walk
  write to the watched word is never performed while it is set
  (``write_back_after_write``).
- On the ITCM window writes set it, and a walk write to the watched word
  never comes while it is set (``write_back_after_window_write``).

The ITCM read data is free in the harness, so a fetch and the scrubber can
see different data for one word, and the proof cannot show that a scrub
write-back after a fetch correction stores the same codeword. That rule is
asserted in simulation only, by ``write_back_matches_fetch_fix`` in
``gs_frontend_checker``. The harness does not hold the content of the
watched word, because one that did, with single-bit upsets of a clean word
and helper assertions through a SEC-DED decoder, had not passed step 20 of
its bounded run after seven minutes on the shared machine.

Both properties are proved by k-induction at the depth of the other owner
properties (20). The induction needs helper assertions on a write-back that
is on its way (read data arriving, queued in the lane or on the lane's port).
On the DTCM the owner's last scrub read must be that word, with its dirty
flag equal to the watched flag. On the ITCM no window write may have reached
the word.

The ``stale_write_back`` task of each proof must fail. The make fragment
writes two deliberate test bugs under ``$(BUILD)/formal/tcm/planted``: a copy
of ``gs_lsu_dtcm.sv`` whose ``scrub_blocked`` is always low, and a copy of
``gs_scrub_lane.sv`` whose ``window_write_hit`` is always low. The task
builds its harness with the copy, keeps only the write-back assertion and
runs a bounded check to depth 40. The target fails if the task passes or if
the log names another assertion.

Results of ``make test-formal-tcm`` with ``JOBS=2`` on two cores of the
shared machine (load average about 18), processor time as sby reports it:

.. list-table::
   :header-rows: 1

   * - task
     - result
     - processor time
   * - ``dtcm`` ``prove``
     - proved, k-induction at depth 20
     - 12 s
   * - ``dtcm`` ``stale_write_back``
     - fails as it must, ``write_back_after_write`` at step 33
     - 7 s
   * - ``itcm`` ``prove``
     - proved, k-induction at depth 20
     - 121 s
   * - ``itcm`` ``stale_write_back``
     - fails as it must, ``write_back_after_window_write`` at step 33
     - 54 s (15 s with one other task beside it)

The figures vary with the load, the ITCM tasks most. The write-back
properties take between about 25 s and 65 s of the processor time.

Checkpoint journal upsets
~~~~~~~~~~~~~~~~~~~~~~~~~

The checkpoint harness (``dv/formal/ckpt/gs_checkpoint_fv.sv``) also runs the
restore proof with journal upsets. It keeps a flip mask for each of the eight
journal entries. In any cycle after reset the solver may flip bits of any
entry, and a flip stays until the entry is written again, as an upset of the
array would. The error is first present in the cycle after the flip.

The upset tasks cut the outputs of the eight entry decoders and give them the
decoded value of the stored word with its flips: the stored fields and no flag
without a flip, the stored fields and the single-bit flag for one flip, and the
double-bit flag for two. The ``decoder`` task proves that ``gs_secded_dec``
behaves exactly so for every journal codeword and every one or two flipped
bits, and the invariants prove that every entry in use is stored as a
codeword. Without the cut the induction did not finish in four minutes,
because the solver had to see through the XOR trees of the decoders at every
step. Memories are mapped to flops in every task of the harness for the same
reason.

In the ``single`` task a second instance of ``gs_checkpoint`` without upsets
is compared with the first. The bank encoder and the three bank decoders of
both instances are cut as well, and they only give equal outputs for equal
inputs, which covers the real coders. The second instance takes its journal
words from the coders of the first. No XOR tree is then compared with its
twin. Without these cuts the comparison did not close in five minutes.

.. list-table::
   :header-rows: 1

   * - task
     - upsets
     - method
     - proved or reached
   * - ``single``
     - one bit in any number of entries, each entry at most one
     - k-induction, depth 3
     - A second instance without upsets sees the same inputs from the same
       state. Every output equals its output in every cycle, except that slot
       0 of ``event_o`` carries ``ERR_CORRECTED`` at ``0x100 + e`` in the
       cycle after the upset entry *e* is applied.
   * - ``double``
     - two bits of one entry, once per trace
     - k-induction, depth 3
     - The rollback comes *p* + 1 cycles after the first cycle of the error,
       where *p* is the number of entries ahead of the upset entry then, not
       counting cycles in which the head waits for device load data. In that
       cycle ``release_valid`` and ``dev_slot_committed`` are low and no bank
       word is written, and in the next the bank selects and the committed
       snapshot are unchanged and ``ERR_ROLLED_BACK`` is reported at ``0x100
       + e``. No other journal rollback starts, and an entry that a W rollback
       drops is never reported. A filled device load entry is applied with
       its release, no bank write and ``ERR_FATAL`` instead. The restore
       properties of ``prove`` hold for every rollback.
   * - ``cover_single``
     - one bit
     - cover, depth 8
     - an upset head entry decoded in its first cycle, an upset in the cycle
       an interval commits, a corrected end entry that commits its interval,
       a corrected device load entry, a correction reported during a restore
   * - ``cover_double``
     - two bits
     - cover, depth 14
     - journal rollbacks from the head entry, from an end entry, with a W
       request in the same cycle, behind a device load entry that waited and
       from an upset in the cycle an interval commits, an upset at position
       7, an upset entry dropped at its decode by a W rollback, and a fatal
       device load entry

Both proofs are unbounded, by k-induction in smtbmc with Bitwuzla, and the
cover tasks use the same engine. Depth 3 is the induction length at which they
close with the invariants of ``prove``, the relational invariants of
``single`` and the invariants that tie the tracking registers of the upset
entry to the journal pointers. The position *p* is read from the pointers in
the cycle the error is first present, before it can have acted. With
``JOBS=2`` on a shared eight-core machine with a load average of about 11,
``make test-formal-ckpt`` passed in 3 min 54 s of wall time and 6 min 43 s of
processor time.

Bank words are not upset in the proof. Their errors are covered by the
``bank-upset``, ``restore-upset``, ``restore-writeback-upset``,
``walker-meets-drain`` and ``three-readers`` seeds of ``test-checkpoint`` and
by the checker's fatal bound.

The bound checker states the double-bit rule again as concurrent assertions
(``journal_double_rolls_back`` and ``journal_rollback_reported``), which every
checkpoint and top-level test runs. The single-bit comparison needs a second
instance and has no concurrent form. On the ``journal-upset`` seed of the
checkpoint testbench, the two assertions failed on the
``bank_write_on_double`` and ``rollback_unreported`` copies below.

The rows of ``dv/formal/ckpt/planted.tsv`` are planted copies of
``gs_checkpoint.sv``, deliberate test bugs and never switches in the
product. ``make test-formal-ckpt-planted`` writes each copy under
``$(BUILD)/formal/ckpt_planted`` and runs its task as a bounded check to
depth 10 with every other assertion removed, and the named assertion must
fail. The target is not part of ``make formal``.

.. list-table::
   :header-rows: 1

   * - copy
     - change in ``gs_checkpoint.sv``
     - assertion that fails
   * - ``corrected_end_kept_open``
     - a corrected end entry does not end its interval
     - ``single_outputs_unchanged``
   * - ``correction_unreported``
     - the slot flags a double-bit entry as corrected instead of a single-bit
       one
     - ``single_corrected_report``
   * - ``double_applied_clean``
     - a double-bit entry does not roll back
     - ``double_rollback_in_bound``
   * - ``decode_in_rollback``
     - the head is decoded in a rollback cycle
     - ``double_no_other_rollback``
   * - ``release_on_double``
     - the release port copy is set by a journal rollback
     - ``double_no_release``
   * - ``bank_write_on_double``
     - a double-bit entry writes the bank
     - ``double_no_bank_write``
   * - ``end_on_double``
     - a journal rollback ends the closed interval
     - ``double_no_interval_end``
   * - ``rollback_unreported``
     - a journal rollback is not reported
     - ``double_report``
   * - ``device_entry_rolls_back``
     - a double-bit device load entry rolls back
     - ``double_device_fatal``
   * - ``journal_rollback_without_copy``
     - only a W rollback starts the register copy
     - ``restore_length``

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
the ``gs_lsu_access`` functions (Verilator 5.052 places their counters after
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
       ``cover_window_write``, ``cover_queue_full``,
       ``cover_btb_lookup_pending_update``,
       ``cover_btb_lookup_pending_removal``,
       ``cover_btb_update_behind_pending``, ``cover_stranded_parcel``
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
       ``interrupt_with_rollback``, ``sample_dropped_by_rollback``,
       ``interrupt_enabled_by_rollback``, ``pmp_write_applied``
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
       ``cover_window_read``, ``cover_window_write_after_walk_read``,
       ``cover_refused_walk``
     - ``test-scrubber``
   * - ``gs_safety_checker``
     - ``cover_log_full``, ``cover_timeout``, ``cover_reset_pulse``,
       ``cover_window_read``, ``cover_window_after_fatal``
     - ``test-safety``
   * - ``gs_core_checker``
     - ``cover_drained``, ``cover_parked_wfi_drained``
     - ``test-top-window-write``, ``test-top-window-wfi``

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
     - ``test-checkpoint``, ``test-top-rollback``, ``test-top-restore-time``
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

Requirements traceability
-------------------------

Each requirement of the customer's requirements document is listed below
against the top-level targets that check it and the rule that decides the
check. A unit test alone does not count here. "Spike and the model" means
that every commit is compared with Spike and the run is replayed on the
reference model. "Fault-free run" means that an upset run must give the same
commit, AXI and time-tag traces, cycle for cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - requirement
     - targets
     - check
   * - every flop outside the arrays is voted, and a single upset costs no
       cycle
     - ``test-top-upset-slice``, ``campaign-upsets``
     - fault-free run, and ``gs_tmr_reg_checker`` against its shadow in
       every run
   * - two replicas of one bit upset in successive cycles are masked
     - ``test-top-upset-slice``
     - fault-free run
   * - a PC replica upset during a taken branch with an interrupt pending
     - ``test-top-upset-slice``
     - fault-free run
   * - replica disagreement is counted per unit
     - ``test-top-safety-counts``
     - APB dump against the counters predicted from the injection record
   * - three flops for every protected bit after synthesis
     - ``synth``
     - Yosys select count of ``syn/tmr_count.py``
   * - register file words are corrected on read and written back
     - ``test-top-ecc-single``
     - fault-free run under repeated upsets of one register with different
       bits, and exactly one correction report per upset
   * - single-bit journal and checkpoint bank errors are corrected
     - ``test-top-ecc-single``
     - as above, with the report windows of the checkpoint specification
   * - double-bit errors in the register file, DTCM load data and journal
       roll back and then match
     - ``test-top-rollback``, ``test-top-journal-positions``,
       ``campaign-rollback``
     - Spike on the edited commit stream and the model's replay from the
       restore point
   * - a register file double-bit error in the cycle a checkpoint commits
     - ``test-top-rollback``, ``test-top-end-marker``,
       ``test-top-end-marker-target``
     - as above, and a device store in the committing interval reaches AXI
       exactly once
   * - a rollback with an AXI device read outstanding and the store buffer
       full
     - ``test-top-rollback-full``, ``test-top-device-return``
     - 16 stores held and none on AXI at the rollback, the read still owed,
       then commits and AXI traffic equal to the fault-free run, and the model.
       From the read's return to its bank write, the load's register holds
       the returned value after the restore
   * - no store of a discarded interval reaches AXI, every device access
       appears once
     - ``test-top-rollback``, ``test-top-rollback-full``,
       ``test-top-end-marker``, ``test-top-device-return``,
       ``campaign-rollback``
     - AXI trace against the model's accesses or the fault-free run
   * - every restore takes the same time, at most 128 cycles
     - ``test-top-rollback``, ``test-top-restore-time``,
       ``campaign-rollback``
     - cycles from the rollback to the first commit after it
   * - a checkpoint bank double-bit error raises ``fatal_o`` within a
       constant bound
     - ``test-top-safety-counts``, ``test-top-ckpt-fatal-bound``
     - the bound from the upset that the checkpoint specification states
       (Top-level tests)
   * - an uncorrectable instruction word is fatal
     - ``test-top-itcm-fatal``
     - ``fatal_o`` one cycle after the first fatal report of the word, no
       instruction from the word commits, FATAL_CAUSE
   * - single-bit TCM errors never give an uncorrected read
     - ``test-top-scrub-slice``, ``campaign-scrub``
     - fault-free run and a corrected event per error
   * - the scrubber revisits every TCM word within 2^19 cycles at one port
       slot in 16
     - ``test-top-scrub-slice``, ``measure-scrub``,
       ``test-spec-fetch-scrub``
     - TCM port trace
   * - RV32IMC with Zicsr, M and U modes, precise traps
     - ``test-top-isa``, ``test-top-directed``, ``test-top-workloads``
     - Spike and the model
   * - compressed instructions across word boundaries, branch prediction and
       return stack
     - ``test-top-isa``, ``test-top-workloads``
     - Spike and the model
   * - hazards and forwarding, load forwarding from the store buffer
     - ``test-top-directed``, ``test-spec-axi-order``,
       ``test-top-axi-release``
     - Spike, the model and the ordering rule of the interface specification
   * - ``fence`` orders older AXI writes before younger device writes and
       AXI memory reads
     - ``test-top-directed``, ``test-top-fence-load``
     - write responses against the later AW, W and AR in ``events.log``
   * - one bubble between a DTCM load and any consumer, and the load's
       value for a consumer held in X or D
     - ``test-top-load-use``
     - Spike, the model and the commit spacing of every marked pair
   * - multiplier and divider results
     - ``test-top-isa``
     - Spike and the model
   * - one divider latency for every operand
     - ``test-top-div-latency``
     - every divide commits 34 cycles after the divide before it (execute
       specification)
   * - the DCT workload matches Spike and a NumPy DCT
     - ``test-top-workloads``
     - Spike, the model and a NumPy DCT of the inputs
   * - AXI4 master with single beats, device regions strongly ordered and
       accessed once
     - every top-level run, ``test-top-directed``
     - harness protocol checks and the model's device accesses
   * - 16-region PMP
     - ``test-top-isa``, ``test-top-pmp-regions``
     - the programs' own checks, Spike and the model
   * - memory map and access faults
     - ``test-top-isa``, ``test-top-pmp-regions``
     - as above
   * - 32 level-sensitive interrupt lines with fixed priority
     - ``test-top-irq-priority``, ``test-top-isa``
     - the model's interrupt cause at every trap
   * - constant interrupt entry latency
     - ``test-top-directed``, ``test-spec-irq-wait``, ``test-top-timetag``
     - ``check_events.py`` and the model's trap edge
   * - a checkpoint every 64 commits, or sooner at a device access or a
       PMP write
     - ``test-top-intervals``, ``test-top-rollback-full``
     - every rollback target is the interval start that the closing rules
       give
   * - checkpoint stalls under 4% on the DCT
     - ``measure-ckpt-stalls``
     - stall edges over active edges
   * - 64-bit timebase, ``mtime`` and ``mtimecmp``
     - every top-level run, ``test-top-timetag``
     - timebase value in every cycle, and the model's timebase replay
   * - PPS synchronized and phase step on its programmed edge
     - ``test-top-timetag``, the campaigns
     - the model's replay and the campaigns' PPS step check
   * - eight time-tagged outputs with 4-deep queues fire at their
       programmed value
     - ``test-top-timetag``, ``test-top-workloads``
     - every ``tt_o`` edge against the model
   * - rollback never moves the timebase
     - ``test-top-timetag-rollback``, every top-level run
     - time-tag trace and timebase check
   * - a timebase upset at a PPS step
     - ``test-top-timetag-corner``
     - fault-free run
   * - APB4 register map and transfer rules
     - ``test-top-apb-regs``
     - a register-map reference of every transfer
   * - counters and log equal the injection record, counters saturate
     - ``test-top-safety-counts``, ``test-top-counter-saturation``
     - counters and log predicted from the injection record
   * - a full log counts every further event in LOG_LOST
     - ``test-top-log-overflow``
     - counters, LOG_LOST, entry order and stamps from the upset edges
   * - windowed watchdog
     - ``test-top-watchdog``, ``test-top-safety-counts``, ``test-top-reset``
     - watchdog rules of the safety manager specification on the run's APB
       transfers, ``fatal_o``, counters, log stamps and restarts
   * - controlled reset that keeps the log, each reset alone and in traffic,
       an access right after a reset
     - ``test-top-reset``, ``test-spec-reset``, ``test-top-apb-regs``
     - Spike per segment and the reset rules of the interface specification
   * - TCM load window
     - ``test-top-apb-load``, ``test-top-window-write``,
       ``test-top-window-wfi``, ``test-top-window-race``,
       ``test-top-window-nap``
     - probe answers, Spike on the loaded program, window write rules, the
       drained rule against the traced commits, drains, releases and
       ``wfi`` arrivals

Requirement tests
~~~~~~~~~~~~~~~~~

The targets below check the rows that no other top-level test reaches.
``dv/scripts/top_tests.py`` holds their rules. Each target also runs
a planted control on a copy of a log or an input, and fails unless the rule
catches it.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - target
     - what it runs
     - planted control
   * - ``test-top-ecc-single``
     - ``ecc_single``, 134 single-bit upsets one every 300 cycles, in turn
       in a register that the loop reads, a checkpoint bank word and the
       next journal entry, then ``write_behind`` with one or two bad bits in
       a register word in and after the write-behind cycle of a commit or a
       device load return
     - a second bit in one register upset, a correction report deleted
       from the log, and write-behind upsets moved one edge either way
   * - ``test-top-watchdog``
     - two APB schedules on ``spin``: kicks at WDT_OPEN and WDT_CLOSE, refused
       writes, an early kick with action fatal, then an early kick and late
       faults with action controlled reset
     - the early kick moved to WDT_OPEN in the log
   * - ``test-top-pmp-regions``
     - ``pmp_regions``: every ``pmpaddr`` and ``pmpcfg``, regions 8 to 15 in
       U mode, lowest match wins, TOR bounds, MPRV, a locked TOR region, and
       loads at the edges of the memory map
     - a load that region 12 refuses shown as committed
   * - ``test-top-irq-priority``
     - ``irq_priority``: all 32 lines raised with interrupts off, then taken
     - lines 3 and 4 swapped in the log
   * - ``test-top-div-latency``
     - ``div_latency``: 52 divides back to back with zero, overflow and
       extreme operands
     - one divide committed a cycle late
   * - ``test-top-itcm-fatal``
     - two bad bits in a loop word and in the word of a second parcel of
       ``ecc_single``, and in a word of ``spin`` found by the walk
     - a commit from the bad word added after its report
   * - ``test-top-intervals``
     - ``interval``: a device load, then 400 instructions that read ``x24``
       with a PMP write and a second device load among them, and two bad
       bits in ``x24`` at six delays
     - a rollback target moved one commit past the boundary
   * - ``test-top-log-overflow``
     - ``spin`` with 20 replica upsets, 20 cycles apart, one unit after the
       other
     - LOG_LOST lowered by one in the dump
   * - ``test-top-rollback-full``
     - ``rollback_full`` at AXI latency 30 to 40: a device read, 16 AXI
       stores, and a store of an uncorrectable ``x24`` waiting in W
     - a held store written to AXI before the rollback

``test-top-itcm-fatal-mtval`` runs the ITCM cases again and also checks the
trap of the bad instruction, which must carry the fetch address in ``mtval``
(writeback specification, traps), not the corrupted bits of a whole 32-bit
instruction. Decode passes a packet with ``itcm_fatal`` on without an
exception of its own (decode specification, illegal instructions).

The ``write_behind`` runs of ``test-top-ecc-single`` use seed
``write-behind``. The test takes the first loop round after the first in
which the write of ``s4`` and the four instructions behind it commit at
consecutive edges, so that the fourth reads ``s4`` in D in the write-behind
cycle. It also takes the ``devret`` of a device load into ``s7``, whose reader
waits in D until the load's journal slot has committed. Six runs upset the
words of these registers:

.. list-table::
   :header-rows: 1

   * - upset
     - expected
   * - two bits right after the commit edge of the write
     - no rollback, no report, traces of the fault-free run
   * - two bits one edge later
     - a rollback at the next reader, in the cycle it reaches W, and one
       rolled-back report with its PC
   * - one bit right after the commit edge
     - no report, traces of the fault-free run
   * - one bit one edge later
     - one corrected report of ``x20`` before the next reader commits,
       traces of the fault-free run
   * - two bits of ``s7`` right after the ``devret`` edge
     - no rollback, no report, traces of the fault-free run
   * - two bits of ``s7`` one edge later
     - a rollback at the reader of ``s7`` and one rolled-back report with
       its PC

Every run is also checked by Spike, the model and ``check_safety_counts.py``
on its APB dump, and must show its upsets at the planned edge. A register
file that writes the array at the commit edge, without the write-behind
register, failed both ``s4`` cases at the commit edge. The ``s7`` cases have not
been run on such a register file. Two planted copies must be caught. The
two-bit run at the commit edge, with its upsets moved one edge later, must
give the model a missed rollback. The one-bit run one edge later, with its
upset moved to the commit edge, must leave its report without an upset in
``check_safety_counts.py``.

Gaps
~~~~

These requirements or corners are not checked at the top level, or only in
part:

- Interval boundaries are not visible at the ports, and the model accepts
  any candidate boundary whose replay matches. ``test-top-intervals`` checks
  the closing rules through rollback targets, except the close at a full
  store buffer, which is checked in ``test-checkpoint`` alone.
- The end marker drain and the bank write of a device load entry are not
  visible at the ports either. ``test-top-end-marker`` and
  ``test-top-device-return`` place them by the journal drain timing of the
  checkpoint specification, which Top-level tests gives. They check the
  outcome (device accesses exactly once, Spike, the model and the returned
  value), not which interval the rollback took as its target.
  ``test-top-end-marker-target`` checks the target and the release against
  the slot cycle.
- No top-level test places a journal double-bit entry at its decode in the
  cycle of a W rollback, because the decode cycle is not seen at the ports.
  ``check_safety_counts.py`` would refuse a report of such an entry, which
  the planted control of ``test-top-ecc-single`` shows.
- ``test-top-restore-time`` has no DTCM rollback, whose restore time
  ``test-top-rollback`` measures.
- Branch target buffer size, counters and return stack depth change timing
  only. The top level checks that predicted code commits correctly, and the
  sizes are checked in ``test-frontend``.
- The ``device_read_outstanding`` case of ``test-top-rollback`` has 14
  stores behind its device read in ``rollback.S``, and its run commits
  exactly those 14 between the device load and the rollback, so 2 of the 16
  entries are free. Only ``test-top-rollback-full`` fills the buffer.
- The model takes two single-bit upsets of one register as a double-bit
  upset, because it does not follow the corrected write-back. The upset run
  of ``test-top-ecc-single`` is therefore compared with the fault-free run,
  which Spike and the model check, instead of being replayed on the model.
- No top-level case upsets a register file word in the cycle in which the
  restore port writes it, or puts a single-bit error in the write-behind
  cycle of a device load return.
- In ``test-top-itcm-fatal`` the rule that nothing from the bad word commits
  starts at the first fatal report, because instructions fetched before the
  upset still commit. A loop shorter than seven cycles would need a finer
  rule.
- Spike takes interrupts where the design took them, so interrupt priority
  is checked by the model and the programs only.
- ``test-top-load-use`` times only the pairs with no other stall. A held
  consumer is checked for its value and for having waited, not for its
  cycle. The journal fills only behind a device read of more than about ten
  cycles, so its holds are reached in the two slower latency runs alone.
  A load or store address comes only from word loads, because no sub-word
  value is a valid address.
