Execute
-------

The execute unit holds stages X and M and owns the X-to-M and M-to-W
registers. X works on the operands in the D-to-X register, which decode has
already forwarded, except a DTCM load operand, which X takes from its own
M-to-W register (see Load bypass). In X we compute the
ALU result, resolve branches and jumps, send the load-store request, form the
multiplier partial products and run the divider. In M we merge the load-store
result and do the final add of the multiplier. W selects the multiply word
after the M-to-W register.

Results and latencies
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - instruction
     - value final in
     - cycles in X
     - bubbles before a dependent instruction
   * - ALU, ``lui``, ``auipc``
     - X
     - 1
     - 0
   * - ``jal``, ``jalr`` (link value ``pc + 2`` compressed, ``pc + 4`` otherwise)
     - X
     - 1
     - 0
   * - ``mul``, ``mulh``, ``mulhsu``, ``mulhu``
     - W
     - 1
     - 2
   * - ``div``, ``divu``, ``rem``, ``remu``
     - X, in its last cycle there
     - 34
     - 0 after the divide leaves X
   * - DTCM load
     - M
     - 1
     - 1, bypassed into X

The cycles in X are counted with no stall from W or the load-store unit. A
later stage can hold X longer, but never shorter.

Load bypass
~~~~~~~~~~~

A consumer that decode has marked (``rs1_bypass``, ``rs2_bypass`` in the issue
packet) enters X at the edge where M passes its load to W (decode
specification, Hazard stall), so in its first X cycle the M-to-W register
holds the load. X reads each marked source from ``u_bypass_q`` instead of
``rs1_val`` or ``rs2_val``. This voted register is a copy of the result field
of the M-to-W register. It loads the packet leaving M at every edge where X
does not hold, which is the edge where the consumer enters X and the load
enters W, and it keeps its value while X is held. W can pass the load on while
X is held by the divider, by a DTCM port refusal or by W waiting for the data
of a younger AXI load that sat between the two in M, so X must not read the
M-to-W register itself after the first cycle. Reading the copy in every cycle
also keeps a first-cycle select off the operand paths.

.. list-table::
   :header-rows: 1

   * - cycle of the consumer in X
     - M-to-W register
     - marked operand (``u_bypass_q``)
   * - first
     - the DTCM load, with ``rd`` equal to the marked source
     - equal to ``result`` of the M-to-W register
   * - later, while X is held
     - the load, or a younger instruction or a bubble
     - unchanged

The bypassed operand serves every consumer in X: ALU, branch compare,
``jalr`` target and its compares, load and store address, store data,
multiplier, divider, and ``rs1_val`` and ``store_data`` of the X-to-M packet
(the CSR operand and the stored word). The address ``rs1 + imm`` is formed by
two adders, one on ``rs1_val`` and one on the bypassed value, and the mark
selects between the sums, so the bypass adds no gate to the carry chain in
front of ``lsu.x_addr``.

Multiplier
~~~~~~~~~~

The multiplier is three stages deep and takes a new multiply every cycle. In
X the operands are split into 16-bit halves and the four 16x16 products are
formed. A signed operand with its sign bit set contributes the complement of
the other operand one word up, plus one. The six rows are reduced to a sum and
a carry word of 64 bits, which the X-to-M register holds. The 64-bit
carry-propagate add sits in M, because W already carries the result select,
the ECC encode and the journal write. W takes the low word for ``mul`` and the
high word for the other three, so ``wb.pkt.result`` always holds the final
value.

Divider
~~~~~~~

The divider is a radix-2 restoring array that occupies X for 34 cycles for
every operand, divide by zero and signed overflow included. It raises the X
stall (``stall_x``) in the first 33 cycles:

.. list-table::
   :header-rows: 1

   * - cycle in X
     - work
   * - 1
     - take the magnitudes of both operands and the result signs
   * - 2 to 33
     - one quotient bit per cycle, most significant first
   * - 34
     - negate the quotient or remainder if needed, stall low, value forwarded

Corner operands give these results, which follow from the array without a
separate path (only the quotient sign correction is suppressed for a zero
divisor):

.. list-table::
   :header-rows: 1

   * - operands
     - ``div``
     - ``divu``
     - ``rem``
     - ``remu``
   * - divisor 0, dividend ``x``
     - ``0xFFFF_FFFF``
     - ``0xFFFF_FFFF``
     - ``x``
     - ``x``
   * - ``0x8000_0000 / 0xFFFF_FFFF``
     - ``0x8000_0000``
     - 0
     - 0
     - ``0x8000_0000``

A flush (``pipe.flush``) in any cycle aborts the divide, and the next divide
that enters X starts again at cycle 1 and takes the full 34 cycles. A divide
that carries an exception or an uncorrectable operand does not start the
divider and leaves X after one cycle, because W will trap or roll back on it.
If W holds X after cycle 34, the result stays in place and forwarding keeps
it.

Branches and redirects
~~~~~~~~~~~~~~~~~~~~~~

X computes the architectural next PC (``npc``). A taken branch and ``jal`` go
to ``pc_target``, ``jalr`` goes to ``rs1 + imm`` with bit 0 cleared, and every
other instruction goes to ``sequential_pc``. Decode forms ``pc_target``,
``sequential_pc`` and their compares with ``pred_target`` (decode
specification, Branch targets). The predicted next PC is ``pred_target`` if
``pred_taken`` is set and the sequential PC otherwise. When the two differ, X
raises ``redirect_o`` with ``redirect_pc_o = npc`` and the instruction's
``bp_meta``. The request may stay high while X is held, and the pipeline
control accepts it only in the cycle the instruction leaves X
(``redirect_x_taken``). The cost of a misprediction is given in the front end
specification, Fetch timing.

