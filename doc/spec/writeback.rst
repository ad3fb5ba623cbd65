Writeback, traps and CSRs
-------------------------

Stage W decides, in one cycle, whether the instruction in the M-to-W register
commits, waits, traps or starts a rollback. It owns the CSRs, the PMP
registers, the privilege mode and the next PC to commit, and it takes
interrupts. Every register of the unit is a ``gs_tmr_reg`` and reports its
disagreement on the W stage flag.

Structure
~~~~~~~~~

The decisions of W combine what is known about the instruction with inputs
that arrive late in the cycle (``lsu.w_wait``, ``lsu.w_exc``,
``lsu.dev_ret_valid``, ``lsu.stores_idle``, ``ckpt.journal_full``,
``ckpt.quiesced``, ``ckpt.rollback`` and ``quiesce_i``). We keep those inputs
at the end of the logic cone and away from wide state:

- Everything that depends only on the instruction is worked out from
  ``wb.m_pkt`` while it leaves M and loaded beside the M-to-W register under
  the same rules. The flags load with ``wb.m_take``, and a copy of the valid
  bit, with the flags that it gates most often, loads with ``flush`` or
  without ``hold_w``. The flags cover the memory, device and AXI load kinds,
  the register write, the uncorrectable bits, every exception known before W,
  the need for ``quiesced``, ``fence``, ``wfi``, ``mret``, a PMP write, a
  refetching commit and the whole CSR access (address, operation, write flag
  and operand). The packet in the M-to-W register still supplies the data.
- CSR legality and the ``mstatus`` refetch are judged in M against the state
  that holds after the clock edge. A trap, ``mret`` or rollback at that edge
  flushes M, so only the CSR write committing at the same edge can change
  what the instruction sees, and its new ``mcounteren`` and ``mstatus`` are
  used.
- The CSRs, ``minstret``, the PMP registers and the next PC to commit do not
  take the commit, trap and rollback decisions directly. The decisions and
  their data (cause, ``mepc``, ``mtval``, CSR write value, PMP write, trap
  vector and next PC) are loaded into voted event registers, together with
  the rollback target, which is loaded every cycle. The state registers take
  the new values in the next cycle, and every reader, including the ports,
  sees the state after the event. Nothing outside the unit sees the extra
  cycle.
- The PMP checkers of the front end and the load-store unit need their
  inputs early in the cycle. The fetch and data privilege are therefore
  formed for the state after the edge and kept in a register of their own,
  and a PMP write that takes effect has the entries it changes decided in
  the cycle before, so ``pmp.cfg`` and ``pmp.addr`` leave the registers
  through one select.
- The interrupt sample is formed once from the enables that hold after the
  edge without a rollback and once from the rollback target, and the rollback
  picks one of the two.
- The raw interrupt sources (``irq_i`` and ``timer.timer_irq``) are
  registered beside the sample. In a rollback cycle the trap is judged from
  them and the bus error pending bit under the enables of ``ckpt.target``.
  That decision only reaches the CSR and PC event registers and the rollback
  leg of the redirect PC. ``stall_o``, ``redirect_o`` and the commit never
  depend on it, because a rollback settles all three alone.
- The redirect PC comes from flops except at a rollback or a PMP write taking
  effect. An instruction that redirects on commit cannot have a late
  exception, so W takes the trap vector unless it holds such an instruction
  without an early exception.
- ``stall_o`` leaves out the commit and the exception trap, because every
  reason to hold rules both out. W stalls unless a rollback, an interrupt
  trap or a PMP write taking effect redirects.

Commit
~~~~~~

The instruction in W commits at the clock edge where W neither stalls nor
redirects for a trap or a rollback. At that edge:

- the register file is written when ``rd_we`` is set and ``rd`` is not
  ``x0``, except for a device load, whose value is written when it returns,
- ``ckpt.commit`` is raised with the register write, and with
  ``commit_close`` for a device load, a device store and a PMP write,
- ``lsu.w_commit`` is raised for a load or a store, which lets a store enter
  the store buffer and issues a device load,
- ``minstret`` counts the instruction and the next PC to commit becomes its
  ``npc`` (the ``mepc`` value for ``mret``),
- the trace reports it, with ``instr`` as fetched (the 16-bit parcel,
  zero-extended, for a compressed instruction).

W stalls while any of these holds for an instruction without an exception:

