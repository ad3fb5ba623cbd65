Checkpoint and rollback
-----------------------

The checkpoint unit (``gs_checkpoint``) groups commits into intervals, keeps a
SEC-DED journal of every register write, drains it into a two-bank checkpoint
register file and restores the register file on a rollback. Its control state
is built from ``gs_tmr_reg`` and reports on the W stage flag, except the bank
walker, which reports on ``STAGE_SYS``. The journal (``journal_q``, 8 entries of
45 bits) and the banks (``bank_q[b][r]``, 2 x 32 words of 39 bits) are arrays.
The interval count, the close decision and the snapshots sit in the submodule
``gs_checkpoint_interval`` (instance ``u_interval``), so their voted registers
are found under that instance.

The journal head and the bank word of the restore copy are also held decoded,
in one-hot voted registers (``head_sel_q`` and ``restore_sel_q``) that are
loaded at the same edge as the pointers they stand for. The tail is not a
register, because it always equals the head plus the fill count. Every journal
entry has its own SEC-DED decoder, and ``head_sel_q`` picks the head among the
decoded entries, so the array reads start from flops.

The drain is two stages. In the decode stage the head entry is corrected and
its decisions are worked out, and at the clock edge it moves into a voted slot
register (``slot_q``). In the next cycle the slot is applied: the bank write,
the bank flip, the release and a journal rollback all come from that register.
The SEC-DED decode of the head is therefore never on the path of
``ckpt.rollback``, which the writeback stage fans out to the flush of every
stage.

``ckpt.rollback`` is ``ckpt.rollback_req`` or the rollback bit of a second
voted copy of the slot decisions (``port_q``), and ``ckpt.discard`` equals it.
``ckpt.release_valid`` is the release bit of that copy. The copy is kept apart
from the unit's own wide fanout. It equals the slot register in every cycle,
which the checker asserts and the restore proof proves.

Intervals
~~~~~~~~~

Every commit joins the open interval, whose 4-bit number is ``ckpt.open_seq``.
A store that commits in a cycle belongs to the interval shown in that cycle.
The open interval closes at a commit, and that commit is its last one, when any
of these holds in the commit cycle:

- it is the 64th commit of the interval,
- ``ckpt.commit_close`` or ``ckpt.commit_dev_load`` is set,
- ``ckpt.sb_full`` or ``ckpt.close_req`` is high,
- an earlier close was owed (see below).

In a cycle without a commit, the open interval closes at its last commit so far
when it holds at least one commit and ``ckpt.sb_full``, ``ckpt.close_req``, an
owed close, a count of 64 or a stopped core asks for it. A bare end marker is
then appended to the journal.

The core is stopped when ``stopped_i`` is high in this cycle and was high in
the cycle before. ``gs_core`` raises ``stopped_i`` while fetch is stopped and
the front end, D, X and W hold no instruction, so nothing can commit then and
M has emptied by the second cycle. This close lets the stores of a core held
by the boot strap reach memory before the core counts as drained. It needs
fetch stopped, so it never changes the intervals of a running core.

At most one interval is closed and not yet committed. While one is, a close is
not performed and commits keep joining the open interval. A ``commit_close``
commit in that state leaves an owed close, and the close happens in the first
cycle after the closed interval commits. W is never stalled for this. The
count saturates at 64 and closes the interval as soon as it can.

``ckpt.quiesced`` is high when the open interval holds no commit and no closed
interval is pending. It implies an empty journal and slot. After reset interval 0 is
committed, its snapshot is the reset state (``RESET_PC``, M mode, every other
field zero) and the open interval is 1.

Journal and drain
~~~~~~~~~~~~~~~~~

An entry is ``{end, reg, value}`` with seven Hsiao check bits. A commit appends
one entry when it writes a register other than ``x0``, when it ends its
interval, or when it is a device load. An entry with ``reg`` zero writes no
register. The value field always takes ``ckpt.commit_rd_data`` and is read only
from an entry that writes a register, so the field is undefined in the other
entries until a device load entry is filled. ``ckpt.journal_full`` is high
while all 8 entries are in use and W must not commit then. The journal fills
only while the decode stage waits at a device load slot.

