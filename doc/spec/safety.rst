Safety manager
--------------

The safety manager (``gs_safety``) gives ground software its view of the
errors in the subsystem. It counts and logs every error report of the units,
raises ``fatal_o``, runs a
windowed watchdog, holds or releases the core, sequences the controlled reset
of the core and gives APB access to both TCMs while the core is held. It sits
on the system reset only (see Resets).

Every register of the unit is a ``gs_tmr_reg``, the counters and the log
entries included. ``tmr_err_o`` is the OR of the disagreement flags of all of
them and is not registered. The top registers it and returns it as
``safety.tmr_flag[UNIT_SAFETY]``, so an upset inside the safety manager is
counted like any other.

The unit is split into an intake stage (``gs_safety_intake``), the counters
(``gs_safety_counters``), the log FIFO (``gs_safety_log``), the watchdog
(``gs_safety_wdt``), the reset sequencer (``gs_safety_reset``) and the APB
register block with the load window (``gs_safety_apb``).

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - function
   * - ``clk_i``
     - in
     - core clock, also the APB clock
   * - ``rst_ni``
     - in
     - synchronous system reset
   * - ``boot_run_i``
     - in
     - strap, the core runs after initialization without a RUN command
   * - ``time_i[63:0]``
     - in
     - timebase value, taken as the stamp of a log entry
   * - ``apb``
     - slave
     - APB4 register and window access
   * - ``safety``
     - safety
     - ``event_report``, ``tmr_flag``, ``stores_idle``, ``core_quiet`` and
       ``init_done`` in, ``core_run``, ``quiesce`` and ``ctrl_reset`` out
   * - ``itcm_window``, ``dtcm_window``
     - master
     - load window into each TCM through the scrubber
   * - ``fatal_o``
     - out
     - fatal error, registered, held until ``rst_ni``
   * - ``tmr_err_o``
     - out
     - replica disagreement anywhere in the unit, not registered

APB transfers
~~~~~~~~~~~~~

A register access completes in its first access cycle, so a transfer takes
the setup cycle and one access cycle. The read data and the error response
are decoded in the cycle before the access cycle (the setup cycle) and
registered, so ``prdata`` and ``pslverr`` come from flops. A read therefore
returns the register as it was in the setup cycle, and the error checks use
the state of that cycle. A write is applied at the end of its access cycle
only if that answer is not an error and its own checks still pass, so a
COMMAND reset whose access cycle meets the start of a reset sequence is
answered without an error and has no effect. A window access inserts wait
states until the TCM word is written or read, and its refusal is decided on
the state of its first access cycle (see the load window). ``pready`` is low while
``rst_ni`` is low, and an access phase that is still held when ``rst_ni``
rises completes in the first cycle after the reset with ``pslverr`` and
changes nothing. ``pprot`` is ignored. ``pslverr`` is only meaningful with
``pready``.

A transfer is answered with ``pslverr`` in these cases, and an error response
changes nothing:

- an unmapped offset (any offset not in the register table, a counter of a
  unit above 8, an offset with ``paddr[1:0]`` not zero),
- a write with ``pstrb`` other than ``4'hF``,
- a write to a read-only register,
- a write to WDT_OPEN, WDT_CLOSE or WDT_CTRL while the watchdog is locked,
- a COMMAND write with a wrong key, with bits 15:2 not zero, with a command
  other than 1 or 2, or with command 2 while a controlled reset is in progress,
- a WDT_KICK write with data other than ``SM_WDT_KEY`` or while the watchdog
  is disabled,
- a window access that is refused (see the load window) or a window read of
  an uncorrectable word, which also returns ``prdata`` zero.

Registers
~~~~~~~~~