.. list-table::
   :header-rows: 1

   * - instruction
     - waits for
   * - load or store
     - ``lsu.w_wait`` low
   * - any
     - ``ckpt.journal_full`` low
   * - device load, PMP write, ``fence``
     - ``ckpt.quiesced`` (``ckpt.close_req`` is raised while it waits)
   * - ``fence``
     - ``lsu.stores_idle``
   * - ``wfi``
     - the wake bit of the interrupt sample (a source pending and enabled in
       ``mie`` and ``mxie`` or ``mbuserr`` in the cycle before, whatever
       ``mstatus.MIE`` says)
   * - one that writes a register
     - a cycle without ``lsu.dev_ret_valid``, because the device return
       takes the write port
   * - any, while a PMP write is pending
     - the PMP write to take effect

``wfi`` raises ``ckpt.close_req`` so that its interval closes and its stores
drain during the sleep, but it does not wait for ``quiesced``. It wakes from
the registered interrupt sample, which keeps ``irq_i`` and the other sources
out of the commit decision. A source that is high in cycle *t* therefore lets
the ``wfi`` commit in cycle *t+1*. When the same sample raises an interrupt
trap, the ``wfi`` commits in the trap cycle and the trap is taken with
``mepc`` pointing after it, as on Spike, so the entry latency is unchanged. A
``wfi`` that still waits for ``ckpt.journal_full`` or a pending PMP write in the
trap cycle does not commit, and ``mepc`` then receives its own PC.

An instruction with an exception does not wait. An AXI memory load waits for
its data, and an error response then becomes a load access fault. A commit
that is followed by a redirect in the same cycle (``mret``, ``fence.i``, and a
``mstatus`` write that changes the effective data privilege) refetches from
the new PC.

The result is ``wb.pkt.result`` for ALU, link, multiply, divide and DTCM
loads, ``lsu.w_load_data`` for AXI memory loads and the old CSR value for CSR
instructions. ``fwd.w`` reports it and is ready except for an AXI memory load
whose data has not returned and for a device load.

Traps
~~~~~

A synchronous exception is taken in the cycle its instruction sits in W. The
highest row wins:

.. list-table::
   :header-rows: 1

   * - priority
     - cause
     - ``mtval``
   * - 1
     - instruction access fault (1), also for a fetched word with an
       uncorrectable ITCM error
     - fetch address
   * - 2
     - exception recorded by decode or M (illegal instruction, load or store
       misaligned or access fault), in program order
     - instruction bits or fault address
   * - 3
     - illegal instruction (2) found in W: CSR access that is not allowed,
       ``mret`` in U mode
     - instruction bits
   * - 4
     - ``ecall`` (8 in U mode, 11 in M mode), ``ebreak`` (3)
     - zero for ``ecall``, the PC for ``ebreak``
   * - 5
     - load access fault (5) from an AXI error response
     - load address

A CSR access is illegal when the address is not in the table below, when U
mode accesses an address whose bits 9:8 are not zero, when U mode reads a
counter that ``mcounteren`` does not enable, or when the instruction writes an
address whose bits 11:10 are ``11``. ``csrrs`` and ``csrrc`` with ``rs1`` (or
the immediate) zero do not write. A write to ``misa``, ``mstatush`` or an
unimplemented performance counter is ignored, and a write to ``mconfigptr``
is illegal like any write to a read-only address.

On trap entry ``mepc`` takes the next PC to commit, ``mcause`` the cause (bit
31 set for an interrupt), ``mtval`` the value above (zero for an interrupt),
``MPIE`` takes ``MIE``, ``MIE`` is cleared, ``MPP`` takes the mode and the mode
becomes M. W redirects to ``mtvec`` with bits 1:0 cleared, or for an interrupt
in vectored mode (``mtvec[0]`` set) to that base plus four times the cause
number. ``mret`` sets the mode to ``MPP``, ``MIE`` to ``MPIE``, ``MPIE`` to 1
and ``MPP`` to U, and clears ``MPRV`` when it leaves M mode.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - source
     - ``mcause``
     - enabled by
     - priority
   * - ``irq_i[n]``, level-sensitive
     - ``0x8000_0000 + 16 + n``
     - ``mxie[n]`` and ``mie.MEIE``
     - line 0 highest, every line above the bus error
   * - bus error (``lsu.bus_error_irq``)
     - ``0x8000_0030``
     - ``mbuserr[0]``
     - above the timer
   * - machine timer (``timer.timer_irq``)
     - ``0x8000_0007``
     - ``mie.MTIE``
     - lowest

