Load-store unit
---------------

The load-store unit takes a memory request from X, reads the DTCM in the same
cycle, and finishes the access in M with SEC-DED correction, store forwarding
and the PMA and PMP checks. It keeps its own copy of the memory instruction in
M and W, following the hold and flush rules of the stage registers. Stores
enter a 16-entry store buffer when they commit in W and leave it, in program
order, once their checkpoint interval has committed. The unit owns the DTCM
port, the AXI4 master and the local device port (``gs_dev_if``).

The pipeline side is in ``gs_lsu``. Its X half (the access checks, the
held-load buffer and the register that carries the access into M) is placed
in ``gs_lsu_access``, and ``gs_lsu`` keeps the M and W copies, the load
result, the DTCM port and the device load scoreboard. Everything after commit
(store buffer, drain dispatch, AXI master, local device port and error
reports) is in ``gs_lsu_bus``.

Every register of the unit is a ``gs_tmr_reg``, including the store buffer
entries. The AXI and device channel registers, the bus error report queue and
the scrubber bookkeeping sit on ``rst_ni``. Everything else sits on
``core_rst_ni``.

Access rules
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - region
     - loads
     - stores
   * - DTCM
     - read in X, value final in M
     - buffered, drained to the DTCM port
   * - AXI memory
     - read request sent from M (or W), value in W
     - buffered, drained to AXI, several writes outstanding
   * - AXI devices
     - issued at commit, value returned after commit
     - buffered, drained to AXI one at a time
   * - local devices
     - issued at commit, value returned after commit
     - buffered, drained to the device port one at a time
   * - ITCM, unmapped
     - load access fault
     - store access fault

A misaligned access (a halfword at an odd address, a word not on a 4-byte
boundary) raises an address-misaligned exception, which takes priority over an
access fault. A PMA fault or a PMP denial raises an access fault. In both
cases ``tval`` holds the address.

The region, the alignment, the PMP check and the lane selection of the load
value are decided in X, from ``lsu.x_addr`` and from the PMP registers and
``pmp.data_priv`` of the cycle in which the access moves to M, and travel
with the access. M then drives its outputs from registers and the DTCM word.
These are the values M would see, because a change of the data privilege and
a PMP write that takes effect both redirect W, which flushes every younger
access.

Loads are sign or zero extended from their lanes. Store data is placed on the
byte lanes of its address and carries a strobe per lane.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - access
     - timing with no wait state elsewhere
   * - DTCM load
     - value final in M, one bubble before a dependent instruction
   * - load fully covered by the store buffer or the store in W
     - value final in M, also for AXI memory
   * - AXI memory load
     - ``arvalid`` rises the cycle after the request is made in M, the value
       is final in W the cycle after the R handshake
   * - device load
     - ``arvalid`` or ``req_valid`` rises the cycle after the commit,
       ``dev_ret_valid`` pulses the cycle after the response
   * - store
     - enters the buffer at its commit edge and is forwarded from the next
       cycle
   * - released store
     - drains from the cycle after ``release_valid``, an AXI write raises
       ``awvalid`` and ``wvalid`` one cycle later
   * - DTCM sub-word store
     - read in one port cycle, merged in the next, written in the cycle
       after that
   * - buffer entry
     - freed the cycle after it completes, oldest first, one per cycle

The master keeps at most four writes and four reads owed on AXI.

DTCM port arbitration
~~~~~~~~~~~~~~~~~~~~~

The port serves one request per cycle, in this order:

1. The scrubber, while ``scrub.init_done`` is low. Nothing else gets the port.
2. The write half of a sub-word store, two cycles after its read half.
3. The scrubber, once its request has waited three cycles.
4. A load in X.
5. The scrubber.
6. A store drain (a full-word write or the read half of a sub-word store),
   except in the merge cycle of a sub-word store.
7. The correction write-back.

A load in X that is refused raises ``lsu.x_stall``, which only happens behind
the write half of a read-modify-write or a scrubber slot that has waited three
cycles. After initialization a load is never refused in two cycles in a row.

