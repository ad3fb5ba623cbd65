Scrubber
--------

The scrubber (``gs_scrubber``) zeroes both TCMs after a system reset, then
reads every word of both TCMs in a fixed rhythm, reports what it finds and
writes corrected words back. It also carries the safety manager's load window
into each TCM. It has one lane per TCM (``gs_scrub_lane``) and a shared cycle
counter. The lanes never talk to the memories directly. Every access goes
through the scrubber port of the TCM's owner (``gs_scrub_if``), the front end
for the ITCM and the load-store unit for the DTCM.

Every register is a ``gs_tmr_reg`` on ``rst_ni``. A controlled reset of the
core does not reach the scrubber, so the walk carries on across it.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - port
     - dir
     - use
   * - ``rst_ni``
     - in
     - system reset, synchronous
   * - ``itcm_scrub``
     - scrubber
     - ITCM slot requests to the front end's arbiter
   * - ``dtcm_scrub``
     - scrubber
     - DTCM slot requests to the load-store unit's arbiter
   * - ``itcm_window``, ``dtcm_window``
     - slave
     - load window from the safety manager
   * - ``event_o``
     - out
     - registered reports, slot 0 for the ITCM, slot 1 for the DTCM, slot 2
       always invalid
   * - ``tmr_err_o``
     - out
     - OR of the disagreement flags of every register, not registered

Initialization
~~~~~~~~~~~~~~

Cycle 0 is the first cycle with ``rst_ni`` high. In cycle *i*, for *i* from 0
to 16,383, the scrubber requests a write of ``ZERO_CODEWORD`` to word *i* of
both TCMs. Both owners grant every request while ``init_done`` is low, so the
zeroing takes exactly 16,384 cycles. ``init_done`` is low until cycle 16,383
and high from cycle 16,384 until the next system reset, on both scrub ports and
both windows. During reset ``req`` is low.

Walk and slot share
~~~~~~~~~~~~~~~~~~~

From cycle 16,384 on, time is cut into scrub windows of 16 cycles, the first
starting at cycle 16,384. In every window the scrubber raises ``req`` on each
TCM in the first cycle of the window and holds it, with the same ``we``,
``addr`` and ``wdata``, until ``gnt``. That is the walk slot of the window. No
window carries a second walk slot.

The slot is either a read of the next word or the write-back of a corrected
word. Which one it is never moves the request, so a corrected error costs no
cycle in the core. The read pointer starts at word 0 after initialization,
steps by one word per read and wraps from 16,383 to 0.

A word read with a single-bit error is written back in the very next walk slot
of that TCM, with the corrected codeword. There is one exception, which keeps
write-backs from stretching the walk. When the slot before a read was itself a
write-back, the correction of that read is not queued. The word is still
reported, and the next pass finds it again. Write-backs therefore take at most
one slot in three.

The write-back must take the slot right after its read, because the DTCM owner
drops a scrubber write-back to a word written since the last scrub read and
keeps only that one address. For the same reason a window read is not issued
between a walk read and its write-back.

Pass time and revisit interval
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We count the revisit interval of a word from the grant of one walk read of it
to the grant of the next. The owners grant the walk slot within its window.
The ITCM owner grants it by the last cycle of the window as long as no run of
its refusals is longer than 15 cycles (front end specification, ITCM port).
The DTCM owner grants once the request has waited three cycles (load-store
unit specification, DTCM port arbitration). The grant therefore sits 0 to 15
cycles into the window on the ITCM and 0 to 3 cycles on the DTCM.

- Without corrected words, a pass takes 16,384 windows, that is 262,144
  cycles (2^18).
- Between two reads of one word there are 16,384 reads, the second one
  included. Each write-back slot needs two reads since the previous one, so at
  most 8,192 write-back slots fall in between, the first of them being the
  word's own write-back.
- The longest revisit interval is then 24,576 windows plus the grant offset,
  which gives 393,231 cycles on the ITCM and 393,219 cycles on the DTCM. Both
  stay under 2^19 (524,288) whatever the core does and whatever the error
  rate.

Reports
~~~~~~~

