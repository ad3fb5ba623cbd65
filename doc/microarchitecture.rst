Microarchitecture
=================

Goldsinny-TMR is an in-order RV32IMC core with seven stages (F1, F2, F3, D,
X, M, W), two 64 KiB tightly coupled memories and a checkpoint unit that rolls
the core back on an uncorrectable error. Every flip-flop outside the arrays is
a ``gs_tmr_reg``. The arrays (register file, journal, checkpoint register file,
TCMs) carry the Hsiao (39,32) code, or the (45,38) code for the journal.

This note is written for the designers of the units. What is seen at the ports
and registers is specified in the interface specification.

Units and files
---------------

.. list-table::
   :header-rows: 1

   * - unit
     - top module
     - stages
   * - Front end
     - ``gs_frontend``
     - F1, F2, F3 and the instruction held in D
   * - Decode
     - ``gs_decode`` (``gs_prefix_adder``), ``gs_regfile``
     - D, the D-to-X register
   * - Execute
     - ``gs_execute`` (``gs_alu``, ``gs_mul``, ``gs_div``,
       ``gs_prefix_adder``, ``gs_target_equal``, ``gs_branch_select``)
     - X, M, the X-to-M and M-to-W registers
   * - Load-store
     - ``gs_lsu`` (``gs_lsu_access``, ``gs_lsu_dtcm``, ``gs_lsu_bus`` with ``gs_store_buffer``, ``gs_axi_master``, ``gs_dev_master`` and ``gs_lsu_report``)
     - X request, M data, W commit, store drain
   * - Writeback, trap and CSR
     - ``gs_writeback`` (``gs_csr`` with ``gs_csr_counters`` and ``gs_pmp_regs``, ``gs_pmp``)
     - W
   * - Checkpoint
     - ``gs_checkpoint``
     - journal, drain, banks, rollback
   * - Pipeline control
     - ``gs_pipe_ctrl``, wiring in ``gs_core``
     - all
   * - Timebase and time tags
     - ``gs_timebase`` (``gs_timebase_regs``, ``gs_tt_channel``, ``gs_sync``)
     - outside the pipeline, system reset only
   * - Scrubber
     - ``gs_scrubber`` (``gs_scrub_lane``)
     - outside the pipeline, system reset only
   * - Safety manager
     - ``gs_safety`` (``gs_safety_apb``, ``gs_safety_intake``,
       ``gs_safety_counters``, ``gs_safety_log``, ``gs_safety_wdt``,
       ``gs_safety_reset``)
     - outside the pipeline, system reset only

The boundaries are SystemVerilog interfaces with modports in ``rtl/if``. The
pipeline packets, decoded control and the restorable state are structs in
``gs_pkg``.

Stage registers
---------------

Each unit owns the register at the end of its stage. The front end owns the
instruction in D (``gs_fetch_if``), decode owns D-to-X (``gs_issue_if``),
execute owns X-to-M and M-to-W (``gs_wb_if``). W has no register after it.

``gs_pipe_ctrl`` turns four requests into per-stage decisions:

.. list-table::
   :header-rows: 1

   * - request
     - from
     - meaning
   * - ``stall_d``
     - decode
     - a hazard, the device-load scoreboard or a register restore holds D
   * - ``stall_x``
     - execute, load-store
     - the divider runs, or the DTCM port was refused to a load or store in X
   * - ``stall_w``
     - writeback
     - the instruction in W cannot commit yet
   * - ``redirect_x``
     - execute
     - the control transfer in X was mispredicted
   * - ``redirect_w``
     - writeback
     - trap, ``mret``, ``fence.i`` or rollback

Every stage register obeys the same rule at each clock edge, in priority
order:

1. ``flush`` (a W redirect): X, M and W become empty, and the front end drops
   everything it holds, including the instruction in D.
2. ``hold_S``: the register keeps its content.
3. ``bubble_S``: the register becomes empty.
4. Otherwise the register takes the instruction of the stage before it.

The decisions are ``hold_w = hold_m = stall_w``, ``hold_x = stall_w | stall_x``,
``hold_d = hold_x | stall_d``, ``bubble_m = stall_x & !stall_w`` and
``bubble_x = !hold_x & (stall_d | redirect_x)``. An X redirect is accepted
(``redirect_x_taken``) only in the cycle its instruction leaves X and no W
redirect fires. The front end drops what it holds on any accepted redirect
(front end specification, Fetch timing). Decode drives
``fetch.ready = !hold_d``.