An interrupt is enabled globally in U mode, or in M mode with
``mstatus.MIE`` set. In every cycle the highest pending and enabled source is
sampled into a register, using the enables as they will be after that clock
edge, so an interrupt is never taken after the instruction that disables it
has committed. In the next cycle the trap is taken at W whatever W holds. The
instruction there does not commit and ``mepc`` receives its PC, or with W
empty the next PC to commit. The trap redirects in that cycle, so the handler
fetch is requested in the cycle after.

The entry latency is therefore constant. An ``irq_i`` line that is high in
cycle *t* gives the trap and the redirect in cycle *t+1* and the ITCM request
of the handler's first word in cycle *t+2*. ``timer.timer_irq`` is counted the
same way from the first cycle it is high. The latency also holds while W
waits, during ``wfi`` and during a rollback.

The sample cannot decide a trap in a rollback cycle, because it was formed
with the enables that the rollback replaces. In that cycle W takes an
interrupt trap exactly when one of the sources pending in the cycle before is
enabled under the restored state (its mode, ``MIE``, ``mie``, ``mxie`` and
``mbuserr[0]``). The trap takes the cause of the highest such source. The
CSRs are restored first and the trap is applied on top, so ``MPIE`` receives
the restored ``MIE``, ``mepc`` receives the rollback target PC and the handler
address comes from the restored ``mtvec``. Otherwise the rollback alone takes
effect, and a source that the restored state disables is taken later by the
rule above, once the restored program enables it. The entry latency is the
same with and without a rollback.

The load-store unit holds ``bus_error_irq`` until W acknowledges it, which W
does in the same cycle. The first error sets ``mbuserr[1]`` and captures its
address in ``mbuserraddr``. A later error while the bit is set is
acknowledged but not recorded. ``csrrw`` or ``csrrs`` with bit 1 of the
source set clears the pending bit.

Rollback
~~~~~~~~

An instruction whose ``rf_uncorr`` or ``dtcm_uncorr`` flag is set never
commits and never traps. W holds it and raises ``ckpt.rollback_req`` from its
flags alone, and the checkpoint unit answers with ``ckpt.rollback`` in the
same cycle. A rollback from the journal arrives on the same port from a
register of the checkpoint unit, in the cycle after the bad entry was decoded,
and may meet an instruction that W is about to commit, which is then killed.
At a rollback, from either source, W redirects to ``ckpt.target.pc`` and loads
every field of ``snapshot_t`` from ``ckpt.target``. W does not choose the
target (checkpoint specification, Rollback and restore). ``mcycle`` and the
bus error pending bit and address are not restored. ``ckpt.arch_state`` always
holds the state after every commit so far, with ``pc`` the next PC to commit.

Every rollback gives the redirect in the rollback cycle, the register copy of
the checkpoint specification (Rollback and restore), and the first commit at
the earliest 36 cycles after it, whichever unit started it. Interrupts keep
their entry latency through a rollback (see Interrupts).

A rollback that W requested is one ``ERR_ROLLED_BACK`` event on ``event_o``,
reported in the rollback cycle under the unit whose error caused it. The
instructions killed by the same rollback report nothing.

.. list-table::
   :header-rows: 1

   * - flag
     - ``unit``
     - ``addr``
   * - ``rf_uncorr`` (a register file operand)
     - ``UNIT_DECODE``
     - PC of the instruction
   * - ``dtcm_uncorr`` only (DTCM load data)
     - ``UNIT_LSU``
     - load address

The report sits in slot 0 of the ``UNIT_CSR`` row of ``gs_core.event_o``.
A rollback from the journal drain is reported by the checkpoint unit.

Quiesce and controlled reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``quiesce_i`` is high W neither commits nor traps. The instruction in W
is held (``stall_o``), so no register write, journal append, store push,
device load issue or CSR write happens, and an exception or a sampled
interrupt waits. A rollback still goes ahead. When ``quiesce_i`` drops with
an interrupt still sampled, the trap is taken in that cycle. The front end
stops fetching at the same time.

While ``fetch_enable_i`` of ``gs_core`` is low, a ``wfi`` in W is held as
under ``quiesce_i``. It does not wake and no interrupt trap is taken while it
waits, but a rollback still goes ahead. Every other instruction commits and
traps as usual. After a fatal error fetch stays stopped until ``rst_ni``, so
a ``wfi`` that reaches W then never commits, and the instructions fetched
behind it never commit either. Without the hold, an interrupt that wakes the
``wfi`` with ``mstatus.MIE`` clear would let them commit and release their
stores after the safety manager has opened its load window. An interrupt
trap taken after a fatal error in any other case only flushes the pipeline,
because the handler is never fetched.