An instruction with an exception, ``rf_uncorr`` or ``itcm_fatal`` set never
redirects, trains the predictor or sends a load-store request, because W
traps or rolls back on it and its operands cannot be trusted.

Redirect timing
~~~~~~~~~~~~~~~

The D-to-X register sits in decode, so the whole X stage lies between the unit
inputs and ``redirect_o``, ``lsu.x_addr`` and the training port, which their
receivers need early in the cycle. We keep every carry chain off these paths.
For a branch or ``jal`` no sum is formed in X, the ``jalr`` target is compared
without an adder, and the branch condition only selects between results formed
for both outcomes. The three modules that do this (``gs_prefix_adder``,
``gs_target_equal`` and ``gs_branch_select``) keep their own hierarchy through
synthesis (microarchitecture, Branch targets and resolution). The upper half
of ``lsu.x_addr`` settles last (load-store unit specification, Port timing).

None of this changes a cycle of the behaviour above.

Predictor training
~~~~~~~~~~~~~~~~~~

X trains the predictor once per instruction, in the cycle it leaves X, for
every ``jal``, ``jalr`` and conditional branch, and for any other instruction
that was predicted taken.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``update_pc``
     - PC of the instruction
   * - ``update_target``
     - branch or jump target (also for a branch not taken), or the sequential PC
       for an instruction that is not a control transfer
   * - ``update_taken``
     - the outcome, low for an instruction that is not a control transfer
   * - ``update_kind``
     - ``BP_CALL`` for ``jal`` or ``jalr`` writing ``x1`` or ``x5``,
       ``BP_RETURN`` for any other ``jalr`` reading ``x1`` or ``x5``,
       ``BP_BRANCH`` for a conditional branch, ``BP_JUMP`` otherwise
   * - ``update_compressed``, ``update_bp_meta``
     - copied from the instruction

An update with ``BP_JUMP`` and ``update_taken`` low can only come from an
instruction that is not a control transfer but was predicted taken. The front
end must then invalidate the entry.

Load-store request
~~~~~~~~~~~~~~~~~~

X drives ``lsu.x_valid`` for a load or store that carries no fetch exception,
with the address ``rs1 + imm``, the size, the unsigned flag, ``rs2`` as store
data and ``x_uncorr = rf_uncorr``. The load-store unit returns ``x_stall``,
which the pipeline control combines with the execute stall. In M the packet
takes ``m_load_data`` into ``result`` for a load while ``m_data_ready`` is high
(always for a load from the DTCM region),
``m_exc`` unless the instruction already carries an exception,
``m_dtcm_uncorr`` for a load, and ``m_region``.

Forwarding
~~~~~~~~~~

``fwd.x`` and ``fwd.m`` describe the instructions in X and M. ``valid`` is set
for an instruction in the stage that writes a register other than ``x0``.
``fwd.m.value`` is the result of the X-to-M register and never carries load
data. ``fwd.m_dtcm_load`` is high while M holds a load whose ``m_region`` is
``REGION_DTCM``.

.. list-table::
   :header-rows: 1

   * - result source
     - ``fwd.x.ready``
     - ``fwd.m.ready``
   * - ALU, link
     - high
     - high
   * - divide
     - in cycle 34 and while held there
     - high
   * - load
     - low
     - low
   * - multiply, CSR read
     - low
     - low

Disagreement flags
~~~~~~~~~~~~~~~~~~

Every register of the unit is a ``gs_tmr_reg``. Its flag is reported in the
bit of the stage whose instruction it holds: the divider state in
``STAGE_X``, the X-to-M register and the multiplier sum and carry in
``STAGE_M``, the M-to-W register and the 64-bit product in ``STAGE_W``.

The unit holds no array and raises no error report, so its row of
``gs_core.event_o`` is always zero. An uncorrectable operand passes through X
with ``rf_uncorr`` set and is reported by writeback at the rollback.

Verification
~~~~~~~~~~~~

``make test-execute`` runs four testbenches under Verilator with assertions on
and every register randomized before reset. Expected values come from
reference arithmetic written in the testbench from the RISC-V specification.

- ``tb_gs_alu`` checks every ALU operation on all pairs of nine corner operands
  (0, 1, -1, ``INT_MIN``, ``INT_MAX`` and neighbours), every shift amount and
  20,000 random operands.
- ``tb_gs_mul`` runs the same corner pairs and 20,000 random operands for all
  four operations through the pipeline under random W stalls and bubbles.
- ``tb_gs_div`` checks the result and the 34-cycle latency of every divide: all
  corner pairs back to back, 3,000 random operands with gaps and holds after
  the last cycle, and 300 divides aborted by a flush at a random cycle, each
  followed by a full divide.
- ``tb_gs_execute`` runs 30,000 cycles of a random instruction stream through
  X, M and W with random decode, W and load-store stalls and W redirects. It
  checks redirects, training, load-store requests, forwarding, the divide
  stall count and every packet in W. The testbench forms the fields that
  decode adds to the packet with plain arithmetic, and it steers some ``jalr``
  targets and branch offsets onto the sequential PC so that every target
  compare sees hits as well as misses. In the second half it flips one
  replica bit of a random execute register in 30% of the cycles (about 4,500
  upsets), and checks that the stage flag is raised and that nothing else
  changes.

``tb_gs_execute`` also marks operands of about 45% of the instructions that
enter X behind a DTCM load entering W, with a stale packet value, and checks
every use of the bypassed value, in the first X cycle and in later cycles
after the load has left W.

The bound checker (``gs_execute_checker``) asserts the stage register rules,
that X takes a bypassed operand in its first cycle only from a DTCM load with
the marked register as ``rd`` in the M-to-W register and keeps it while held,
the fixed divide stall, that redirects and training come only from a live
instruction leaving X, and that the sums and compares that decode places in
the packet match their definitions.