A sub-word store reads its word, and in the next cycle (the merge cycle) the
word is corrected, the store bytes are merged in and the result is encoded
into a voted register. The write half takes the port one cycle later, from
that register. The merge cycle is open to loads, the scrubber and the
correction write-back, but not to another drain, because the entry stays at
the head of the buffer until its write. A load of the word in the merge cycle
reads the old word and takes the store bytes from the buffer, like any load
ahead of a drain. A load
held in X keeps the word it read in a one-word buffer and does not request the
port again while it is held. We need this to avoid a deadlock, because a held
load would otherwise take every port cycle while W waits for a store buffer
entry to drain. The buffer stays valid after the load leaves X, and a later
load of the same word takes it without a port read. A store drain to the word
and a granted window write to it (``scrub.we`` and ``scrub.window`` high)
clear the buffer, because both bring new data. The window write matters when
the core is held by a low ``boot_run_i`` and released again without a reset.
Correction and scrubber walk write-backs leave it, because they keep the data
and clearing the buffer would move a later port cycle, so a single-bit error
would change the timing.
A flush also clears the buffer, because it kills the held load. The load
replayed after a rollback on an uncorrectable word then reads the port again
and finds the word as it is at that time, which may have been repaired in
between.

The correction write-back uses only idle cycles, so it never delays another
request. The scrubber gets ``gnt`` in the cycle of its slot and the read data
on ``scrub.rdata`` in the next cycle. The owner remembers the word of the last
scrubber read, window reads included, and whether any write other than a
scrubber write-back has reached it since. Only a write-back (``scrub.we`` high
and ``scrub.window`` low after initialization) is ever dropped.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - a load in X and a store drain to the same word
     - the load reads first, the drain writes in a later cycle, and the load
       takes the store bytes from the buffer in M
   * - a store drain and a pending correction write-back to the same word
     - the drain writes, the write-back is dropped
   * - a DTCM load that finds a single-bit error and a write to the same word
       in the same cycle
     - the write wins, no write-back is kept
   * - a scrubber write-back to a word written since the scrubber read it
     - the slot is granted but the write is not performed
   * - a window write (``scrub.window`` high) to a word written since the
       scrubber read it
     - the write is performed, and the word stays marked as written, so a
       later write-back of it is still dropped
   * - a sub-word store that finds a single-bit error
     - the merged word is written corrected, ``ERR_CORRECTED`` is reported
       unless a load has reported the same upset (see Errors)
   * - a window write in the merge cycle of a sub-word store to the same
       word
     - cannot meet, because window writes are refused while released stores
       drain (``stores_idle``). The write half would restore the older data
   * - a sub-word store that finds an uncorrectable word
     - the merged data is written with check bits 5 and 6 inverted, so the
       word stays uncorrectable, and ``ERR_ROLLED_BACK`` is reported with the
       address

Store buffer
~~~~~~~~~~~~

Each entry holds the address, size, lane data and strobes, the mode, and the
sequence number of its interval (``ckpt.open_seq`` at commit). An instruction
with ``x_uncorr``, ``m_dtcm_uncorr`` or an exception never enters.

- ``ckpt.release_valid`` marks every entry of ``release_seq`` as released.
- ``ckpt.discard`` drops every entry not yet released. An entry released in
  the same cycle is kept, and a store committing in the same cycle is dropped.
- ``ckpt.sb_full`` is high while all 16 entries are occupied. A store in W
  then waits.
- Entries drain one per cycle in program order. An AXI entry stays in the
  buffer, visible to loads, until its write response. A DTCM entry is done
  when its write is performed.
- A device store drains only when it is the oldest entry, and nothing drains
  while a device access is on the bus.
- ``lsu.stores_idle`` is high when the buffer is empty, no AXI write is owed
  and the device port is idle. ``fence`` waits for it.

A memory load in M compares its word with all 16 entries and with the store
in W, and takes each byte from the youngest matching store. The W store is
younger than every entry. Device loads never forward.

An AXI memory load is not sent while a released store to its word has not
had its write response. The store counts from its release, so the read is
never sent in the cycle that sends the write. Bytes not covered by forwarding
come from the R data, and a load fully covered by forwarding sends no read at
all.

A load in M does not send its read while W holds a ``fence`` (``lsu.w_fence``,
from the M-to-W register). The fence commits only with ``lsu.stores_idle``
high, so every read younger than a fence follows the write responses of all
stores older than it. A load in W, a device load and a store drain are already
later than every older instruction's commit. ``fence.i`` does not wait for
stores and does not hold reads.

Device accesses
~~~~~~~~~~~~~~~