The decode stage takes the oldest entry in every cycle in which one is present
and filled, unless a rollback starts in that cycle and the entry is not a
device load entry. In the next cycle the slot writes the corrected value into
the bank not selected for that register and sets the register's pending bit.
When the slot holds a clean entry with the end flag, the select bit of every
pending register is inverted in the same cycle, the pending bits clear, the
closed snapshot becomes the committed snapshot and ``ckpt.release_valid`` is
high with ``ckpt.release_seq`` naming the interval. An interval that closes at
cycle *t* into an empty journal is released in cycle *t+2*. The closed snapshot
is ``ckpt.arch_state`` sampled in the cycle after the close, which is the state
after the last commit of the interval because the writeback unit registers
that state.

A single-bit error in a decoded entry is corrected and reported. An entry
found uncorrectable writes no bank word, releases no store and ends no
interval. It starts a rollback in the cycle it is applied, which is the cycle
after its decode.

The journal error latency is counted from the cycle in which the error is
first present in the stored entry, which is the cycle after the edge of the
entry's write or of the upset:

.. list-table::
   :header-rows: 1

   * - entry position in that cycle
     - decode
     - ``ckpt.rollback``
   * - head (*p* = 0)
     - the same cycle
     - the next cycle
   * - *p* older entries ahead of it in the journal
     - *p* cycles later
     - *p* + 1 cycles later

Because the journal holds at most 8 entries, *p* is at most 7 and the rollback
comes at most 8 cycles after the first cycle of the error, unless the head is
a device load entry still waiting for its data, which holds every younger
entry until the data returns. An entry written in cycle *w* is first present
in cycle *w+1*, so an entry written into an empty journal with an error rolls
back in cycle *w+2*. An upset of the slot register itself is masked by its
voting and starts nothing.

Device loads
~~~~~~~~~~~~

A device load commits only while ``ckpt.quiesced`` is high, and it forms its
own interval. Its entry is reserved at the head of the empty journal. Younger
entries queue behind it and the decode stage waits at it.
``ckpt.dev_ret_valid`` fills it with ``ckpt.dev_ret_data``. The entry is
decoded in the next cycle at the earliest and applied in the cycle after, and
``ckpt.dev_slot_committed`` is high in the cycle it is applied, together with
``release_valid``. The returned value reaches the committed bank only through
this entry.

A rollback never drops this interval, and it becomes the rollback target. The
entry moves on through the decode stage and the slot in a rollback cycle as in
any other, so a rollback that meets it in either stage keeps it. A double-bit
error in its filled entry is fatal, because a rollback past it would issue the
load again. This is the one uncorrectable entry that does not start a
rollback. It is applied without a bank write, the interval (which holds no
store) is released so that the core can go on until ``fatal_o`` is acted on,
and the entry is reported in the cycle after.

Rollback and restore
~~~~~~~~~~~~~~~~~~~~

``ckpt.rollback`` and ``ckpt.discard`` are high in the cycle
``ckpt.rollback_req`` is high or the slot holds an uncorrectable entry. In that
cycle W must not commit and no entry is decoded, except a device load entry.
The unit drops the open interval and the closed one, unless the closed one is
an issued device load or commits in that cycle, together with their journal
entries and every pending bit.

A closed interval commits in the cycle its clean end entry is in the slot,
whatever else happens in that cycle. A rollback request from W in that cycle
therefore takes the interval as its target: its stores are released and kept
by the store buffer, its bank flip goes ahead and the restore copies the
flipped bank. A request in the cycle after finds the interval committed
already. A request in the cycle the end entry is decoded drops the interval,
which has released nothing yet.