Offsets are the ``SM_*`` constants of ``gs_pkg`` and the ``GS_SM_*`` macros
of the register header. A write-only register reads zero without an error.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - read
     - write
   * - ``0x00000``
     - ID
     - ``SM_ID_VALUE`` (``0x4753_0100``)
     - error
   * - ``0x00004``
     - STATUS
     - bit 0 core released (RUN seen since reset or ``boot_run_i``), bit 1
       fatal, bit 2 ``init_done``, bit 3 controlled reset in progress (high
       exactly while ``safety.quiesce`` is high, so also after a drain
       time-out), bit 4 watchdog locked
     - error
   * - ``0x00008``
     - COMMAND
     - zero
     - ``{SM_COMMAND_KEY, 14'b0, command}``, command 1 (RUN) releases the
       core, command 2 starts a controlled reset
   * - ``0x0000C``
     - FATAL_CAUSE
     - bit u set by an ERR_FATAL report naming unit u, bit 16 watchdog fault
       with action fatal, bit 17 drain time-out, sticky until ``rst_ni``
     - error
   * - ``0x00010``
     - DRAIN_LIMIT
     - drain time-out in cycles, 32 bits, reset ``SM_DRAIN_LIMIT_RESET``
       (4096)
     - sets it
   * - ``0x00020``
     - WDT_OPEN
     - first in-window value of WDT_COUNT, 32 bits, reset 0
     - sets it unless locked
   * - ``0x00024``
     - WDT_CLOSE
     - value of WDT_COUNT at which the window closes, 32 bits, reset 0
     - sets it unless locked
   * - ``0x00028``
     - WDT_CTRL
     - bit 0 enable, bit 1 action (0 fatal, 1 controlled reset), reset 0
     - sets bits 1:0 unless locked, bit 0 set enables and locks
   * - ``0x0002C``
     - WDT_KICK
     - zero
     - ``SM_WDT_KEY`` kicks the watchdog
   * - ``0x00030``
     - WDT_COUNT
     - cycles since enable, the last kick or the last fault
     - error
   * - ``0x00040``
     - LOG_COUNT
     - entries held, 0 to 16
     - error
   * - ``0x00044``
     - LOG_LOST
     - events not logged, 32 bits, saturating
     - error
   * - ``0x00048``
     - LOG_POP
     - zero
     - any data drops the oldest entry, no effect when the log is empty
   * - ``0x00050``
     - LOG_INFO
     - oldest entry, bit 31 valid, bits 9:8 class, bits 3:0 unit, zero when
       empty
     - error
   * - ``0x00054``
     - LOG_ADDR
     - address of the oldest entry, zero when empty
     - error
   * - ``0x00058``
     - LOG_STAMP_LO
     - stamp bits 31:0 of the oldest entry, zero when empty
     - error
   * - ``0x0005C``
     - LOG_STAMP_HI
     - stamp bits 63:32 of the oldest entry, zero when empty
     - error
   * - ``0x00100`` + 16u + 4k
     - COUNTER(u, k)
     - events of unit u (0 to 8) and class k (0 to 3), 16 bits, saturating,
       zero-extended
     - error
   * - ``0x40000`` to ``0x4FFFF``
     - ITCM window
     - data word at word address ``paddr[15:2]``
     - writes the word
   * - ``0x50000`` to ``0x5FFFF``
     - DTCM window
     - data word at word address ``paddr[15:2]``
     - writes the word

Error intake
~~~~~~~~~~~~

Every cycle, each valid report in ``safety.event_report[*][*]`` is one event
of its own ``unit`` and ``err_class`` fields, whichever unit's slot carries
it. Each ``safety.tmr_flag[u]`` that is high is one ERR_CORRECTED event of
unit u with address zero. A watchdog fault and a drain time-out are each one
ERR_FATAL event of UNIT_SAFETY with address zero. A report must name a unit
from 0 to 8, and the bound checker asserts it.

The top builds ``safety.tmr_flag`` as the OR of two flag registers
(``gs_tmr_flags``), the core's unit flag register and the top's system flag
register. Each holds one bit per unit and registers the OR of the
disagreement flags of the voted registers counted under that unit. Every
replica reloads the voted value at the next edge, so a single-replica upset
of any voted register raises exactly one flag for exactly one cycle and
counts one ERR_CORRECTED event of the unit in this table.

.. list-table::
   :header-rows: 1

   * - voted registers
     - counted under
     - flag register
   * - front end (``u_core.u_frontend``), ITCM read bank (``u_itcm``)
     - UNIT_FRONTEND
     - core, top for the read bank
   * - decode and register file (``u_core.u_decode``, ``u_core.u_regfile``)
     - UNIT_DECODE
     - core
   * - execute (``u_core.u_execute``)
     - UNIT_EXECUTE
     - core
   * - load-store (``u_core.u_lsu``), DTCM read bank (``u_dtcm``)
     - UNIT_LSU
     - core, top for the read bank
   * - writeback and CSRs (``u_core.u_writeback``), the parked ``wfi`` flag
       of the core (``u_core.u_wfi_parked_q``)
     - UNIT_CSR
     - core
   * - checkpoint (``u_core.u_checkpoint``)
     - UNIT_CHECKPOINT
     - core
   * - scrubber (``u_scrubber``)
     - UNIT_SCRUBBER
     - top
   * - timebase and time-tag unit (``u_timebase``)
     - UNIT_TIMEBASE
     - top
   * - safety manager (``u_safety``)
     - UNIT_SAFETY
     - top
   * - the core's per-stage and unit flag registers (``u_core.u_stage_flags``,
       ``u_core.u_unit_flags``)
     - UNIT_SAFETY
     - core
   * - the top's system flag register (``u_system_flags``)
     - UNIT_SAFETY
     - top

