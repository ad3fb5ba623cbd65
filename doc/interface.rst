Goldsinny-TMR interface specification
=====================================

Goldsinny-TMR is an RV32IMC control processor subsystem for radiation
environments. It executes from a 64 KiB instruction TCM, keeps data in a 64 KiB
data TCM, reaches external memory and devices through one AXI4 master port, and
is managed over an APB4 slave port. Every flip-flop outside the memory arrays is
triplicated with feedback voting, so a single upset costs no cycle. An
uncorrectable error in the register file, the DTCM load data or the checkpoint
journal rolls the core back to its last committed checkpoint.

This document states what is seen at the ports, in the memory map and in the
registers. The sections per unit follow the common part.

Ports
-----

All ports are synchronous to ``clk_i`` except ``pps_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 72

   * - port
     - dir
     - description
   * - ``clk_i``
     - in
     - core clock, also the APB clock
   * - ``rst_ni``
     - in
     - system reset, active low, sampled at the rising edge, one edge with it low resets the block
   * - ``boot_run_i``
     - in
     - the core fetches after reset while high; held otherwise
   * - ``hart_id_i[31:0]``
     - in
     - static value read as ``mhartid``
   * - ``irq_i[31:0]``
     - in
     - level-sensitive external interrupt lines, line 0 has the highest priority
   * - ``pps_i``
     - in
     - asynchronous pulse per second
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - master
     - AXI4 write channels: ``awid[3:0]``, ``awaddr[31:0]``, ``awlen[7:0]``,
       ``awsize[2:0]``, ``awburst[1:0]``, ``awlock``, ``awcache[3:0]``,
       ``awprot[2:0]``, ``wdata[31:0]``, ``wstrb[3:0]``, ``wlast``, ``bid[3:0]``,
       ``bresp[1:0]``
   * - ``m_axi_ar*``, ``m_axi_r*``
     - master
     - AXI4 read channels: ``arid[3:0]``, ``araddr[31:0]``, ``arlen[7:0]``,
       ``arsize[2:0]``, ``arburst[1:0]``, ``arlock``, ``arcache[3:0]``,
       ``arprot[2:0]``, ``rid[3:0]``, ``rdata[31:0]``, ``rresp[1:0]``, ``rlast``
   * - ``s_apb_*``
     - slave
     - APB4: ``psel``, ``penable``, ``pwrite``, ``paddr[19:0]``, ``pprot[2:0]``,
       ``pstrb[3:0]``, ``pwdata[31:0]``, ``prdata[31:0]``, ``pready``, ``pslverr``
   * - ``tt_o[7:0]``
     - out
     - time-tagged outputs
   * - ``fatal_o``
     - out
     - fatal error, held until ``rst_ni``

Every AXI transfer is a single beat with ID 0, with the attributes given in
the load-store unit specification, section AXI attributes. The AXI slave must
be reset with ``rst_ni``, so no response arrives for a transfer issued before
a system reset.

Reset
-----

The block has one clock domain. ``rst_ni`` is a synchronous system reset. While
it is low, no port accepts a transfer: every AXI valid signal and
``s_apb_pready`` are low. Every control register returns to its reset value,
``fatal_o`` falls, the register file and both checkpoint banks hold the zero
codeword, and interval 0 is committed with PC ``0x1000_0000`` in M mode.

After ``rst_ni`` rises the scrubber writes the zero codeword into every word of
both TCMs, which takes 16,384 cycles (see the scrubber specification), so the
TCM contents are not kept across a system reset. Neither the core nor the APB
load window reaches the TCMs before that. The first instruction fetch is
requested in the first cycle after initialization in which the core is
released, that is with ``boot_run_i`` high, or after the RUN command over APB.
A program is loaded over the APB window while the core is held.

The controlled reset of the safety manager resets the core units alone. The
timebase, the scrubber, the safety manager, the AXI channel state and the TCM
contents are kept (see the safety manager specification).

Memory map
----------

.. list-table::
   :header-rows: 1

   * - region
     - base
     - size
     - access
   * - ITCM
     - ``0x1000_0000``
     - 64 KiB
     - fetch only, reset vector at the base
   * - DTCM
     - ``0x2000_0000``
     - 64 KiB
     - loads and stores
   * - local devices
     - ``0x0300_0000``
     - 64 KiB
     - timebase, ``mtime``, ``mtimecmp`` and time-tag registers, device
       ordering
   * - AXI memory
     - ``0x4000_0000``
     - 1 GiB
     - idempotent, loads may be issued more than once
   * - AXI devices
     - ``0x8000_0000``
     - 2 GiB
     - strongly ordered, every access issued exactly once

A fetch outside the ITCM takes an instruction access fault. A load or store to
the ITCM or outside every region takes a load or store access fault.

Error-correcting code
---------------------

The TCMs, the register file and the checkpoint register file store 39-bit
codewords ``{check[6:0], data[31:0]}`` of a Hsiao SEC-DED code. The journal
uses the same construction with 38 data bits ``{end, register[4:0],
value[31:0]}``. Column *i* of the parity matrix for data bit *i* is the *i*-th
7-bit value of odd weight at least three, taking every value of weight three
in increasing numeric order, then weight five, then weight seven. Check bit *j*
is the parity of the data bits whose column has bit *j* set. The zero word
encodes to the zero codeword.