Every walk read is checked with the SEC-DED decoder in the cycle its data
arrives, and a report appears in ``event_o`` one cycle later, that is two
cycles after the grant. ``unit`` is ``UNIT_SCRUBBER`` and ``addr`` is the byte
address of the word, from ``0x1000_0000`` for the ITCM and from ``0x2000_0000``
for the DTCM.

.. list-table::
   :header-rows: 1

   * - word read
     - ITCM report
     - DTCM report
     - action
   * - clean
     - none
     - none
     - none
   * - single-bit error
     - ``ERR_CORRECTED``
     - ``ERR_CORRECTED``
     - corrected codeword written back in the next slot
   * - uncorrectable, address not listed
     - ``ERR_FATAL``
     - ``ERR_ROLLED_BACK``
     - address listed, word left in place
   * - uncorrectable, address listed
     - none
     - none
     - none

Each lane has its own report slot, so both TCMs can report in the same cycle
and no report is ever dropped. Window reads are never reported.

An uncorrectable word is reported once and not on every pass. Each lane keeps
a list of four reported addresses. An uncorrectable word whose address is
listed is not reported. A new one is reported and written into the list over
the oldest entry (round robin). A walk read that finds a listed word clean or
correctable removes it from the list, so the word is reported again if it
becomes uncorrectable later. With more than four uncorrectable words in one
TCM, some are reported again on later passes.

Load window
~~~~~~~~~~~

The safety manager uses the windows only while the core is held. A window
request is taken into the lane's port register, never in the cycle that
prepares the walk slot and never while the walk request waits, so the walk
keeps its rate. A request is taken only in the first twelve cycles of a scrub
window, which leaves the owner's three cycles of wait before the next walk
slot. ``gnt`` is the owner's grant of that port cycle, at the earliest one
cycle after ``req`` rises. With the owners' grant bounds and the core held, a
window request is granted at most 27 cycles after it is raised.

- A granted read gives ``rvalid`` exactly two cycles after ``gnt``, with the
  corrected ``rdata``. ``rerr`` is set for an uncorrectable word, and
  ``rdata`` then holds the stored data bits.
- A granted write stores the SEC-DED codeword of ``wdata``.
- Every window access carries ``scrub.window`` high on the scrub port, and
  walk slots and initialization writes carry it low. The owners never drop a
  window write.
- A window read waits while a walk read or its write-back is in flight.

Requests on one word
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - a scrub read and a store drain to the same DTCM word in one cycle
     - the scrub read is served first and the drain writes in a later cycle.
       The owner marks the word written since the scrub read, so a write-back
       of that word is granted but not performed. The read's report stands.
   * - a scrub write-back after a store to the word
     - the DTCM owner grants the slot and does not perform the write, so the
       store's data stays
   * - a scrub write-back and a fetch correction write-back to the same ITCM
       word
     - both carry the same corrected codeword. A scrub write first drops the
       front end's entry, and a fetch write-back first is rewritten with the
       same value. Each unit reports its own read, so one upset can give two
       corrected events.
   * - a scrub read of a DTCM word with a pending correction write-back
     - the scrub read sees the uncorrected word, reports it and queues its own
       write-back. Whichever write lands first corrects the word. A correction
       write first makes the owner drop the scrub write, and a scrub write
       first drops the load-store unit's entry. One upset can give two
       corrected events.
   * - a window write and a pending scrub write-back to the same word
     - the write-back is dropped, and the walk slot that would have carried it
       reads the next word instead. A window write granted in the cycle the
       read data arrives also keeps the word from being queued.
   * - a window read and a walk read or write-back in flight
     - the window read waits until the write-back slot has been granted

Write-back order
~~~~~~~~~~~~~~~~

A corrected word must never replace data that another requester wrote after
the walk read that found the error. After a fatal error this is what keeps an
accepted window write safe from an older write-back, because the window opens
while a write-back can still be queued.

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - TCM
     - write to the word after the walk read
     - write-back
   * - DTCM
     - store drain, read-modify-write write, load-store correction
       write-back
     - granted, not performed by the owner
   * - DTCM, ITCM
     - window write
     - dropped by the lane, and the walk slot reads the next word
   * - ITCM
     - fetch correction write-back
     - performed. It stores the codeword that the fetch correction stored,
       so the word does not change.