A device load waits in W (``lsu.w_wait``) while a device store is in the
buffer, a device access is owed, the previous device load's scoreboard entry
is set, or its channel request register is busy. It issues at
``lsu.w_commit``, which writeback gives only with ``ckpt.quiesced`` high.

At issue ``fwd.dev_pending`` and ``fwd.dev_pending_rd`` (from
``ckpt.commit_dev_rd``) are set. They stay set until
``ckpt.dev_slot_committed``, whether or not the data has returned. The return
is registered and drives ``lsu.dev_ret_valid``, ``dev_ret_rd`` and
``dev_ret_data`` and ``ckpt.dev_ret_valid`` and ``dev_ret_data`` for one cycle,
sign or zero extended. The return of a committed device load is never dropped,
an error response included.

The local device port carries one access at a time. ``req_valid`` is held
until ``req_ready``, and a response is expected in the cycle of acceptance or
later. ``rsp_rdata`` is read on the lanes of the address, like AXI read data.

AXI attributes
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``awid``, ``arid``
     - 0
   * - ``awlen``, ``arlen``
     - 0, ``wlast`` high
   * - ``awburst``, ``arburst``
     - ``INCR``
   * - ``awsize``, ``arsize``
     - access size (0, 1 or 2)
   * - ``awaddr``, ``araddr``
     - byte address of the access
   * - ``wstrb``
     - the lanes of the access, ``wdata`` on its lanes
   * - ``awcache``, ``arcache``
     - ``0011`` for AXI memory, ``0000`` for AXI devices
   * - ``awprot``, ``arprot``
     - bit 0 set in M mode, bits 1 and 2 clear
   * - ``awlock``, ``arlock``
     - 0

``awvalid`` and ``wvalid`` of one write rise together and each is held until
its own handshake, with its payload stable. ``bready`` and ``rready`` are high
from the second cycle after ``rst_ni`` rises, except while the bus error queue
is full (see Errors).
Responses return in order because every transfer uses ID 0.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - action
   * - single-bit DTCM error on a load
     - corrected in line, ``ERR_CORRECTED`` with the word address, corrected
       word written back in an idle port cycle (neither happens when the word
       came from the held-load buffer and a store drain or a window write has
       written it since)
   * - uncorrectable DTCM word under a load, some bytes not forwarded
     - ``lsu.m_dtcm_uncorr``, the instruction rolls back at W
   * - the same word uncorrectable on the next load that reads it after that
       rollback
     - precise load access fault instead of a second rollback
   * - AXI error response on a memory load
     - precise load access fault on ``lsu.w_exc``
   * - AXI error on a store or a device load, or ``rsp_err`` on the device port
     - ``lsu.bus_error_irq`` high until ``bus_error_ack``,
       ``lsu.bus_error_addr`` holds the address, ``ERR_BUS`` reported

The word of a rolled-back load is remembered. The mark is cleared by the load
that takes the fault, by a clean read of the word, or by a rollback on another
word. A load whose operand was uncorrectable (``x_uncorr``) never sets
``m_dtcm_uncorr``, because its address cannot be trusted.

``event_o`` has three report slots, each counted on its own. The slots are
filled in the cycle that finds the reports and leave through a voted
register on ``rst_ni``, so every report reaches the safety manager exactly
one cycle after that cycle, and a report found just before or during a
controlled reset still goes out. We report:

.. list-table::
   :header-rows: 1

   * - slot
     - report
     - ``addr``
   * - 0
     - read-modify-write that found a single-bit (``ERR_CORRECTED``) or an
       uncorrectable (``ERR_ROLLED_BACK``) word, found in its write cycle
     - DTCM word address
   * - 1
     - single-bit error on a load, found in its first M cycle
     - DTCM word address
   * - any slot left free
     - bus errors (``ERR_BUS``) from the queue, oldest first, found in the
       cycle they leave the queue
     - address of the failed access

One upset is one event. A load held in M reports only in its first cycle,
and a load that reads a word whose corrected copy still waits in the
write-back buffer does not report it again. A word whose write-back was
dropped, because a store drain wrote it first, holds new data. A new
correction replaces a pending one, and the replaced word is reported again on
its next read, because it was not repaired.

A sub-word store can read an upset that a load has found. Its
read-modify-write does not report the word while the load's correction still
waits for the port, or when a load reports the word in the merge cycle or in
the write cycle. Both cycles are checked, because the correction write-back
can take the port in the merge cycle. A load
whose copy in the held-load buffer is older than a store drain to the word
reports nothing, because the drain has replaced the upset, and a
read-modify-write has reported it.