A flag register's own disagreement is fed back into the UNIT_SAFETY input of
the flag register named in the table, which is the register itself except for
the per-stage flag register. It is not spread over the other groups. An upset
applied after edge n therefore disagrees in cycle n+1 and raises its flag in
cycle n+2, wherever it lands. Upsets of several registers of one unit in one
cycle, or of one unit in both flag registers, give one event. Upsets in
successive cycles give one event each. The per-stage flags
(``stage_flag_o``) are not taken by the safety manager.

An event that arrives in cycle n is registered in the intake stage and
reaches the counters and the log at the end of cycle n+1, so an APB read
whose setup cycle is n+2 or later (completing in cycle n+3 or later) sees it.

Counters
  COUNTER(u, k) increases by the number of events of unit u and class k of
  the cycle and stops at ``0xFFFF``. No event is ever missing from the
  counters.

Log
  The log is a FIFO of 16 entries of {class, unit, addr, stamp}, where the
  stamp is ``time_i`` in cycle n. The events of one cycle are put in this
  order:

  1. the watchdog fault,
  2. the drain time-out,
  3. the reports, unit 0 to 8, and within a unit slot 0 to 2,
  4. the TMR flags, unit 0 to 8.

  The first two events in this order are offered to the log, the first one
  entering first. An offered event is written if an entry is free once the
  LOG_POP of cycle n+1 has been applied. Every later event of the cycle and
  every offered event that finds the log full is lost and counted in
  LOG_LOST. The counters, LOG_LOST and the entries written therefore account
  for every event until a count saturates.

Fatal errors
  An ERR_FATAL report in cycle n, a watchdog fault with action fatal in cycle
  n or a drain time-out in cycle n sets ``fatal_o``, STATUS bit 1 and the
  matching FATAL_CAUSE bits from cycle n+1 until ``rst_ni``. An ERR_FATAL
  report sets FATAL_CAUSE bit u of the unit it names. A watchdog fault with
  action controlled reset is counted and logged as ERR_FATAL but is not fatal.

Run control
~~~~~~~~~~~

