Timebase and time tags
----------------------

The timebase unit (``gs_timebase``) keeps the 64-bit mission timebase, which
software can phase-step at a synchronized PPS edge, and the 64-bit ``mtime``
counter with ``mtimecmp`` and the timer interrupt. It drives eight time-tagged
outputs, each fed by its own 4-deep queue of ``{time, level}`` entries. The
unit answers the local device region ``0x0300_0000`` through ``gs_dev_if``.

Every flip-flop of the unit, the queue entries included, is a ``gs_tmr_reg``.
``pps_i`` passes through ``gs_sync``. The unit sits on ``rst_ni`` only. No
controlled reset and no rollback reaches it, so a rollback never moves the
timebase, the queues or the outputs.

We count cycles from the rising clock edge: cycle *n* starts at rising edge
*n*, and a register holds X in cycle *n* when its output shows X during that
cycle. TB(*n*), MTIME(*n*) and MTIMECMP(*n*) are the timebase, ``mtime`` and
``mtimecmp`` in cycle *n*.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - description
   * - ``clk_i``
     - in
     - core clock
   * - ``rst_ni``
     - in
     - system reset, active low, synchronous
   * - ``pps_i``
     - in
     - asynchronous pulse per second
   * - ``dev``
     - device
     - local device port (``gs_dev_if.device``)
   * - ``timer``
     - timebase
     - ``mtime`` and ``timer_irq`` to the CSR unit (``gs_timer_if.timebase``)
   * - ``time_o[63:0]``
     - out
     - TB(*n*), used by the safety manager to stamp its log
   * - ``tt_o[7:0]``
     - out
     - time-tagged outputs, register outputs, low after reset
   * - ``tmr_err_o``
     - out
     - OR of every replica disagreement in the unit and of the ``gs_sync``
       error flag, not registered

Counting and reset
~~~~~~~~~~~~~~~~~~

In the first cycle with ``rst_ni`` high, TB = 0 and MTIME = 0. Both then
increase by one every cycle and wrap at 2^64. MTIME is never stepped.
MTIMECMP resets to all ones and every other register of the unit resets to
zero, except the PPS synchronizer and edge register, which reset high.

Device port
~~~~~~~~~~~

``req_ready`` is always high. A request accepted in cycle *p* (``req_valid``
high) gets ``rsp_valid`` in cycle *p+1* with its read data or an error. A read
returns the value held in cycle *p*. A write takes effect at edge *p+1*, so the
new value is held from cycle *p+1*.