.. list-table::
   :header-rows: 1

   * - closed interval at the rollback
     - ``ckpt.target``
   * - an issued device load
     - its snapshot
   * - its end entry applied in the rollback cycle
     - its snapshot
   * - any other, or none
     - the committed snapshot

``ckpt.open_seq`` does not change, because the store buffer drops every
unreleased entry at the same edge. No case adds a cycle to the restore.

The register copy takes a constant time:

.. list-table::
   :header-rows: 1

   * - cycle
     - ``restore_busy``
     - ``rf.restore_addr``
   * - *t* (``rollback``)
     - 0
     - 0
   * - *t+1+i*, i = 0 to 31
     - 1
     - *i*
   * - *t+33*
     - 0
     - 0

``rf.restore_en`` is high in each of those 32 cycles, except for the register
of a device load while its entry has not been applied to the bank. That
register gets the returned value from the writeback stage instead, and a
younger write to it waits on the scoreboard until the entry is applied. A
copy step that reads the register in the cycle its entry is applied is
skipped as well, because the bank is written at the end of that cycle. The
data comes from the committed bank, corrected in line. The copy never waits
for AXI, so every rollback takes 33 cycles including the rollback cycle, and
decode may issue in cycle *t+33*. No rollback request may arrive while ``restore_busy`` is
high.

Timing of the rollback port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures come from the synthesized netlist at the slow corner, before
placement, counted from the clock edge (``make pnr-synth UNIT=gs_checkpoint``,
then ``make pnr-sta UNIT=gs_checkpoint`` with the SDC).

.. list-table::
   :header-rows: 1

   * - port
     - arrival (ps)
     - required (ps)
     - latest path
   * - ``ckpt.rollback``
     - 337.5
     - 437.5
     - ``ckpt.rollback_req`` at its budget of 281.0 ps, then one gate
   * - ``ckpt.rollback`` from the slot
     - 194.3
     - 437.5
     - ``port_q``
   * - ``ckpt.release_valid``
     - 135.5
     - 1411.8
     - ``port_q``

The worst slack of the unit is 91.0 ps, on ``ckpt.quiesced``.

Error reports and the fatal bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A double-bit error in the checkpoint register file raises ``fatal_o`` at most
65 cycles after the first cycle it is present, in every case. The unit reports
it as ``ERR_FATAL`` at most 64 cycles after that cycle, and the safety manager
raises ``fatal_o`` in the cycle after the report. At the top level an upset
applied after edge *c* is present in the cycle that ends at edge *c+1*, so
``fatal_o`` is high by edge *c+66*.

A walker reads one bank word per cycle. Its index is ``{b, r}``, starts at 0
after reset and advances every cycle, so every word is read once in 64 cycles.
It corrects a single-bit error by writing the word back. The slot also checks
the word it overwrites. The restore copy decodes every word it copies and
corrects a single-bit error in line.

The restore copy writes its correction back to the bank in the cycle after
the read, so that the bank write enables do not wait for the report
arbitration. The word and the corrected bit are held in voted registers
(``fix_q``, ``fix_word_q``, ``fix_mask_q``), and the write-back inverts that
bit of the word as it stands then. This has two consequences:

- An upset of another bit of the word in the cycle between stays in the word
  as a single-bit error.
- An upset of the same bit removes the first error, and the write-back then
  sets it again, so the word also holds one single-bit error.

In either case the copy report of the first error is unchanged, and the
second upset is one more event. In the write-back cycle the walker reads the
word with the inverted bit applied. If it finds the second upset there, it
reports and repairs it, and its repair replaces the write-back. Otherwise the
walker reaches the word within the bound below.

No drain writes the word before its write-back. The last write-back falls in
the cycle after the copy, and until then only the kept device load entry can
be applied. The copy skips the register of that entry until the entry has been
applied, counting the cycle it is applied in. The checker asserts this
(``writeback_word_not_drained``).

``event_o`` is registered, so a report appears in the cycle after the error is
seen. It has three slots, and each report is counted on its own:

.. list-table::
   :header-rows: 1

   * - slot
     - source
     - class
     - ``addr``
   * - 0
     - applied journal entry: single-bit error, double-bit error (rollback),
       double-bit error in a device load entry
     - ``ERR_CORRECTED``, ``ERR_ROLLED_BACK``, ``ERR_FATAL``
     - ``0x100 + e``
   * - 1
     - word overwritten by the slot, else the walker
     - ``ERR_CORRECTED`` for a single-bit error, ``ERR_FATAL`` for a
       double-bit error
     - ``{b, r}``
   * - 2
     - the walker when slot 1 holds an overwrite report, else the word read
       by the restore copy
     - ``ERR_CORRECTED`` for a single-bit error, ``ERR_FATAL`` for a
       double-bit error
     - ``{b, r}``

Here ``e`` is the journal slot. Slots are used in order from 0 after reset and
wrap at 8, and a rollback does not move the oldest slot. A journal rollback is
reported here under ``UNIT_CHECKPOINT``. Rollbacks that W requests are
reported by writeback.

One fault is one event. We count it as follows:

- A journal entry is reported once, in the cycle after it is applied. An
  entry that a rollback drops at its decode is never applied and never
  reported, whatever its state.
- A bank word is reported once per error. A single-bit error is repaired by
  the reader that reports it. A word whose double-bit error was reported is
  marked, and it is not reported again until the drain writes it or the
  walker corrects it, so it is not reported on every walker pass. Only a
  double-bit error leaves a mark, because a marked single-bit error would turn
  into an unreported double-bit error at the next upset of that word.
- When the restore copy and the walker read the same word in one cycle, the
  restore copy reports and repairs it, and the walker does neither.
- When the drain and the walker read the same word, the walker leaves it to
  the drain.
- When the overwrite check reports in slot 1 and the walker finds an
  unmarked error elsewhere, the walker reports in slot 2. A restore copy
  that found an error in that cycle neither reports nor corrects it, and
  the walker reaches that word within 64 cycles of its upset.

The walker never gives way. It reads every word within 64 cycles of the
first cycle an error is present and reports it unless the word was reported
already, which gives the bound above. The checker asserts the bound on every
bank word, which must not decode as a double-bit error without its mark for
more than 64 cycles. ``test-top-ckpt-fatal-bound`` reaches the worst case,
an upset just after the walker read the word and a walker read in the cycle
the drain overwrites another bad word, and measures 66 cycles from the upset
edge to ``fatal_o``.

Quiesce and controlled reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``quiesce_i`` is high W commits nothing, and the unit performs no bare
close, not even for a stopped core. The closed interval, if any, keeps draining and commits as usual,
releasing its stores. The open interval stays open, so its stores are never
released. ``idle_o`` is high while no closed interval is pending. Under
quiesce it can only rise, because nothing closes a new interval.

A controlled reset (``rst_ni`` of the unit low for at least one cycle) then
resets every register and writes the zero codeword into both banks, as the
system reset does. The journal is empty, interval 0 is committed with the
reset snapshot, ``ckpt.open_seq`` is 1, and a device load that was still owed
its data is forgotten, because the load-store unit absorbs its response.

Models
~~~~~~

Two Murphi models of the checkpoint protocol were checked with rumur before
the RTL was written (``make model``), and ``wstage.m`` models the two-stage
drain. Both finish in about a second.

.. list-table::
   :header-rows: 1

   * - model
     - size
     - states
   * - ``protocol.m``, message level
     - 8 instructions, intervals of 2 commits, sequence numbers modulo 2,
       3 journal entries, 3 store buffer entries, one device load, one device
       store, 2 faults
     - 149,968
   * - ``wstage.m``, one rule per clock cycle
     - the same, with a device return latency of 1 to 3 cycles, the decode
       stage and the slot
     - 97,300