``safety.core_run`` is ``init_done`` and (``boot_run_i`` or RUN seen since
``rst_ni``) and not fatal and not ``quiesce`` and no window transfer in
progress. It is formed from registers and ``init_done`` without a further
register, so a RUN command that completes in cycle p releases the core from
cycle p+1. The RUN state survives a controlled reset, so a released core
restarts from the reset PC after one.

A window transfer is in progress in every cycle from the one after its first
access cycle up to its ``pready`` cycle. A strap that rises while a window
write waits for its grant therefore restarts fetch only after the write has
reached the TCM.

``boot_run_i`` reaches ``core_run`` through a voted register of its own,
because the strap arrives with the fabric's share of the cycle and the front
end needs ``core_run`` early to gate its ITCM request. A change of the strap
acts on ``core_run`` one cycle later than on STATUS bit 0 and the load window,
which take it directly. ``init_done`` stays low for the whole initialization
after ``rst_ni``, so with the strap set through the reset the core is still
released in the cycle ``init_done`` rises.

After a fatal error ``core_run`` is low from cycle n+1 and stays low until
``rst_ni``, so the core stops fetching and is never released again. What
the core does with a dropped ``core_run`` is stated in the microarchitecture
notes (Stopping the core). APB keeps working, the counters and the log keep counting, and
the load window opens once the core has drained (see the load window).

Watchdog
~~~~~~~~

The watchdog is disabled after ``rst_ni``. Writing WDT_CTRL with bit 0 set
enables it and locks WDT_OPEN, WDT_CLOSE and WDT_CTRL until ``rst_ni``.
WDT_COUNT is 0 in the cycle after the enable, after an accepted kick and
after a fault, and it increments in every other cycle while enabled.

- A kick accepted in cycle p with WDT_COUNT(p) < WDT_OPEN is early and a
  fault in cycle p.
- A kick accepted with WDT_COUNT(p) >= WDT_OPEN is good. This includes a kick
  in the cycle where WDT_COUNT equals WDT_CLOSE.
- WDT_COUNT equal to WDT_CLOSE in a cycle without a kick is late and a fault
  in that cycle.

A fault with action fatal raises ``fatal_o`` and FATAL_CAUSE bit 16, and the
watchdog then stops with WDT_COUNT at zero. It keeps its lock, and later kicks
with the key complete without an error and change nothing. We stop it so
that it does not fill the log while the core is held for good. A fault with
action controlled reset starts a controlled reset as the command does, and
the count restarts from 0 in the next cycle. The watchdog keeps counting
through a controlled reset.

Controlled reset
~~~~~~~~~~~~~~~~

A COMMAND reset that completes in cycle p, or a watchdog fault with action
controlled reset in cycle p, starts the sequence. Cycle p+k is drain cycle k.

- ``safety.quiesce`` is high from cycle p+1. The core stops fetch and commit.
- If ``safety.stores_idle`` is high in drain cycle k, with k from 1 to
  DRAIN_LIMIT, ``safety.ctrl_reset`` is high in cycles p+k+1 to p+k+4
  (4 cycles). ``quiesce`` is low again in cycle p+k+5, and the core runs from
  that cycle if it is released and no fatal error was raised.
- If ``stores_idle`` is low in every drain cycle from 1 to DRAIN_LIMIT, drain
  cycle DRAIN_LIMIT is the drain time-out. FATAL_CAUSE bit 17 and
  ``fatal_o`` follow in the next cycle, one ERR_FATAL event of UNIT_SAFETY is
  counted, ``ctrl_reset`` is never raised and ``quiesce`` stays high until
  ``rst_ni``.

The shortest sequence (``stores_idle`` already high) keeps ``quiesce`` high
for 5 cycles. DRAIN_LIMIT is compared in every drain cycle with the drain
cycle number, and the time-out is the first drain cycle whose number is at
least the limit. A limit of zero therefore acts as one, and a limit written
below the current drain cycle times out in the next one.

TCM load window
~~~~~~~~~~~~~~~