A request must not depend on a hold decision, which would close a
combinational loop. ``stall_w`` is asserted only while W holds a live
instruction, and is dropped in a cycle in which writeback raises
``redirect_w``.

Redirect timing
---------------

A redirect that is accepted in cycle *t* loads the fetch PC at the end of
cycle *t*. F1 sends the ITCM request for the target in cycle *t+1*, so the
target reaches F2 in *t+2*, F3 in *t+3*, D in *t+4* and X in *t+5*, which
gives the misprediction cost of the front end specification (Fetch timing). F1
selects the predicted target for the request of the next cycle, so a correct
BTB prediction costs nothing.

Forwarding and hazards
----------------------

Operands are read and forwarded in D and leave D in the D-to-X register. Each
of X, M and W reports a ``fwd_t`` for the instruction it holds: whether it
writes ``rd``, and whether the value is final this cycle. W forwards every
result, loads included. M forwards everything except load data.

.. list-table::
   :header-rows: 1

   * - producer
     - value final in
     - bubbles before a dependent instruction
   * - ALU, link
     - X
     - 0
   * - DTCM load
     - M, bypassed into X from the M-to-W register
     - 1
   * - multiply, CSR read
     - W
     - 2
   * - divide
     - X, in its last cycle there
     - 0 after the divide leaves X
   * - AXI memory load
     - W, once the data returns
     - until then
   * - device load
     - after commit, on its return
     - the scoreboard holds a reader or writer of ``rd``

Decode picks the youngest match and applies the hazard and scoreboard stalls
as the decode specification states (Operands and forwarding, Hazard stall).

DTCM load bypass
~~~~~~~~~~~~~~~~

The DTCM read, the SEC-DED correction, the store buffer merge and the
alignment take most of M, so the load data cannot also reach the operand
select of D in that cycle. Instead we bypass it into the X operands. Decode
marks a consumer whose source is a DTCM load in M and holds it in D until M
passes the load to W (decode specification, Operands and forwarding, Hazard
stall). In its first X cycle the consumer takes the marked operand from the
result of the M-to-W register, through a voted copy in execute that serves
every use of the operand in X (execute specification, Load bypass). The
load-use distance is therefore one bubble for every consumer. For ``lw a1``
followed by ``add a2,a1,a1`` the cycles are:

.. list-table::
   :header-rows: 1

   * - cycle
     - D
     - X
     - M
     - W
   * - 1
     - ``add``
     - ``lw``
     -
     -
   * - 2
     - ``add`` (marked, M passes)
     - bubble
     - ``lw``
     -
   * - 3
     -
     - ``add``, operand from M-to-W
     - bubble
     - ``lw``

If W holds in cycle 2, the ``add`` stays in D and the ``lw`` stays in M until
the first cycle without a hold. In ``lw a1; lw a2; add a3,a1,a2``, ``a1``
comes from W through ``fwd.w`` and ``a2`` is bypassed.

Branch targets and resolution
-----------------------------

The D-to-X register sits in ``gs_decode``, so the issue packet reaches
``gs_execute`` well into the cycle, and the redirect and its PC must still
reach the front end in that cycle. X therefore does as little as it can after
the operands arrive. Everything that depends only on the PC and the
instruction (``sequential_pc``, ``pc_target`` and their compares with the
predicted target) is formed in D and travels in the issue packet (decode
specification, Branch targets).

X then mostly selects, and it forms no sum for a branch or ``jal``. A
``jalr`` target is ``rs1 + imm`` with bit 0 cleared, and its compares against
the predicted target and ``sequential_pc`` are made straight from ``rs1`` and
``imm`` rather than from the sum. For each outcome
of the branch condition X forms whether the next PC differs from the
predicted one:

- taken: against the predicted target if the front end predicted taken,
  otherwise against ``sequential_pc``
- not taken: only when the front end predicted taken to a target other than
  ``sequential_pc``

The branch condition settles last, so it only picks ``x_taken`` (the
``update_taken`` of training) and ``redirect_o`` from these two pairs, and the
redirect PC is ``pc_target``, the ``jalr`` target or ``sequential_pc``.