A syndrome equal to a data or check column is corrected. Any other non-zero
syndrome is uncorrectable.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - a load and an older store to the same bytes, the store still in W or in
       the store buffer
     - the load returns the bytes of the youngest older store
   * - a device load and an older device store, to the same or another address
     - the store reaches the bus first, the load never takes its data from the
       store buffer
   * - an AXI memory load and an older AXI store to the same word
     - the load takes the store's bytes from the store buffer, and its read
       is not sent in the cycle of the store's write or while the write waits
       for its response
   * - an AXI memory load and an older ``fence``
     - the load's read is sent only after the write responses of every store
       older than the fence
   * - an interrupt and an instruction waiting in W (full store buffer, AXI
       load, divider, device load not yet issued, interval commit)
     - the interrupt wins, the instruction does not commit and ``mepc`` holds
       its PC
   * - an interrupt and a device load that could issue in the same cycle
     - the interrupt wins, the load is not issued
   * - an interrupt and a rollback
     - the interrupt is taken only when the restored state enables it, and
       then ``mepc`` holds the rollback target PC. Otherwise the rollback alone
       takes effect and the interrupt waits until the restored program enables
       it
   * - an ITCM fetch after a redirect, or the first one after a reset or a
       hold, and a scrubber slot
     - the fetch gets the port, and the scrubber is served later in the same
       scrub window
   * - a rollback and the timebase, ``mtime``, the time-tag queues or a
       released local device store
     - nothing in the timebase unit is restored, and released stores still
       drain, so time and the outputs run on as in a run without the rollback
   * - a controlled reset and an AXI transfer in flight
     - cannot meet, because the reset pulse waits until no AXI read or write is
       requested or owed (``stores_idle``), and a drain that does not get there
       within DRAIN_LIMIT cycles ends in a fatal error instead. The AXI master
       keeps its channel state through the reset in any case (see the
       load-store unit specification)
   * - an APB window access and the core
     - cannot meet while the core runs, because the window answers with
       ``pslverr`` while the core is released. After a fatal error or during a
       hold it opens only once the core has drained. A core drained after a
       fatal error commits nothing more. A held core that parked a ``wfi`` in
       W commits the instructions behind it once it is released
   * - an APB window write during a strap hold and a DTCM load in M behind a
       parked ``wfi``
     - the load keeps the word it read before the window opened and returns it
       after the release. Loads further behind return the word as the window
       left it
   * - an APB window write and a store of the core to the same DTCM word
       after a fatal error or a hold, with the scrubber having read that word
       last
     - cannot meet, because the window answers with ``pslverr`` until the
       core has drained (``core_quiet``), and a drained core commits nothing
       and has no committed store left to drain (safety manager
       specification, TCM load window). A window write is either performed
       or refused with ``pslverr``, and is never completed with ``pready``
       without reaching the TCM, so a window read that completes after an
       accepted window write returns the written data

Test access
-----------

The test build makes these signals public through Verilator. No product port
reaches them.

.. list-table::
   :header-rows: 1

   * - signal
     - content
   * - ``u_itcm.g_bank[b].u_ram.mem[i]``
     - ITCM codeword of word address ``a`` with ``b = a[13:11]``, ``i = a[10:0]``
   * - ``u_dtcm.g_bank[b].u_ram.mem[i]``
     - DTCM codeword, the same layout
   * - ``u_core.u_regfile.word_q[r]``
     - register ``r`` codeword
   * - ``u_core.u_checkpoint.journal_q[e]``
     - journal entry codeword
   * - ``u_core.u_checkpoint.bank_q[b][r]``
     - checkpoint register file codeword of register ``r`` in bank ``b``
   * - ``rep_a_q``, ``rep_b_q``, ``rep_c_q`` in every ``gs_tmr_reg``
     - the three replicas of a voted register
   * - ``u_core.trace``
     - the commit trace (``gs_trace_if``), sampled at the rising edge
   * - ``itcm``, ``dtcm``
     - the TCM ports (``gs_tcm_if``): ``req``, ``we``, ``addr``, ``wdata``,
       ``rdata``
   * - ``itcm_scrub.init_done``
     - power-on initialization of both TCMs finished
   * - ``dev``
     - the local device port (``gs_dev_if``)
   * - ``timebase``
     - the timebase value TB, 64 bits
   * - ``safety``
     - the safety manager's core controls (``gs_safety_if``): ``core_run``,
       ``quiesce``, ``ctrl_reset``, ``stores_idle``, ``core_quiet``

Paths are relative to ``gs_subsystem``. A monitor binds into ``gs_core`` and
reads ``trace``.

.. include:: spec/frontend.rst

.. include:: spec/decode.rst

.. include:: spec/execute.rst

.. include:: spec/lsu.rst

.. include:: spec/writeback.rst

.. include:: spec/checkpoint.rst

.. include:: spec/timebase.rst

.. include:: spec/scrubber.rst

.. include:: spec/safety.rst
