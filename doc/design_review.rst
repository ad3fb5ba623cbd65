Design review
=============

Each row is a failing case found in the plan or the design, by working
concrete operations through it, by recomputing its budgets, or by a layout or
a test run. The row gives the case,
its severity, the fix in the design, and the test or run that covers it.
Severity none marks requests that meet on one state without a fault, and the
fix column then names the rule that decides the outcome.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - ``sw a1,0(a0)`` then ``lw a2,0(a0)``: the load is in M while the store is
       still in W, so the load reads the old word
     - high
     - a load in M also compares against the store in W, byte by byte, and the
       youngest store wins
     - ``test-top-directed`` (``store_load``, every size and offset, back to back and with gaps, DTCM and AXI memory), ``test-lsu``
   * - 2
     - ``csrr t0,mcause`` then ``bltz t0``, or an AXI memory load and its use:
       the value exists only in W but the consumer could take it from X or M
     - high
     - CSR reads forward from W with two bubbles, an AXI memory load holds its
       consumer until the data reaches W
     - ``test-top-directed`` (``csr_branch``, ``axi_load_use`` under four latency ranges)
   * - 3
     - a device load forwards from or overtakes a buffered device store; an AXI
       memory load overtakes the write response of an older store to its word
     - high
     - device loads never forward and issue only with no device store left and
       no device access outstanding; an AXI store stays in the buffer until its
       write response
     - ``test-top-directed`` (``device``, ``fence_order``), ``test-lsu`` (``device``, ``axi_store_load``)
   * - 4
     - an interrupt kills a device load that has already been issued from M, so
       the read is issued again after ``mret``
     - high
     - device loads issue from W as their commit, and a trap in the same cycle
       wins before issue
     - ``test-top-directed`` (``irq_latency`` with device loads waiting in W), ``test-lsu`` (``irq_device``)
   * - 5
     - a device load is outstanding while younger writes commit and drain, so
       its interval commits without its result or with younger results
     - high
     - the load reserves its journal slot at issue and the drain waits at it; its
       interval is never dropped; the restore skips its register and never
       waits on AXI
     - ``test-checkpoint`` (``device-load-rollback``), ``test-lsu`` (``rollback_device``), ``test-top-rollback`` (``device_read_outstanding``)
   * - 6
     - a double-bit error corrupts the base register of a device load, which
       still issues to a device address
     - high
     - an instruction with an uncorrectable flag never issues or enters the
       store buffer; it rolls back at W
     - ``test-top-rollback`` (``device_load_base``, ``device_store_base``), ``test-lsu`` (``uncorr_device``)
   * - 7
     - a controlled reset drops an accepted write address whose data is owed and
       an outstanding read, so stale data meets the next access
     - high
     - AXI channel state sits on the system reset only; owed beats are sent with
       zero strobes and stale responses are absorbed
     - ``test-lsu`` (``ctrl_reset``, ``quiesce_reset``), ``test-top-reset`` (controlled reset by command and by the watchdog with AXI reads and writes outstanding under backpressure, then an access in the first cycle after it)
   * - 8
     - after reset the register file and checkpoint banks hold random words, so
       the walker raises a fatal error and a rollback has no target
     - high
     - reset writes zero codewords and commits interval 0 at the reset PC in M
       mode
     - ``test-decode`` (register file reset from random state), ``test-checkpoint``, ``test-top-rollback`` (``before_first_checkpoint``)
   * - 9
     - a compare match during a rollback that waits for a device load moves the
       handler fetch by the restore time plus the AXI latency
     - medium
     - the rollback never waits on AXI; the interrupt is taken at the usual
       distance with ``mepc`` at the target PC
     - ``test-top-rollback`` (interrupts at 12 offsets in the restore window)
   * - 10
     - a controlled reset restarts the scrubber walk, so high words wait more
       than 2^19 cycles
     - medium
     - the scrubber sits on the system reset only
     - ``test-top-scrub-slice`` (``scrub-slice-resets``: the walk carries on across six controlled resets), ``measure-scrub`` (longest revisit 262,147 cycles across eight controlled resets)
   * - 11
     - a double-bit error in a committed checkpoint slot is overwritten by the
       drain before the walker reaches it
     - medium
     - the drain checks the word it overwrites, the walker covers the rest
     - ``test-checkpoint`` (``bank-upset``, overwrite check), ``test-top-rollback`` (fatal latency against the bound)
   * - 12
     - fetch replay, DTCM write-back slots and register file write-back
       collisions cost cycles on a single-bit error
     - medium
     - in-line correction, idle-slot write-back buffers and a second register
       file write port
     - ``test-frontend`` (ITCM errors, same timing as the clean run), ``test-decode`` (register file write-back), ``campaign-scrub`` (2,000 single-bit TCM errors under the DCT and the control loop, every trace identical to the fault-free run)
   * - 13
     - 80,000 to 95,000 cells exceed what the layout flow takes in one run
     - medium
     - the whole block is synthesized and timed, layout runs unit by unit
     - ``synth`` (whole block), ``pnr`` of each unit and ``block-sta`` of
       the routed units
   * - 14
     - the multiplier's final add in W leaves about 20 ps of slack
     - low
     - the final add sits in M
     - ``synth``: no failing path ends in the W-stage multiplier select
   * - 15
     - an end marker in its own journal cycle costs about 1.6% of cycles on
       the DCT program
     - low
     - the end flag rides on the interval's last entry
     - ``measure-ckpt-stalls`` (0.00% of cycles on the DCT)
   * - 16
     - a store to AXI memory followed by ``wfi`` or ``fence`` stays in the store
       buffer, because the open interval never closes
     - high
     - ``wfi`` and ``fence`` close the open interval and wait in W for it to
       commit; ``fence`` also waits for the buffer to drain, both stay
       interruptible
     - ``test-top-directed`` (``wfi_order``, ``fence_order``)
   * - 17
     - a device load's data returns one cycle before the rollback copy reaches
       its register, and the copy overwrites it with the older bank value
     - high
     - the scoreboard keeps the register until its journal entry has reached the
       checkpoint bank, and the copy skips it until then
     - ``test-checkpoint`` (``device-load-rollback``), ``test-top-rollback`` (``device_read_outstanding``)
   * - 18
     - a PMP write commits, then a rollback drops its interval, so the write is
       applied twice and the replayed instruction reads the new value
     - high
     - a side-effecting CSR write takes effect only when its own interval
       commits, and the younger instructions are refetched
     - ``test-writeback`` (PMP write timing), ``test-top-rollback`` (``pmp_then_regfile``, ``pmp_own_journal_entry``)
   * - 19
     - a phase step lands in the cycle a time-tag entry would match, or skips
       over it
     - none
     - each head is compared with both next timebase values (TB+1 and the
       step value), so the entry fires on time or at once with its late flag
     - ``test-timebase`` (``step_match``, ``step_skip``), ``test-top-timetag``
   * - 20
     - ``mtimecmp`` is written in the cycle it would match
     - none
     - the compare uses the value held in the cycle, the write is seen one
       cycle later
     - ``test-timebase`` (``mtimecmp``), ``test-top-timetag`` (``timer``)
   * - 21
     - a push to a full queue in the cycle its head fires
     - none
     - fullness is taken in the push cycle, so the push is dropped and the
       overflow flag is set
     - ``test-timebase`` (``queue_full_empty``)
   * - 22
     - a scrub write-back to a DTCM word written by a store drain since the
       scrub read
     - none
     - the DTCM owner drops the write, and window reads wait while a walk read
       or its write-back is in flight
     - ``test-scrubber`` (``writeback``), ``test-lsu`` (``scrub-and-fix``)
   * - 23
     - an APB window write to a word with a pending scrub write-back
     - none
     - the window write drops the write-back
     - ``test-scrubber`` (``window``)
   * - 24
     - ``LOG_POP`` in the cycle an event arrives with the log full
     - none
     - the pop frees the entry first, so the event is logged
     - ``test-safety`` (``meetings``)
   * - 25
     - a watchdog kick in the cycle the window closes
     - none
     - the kick is good when the count has reached the opening value
     - ``test-safety`` (``meetings``, ``wdt_late``)
   * - 26
     - an APB window request made during a controlled reset is still waiting
       when the core restarts
     - medium
     - the window refuses every access while the core is released, a
       controlled reset included
     - ``test-safety`` (``random_mix``), ``test-top-apb-load``
   * - 27
     - a controlled reset while released stores are still draining to AXI
     - none
     - quiesce stops commits and interval closes, and the reset waits for
       ``stores_idle``, which only rises once nothing released or owed is left
     - ``test-top-reset`` (store buffer full, AXI writes outstanding), ``test-checkpoint`` (``ctrl-reset``)
   * - 28
     - a fatal error while released stores drain to a DTCM word that the
       scrubber has just read, then an APB window write to that word: the DTCM
       owner drops it like a stale scrub write-back, and the window answers
       OKAY with the word unchanged
     - high
     - the scrub port carries ``window`` for window accesses, and the DTCM
       owner drops only write-backs. A window write to the word also marks it
       as written, so its later write-back is still dropped. The ITCM owner
       drops no scrub write. The window also stays closed until every
       released store has drained, so no older store can overwrite an
       accepted window write
     - ``test-lsu`` (``window_write``), ``test-top-window-write``
   * - 29
     - the bank walker reads a word with a double-bit error in the cycle the
       drain overwrites another bad word, gives the report slot to the
       overwrite report and finds the word again only 64 cycles later, so
       ``fatal_o`` rises up to 130 cycles after the upset
     - high
     - the walker report moves to the restore slot and the restore copy gives
       way for that cycle, so ``fatal_o`` rises at most 66 cycles after the
       upset
     - ``test-checkpoint`` (``walker-meets-drain``, ``three-readers``),
       ``test-top-ckpt-fatal-bound``, ``test-top-safety-counts``
   * - 30
     - one replica bit of the core's unit flag register or the top's system
       flag register upset: every unit flag rises for a cycle and nine events
       are counted, while an upset of the core's per-stage flag register is
       not counted, so the counters and log differ from the injection record
     - medium
     - each flag register returns its own disagreement as the UNIT_SAFETY
       input of one flag register, so every single-replica upset of a voted
       register is one ERR_CORRECTED event of one unit
     - ``test-safety`` (``flag_upsets``), ``test-top-safety-counts``,
       ``test-top-counter-saturation``, ``campaign-upsets``
   * - 31
     - ``csrw minstreth`` followed by a read of ``minstret``: the writing
       instruction still counts in the low word, so the read is one more than
       Spike gives
     - low
     - a write to either half of ``mcycle`` or ``minstret`` replaces the
       increment of the whole 64-bit counter (writeback specification, CSR
       map)
     - ``test-top-counter-csr``
   * - 32
     - a whole 32-bit instruction in an ITCM word with an uncorrectable error
       decodes as illegal, so decode records an illegal-instruction exception
       and the instruction access fault taken in W carries the corrupted bits
       in ``mtval`` instead of the fetch address
     - low
     - decode raises no exception of its own for a packet with ``itcm_fatal``,
       and the decode checker asserts it
     - ``test-top-itcm-fatal-mtval``
   * - 33
     - a DTCM load in M forwards into the operand select of D: the macro read,
       SEC-DED correction, store buffer merge and alignment leave too little of
       the cycle for ``gs_execute`` and ``gs_decode``, and ``gs_lsu`` misses
       before placement on ``lsu.m_load_data``
     - high
     - DTCM load data reaches the X operands from the result of the packet
       entering the M-to-W register, kept in a voted copy of that field while
       X holds, and load-use stays one bubble for every consumer
     - ``make pnr-sta`` of ``gs_lsu``, ``gs_execute`` and ``gs_decode``,
       ``test-top-load-use``, ``test-decode``, ``test-execute``
   * - 34
     - ``ckpt.rollback`` is formed in the cycle from the decoded journal head
       and leaves ``gs_checkpoint`` at about 1,049 ps, after the writeback
       stage needs it for the flush of every stage
     - high
     - the drain decodes its head into a voted slot register a cycle ahead,
       and the rollback, discard and release decisions leave the unit from
       voted registers
     - ``make pnr-sta`` of ``gs_checkpoint`` and ``gs_writeback``,
       ``test-checkpoint``, ``test-top-journal-positions``,
       ``test-top-restore-time``
   * - 35
     - device load waiting in W, DTCM load L in M, marked consumer C in D: W
       holds, C enters the empty X while L is still in M and takes the device
       load's packet from the M-to-W register
     - high
     - D issues a marked consumer only in a cycle in which M passes its load
       to W, and the execute checker asserts that X takes the bypass only from
       its producer
     - ``test-decode`` (wait while M or W holds with X empty),
       ``test-top-load-use`` (device load, full store buffer, full journal and
       PMP write ahead of the load)
   * - 36
     - interval k ends with a device store, and its end marker has been decoded
       clean when W requests a rollback for the first instruction of k+1: the
       target is still k-1 while the bank has flipped to k, so k runs again and
       the device store appears twice
     - high
     - a closed interval commits in the cycle its clean end entry is in the
       slot, and a rollback requested in that cycle takes it as the target
       with its release standing
     - ``make model``, ``test-checkpoint`` (``end-decode-rollback``),
       ``test-writeback``, ``test-top-end-marker``,
       ``test-top-end-marker-target``
   * - 37
     - a device load's data has returned and its journal slot is filled but
       not yet in the bank: a rollback to its interval copies the stale bank
       word over the returned value, and clearing the decoded-ahead slot loses
       it
     - high
     - the restore skips that register until its entry has been applied, and
       a rollback never drops an issued device load's entry in the decode
       stage or the slot
     - ``make model``, ``test-writeback``, ``test-top-device-return``
   * - 38
     - ``lw a1; lw a2; add a3,a1,a2``: the plan's wording excluded DTCM load
       data from forwarding at W as well
     - low
     - only forwarding from M is excluded, and W forwards every result
     - ``test-decode``, ``test-top-load-use``
   * - 39
     - ``ctrl.update_pc`` from X trains the 64 BTB entries in the same cycle,
       and the ``gs_frontend`` layout misses setup by -48.0 ps at the slow
       corner
     - medium
     - the training request and the F3 removal are captured in a voted
       register and written a cycle later, and the lookup takes the pending
       write, so no prediction changes
     - ``make pnr-sta UNIT=gs_frontend``, ``test-frontend``
       (``btb_lookup_sees_pending_write``, ``btb-upsets``), the top-level
       programs with cycle-identical traces
   * - 40
     - after a fatal error the instructions already fetched still commit, and
       a full store buffer closes an interval that was open when the window
       opened, so its store drains over an accepted window write. A ``wfi``
       in W woken with ``mstatus.MIE`` clear lets the instructions behind it
       do the same
     - high
     - the core reports ``core_quiet``, which requires the front end to be
       empty (``fe_ctrl.empty``) unless W holds a ``wfi``, the window opens
       after two quiet cycles with ``core_run`` low, and W holds a ``wfi``
       while fetch is stopped
     - ``test-safety`` (``window_drain``), ``test-top-window-write``,
       ``test-top-window-wfi``, ``test-top-window-race``,
       ``test-top-window-nap``, ``test-frontend`` (``fetch-holds``)
   * - 41
     - compressed instructions queued ahead reach D up to eight cycles after
       the last ITCM request, and a stall of D holds them longer, so a fixed
       count of stopped cycles can open the window while a store can still
       commit
     - high
     - an empty signal of the front end in ``core_quiet``, the lone first
       parcel of a 32-bit instruction dropped while fetch is held, and no
       stop count
     - ``test-top-window-nap``, ``test-frontend`` (``fetch-holds``)
   * - 42
     - fetch stops in the cycle after the ITCM read of a ``wfi`` that a
       redirect reached, so nothing is fetched behind it. The ``wfi`` is in M
       with D, X and W empty in the first quiet cycle and parked in W in the
       second, so the core counts as drained, and its close request then
       closes the open interval. The interval is released and its DTCM store
       written three cycles after the drained cycle
     - high
     - a parked ``wfi`` makes the core quiet only from its second cycle in
       W, when its close shows in ``stores_idle_o`` (voted register
       ``u_wfi_parked_q`` in ``gs_core``)
     - ``test-core-quiet``
   * - 43
     - ``boot_run_i`` rises while an accepted ITCM window write waits for its
       grant, and ``core_run`` rises with the request still raised, so fetch
       restarts before the write reaches the array
     - medium
     - ``core_run`` stays low while a window transfer is in progress, from
       the cycle after its first access cycle to its ``pready`` cycle
     - ``test-safety`` (``window_strap``)
   * - 44
     - the W result (CSR read with ``irq_i`` through ``mxip``, load data,
       ALU result) and the SEC-DED encode and write of the register file share
       one cycle, and the ``gs_writeback`` layout at d1c8e37 missed by
       -132.2 ps on ``rf.wdata``, with no split of the cycle that both units
       meet
     - timing
     - the register file captures the write port in a voted write-behind
       register and writes the array at the next edge, with both read ports
       served from the register in between, so decode sees the same values
       and flags in the same cycles
     - ``test-decode`` (``tb_regfile`` write-behind cases),
       ``test-top-ecc-single``
   * - 45
     - an ``mret`` that sets ``mstatus.MIE`` commits in the cycle before a
       journal rollback to a point inside the timer handler, where the
       restored ``MIE`` is clear. The interrupt sample was formed with the
       enables after the ``mret``, so the timer trap is taken on top of the
       rollback and the handler is entered again with the first ``mepc``
       lost
     - high
     - the raw sources are registered beside the sample, and in a rollback
       cycle the trap, its cause and its vector come from them under the
       restored enables. Without an enabled source the rollback alone takes
       effect
     - ``test-writeback`` (rollback enables), ``test-top-rollback``
       (``journal_irq_restore``)
   * - 46
     - the strap falls a few cycles after a DTCM store whose interval nothing
       else closes. The core finishes what it fetched and counts as drained
       with the store unreleased in the buffer, so a window read returns the
       old word, and after the release the store drains over the window write
     - high
     - a stopped core (fetch stopped, front end, D, X and W empty for two
       cycles) closes its open interval, and ``core_quiet`` of a held core
       needs ``ckpt.quiesced``, so every committed store has drained first
     - ``test-core-quiet`` (store after the hold, hold sweep),
       ``test-checkpoint`` (``hold-close``), ``test-top-strap-window``
   * - 47
     - a controlled reset of a running core times out on an owed AXI write
       response. ``quiesce`` holds W for good, so the empty pipeline that
       ``core_quiet`` needs never comes, and the window stays closed after
       the response arrives
     - high
     - under ``quiesce`` the core is quiet once the released stores have
       drained and no closed interval is pending, because W commits nothing
       before the core reset and the stores not released are never written
     - ``test-core-quiet`` (drain time-out), ``test-top-drain-window``
   * - 48
     - an interval holding a sub-word store to an AXI memory word is released
       while a load of the same word waits in M. The store's write and the
       load's read are decided in the same cycle, and the buffer counted only
       stores already on the bus, so both go out together
     - medium
     - a load's read also waits for every released store to its word that
       has not been answered, whether it is on the bus yet or not, so the
       decision comes from registers alone
     - ``test-lsu`` (``read_meets_drain``), ``test-top-axi-release``
   * - 49
     - ``sw`` to AXI memory, ``fence``, ``lw`` of another AXI memory word. The
       fence waits in W for the write response, but the load sends its read
       from M before the response, so another master can see the two out of
       order
     - high
     - no AXI memory read is sent from M while W holds a ``fence``
     - ``test-lsu`` (``fence_load``), ``test-top-fence-load``
   * - 50
     - a ``pps_i`` change inside the sampling aperture of the three first
       synchronizer flops splits them for one cycle, and the split is counted
       as a corrected upset of the timebase
     - medium
     - a second-stage split is not flagged while the first stage agrees on a
       level other than the last synchronized one. The SDC bounds the spread
       of ``pps_i`` over the three first flops, and each chain is kept apart
       in synthesis
     - ``test-timebase`` (``pps_aperture``, ``sync_upset``)
   * - 51
     - ``pps_i`` is high through the system reset. The synchronizer resets
       low, so its rise after reset is counted as a PPS edge and captured
     - medium
     - the synchronizer and the edge register reset high, so an edge needs a
       low sample after reset
     - ``test-timebase`` (``pps_reset_high``), ``test-top-pps-reset``
   * - 52
     - the hold, bubble and redirect decisions that ``gs_pipe_ctrl`` forms from
       the W stall and the X stall and redirect kept the block's port budget
       in their receivers, although an OR arrives no earlier than its latest
       input, so the unit budgets did not add up to the cycle
     - high
     - every decision port takes its latest request plus the glue, and the X
       stall, divider stall, X redirect and W commit get splits of their own
     - ``make pnr-sta`` of the receiving units, their layouts
   * - 53
     - the routed ``gs_lsu`` misses on the DTCM load data and the late M flags
       against splits taken from its synthesized netlist plus 100 ps, while
       the routed ``gs_execute`` takes the same data well after the split
     - high
     - the load data split lies halfway between the two routed figures, the
       exception and uncorrectable flags take 200 ps for placement and the
       packet flags into ``gs_writeback`` move with them, and ``lsu.w_wait``
       gets a split of its own between the routed figures of ``gs_lsu`` and
       ``gs_writeback``
     - the routed units timed with the SDC at both corners,
       ``load_data_corrected`` in ``gs_lsu_checker``, ``test-top-load-ecc``
   * - 54
     - the restore copy's bank write waits for the report arbitration, which
       follows the overwrite check of the drained word, and the routed
       ``gs_checkpoint`` misses on that path
     - high
     - the copy writes its correction back a cycle later from voted
       registers, by inverting the corrected bit, and the walker reads a word
       that still owes its write-back with the bit inverted
     - ``test-checkpoint`` (``restore-writeback-upset``), the
       ``gs_checkpoint`` layout