The windows map each TCM as 16,384 data words. A window access is refused
with ``pslverr`` in its first access cycle when the core is released and no
fatal error was raised, when the core is not drained, when ``init_done`` is
low, when ``paddr[1:0]`` is not zero, or for a write with ``pstrb`` other
than ``4'hF``. The window therefore also stays closed while a released core
sits in a controlled reset, because the core restarts when the sequence ends
and the request could still be waiting for its grant then.

The core is drained in a cycle when ``safety.core_quiet`` is high in that
cycle and in the cycle before, and ``core_run`` is low in that cycle. The
core raises ``core_quiet`` only while its fetch is stopped, no released store
is left to drain and no closed interval is waiting to commit, and then only
in one of two states (microarchitecture, stopping the core):

- ``quiesce`` is high, so W commits nothing until the core is reset,
- the open interval holds no commit, and either W has held a ``wfi`` in this
  cycle and the one before or the front end can load nothing more into D and
  D, X and W hold no instruction.

A held core that still has commits in its open interval closes it once nothing
is left to commit (checkpoint specification, Intervals), so every store it
committed has reached its memory before it counts as drained. The stores of a
quiesced core that were not released never reach memory. The controlled reset
drops them, or after a drain time-out they stay in the store buffer until
``rst_ni``. The front end counts an ITCM read in flight, so ``core_quiet``
does not depend on how long the front end takes to drain. Without a parked
``wfi``, the two cycles of ``core_quiet`` cover the instruction in M. Once the
core is drained, nothing commits and no interval is released while
``core_run`` stays low, so every accepted window write is newer than every
store of the core.

Instructions that the core fetched before a fatal error still commit after
it, the open interval then closes and commits, and its stores drain with
those released before, so the window opens some cycles after the fatal
error. After a drain time-out W keeps its instruction for good, and the
window opens once every released store has drained and every AXI transfer
and device access of the core has completed. It stays closed for good, until
``rst_ni``, only while an AXI transfer or a device access of the core never
completes. A ``wfi`` waiting in W does not keep it closed, because the core
holds it there once fetch has stopped.

The instructions behind such a ``wfi`` were fetched before the window opened.
A DTCM load right behind it may already have read its word, and returns that
word after the release. When the strap releases the core again without a reset, they run as fetched,
and a window write to their ITCM words takes effect only at the next fetch of
those words. Software that loads new code through the window therefore
restarts the core with a controlled reset, which fetches from the reset PC.

An accepted access raises ``req`` of its window in the cycle after its first
access cycle and holds it, with ``we``, ``addr`` and ``wdata``, until
``gnt``. A write completes (``pready``) in the cycle after the grant. A read
completes in the cycle after ``rvalid``, with the corrected data, or with
``pslverr`` and ``prdata`` zero when ``rerr`` is high. The scrubber
specification gives the read latency and how window requests share the TCM
ports.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests in one cycle
     - outcome
   * - APB write to COUNTER(u, k), LOG_LOST or a log register, and an event
       on that counter or the log
     - the write gets ``pslverr`` because these registers are read-only, and
       the event is counted and logged as usual
   * - LOG_POP and an event written to a full log (the pop completes in cycle
       n+1 of an event of cycle n)
     - the pop is applied first and the event takes the freed entry, nothing
       is lost
   * - LOG_POP with an empty log and an event written in that cycle
     - the pop has no effect and the event is written
   * - kick in the cycle WDT_COUNT equals WDT_CLOSE
     - a good kick if WDT_COUNT >= WDT_OPEN, no fault, the count restarts,
       otherwise an early fault
   * - watchdog fault during a controlled reset
     - counted and logged, the count restarts. With action fatal ``fatal_o``
       rises and the sequence still finishes with the core held. With action
       controlled reset no second sequence starts and the running one is
       unchanged.
   * - watchdog fault with action controlled reset and a COMMAND reset
     - one sequence starts
   * - RUN command during a controlled reset
     - accepted, STATUS bit 0 is set at once and the core runs when the
       sequence ends
   * - controlled-reset command while one is in progress or after a drain
       time-out
     - ``pslverr``, the running sequence is unchanged
   * - DRAIN_LIMIT write during a drain
     - the new limit is compared from the next cycle on
   * - ERR_FATAL report during a controlled reset
     - ``fatal_o`` rises, the sequence finishes, the core stays held