Bus errors enter a four-entry queue in arrival order, with a write response
ahead of a device read of the same cycle, and leave it from the next cycle on.
Every bus error is reported, and we keep it that way with back-pressure on
AXI:

- ``bready`` and ``rready`` are low in every cycle in which the queue holds
  four reports, decided from the registered count alone.
- The queue drains at least one entry per cycle, because DTCM reports take at
  most two of the three slots.
- The local device port has no ready and cannot be held. It returns at most
  one response per cycle, which the entry freed in that cycle takes.

The queue can only become full after a cycle with two DTCM reports, which is
a read-modify-write cycle. The next cycle cannot carry another
read-modify-write report, so it drains two entries and ``bready`` and
``rready`` are never low for two cycles in a row. In the worst flood they are
low in every other cycle. The queue is full only after bus errors, so a
fault-free run or a single upset never sees ready low. AXI memory reads
behind a held R channel wait with the errors.

The queue sits on ``rst_ni``, so reports queued before a controlled reset
still go out.

The output register costs a cycle only in the log, never in the pipeline.
It is needed because the load report is decoded from ``dtcm.rdata`` late in
the cycle, and the safety manager's intake needs most of the next cycle of
its own.

A rollback of DTCM load data is reported by writeback (writeback
specification, Rollback), not here.

Quiesce
~~~~~~~

While ``quiesce_i`` is high the unit sends no new AXI memory read. Writeback
holds W at the same time, so no store enters the buffer and no device load
issues. Released stores keep draining, and owed responses keep arriving.

``stores_idle_o`` is high when nothing released is left to drain:

- no released entry in the store buffer,
- no AXI write requested or owed,
- no AXI read requested or owed, including the stale reads of killed loads,
- the local device port idle.

It rises in the cycle after the last read response and in the second cycle
after the last write response, because the write's buffer entry is freed in
the cycle after its response.

Entries of intervals that are not yet released do not hold it low, because a
controlled reset drops them. ``gs_core`` ANDs it with the checkpoint unit's
``idle_o``, so the core reports idle only once no closed interval can still
commit and release stores. Under quiesce no new transfer starts, so once the
core output is high it stays high while ``quiesce_i`` is held.

Resets
~~~~~~

While ``rst_ni`` is low every AXI valid and ready signal and ``req_valid`` are
low, gated by the reset itself, and every register is cleared.

A controlled reset (``core_rst_ni`` low, ``rst_ni`` high) clears the store
buffer, the stage copies, the scoreboard and the bus error interrupt. Stores
of intervals that were not released are dropped with the buffer and never
reach the DTCM or AXI. The bus error report queue and the channel registers
keep running:

- A write whose address or data beat is still on the bus completes with its
  original data and strobes. A beat is never owed without being on the bus,
  because the address and the beat of a write are raised together.
- A read or device request already raised is held until accepted.
- Every response owed at the reset, write or read, is marked stale and
  absorbed when it arrives. A new access may be issued in the first cycle
  after the reset and its response is told apart by order.

Port timing
~~~~~~~~~~~

The unit is laid out on its own against the port budgets of
``syn/constraints.sdc``, so we keep its port paths short:

- ``event_o`` and the write half of a sub-word store start from voted
  registers (see Errors and DTCM port arbitration).
- The region, misalignment, PMP result, data privilege and lane selection of
  an access are decided in X and registered with it, so ``lsu.m_exc``,
  ``lsu.m_data_ready`` and ``lsu.m_region`` need no address logic in M.
- The load request only picks between the load and a grant decided without
  it, and the write data of the port never depends on it.
- The read request of AXI memory loads depends only on registers and on
  ``lsu.w_fence``, which ``gs_core`` forms with one AND from the M-to-W
  register. The store buffer flags that hold a read use the released and
  done bits, not the drain decision of the same cycle.
- The DTCM region compare and the X-buffer compare are built from kept wires
  of four address bits each, and the PMP comparators take a kept copy of
  ``lsu.x_addr``. Synthesis does not know that ``lsu.x_addr`` arrives late,
  and without the kept wires it chains these compares behind the buffer tree
  of the PMP.
- The sign of a sub-word load is picked from the port word and from the
  other lanes separately, with the early half in kept wires, so that its
  fan-out to the upper bytes starts right after the decoder.