A controlled reset (``core_rst_ni`` low) resets every register of W and the
CSR unit, as the system reset does. Afterwards W is empty, the mode is M,
``mstatus.MIE`` is clear and the next PC to commit is ``RESET_PC``. The core
fetches from ``RESET_PC`` once ``fetch_enable_i`` is high.

PMP
~~~

There are 16 regions with the standard ``pmpcfg`` byte layout (``R`` bit 0,
``W`` bit 1, ``X`` bit 2, ``A`` bits 4:3, ``L`` bit 7) and a 4-byte grain.
``A`` selects OFF, TOR (``pmpaddr[i-1] <= addr[33:2] < pmpaddr[i]``, with a
lower bound of zero for region 0), NA4 or NAPOT. The lowest-numbered matching
region decides. A matching region grants an access when every requested
permission bit is set, except that M mode is granted by an unlocked region.
With no match, M mode is granted and U mode is denied. Loads and stores are
checked in the mode ``MPP`` when ``MPRV`` is set in M mode.

A write with ``W`` set and ``R`` clear stores ``W`` clear, and the reserved
bits 6:5 read zero. A locked region ignores writes to its ``pmpcfg`` byte and
``pmpaddr``, and a locked TOR region also protects the ``pmpaddr`` below it.

The PMP registers are side-effecting. A write to one waits in W for
``ckpt.quiesced``, commits with ``commit_close`` and returns the old value,
but the new value takes effect only when ``quiesced`` is seen again, after its
own interval has committed. The checkpoint unit must drop ``quiesced`` in the
cycle after such a commit. Until the value takes effect W holds whatever
instruction arrives, and in the cycle it does W redirects to the next PC to
commit, so every younger instruction is fetched and checked under the new
value. A rollback before then drops the write.

CSR map
~~~~~~~

Every CSR below resets to zero except where the table says otherwise. The
PMP registers are the only side-effecting ones.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - content
   * - ``0x300``
     - ``mstatus``
     - M
     -
     - ``MIE`` (3), ``MPIE`` (7), ``MPP`` (12:11, U or M, a write of 01 or 10 stores U), ``MPRV`` (17)
   * - ``0x301``
     - ``misa``
     - M, writes ignored
     - ``0x4010_1104``
     - RV32 I, M, C and U
   * - ``0x304``
     - ``mie``
     - M
     -
     - ``MTIE`` (7), ``MEIE`` (11)
   * - ``0x305``
     - ``mtvec``
     - M
     -
     - base (31:2), mode (0), bit 1 reads zero
   * - ``0x306``
     - ``mcounteren``
     - M
     -
     - ``CY``, ``TM``, ``IR`` (2:0)
   * - ``0x310``
     - ``mstatush``
     - M, writes ignored
     -
     -
   * - ``0x340``
     - ``mscratch``
     - M
     -
     -
   * - ``0x341``
     - ``mepc``
     - M
     -
     - bit 0 reads zero
   * - ``0x342``
     - ``mcause``
     - M
     -
     -
   * - ``0x343``
     - ``mtval``
     - M
     -
     -
   * - ``0x344``
     - ``mip``
     - M, writes ignored
     -
     - ``MTIP`` (7) from the timer, ``MEIP`` (11) the OR of ``irq_i & mxie``
   * - ``0x3A0`` to ``0x3A3``
     - ``pmpcfg0`` to ``pmpcfg3``
     - M, side-effecting
     -
     - four region bytes each
   * - ``0x3B0`` to ``0x3BF``
     - ``pmpaddr0`` to ``pmpaddr15``
     - M, side-effecting
     -
     - address bits 33:2
   * - ``0x7C0``
     - ``mxie``
     - M
     -
     - enable per ``irq_i`` line
   * - ``0x7C1``
     - ``mbuserr``
     - M
     -
     - enable (0), pending (1, write 1 to clear)
   * - ``0xB00``, ``0xB80``
     - ``mcycle``, ``mcycleh``
     - M
     -
     - counts every cycle, never restored
   * - ``0xB02``, ``0xB82``
     - ``minstret``, ``minstreth``
     - M
     -
     - counts commits
   * - ``0xB03`` to ``0xB1F``, ``0xB83`` to ``0xB9F``, ``0x323`` to ``0x33F``
     - ``mhpmcounter``, ``mhpmevent``
     - M, writes ignored
     -
     - read zero
   * - ``0xC00`` to ``0xC02``, ``0xC80`` to ``0xC82``
     - ``cycle``, ``time``, ``instret`` and high halves
     - U with the ``mcounteren`` bit, read-only
     -
     - ``time`` is ``timer.mtime``
   * - ``0xC03`` to ``0xC1F``, ``0xC83`` to ``0xC9F``
     - ``hpmcounter``
     - M, read-only
     -
     - read zero
   * - ``0xF11`` to ``0xF13``, ``0xF15``
     - ``mvendorid``, ``marchid``, ``mimpid``, ``mconfigptr``
     - M, read-only
     -
     - zero
   * - ``0xF14``
     - ``mhartid``
     - M, read-only
     -
     - ``hart_id_i``
   * - ``0xFC0``
     - ``mxip``
     - M, read-only
     -
     - current level of every ``irq_i`` line
   * - ``0xFC1``
     - ``mbuserraddr``
     - M, read-only
     -
     - address of the first recorded bus error