Only whole-word accesses (``req_strb`` = ``4'hF``) to a listed offset are
accepted. A sub-word access, an unlisted offset or a write to a read-only
register gets ``rsp_err`` and changes nothing. ``rsp_rdata`` is zero with an
error, for a write and in a cycle without a response.

Registers
~~~~~~~~~

Offsets are from ``0x0300_0000`` and carry the ``TB_`` prefix in ``gs_pkg`` and
the ``GS_TB_`` prefix in the software header.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 32 30

   * - offset
     - register
     - access
     - read returns
     - write does
   * - ``0x00``
     - ``TIME_LO``
     - R
     - TB[31:0]
     - error
   * - ``0x04``
     - ``TIME_HI``
     - R
     - TB[63:32]
     - error
   * - ``0x08``
     - ``STEP_LO``
     - RW
     - step value [31:0]
     - sets step value [31:0]
   * - ``0x0C``
     - ``STEP_HI``
     - RW
     - step value [63:32]
     - sets step value [63:32]
   * - ``0x10``
     - ``STEP_CTRL``
     - RW
     - bit 0 armed, other bits zero
     - bit 0 written to armed (1 arms, 0 disarms), other bits ignored
   * - ``0x14``
     - ``PPS_COUNT``
     - R
     - synchronized PPS rising edges since reset, wrapping at 2^32
     - error
   * - ``0x18``
     - ``PPS_CAPTURE_LO``
     - R
     - TB[31:0] in the edge cycle of the last PPS edge
     - error
   * - ``0x1C``
     - ``PPS_CAPTURE_HI``
     - R
     - TB[63:32] in the edge cycle of the last PPS edge
     - error
   * - ``0x20``
     - ``MTIME_LO``
     - R
     - MTIME[31:0]
     - error
   * - ``0x24``
     - ``MTIME_HI``
     - R
     - MTIME[63:32]
     - error
   * - ``0x28``
     - ``MTIMECMP_LO``
     - RW
     - MTIMECMP[31:0]
     - sets MTIMECMP[31:0]
   * - ``0x2C``
     - ``MTIMECMP_HI``
     - RW
     - MTIMECMP[63:32]
     - sets MTIMECMP[63:32]
   * - ``0x30``
     - ``TT_LEVEL``
     - R
     - ``tt_o`` in bits 7:0
     - error
   * - ``0x34``
     - ``TT_FILL``
     - R
     - entries held by channel *c* in bits 4c+3:4c (0 to 4)
     - error
   * - ``0x38``
     - ``TT_FLAGS``
     - R/W1C
     - late flag of channel *c* in bit *c*, overflow flag in bit 8+c
     - a one in bit 15:0 clears that flag
   * - ``0x40``
     - ``TT_TIME_LO``
     - RW
     - time of the next push [31:0]
     - sets it, kept after a push
   * - ``0x44``
     - ``TT_TIME_HI``
     - RW
     - time of the next push [63:32]
     - sets it, kept after a push
   * - ``0x60 + 4c``
     - ``TT_PUSH(c)``
     - W
     - zero
     - pushes ``{TT_TIME, level = wdata[0]}`` onto channel *c*

The 64-bit registers are written one half at a time, and each half takes
effect on its own.

PPS and phase step
~~~~~~~~~~~~~~~~~~

``pps_i`` is synchronized by ``gs_sync`` (three chains of two flops, voted)
followed by a registered edge detect. ``pps_i`` is first sampled at edge 1,
the edge that ends the first cycle with ``rst_ni`` high. If ``pps_i`` is high
at rising edge *k* and was low at edge *k-1*, with *k-1* >= 1, cycle *e = k+1*
is the edge cycle, the first cycle in which the synchronized level is high.
The synchronizer latency is one cycle from the edge that first samples
``pps_i`` high to the edge cycle, and the step, capture and count are held
from cycle *k+2*.
A pulse must be sampled high by at least one rising edge, and low by at least
one edge before the next pulse, to be seen.

The synchronized level is high after reset, so a rise needs a low sample
first. A ``pps_i`` held high through reset gives no edge, and PPS_COUNT and
PPS_CAPTURE read zero, until it has been sampled low and then high.

A change of ``pps_i`` inside the sampling aperture of edge *k* can be taken
as the old level by some of the three first flops and as the new level by the
others. The vote then decides, so the edge cycle is *k+1* or *k+2*.

At edge *e+1*:

- PPS_CAPTURE takes TB(*e*).
- PPS_COUNT increments.
- If STEP_CTRL.armed is set in cycle *e*, TB(*e+1*) = STEP(*e*) and armed
  clears. Otherwise TB(*e+1*) = TB(*e*) + 1.

A write to STEP or STEP_CTRL accepted in cycle *e* takes no part in edge *e*.
It lands at edge *e+1* like any write. A write that arms in cycle *e* therefore
stays armed for the next edge, and a write of 0 to STEP_CTRL in cycle *e* does
not stop a step armed in cycle *e*.

Synchronizer error flag
~~~~~~~~~~~~~~~~~~~~~~~

``gs_sync`` raises its error flag in a cycle in which the three second-stage
flops disagree, except when the three first-stage flops agree on a level that
differs from the synchronized level of the previous cycle. A change inside
the aperture leaves exactly that state one cycle after the split, so it is
not counted. With ``pps_i`` steady through the cycles around it, a single
upset of a synchronizer flop raises the flag in exactly one cycle: the cycle
of the upset for a second-stage flop and the next cycle for a first-stage
flop.

Some upsets near a change of ``pps_i`` leave the same state as a change in
the aperture and are not told apart:

- For a change first sampled by all three flops at edge *k*, an upset of a
  first-stage flop in cycle *k-1* or *k*, or of a second-stage flop in cycle
  *k* or *k+1*, is not counted.
- After a change that split the first flops at edge *k*, an upset of a
  first-stage flop in cycle *k*, or of a second-stage flop in cycle *k+1* or
  *k+2*, can go uncounted. An upset of a first-stage flop in cycle *k+1* can
  be counted in two cycles.
- A pulse or gap of a single sample whose first change splits the first
  flops raises the flag for one cycle with no upset.
- With ``pps_i`` low through reset, the fall of the synchronized level from
  its reset value is such a change, with *k* = 1.

The synchronized level and the edge cycle stay right in every one of these
cases, because the vote masks the upset.

Time tags
~~~~~~~~~

Each channel *c* has a 4-deep FIFO of ``{time[63:0], level}``. A push accepted
in cycle *p* is dropped, and sets the overflow flag of *c* from cycle *p+1*,
when the queue holds four entries in cycle *p*. Otherwise the entry is in the
queue from cycle *p+1*.

Entry E becomes eligible in cycle h(E) = max(p(E)+2, f(prev)+1), where f(prev)
is the cycle in which the entry ahead of E in the same queue fired. The second
term is dropped when the queue was empty. E fires in the first cycle *n* >=
h(E) with E.time <= TB(*n*), compared unsigned. From cycle *n* on, ``tt_o[c]``
= E.level and E is no longer in the queue, so TT_FILL in cycle *n* no longer
counts it. If E.time < TB(*n*), E is late and the late flag of *c* is held from
cycle *n* on.

An entry whose time the timebase reaches by counting fires exactly in the
cycle with TB(*n*) = E.time. An entry that a step skips, or whose time has
already passed when it becomes eligible, fires at once and is late. Entries
fire in queue order, one per cycle at most, and a later entry never overtakes
an earlier one. A channel whose head time lies behind a backward step waits
until the timebase reaches it again.

Timer
~~~~~

``timer.mtime`` = MTIME(*n*). ``timer.timer_irq`` in cycle *n* is
(MTIME(*n-1*) >= MTIMECMP(*n-1*)), unsigned 64-bit, from a register. A write
of MTIMECMP accepted in cycle *p* is seen by the compare from cycle *p+1*, so
it shows in ``timer_irq`` from cycle *p+2*. The CSR unit takes the interrupt
as the writeback specification states (Interrupts), which gives the interrupt
entry latency stated in the README.

Where requests meet
~~~~~~~~~~~~~~~~~~~

The device port takes one request per cycle, so two register writes never meet.
The cases below are the ones in which a request meets the unit's own activity.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - a push accepted in cycle *p* and a fire of the same queue in cycle *p*
     - the fired entry is no longer counted in cycle *p*, so the push finds
       room if the queue held four entries before the fire
   * - a push to a full queue accepted in cycle *p* and a fire of its head in
       cycle *p+1*
     - the push is dropped and the overflow flag set, because the queue holds
       four entries in cycle *p*
   * - a push accepted in cycle *p* to an empty queue
     - the entry can fire from cycle *p+2*, late if its time is below
       TB(*p+2*)
   * - a step at edge *e+1* and an entry with TB(*e*) < E.time < STEP(*e*)
     - the entry fires in cycle *e+1*, late, if it is the head and eligible,
       otherwise in its turn, late
   * - a step at edge *e+1* with STEP(*e*) = E.time
     - the entry fires in cycle *e+1* and is not late
   * - a step at edge *e+1* and an entry with E.time = TB(*e*)+1 (a match in
       the step cycle)
     - it fires in cycle *e+1*, late if STEP(*e*) > E.time, on time if equal,
       and waits for the timebase if STEP(*e*) < E.time
   * - a match in cycle *e* (E.time = TB(*e*)) and a step at edge *e+1*
     - the entry fires in cycle *e* on time, before the step
   * - a write to STEP_CTRL or STEP accepted in cycle *p* and an edge cycle *e*
     - the write takes part in the edge if *p* < *e*, and not if *p* = *e*
   * - a PPS edge being synchronized and a write that arms
     - the step applies at the first edge cycle *e* > *p*, whatever phase the
       edge had when the write was accepted
   * - a write of MTIMECMP accepted in cycle *p* with MTIME(*p*) >= the old
       MTIMECMP
     - ``timer_irq`` is high in cycle *p+1*, from the old value, and follows
       the new value from cycle *p+2*
   * - a TT_FLAGS write accepted in cycle *n-1* that clears the late flag of a
       channel that fires late in cycle *n*
     - the flag stays set, because a set and a clear at one edge leave the flag
       set
   * - a TT_FLAGS clear of an overflow flag
     - cannot meet an overflow set, which needs a push on the same port
   * - fires on several channels in one cycle
     - independent, every channel can fire in the same cycle
   * - a read of TT_FILL, TT_LEVEL or TT_FLAGS accepted in cycle *n* with a
       fire in cycle *n*
     - returns the state after the fire

Implementation
~~~~~~~~~~~~~~

The queues are shift registers, so the head is always slot 0 and no compare
sits behind a read multiplexer. Each channel compares its head, in cycle *n-1*,
against both values TB(*n*) can take: TB(*n-1*)+1 and STEP(*n-1*). The edge
and armed bits then select the result, and ``tt_o``, the pop and the late flag
are loaded at edge *n*. To keep one 64-bit compare or increment per stage we
hold TB+1 in a register of its own beside TB, and STEP+1 beside STEP. STEP+1
is built from the write data in the write cycle because the timebase can need
it in the next cycle. The timer compare is registered directly into
``timer_irq``. No latency in this section differs from the rules above.

Each synchronizer chain is a kept process of its own, so synthesis keeps
three chains. The SDC holds the spread of ``pps_i`` arrivals over the three
first flops under 300 ps, which makes a change that splits them at edge *k*
reach all three at edge *k+1*. The error flag relies on this.

The bound checker ``gs_timebase_checker`` asserts the device handshake, the
fill of every queue against its pushes and fires, the fire cycle, late flag,
order and overflow of every queue against a queue model, the TB+1 and STEP+1
invariants, the step and count rules and the timer register.

Unit testbench
~~~~~~~~~~~~~~

``make test-timebase`` builds ``tb_timebase`` with Verilator, assertions on and
random initial state, and runs every case below. Each case is checked in every
cycle against a cycle model of the rules above written in the testbench, and
most also check the outcome the rule gives directly.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - case
     - seed names
     - contents
   * - ``regs``
     - ``timebase-regs``
     - reset values, write and read back, error responses, push reads zero
   * - ``queue_full_empty``
     - ``queue-full-empty``
     - full and empty queues, a push to a full queue with a pop at the next
       edge, pushes to empty queues
   * - ``flags``
     - ``late-overflow-flags``
     - late and overflow flags, clears, a clear in the cycle before a set
   * - ``step_skip``
     - ``step-skip``
     - a step that skips entries, lands on one and steps backward
   * - ``step_match``
     - ``step-at-match``
     - a step from two cycles before to two cycles after a match, over, onto
       and behind the entry
   * - ``step_arm_edge``
     - ``step-arm-at-edge``
     - writes of STEP and STEP_CTRL in the edge cycle and the cycle before
   * - ``step_clear``
     - ``step-clear-beside-write``
     - accesses in the PPS edge cycle, STEP_CTRL reads zero after the step and
       the next edge does not step again
   * - ``back_to_back``
     - ``back-to-back``
     - entries with times T and T+1, equal times, pushes while draining
   * - ``pps_phase``
     - ``pps-random-phase``, ``pps-phase-drift``
     - PPS edges at random phase, captures and counts
   * - ``pps_aperture``
     - ``pps-aperture-splits``
     - every split of the first flops on rising and falling changes, written
       into ``meta_q`` after the edge, no ``tmr_err_o``, one count per pulse
   * - ``sync_upset``
     - ``sync-flop-flips``
     - each of the six synchronizer flops flipped with ``pps_i`` steady low
       and high, ``tmr_err_o`` in exactly one cycle per flip
   * - ``pps_reset_high``
     - ``pps-high-through-reset``
     - ``pps_i`` high through reset, rising at edge 1 and at edge 2, counts
       and captures read after each
   * - ``mtimecmp``
     - ``mtimecmp-match``
     - match cycle, writes in the match cycle and the cycle before
   * - ``random_mixed``, ``random_push``, ``random_step``
     - ``stream-mixed-a``, ``-b``, ``-c``, ``stream-push-storm``,
       ``stream-step-storm``
     - random pushes, steps, PPS edges, timer writes and bad accesses
   * - ``upset_match``, ``upset_step``
     - ``upset-around-match``, ``upset-around-step``
     - one replica bit flipped in 18 registers in each of the seven cycles
       around a match and around a step, outputs and reads compared with the
       fault-free run, ``tmr_err_o`` checked in the upset cycle

Formal proof
~~~~~~~~~~~~

``make test-formal-timetag`` proves one ``gs_tt_channel`` at full size (4
entries, 64-bit times) by k-induction (depth 4). The harness gives it a
timebase that starts at 0 after reset and in every cycle either counts by one
or takes a free step value with a free step flag, and free pushes of any time
and level. A queue model in push order is kept beside it. These hold in every
cycle:

- an entry at the head whose time equals the next timebase value fires in
  this cycle, so the output shows its level in exactly the cycle in which the
  timebase holds its time, and it is not late,
- the head never fires before the next timebase value reaches its time and
  is never held once it has,
- ``late`` is set exactly when the head fires with its time below the next
  timebase value,
- the output level is the level of the last entry fired from the model, so
  entries leave in push order,
- the fill equals the model count, a push is either accepted or flagged as an
  overflow, and the overflow flag is set exactly for a push to a full queue,
  so no entry is lost without it.

The queue contents equal the model contents, which closes the induction. The
``timebase_skips`` task lets the harness timebase jump by two without a step,
which the channel is not told, and must fail. ``gs_timebase_checker`` asserts
the same properties on every channel against the same model
(``head_fires_at_its_time``, ``head_never_early``, ``head_never_held_past``,
``late_only_when_past``, ``leaves_in_push_order``, ``nothing_lost``,
``lost_only_with_overflow``), and every timebase and top-level test runs them.