- Within the cycle the upper half of ``lsu.x_addr`` (bits 31 to 16) only
  reaches the DTCM region compare, while the word address runs on through
  the held-load compare to the port address. The execute adder delivers the
  upper half last, so the SDC gives it and the store data a later arrival
  than the word address and the request controls.

The SEC-DED correction of a load stays in line, because a single upset must
not cost a cycle. ``lsu.m_load_data``, ``lsu.m_exc`` (the persistent word
fault) and ``lsu.m_dtcm_uncorr`` therefore depend on ``dtcm.rdata`` through
the decoder, and all three end in the M-to-W register of ``gs_execute``. They
need more than the default share of the cycle on the LSU side, and their
splits with ``gs_execute`` come from the routed figures of both units (see
``syn/constraints.sdc``). A consumer of a DTCM load takes the value from the
M-to-W register in X (execute specification, Load bypass), so ``gs_execute``
needs only a select and the register's setup after ``lsu.m_load_data``. Decode
marks such a consumer from ``lsu.m_region`` alone, so ``lsu.m_data_ready``
must be high for every load from the DTCM region in M, which
``gs_lsu_checker`` asserts.

Before placement, with the budgets of the SDC, the synthesized unit
(``make pnr-synth UNIT=gs_lsu``, then ``make pnr-sta UNIT=gs_lsu``) meets
every port budget:

.. list-table::
   :header-rows: 1

   * - ports
     - worst setup slack before placement (ps)
   * - ``lsu.m_load_data``, ``lsu.m_exc``, ``lsu.m_dtcm_uncorr``
     - 214.5
   * - ``lsu.x_addr`` bits 15 to 0 to the DTCM port
     - 133.8
   * - ``lsu.x_addr`` bits 31 to 16 to the DTCM port
     - 104.7
   * - ``lsu.m_region``, from its voted register
     - 101.5
   * - ``lsu.m_data_ready``, after the store buffer compare
     - 125.6
   * - ``lsu.w_wait``, on its way into ``lsu.w_commit``
     - 136.0

Verification
~~~~~~~~~~~~

``make test-lsu`` builds the unit testbench (``dv/tb/lsu``) under Verilator
with assertions on and runs these tests, each from random initial state on a
seed hashed from its name:

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - ``store_load``
     - store then load of the same word for every size and byte offset, back
       to back and with one to three bubbles, in the DTCM and AXI memory
   * - ``device``
     - device write then read of the same and of another register, local and
       AXI
   * - ``axi_store_load``
     - AXI stores and loads of a few words with random latency and
       backpressure
   * - ``uncorr_device``
     - device loads and stores, one in three with an uncorrectable operand
   * - ``ctrl_reset``
     - controlled reset with a write address accepted and its beat held back
       and a read outstanding, then a load in X in the first cycle after it
   * - ``quiesce_reset``
     - random traffic quiesced four times in mid-stream. Idle must rise
       within 3,000 cycles with every released store written and no
       response owed, no read may follow it, and it must stay high. A
       controlled reset of 3 to 6 cycles then drops the open stores
   * - ``read_meets_drain``
     - a byte store to an AXI memory word is released while a load of the
       whole word waits under quiesce, in M behind a DTCM load or in W.
       Quiesce drops zero to three cycles after the release, so in one
       offset the read decision meets the drain of the store
   * - ``fence_load``
     - a store whose write response is held, ``fence``, and an AXI memory
       load of another word right behind it, four times with different sizes
       and response delays
   * - ``irq_device``
     - interrupt at each cycle offset while a device load waits in W, in the
       cycle it would issue, and after it issued
   * - ``rollback_device``
     - rollback with an AXI device read outstanding and the store buffer full
       behind it
   * - ``rmw_poison``
     - byte store onto an uncorrectable DTCM word
   * - ``dtcm_fix``
     - single-bit DTCM error read by a load, reported once and written back,
       also when a reread of the word is interrupted in its read cycle, and
       when a byte store to the word drains right after the load or while the
       load is held in X, leaving X in the read, the merge or the write
       cycle of the read-modify-write. A held load of an uncorrectable word
       also rolls back in the write cycle of a byte store to another word
       (or one or two cycles later), the word is repaired, and the replay
       must read it on the port and commit the repaired value
   * - ``window_write``
     - the scrubber reads a word, a full-word store drains to it, the stale
       write-back of the word is dropped, a window write to the word is then
       performed, and both a window read and a load return the window data
   * - ``window_held``
     - a load held in X behind a byte store to another word leaves its copy
       in the held-load buffer, and with the pipeline empty a window write
       gives the word new data. The next load of the word must read the port
       and return the window data. A walk write-back of the same data before
       the window write must leave the copy in place
   * - ``replica_upsets``
     - random stream with single replica flips in ten voted registers
   * - ``random_calm``, ``random_busy``, ``random_upset``
     - random streams over every region and size with traps, rollbacks,
       DTCM bit flips, error responses and slow slaves