Both check that a store leaves the buffer only after its interval commits and
at most once, that the device load and the device store are issued exactly once
by the end of the program, that the committed bank equals the register state at
the committed snapshot, and that the restored registers equal the target
snapshot. ``protocol.m`` reports a deadlock as a state with no enabled rule
before the program ends. ``wstage.m`` bounds the cycles W may wait at 12 and
checks that no second interval closes. In ``wstage.m`` a journal double-bit
error lands on the head before its decode, and a W rollback request may fall
in any cycle, with any entry in the decode stage or the slot, a journal
rollback included.

They leave out the CSR contents (a snapshot is the program position), register
values (a register holds the position of its last writer), the bank walker and
single-bit errors, traps and interrupts, AXI responses and errors, and a
double-bit error in a device load entry, which is fatal by design.

These rules come from the models:

- The closed interval of an issued device load must be kept by a rollback and
  becomes its target. Dropping it lets the load data arrive with no reserved
  slot, or issues the load twice.
- The restore copy must skip the register of a device load still in flight.
- A close while another interval is pending is deferred, with commits still
  joining the open interval, instead of stalling W.
- The snapshot is taken one cycle after the close, so a release or rollback in
  that cycle must use ``arch_state`` directly.
- With sequence numbers modulo 2, a release delivered after the next store of
  the reused number would free that store. ``release_valid`` and ``discard``
  take effect at the edge they are asserted, and the RTL uses 4-bit numbers.
- W must not commit in a rollback cycle, so that no store enters the buffer at
  the edge of a discard.
- A clean end entry in the slot commits its interval even in the cycle of a
  W request, and the rollback must then target it. With the committed
  snapshot as target, an interval that ends with a device store and a W
  request for the next instruction in that cycle would restore the registers
  of the interval before with the store already released, so the store would
  be issued again.
- A rollback must keep a device load entry that is in the decode stage or the
  slot. Dropping it from the slot in the cycle after its data returns leaves
  the issued load without an entry.
- The restore copy must skip the device load register until the entry is
  applied, counting the cycle it is applied. A copy step in that window
  would write the stale bank word over the returned value.

Each counterexample is a check in the unit testbench (``make
test-checkpoint``), which compares every output of the unit with a cycle
reference written from these rules on thirteen named seeds, as listed below.

.. list-table::
   :header-rows: 1

   * - seed
     - what it reaches
   * - ``store-burst``
     - store buffer full closes, release order
   * - ``device-load-rollback``
     - rollbacks with a device load outstanding and a busy store buffer, full
       journal, double-bit errors in a filled device load entry, half of them
       in a rollback cycle, and rollback requests in the decode cycle of the
       device load entry
   * - ``close-storm``
     - owed closes, fences, rollback requests in the cycle an interval commits
   * - ``end-decode-rollback``
     - rollback requests in the decode cycle of a clean end entry (the
       interval is dropped), in the cycle it is applied and in the cycle after
       (the interval is the target and its stores stay released)
   * - ``journal-upset``
     - journal single- and double-bit errors, a double-bit error in the end
       entry in the cycle its interval commits
   * - ``bank-upset``
     - bank single- and double-bit errors against the 64-cycle bound, each
       reported exactly once
   * - ``restore-upset``
     - bank errors during frequent restores, reported by the restore copy in
       slot 2 and not again by the walker, and a second upset of each word the
       restore copy corrected
   * - ``restore-writeback-upset``
     - a second upset of a word in the cycle between the restore copy's read
       of its single-bit error and the write-back, on another bit or on the
       same bit, some with the walker on the word in the write-back cycle,
       the copy report of the first unchanged and the second reported by the
       walker within the 64-cycle bound
   * - ``walker-meets-drain``
     - a double-bit word read by the walker in the cycle the drain overwrites
       a word with a single-bit error, the double-bit word upset just after
       the walker last read it, so its report takes the full 64 cycles
   * - ``three-readers``
     - a kept device load entry drained during the copy over a word with a
       single-bit error while the walker and the restore copy each read
       another bad word, the restore copy word reported later by the walker
       within the 64-cycle bound
   * - ``ctrl-reset``
     - quiesce at random points with device loads outstanding, ``idle_o``
       against the reference and held once high, then a controlled reset of 2
       to 4 cycles after which both banks hold zero codewords and interval 0
       is committed
   * - ``three-reports``
     - the ``three-readers`` set-up with a single-bit error in the drained
       device load entry, so that all three report slots fill in one cycle
   * - ``hold-close``
     - holds in which commits stop, a pending device load or fence still
       commits and ``stopped_i`` then rises, with bare closes of the stopped
       core counted, controlled resets during holds and rollback requests at
       a release