Three small modules do this work, and each carries ``keep_hierarchy``.
Flattened into a unit, a prefix tree is traded back for a ripple carry, and a
wide AND for a chain, wherever the unit has a longer path from a flop, because
the mapper does not see that the operands reach the unit late.

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - function
   * - ``gs_prefix_adder``
     - ``u_sequential_adder`` and ``u_target_adder`` in ``gs_decode``,
       ``u_register_adder`` in ``gs_execute``, ``u_adder`` in ``gs_alu``
     - 32-bit Kogge-Stone adder with carry in and carry out
   * - ``gs_target_equal``
     - ``u_predicted_equal`` and ``u_sequential_equal`` in ``gs_execute``
     - whether ``(a + b)`` with bit 0 cleared equals ``c``, with no carry
       chain
   * - ``gs_branch_select``
     - ``u_branch_select`` in ``gs_execute``
     - evaluates the ``branch_e`` condition, and picks ``if_taken_i`` when
       it holds or ``jump_i`` is set, otherwise ``if_not_taken_i``

``u_register_adder`` forms ``rs1 + imm`` for the ``jalr`` target,
``update_target`` and the load-store address. ``gs_alu`` uses its
adder for add, subtract and the two set-less-than operations, with the
second operand inverted and a carry in of one for the last three.

``gs_target_equal`` relies on the fact that if the sum matches ``c`` in every
bit below bit *i*, the carry into bit *i* is known from ``a``, ``b`` and
``c`` of bit *i-1* alone. It is ``a & b | (a | b) & ~c`` of that bit, and
the carry out of bit 0 is simply ``a[0] & b[0]``. The sum then matches when
``c[0]`` is clear and every bit from 1 upwards receives the carry that
``a ^ b ^ c`` of that bit calls for. The compare is a bitwise test followed by
one AND tree, with no carry chain.

``gs_branch_select`` forms the unsigned compare from the carry out of
``a - b`` with its own prefix tree, and the signed compare from it and the
two sign bits, as the ALU does. Operands of different sign are ordered by the
sign of ``a``. The select is the last gate on the path.

Commit and traps
----------------

The instruction in W commits at the edge where writeback neither stalls nor
redirects for a trap. At commit it writes the register file, appends a
journal entry, lets a store enter the store buffer (``lsu.w_commit``) and
issues a device load. An instruction with an uncorrectable operand or load
word requests a rollback instead. Interrupts are sampled into a pending
register and taken at W one cycle later, whatever W holds. The writeback
specification gives the rules (Commit, Interrupts and Rollback).

Checkpoints
-----------

Commits are grouped into intervals numbered by a 4-bit sequence. Stores are
tagged with ``ckpt.open_seq`` when they enter the store buffer and leave it
only after ``ckpt.release_valid`` names their interval. A device load, a
side-effecting CSR write, a ``fence`` or a ``wfi`` raises ``ckpt.close_req``
while it waits in W, and all but the ``wfi`` commit only once
``ckpt.quiesced`` is high (writeback specification, Commit). A device
store, a side-effecting CSR write and a device load end their own interval
(``commit_close``).

A rollback is started by the checkpoint unit (``ckpt.rollback``) in the cycle
writeback requests it or the journal slot holds an uncorrectable entry
(checkpoint specification, Rollback and restore).
Writeback then redirects to ``ckpt.target.pc`` and loads the CSRs from
``ckpt.target``, the store buffer drops every entry not yet released, and
decode holds while ``ckpt.restore_busy`` is high.

Stopping the core
-----------------

The safety manager stops fetch by dropping ``core_run`` (``fetch_enable_i``
of ``gs_core``), after a fatal error until ``rst_ni``, while a controlled
reset runs, and while the core is held by the boot strap. Unless
``quiesce_i`` holds W for a controlled reset, the instructions already in the
front end, D, X, M and W still commit, except a ``wfi``, which W holds while
fetch is stopped (writeback specification). ``gs_core`` reports two idle
signals to the safety manager.