Resets
~~~~~~

``rst_ni`` clears every register of the unit, sets DRAIN_LIMIT to its reset
value and drops events that arrive while it is low. A controlled reset does
not reset the safety manager. Its counters, log, watchdog, RUN state and every
other register survive it.

Timing and area
~~~~~~~~~~~~~~~

The intake stage splits every path from the report ports into the counters
and the log at a register. The watchdog compares (WDT_COUNT against WDT_OPEN
and WDT_CLOSE) and the drain limit compare are formed a cycle early on the
next count, so a fault or a time-out reaches the intake selection through a
few gates only. LOG_LOST adds the drop count of the cycle by selecting one of
three sums formed from registers.

The APB register block decodes a transfer in its setup cycle. The read
answer, the error decision, one write strobe per register, the window
request and the write data are registered there, so no register update in
the access cycle depends on an APB input. Only the COMMAND reset strobe is
gated again in the access cycle, by the reset state of that cycle. The
block relies on APB following every setup cycle with an access cycle, and
the bound checker asserts it.

``make pnr UNIT=gs_safety`` lays the unit out on its own, and the README
gives its figures. Its longest register-to-register path in a Yosys
synthesis to generic two-input gates was the 32-bit LOG_LOST add, 47 gates
long.

Verification
~~~~~~~~~~~~

``make test-safety`` builds the unit testbench (``dv/tb/safety``) under
Verilator with assertions on and runs each test from random initial state on
a seed hashed from its name. The bench holds a reference model written from
this specification. It predicts the response and read data of every APB
transfer, and ``fatal_o``, ``core_run``, ``quiesce``, ``ctrl_reset`` and
``tmr_err_o`` in every cycle. Window stand-ins grant after a random wait,
return reads two cycles after the grant and keep a copy of every word
written, with some words marked uncorrectable. The bench drives
``core_quiet`` only while ``stores_idle`` is high and ``core_run`` low. The
bound checker
(``gs_safety_checker``) asserts the APB handshake, the window requests and
their grants and read data, the log pointers and counts, that an offered
event is dropped only when no entry is free, the LOG_LOST step, that every
ERR_CORRECTED counter steps by exactly the raised flag and the corrected
reports of its unit, the reset pulse, the watchdog lock and that a window
request rises only after a first access cycle that found the core drained.
It also states
the properties of the formal proof below as concurrent SVA. A property that looks back one cycle starts in
the second cycle after ``rst_ni`` rises, because a reset can last a single
cycle.