Every AXI read and write is also checked for ``arsize`` and ``awsize`` against
the access that caused it, every new AXI memory read must find no write to its
word on the bus or owed its response, and none may have been decided while a
fence waited in W, every ``ERR_BUS`` report and
``lsu.bus_error_addr`` must name a word that the bench answers with an error,
and the first load of a poisoned word after its rollback must take the load
access fault.

The reference in the testbench is written from the rules above. It predicts
every load value, every exception, the exact order and content of every AXI
write and device access, and the bus error count. It releases a store only
after its interval commits and drops a discarded interval, so any store that
leaves the buffer early or after a discard shows up as an unexpected transfer.
The concurrent assertions are in ``gs_lsu_checker``, ``gs_store_buffer_checker``
and ``gs_lsu_bus_checker`` and, for the DTCM port, in ``gs_lsu_dtcm_checker``.
``gs_lsu_checker`` also checks that ``event_o`` equals the slots found in the
cycle before, in every cycle out of system reset.

A second testbench (``tb_gs_lsu_report``, also run by ``make test-lsu``)
drives the report block alone for 20,000 cycles and compares every slot, every
cycle, with the slots that a reference queue predicted for the cycle before.
``report-mix`` mixes DTCM reports, bus errors on both channels, device port
errors and controlled resets.
``report-flood`` raises both channels in most cycles beside two DTCM reports,
which fills the queue. The bench plays the AXI slave. It keeps an error
response on its channel until a cycle without ``bus_hold``, and it adds device
port errors in any cycle, held ones included. The reference predicts
``bus_hold`` from its own queue every cycle. Both seeds fail on any bus error
that finds the queue full, on a report missing at the end, and on a hold of
two cycles in a row. Both must reach cycles with three reports and
controlled resets with reports queued, and ``report-flood`` must reach held
cycles with a device port error in them.

Formal proof of the DTCM port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-formal-tcm`` proves the DTCM port owner with SymbiYosys. The
harness (``dv/formal/tcm``) connects ``gs_lsu_dtcm`` to a real
``gs_scrub_lane`` and leaves loads, store drains, correction write-backs, the
read data, the core reset and the window master free, apart from the window
handshake (a request is held with its fields until ``gnt``). Addresses and
data are full size. The harness scrub timer ends initialization after 16
cycles instead of 16,384 and then keeps the window phases of
``gs_scrubber``. These properties are proved by k-induction at depth 20,
that is for every reachable state:

- at most one of load, scrubber, store drain, correction write-back and
  read-modify-write write is granted in a cycle, and the port is used only
  for a granted request,
- a scrubber request is granted in every cycle of initialization, and once it
  has been refused three times after it,
- at most one walk slot is granted in each 16-cycle scrub window, and the
  walk slot of every window is granted within it,
- a window write granted on the scrub port is written to the array with its
  address and codeword,
- a load is never refused in two cycles in a row once initialization has
  ended.

The same rules are concurrent assertions in ``gs_lsu_dtcm_checker`` (port use,
grant bound, window writes, load refusals, and the read, merge and write
cycles of every sub-word store) and ``gs_scrubber_checker`` (one slot per window,
with the real owners in the top-level tests). Note that any 16 consecutive
cycles can still hold two walk grants, one late in a window and one early in
the next.

Two tasks of the same proof must fail, and do, by bounded model checking:

- ``unmarked_window`` (depth 40) clears ``scrub.window`` between the lane and
  the owner, so a window write to a word stored since the last scrub read is
  dropped,
- ``late_window`` (depth 64) lets the lane take window requests in every phase
  of the scrub window, so a window slot still waiting at the end of a window
  pushes the next walk slot out.

Formal proofs
~~~~~~~~~~~~~