Window writes are the only new data the ITCM can receive, so its owner does
not drop write-backs.

The bound checkers assert the rule in the tests of their units and in every
top-level test.
``gs_lsu_dtcm_checker`` keeps a flag for each of the 16,384 DTCM words, set by
every write except a walk write and cleared by a walk read, and a performed
walk write must find it clear (``write_back_never_over_newer_write``).
``gs_scrubber_checker`` asserts that every walk write goes to the word of the
last scrub read, which was a walk read (``write_back_of_last_read``), with no
window write to it since (``write_back_never_over_window_write``).
``gs_frontend_checker`` asserts that a walk write after a fetch correction of
its word stores the codeword of that correction
(``write_back_matches_fetch_fix``). ``make test-formal-tcm`` proves the rule
for the DTCM and for window writes to the ITCM.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - content
   * - ``timer_q``
     - 15
     - zeroing address, then free-running window phase, and ``init_done``
   * - ``port_q``
     - 57
     - request on the scrub port: ``req``, ``we``, kind, address, codeword
   * - ``write_back_q``
     - 54
     - one corrected word waiting for the next walk slot
   * - ``read_q``
     - 16
     - kind and address of the read whose data arrives
   * - ``walk_addr_q``
     - 14
     - next word to read
   * - ``since_q``
     - 2
     - walk reads since the last write-back, saturating at 2, reset to 2
   * - ``uncorr_q``, ``uncorr_ptr_q``
     - 60, 2
     - list of reported uncorrectable addresses and its replacement pointer
   * - ``event_q``
     - 39
     - report of the lane
   * - ``window_read_q``
     - 34
     - ``rvalid``, ``rdata`` and ``rerr`` of the window

Every register but ``timer_q`` exists once per lane.

Unit test results
~~~~~~~~~~~~~~~~~

``make test-scrubber`` runs the unit testbench on named seeds with the
assertions of the bound checker on and random initial state. Two TCM memory
models sit behind owner models. The ITCM owner refuses in random cycles, in
runs of at most two, as redirects would. The DTCM owner grants after 0 to 3
cycles of wait and drops a scrubber write-back, never a window write, to a
word written since the last scrub read. Both owners write words in free
cycles as fetch correction write-backs and store drains would. A slot model
written from this specification predicts every walk request, report and
window read cycle by cycle. A write-back that would bring back data older
than the last store or window write fails the run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - case (seed name)
     - checked
   * - ``init`` (``power-up-twice``)
     - zeroing order and data, every word zero and ``init_done`` at cycle
       16,384, window requests held off until then, and a second system reset
       in mid-walk under busy owners
   * - ``walk`` (``full-pass-wrap``)
     - walk order through a full pass and the wrap to word 0
   * - ``slots`` (``busy-owners``)
     - no more than one granted slot per scrub window on either TCM, every
       window's slot granted within it, under refusals, waits and errors
   * - ``revisit`` (``busiest-owners``)
     - longest revisit interval with the DTCM owner always waiting three
       cycles, the ITCM owner refusing as often as runs of two allow, and a
       single-bit error in every word read
   * - ``writeback`` (``drop-races``)
     - write-back data and slot, drops by the DTCM owner, by window writes and
       by the one-in-three rule, fetch corrections of a queued ITCM word
   * - ``reports`` (``both-tcms``)
     - corrected, fatal and rolled-back reports on both TCMs, in the same cycle
   * - ``once_only`` (``sticky-doubles``)
     - three uncorrectable words per TCM reported exactly once over three
       passes, and a rewritten word reported again when it fails again
   * - ``window`` (``held-core-loads``)
     - window reads (corrected and uncorrectable) and writes on both TCMs with
       the walk at its rate, and the longest window wait
   * - ``replica_upsets`` (``replica-flips``)
     - one replica bit of a random register flipped in one cycle in eight,
       every flip flagged on ``tmr_err_o``, and the port, report and window
       trace identical to the run without flips

.. list-table::
   :header-rows: 1

   * - measurement
     - ITCM
     - DTCM
     - limit
   * - longest revisit interval, ``revisit`` case
     - 369,282
     - 366,608
     - 393,231 and 393,219 stated, 2^19 required