.. list-table::
   :header-rows: 1

   * - test (seed name)
     - content
   * - ``apb_back_to_back`` (apb-back-to-back), ``apb_gaps`` (apb-idle-gaps)
     - every register read and written, unmapped offsets, read-only writes,
       partial strobes, bad commands and keys, locked writes, back to back or
       with up to four idle cycles between transfers
   * - ``counters_saturate`` (counter-flood)
     - every slot and flag reporting one unit and class for thousands of
       cycles until the counters saturate
   * - ``log_full`` (log-overflow)
     - log filled one event at a time, LOG_LOST, a pop meeting an event at the
       full log, two events with one entry free
   * - ``all_sources`` (every-slot)
     - every unit, slot and flag reporting in one cycle, fatal classes included
   * - ``fatal`` (fatal-latency)
     - one ERR_FATAL report, ``fatal_o`` checked low in its cycle and high in
       the next, APB access after it, then a system reset of one cycle with
       the log full and an access held across it
   * - ``invalid_noise`` (invalid-slot-noise)
     - report slots without ``valid`` carry random units and classes, fatal
       included, and nothing is counted, logged or raised
   * - ``wdt_in_window`` (wdt-in-window), ``wdt_early`` (wdt-early-kick),
       ``wdt_late`` (wdt-late-kick)
     - kicks at WDT_OPEN, at WDT_CLOSE and inside the window, a wrong key, an
       early and a late fault with action fatal
   * - ``wdt_reset`` (wdt-reset-action)
     - late, early and in-window kicks with action controlled reset, and a
       fault during a running controlled reset
   * - ``reset_idle_early`` (drain-at-once), ``reset_idle_late``
       (drain-late), ``reset_idle_never`` (drain-time-out)
     - controlled reset by command with ``stores_idle`` at once, after 37
       cycles and never, RUN and a second reset command during it
   * - ``run_boot_low`` (boot-strap-low), ``run_boot_high`` (boot-strap-high)
     - run control with the strap low and high, RUN before and after
       initialization, restart after a controlled reset
   * - ``window`` (window-loads)
     - window reads and writes on both TCMs before and after initialization,
       unaligned and partial writes, uncorrectable words, watchdog faults with
       action controlled reset while transfers wait for their grants, a
       refused access after RUN
   * - ``window_drain`` (window-drain)
     - window writes back to back from a fatal error on, with ``core_quiet``
       high at once, high one cycle in three, and never high until it is
       held high for good
   * - ``replica_upsets`` (replica-flips)
     - random traffic with one replica bit of a voted register flipped in one
       cycle of ten, ``tmr_err_o`` and every read checked
   * - ``flag_upsets`` (flag-register-flips)
     - a system flag register wired as in the top, with replica upsets in it
       and in the unit, no other event source. The flags are checked in every
       cycle, and every ERR_CORRECTED counter is checked at the end against
       one UNIT_SAFETY event per upset.
   * - ``meetings`` (same-cycle)
     - a counter write with an event on that counter, a pop of the empty log
       with an event written, a kick at WDT_CLOSE below WDT_OPEN, a late fault
       with a reset command, a fatal report during a drain, a DRAIN_LIMIT
       written below the current drain cycle
   * - ``random_mix`` (mix-calm, mix-reset-storm, mix-late-fatal)
     - random registers, commands, kicks, windows and events, with system
       resets in mid-traffic (the first one a single cycle long) and an access
       held across each reset

Formal proof
~~~~~~~~~~~~

``make test-formal-safety`` runs a bounded SymbiYosys proof of the APB
register block (``gs_safety_apb``) on its own, at full size because the
block has no size parameters. The inputs from the rest of the unit are free.
The harness (``dv/formal/safety``) drives an APB master that follows the
protocol and holds a transfer stable until ``pready``, also across a reset.
Window stand-ins grant a request within 3 cycles and return read data within
3 cycles of a read grant.

A write is performed when we can see it take effect:

- a register write when exactly the write strobe of its register fires in
  the completing access cycle with the transfer data,
- a well-formed COMMAND reset (right key, bits 15:2 zero, full strobe) whose
  access cycle meets the start of a controlled reset, because the sequence it
  asks for then runs,
- a window write when its request is granted with the transfer address and
  data.

The proof covers these properties to a depth of 32 cycles:

- every access phase ends with ``pready`` within 7 cycles,
- a completing write carries ``pslverr`` exactly when it was not performed,
- a write strobe fires only in the completing cycle of a register write
  answered without ``pslverr``,
- a window request is raised only while a window transfer waits, and a
  refused window write never raises one.

Induction does not close, because unreachable states of the voted registers
are not excluded, so the proof stays bounded. The task ``unstable_transfer``
lets the master change the transfer between setup and access and must fail.
The bound checker asserts the same properties in simulation, except that the
wait has no bound there. It asserts instead that a transfer waits only on its
window and completes in the cycle after the write grant or the read data.