``make test-formal-lsu`` runs SymbiYosys on ``dv/formal/lsu``. Each harness
keeps a reference of its own (a queue of the stores in program order, or the
device flags of every transfer on the bus) and lets the solver choose every
input, including when a rollback (``discard_i``) and a controlled reset
happen. All proofs are bounded model checks from reset, and the depth counts
the reset cycle.

.. list-table::
   :header-rows: 1

   * - task
     - unit and size
     - depth
     - properties
   * - ``buffer4``
     - ``gs_store_buffer``, 4 entries
     - 7
     - see the store buffer list below
   * - ``buffer2``
     - ``gs_store_buffer``, 2 entries
     - 10
     - the same
   * - ``bus``
     - ``gs_lsu_bus`` with a 4-entry buffer, AXI master, device port and
       report queue
     - 11
     - see the bus list below
   * - ``buffer_overrun``
     - as ``buffer4``, a store may be pushed into a full buffer
     - 7
     - must fail
   * - ``buffer2_overrun``
     - as ``buffer2``, a store may be pushed into a full buffer
     - 10
     - must fail
   * - ``bus_stray_reset``
     - as ``bus``, the controlled reset may come while a transfer is owed
     - 11
     - must fail

The store buffer harness checks every cycle that:

- no store is offered for draining before its interval is released,
- the offered store is the oldest one not yet issued, with the payload it
  was pushed with, and it is offered whenever the ordering rules allow it,
- the buffer holds exactly the reference queue slot for slot from its head
  (address, data, strobes, sequence number, released, issued and done), so a
  rollback leaves exactly the released prefix,
- stores pushed equal stores retired, discarded by a rollback, dropped by a
  controlled reset or still held, and the stores released and the stores
  issued to the bus each equal the stores retired plus those the buffer still
  holds released (or issued) plus those a controlled reset dropped,
- ``full_o``, ``empty_o``, ``released_o``, ``device_o``, ``device_busy_o``,
  the forwarding outputs and ``complete_addr_o`` match the reference.

The bus harness checks every cycle that:

- ``awvalid``, ``wvalid``, ``arvalid`` and ``req_valid`` stay high with a
  stable payload until their handshake,
- at most one device access (AXI device region or local device port) is
  between its request and its response,
- every device access handed to a channel register reaches the bus exactly
  once.

The harnesses assume what the interfaces promise:

- a store is pushed only while ``full_o`` is low, its sequence number is the
  open interval, and the checkpoint releases the oldest closed interval, with
  at most fifteen intervals between the oldest unreleased one and the open
  one,
- the bus issues only the offered drain, ``drain_done_i`` comes with the
  issue, and a completion names an entry that is owed one,
- device loads follow the waiting rules in Device accesses, and the
  device load is committed only after its data has returned,
- the AXI slave answers only transfers it has accepted and holds ``bvalid``
  and ``rvalid`` until taken, and the device port responds in the cycle of
  acceptance or later,
- in the bus harness, a controlled reset starts only after a cycle in which
  ``stores_idle_o`` was high and nothing new was pushed, released or issued,
  and nothing is pushed, released or issued while it lasts. The store buffer
  harness takes a controlled reset in any cycle.

The must-fail tasks each drop one of these assumptions. A store pushed
into a full buffer overwrites the head, and a reset with an AXI device write
owed lets a device read go out in the first cycle after it, so two device
accesses are on the bus together.

The store buffer result is bounded, because neither k-induction of its
harness, with the slot-for-slot properties as invariants, nor PDR finished:
we stopped the induction step after nine minutes and PDR after eight. The
depths are set so that each task takes under three minutes of CPU time. Runs
of ``make test-formal-lsu`` on a loaded machine took 90 to 120 s for
``buffer4``, 60 to 80 s for ``buffer2`` and about 40 s for ``bus``, and one
step deeper ``bus`` took 166 s.

The same properties run as concurrent assertions in every ``make test-lsu``
test and in the top-level tests. ``gs_store_buffer_checker`` (bound into
``gs_store_buffer``) keeps its own reference queue and checks release, order,
payload and the accounting, and ``gs_lsu_bus_checker`` (bound into
``gs_lsu_bus``) checks one device access at a time and each issued once. The
handshake properties are those of ``gs_lsu_checker``, which also checks the
read order of the Store buffer section against its own record of the owed
writes. Forwarding is left to the testbench reference, which predicts every
load value.