.. list-table::
   :header-rows: 1

   * - port
     - high when
     - used by
   * - ``stores_idle_o``
     - the load-store unit has no released store, AXI transfer or device
       access left (``stores_idle_o`` of ``gs_lsu``) and the checkpoint unit
       has no closed interval left to commit (``idle_o``)
     - the controlled reset, which holds W with ``quiesce_i``
   * - ``quiet_o``
     - ``stores_idle_o`` is high, ``fetch_enable_i`` is low, and either
       ``quiesce_i`` is high, or ``ckpt.quiesced`` is high and the core is
       stopped or W has held a ``wfi`` with fetch stopped in this cycle and
       the one before
     - the load window (``safety.core_quiet``)

The core is stopped in a cycle when ``fetch_enable_i`` is low, the front end
is empty (``fe_ctrl.empty``) and D, X and W hold no instruction.
``fe_ctrl.empty`` is the front end's signal that nothing is left that can
reach D (front end specification, Stopped fetch). We use it rather than a
bound on the front-end latency, because compressed instructions fetched ahead
wait in the queue, and a stall of D holds them there for any number of
cycles.

Held core
~~~~~~~~~

A held core must not count as drained while a committed store is still in
the store buffer, because the store would later overwrite a window write.
The open interval is therefore closed when the core stops. ``gs_core``
passes the stopped term to the checkpoint unit (``stopped_i``), which closes
the open interval without a commit (checkpoint specification, Intervals). The
interval commits as usual, its stores are released and drain, and only then
are ``ckpt.quiesced`` and ``stores_idle_o`` both high. The close needs fetch
stopped, so it never costs a cycle while the core runs.

``quiet_o`` leaves out M, and the safety manager takes the core as drained
only when ``quiet_o`` has been high for two cycles (safety manager
specification, TCM load window). When the core has been stopped for two
cycles, M is empty too, because X and W were empty in the first. A
``wfi`` asks the checkpoint unit to close its interval in its first cycle in
W, so a parked ``wfi`` counts only from its second cycle. A parked ``wfi``
makes the core quiet whatever M and the front end hold, because nothing behind
it commits while fetch is stopped. The instructions behind it stay in M, D, X
and the queue until fetch resumes.

Quiesced core
~~~~~~~~~~~~~

While ``quiesce_i`` is high, W commits and traps nothing and the checkpoint
unit closes no interval (writeback and checkpoint specifications, Quiesce and
controlled reset). ``quiesce_i`` falls only at the end of a controlled reset,
which resets the core, or at ``rst_ni``, and it stays high after a drain
time-out (safety manager specification, Controlled reset), so the stores of
the open interval are never released while it is high. ``quiet_o`` therefore
needs only the released stores drained and no closed interval pending,
whatever the pipeline holds. A rollback under quiesce drops unreleased stores and restores
registers, and it writes no memory.

TCM wrapper
-----------

``gs_tcm`` holds one TCM and is used for both. It contains eight
``fakeram7_2048x39`` macros of 2,048 codewords each, and word address bits 13
to 11 pick the macro. A request enables the addressed macro only, and every
macro sees the same address, write enable and write data.

The read data comes out of the macros in the cycle after the request and is
selected by a voted one-hot bank select (``u_read_bank_q``), which every
request loads and reset points at bank 0. The register holds three 8-bit
copies of the select, one for each slice of 13 data bits, so each voted select
bit drives 13 inputs of the AND-OR read mux and nothing is decoded after the
flops. A binary select would instead drive all 312 mux inputs from three
voted bits through a decoder, on the path that goes on into the SEC-DED
checks of the reader.

The layout places the macros in two rows of four around a 30 um channel that
holds the select and the mux, with the ports at the two ends of the channel.
Each macro has its pins on one long side, so the macros are paired with their
pin sides facing, and the top row is mirrored to bring the clock, address and
control pins of both rows to the channel. This keeps the clock tree and the
address fan-out short. The read data pins are then at the far ends of the
macros, so the read data crosses about 100 to 170 um of wire on its way to
the mux.

Disagreement flags and error reports
------------------------------------

Every unit ORs the ``err_o`` outputs of its ``gs_tmr_reg`` instances by
stage into ``tmr_err_o`` (bit ``STAGE_SYS`` for state outside the pipeline).
``gs_core`` registers the OR per stage and per unit. Each unit reports at
most one ``err_event_t`` per cycle: a corrected array error, an error that
forces a rollback, or a fatal error, with the address or register concerned.