Formal proofs
~~~~~~~~~~~~~

``make test-formal-ckpt`` runs the restore proof without and with journal
upsets, the journal decoder contract, two cover tasks and the cone check, at
full size (8 journal entries, 2 x 32 bank words).

- The restore. A harness drives every input of ``gs_checkpoint`` freely under
  the writeback rules: no commit while ``journal_full``, ``rollback`` or
  ``restore_busy`` is high, a device load only while ``quiesced`` with no
  reserved slot, no ``rollback_req`` while ``restore_busy`` is high and
  ``dev_ret_valid`` only while the data is owed. It flips no journal bit, so
  every rollback in it comes from ``rollback_req``, and the journal rollback
  shares the rest of that path. SymbiYosys proves by
  k-induction (depth 4) that after every rollback ``restore_busy`` is high in
  exactly the next 32 cycles, ``rf.restore_addr`` counts from 0 to 31,
  ``rf.restore_en`` is high in each of them except for the skipped device
  load register while its entry is not applied, and no rollback starts
  during the copy. The induction needs these invariants, which are proved
  with it: the journal and the slot hold at most the kept device load entry
  during the copy, the open interval is empty then, a reserved entry belongs
  to a closed device load interval and sits at the journal head or in the
  slot, every entry in use decodes without a double-bit error, the fill never
  exceeds 8, ``head_sel_q`` is ``head_q`` decoded and ``restore_sel_q`` is
  ``{select_q[restore_index_q], restore_index_q}`` decoded. The same proof
  shows that ``port_q`` equals the decisions in ``slot_q`` and that
  ``ckpt.rollback``, ``ckpt.discard`` and ``ckpt.release_valid`` equal the
  internal rollback and interval end. For that it also proves that an end
  entry is in the journal or the slot exactly while an interval is closed,
  never more than one, at the journal head while a device load entry waits
  there, and as the youngest journal entry while the open interval holds no
  commit. The ``early_request`` task drops the rule on ``rollback_req`` and
  must fail.
- Journal upsets. The solver may flip one or two bits of any journal entry,
  and the proofs show that a single-bit error changes no output but its
  correction report, and that a double-bit error rolls back p + 1 cycles
  after it first appears with no bank write, release or interval end. The
  verification notes give the harness, its cuts and its depth. The checker
  asserts the double-bit rule in simulation too (``journal_double_rolls_back``,
  ``journal_rollback_reported``).
- The timebase cone. Yosys flattens ``gs_subsystem``, turns the five local
  device request nets into free inputs and follows the input cone of the 188
  flops of the timebase through every flop and gate. The cone holds no other
  flop and no named net except ``clk_i``, ``rst_ni``, ``pps_i`` and the cut
  requests, so no rollback, discard, restore or controlled reset net reaches
  the timebase. Requests reach the port only from committed device stores and
  loads, as the load-store unit specifies. The same check is run on a copy of
  the subsystem whose timebase reset is gated by ``ckpt.rollback``, and it
  must find that path.

The checker states the restore properties again as concurrent assertions
(``restore_constant``, ``restore_steps``, ``restore_copies_every_register``,
``no_rollback_during_restore``, ``restore_journal_holds_device_entry``,
``head_select_follows_pointer``, ``restore_select_follows_index``), and every
checkpoint and top-level test runs them. The cone check has no assertion, and
``test-top-timetag-rollback`` covers it in simulation.