The mode resets to M. A write to either half of ``mcycle`` or ``minstret``
replaces the increment of the whole 64-bit counter in that cycle, so the half
that is not written keeps its value.

Timing
~~~~~~

The figures below come from the synthesized netlist at the slow corner, before
placement, timed with the common port budgets of the SDC in place of the
unit's own output budgets (``make pnr-synth UNIT=gs_writeback`` followed by
``make pnr-sta UNIT=gs_writeback``, and the output arrivals from
``make pnr-ports UNIT=gs_writeback PNR_STAGE=synth``).

.. list-table::
   :header-rows: 1

   * - path class
     - worst slack (ps)
     - worst path
   * - register to register
     - 1402.7
     - ``u_csr.u_event_q`` to ``u_csr.u_irq_q``
   * - input to register
     - 40.8
     - ``wb.m_take`` to ``u_flags_q``
   * - register to output
     - -419.3
     - ``u_csr.u_event_q`` (rollback bit) to ``ckpt.arch_state``
   * - input to output
     - 108.5
     - ``ckpt.rollback`` to ``stall_o``

These figures set the output budgets of ``ckpt.arch_state`` (719.5 ps plus
100 ps) and ``pmp.addr`` (410.3 ps plus 100 ps). ``ckpt.target`` follows
``ckpt.arch_state`` through ``gs_checkpoint`` (77.8 ps) and arrives another
100 ps later. With those
budgets the same netlist meets every path, with a worst slack of 76.9 ps.
``ckpt.arch_state`` is the state after the last event, formed from the event
register, the state register and the rollback target, so the rollback select
and the ``minstret`` increment sit in front of the port.

The rollback request leaves the W flags at 181.0 ps, and the checkpoint unit
passes it on to ``ckpt.rollback`` through one gate, because its journal
decode sits a cycle earlier. With the budgets of that split (the request by
281.0 ps, ``ckpt.rollback`` at 437.5 ps) the same netlist keeps 1237.8 ps
on its worst path from ``ckpt.rollback`` (``make pnr-sta
UNIT=gs_writeback``), and its worst slack elsewhere is 76.9 ps, from ``irq_i``
to ``rf.wdata``.

The trap at a rollback is judged from ``ckpt.target``, which comes last of
the W inputs, so it only feeds the rollback leg of ``redirect_pc_o`` and
registers. The reads of ``mip``, ``mxip``, ``time`` and ``timeh`` are merged
after the select of the local CSRs, because ``irq_i`` and the timer ports
also come late. With all of these budgets the synthesized netlist has these
worst paths (``make pnr-synth UNIT=gs_writeback`` followed by ``make pnr-sta
UNIT=gs_writeback``, with ``PNR_STA_COUNT=3000`` for the rows below the
first):

.. list-table::
   :header-rows: 1

   * - path
     - worst slack (ps)
   * - any, ``irq_i`` to ``rf.wdata``
     - 78.1
   * - ``ckpt.target`` to ``redirect_pc_o``
     - 302.7
   * - ``ckpt.target`` to a register (``u_pc_event_q``)
     - 544.5
   * - input to ``redirect_o`` (``lsu.w_wait``)
     - 355.3
   * - input to ``stall_o`` (``quiesce_i``)
     - 369.4
