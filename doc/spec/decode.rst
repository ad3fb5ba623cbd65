Decode and register file
------------------------

Decode (``gs_decode``) holds stage D. It decodes the instruction that the front
end presents in D, reads both source registers from the register file
(``gs_regfile``), forwards values in flight from X, M and W, forms the
PC-relative branch targets, decides the hazard stall and loads the D-to-X
register. The D-to-X register is built from ``gs_tmr_reg`` and reports on the
``STAGE_D`` flag. The register file is an array of 32 words of 39 bits
(``word_q``) with in-line correction on both read ports.

Decoding
~~~~~~~~

The decoder (``gs_decoder``) is combinational and takes the 32-bit instruction
after RVC expansion. A compressed instruction therefore decodes exactly as its
expansion does. The fields ``rd``, ``rs1`` and ``rs2`` of the control word
always carry instruction bits 11:7, 19:15 and 24:20, and ``rs1_used``,
``rs2_used`` and ``rd_we`` say whether they apply. ``rd_we`` is never set for
``rd`` equal to ``x0``. Fields that an instruction does not use hold the idle
values ``ALU_ADD``, ``OPA_RS1``, ``OPB_RS2``, ``BR_NONE``, ``MEM_WORD``,
``MUL_MUL``, ``DIV_DIV``, ``CSR_RW``, ``RES_ALU``, with every flag clear and
``imm`` zero.

.. list-table::
   :header-rows: 1

   * - instruction
     - ``opa_sel``, ``opb_sel``
     - ``imm``
     - ``result_src``
     - sources
   * - ``lui``
     - ``OPA_ZERO``, ``OPB_IMM``
     - U
     - ``RES_ALU``
     - none
   * - ``auipc``
     - ``OPA_PC``, ``OPB_IMM``
     - U
     - ``RES_ALU``
     - none
   * - ``jal``
     - ``OPA_PC``, ``OPB_IMM``
     - J
     - ``RES_LINK``
     - none
   * - ``jalr``
     - ``OPA_RS1``, ``OPB_IMM``
     - I
     - ``RES_LINK``
     - rs1
   * - branches
     - ``OPA_PC``, ``OPB_IMM``
     - B
     - none
     - rs1, rs2
   * - loads
     - ``OPA_RS1``, ``OPB_IMM``
     - I
     - ``RES_LOAD``
     - rs1
   * - stores
     - ``OPA_RS1``, ``OPB_IMM``
     - S
     - none
     - rs1, rs2
   * - register-immediate ALU
     - ``OPA_RS1``, ``OPB_IMM``
     - I
     - ``RES_ALU``
     - rs1
   * - register-register ALU
     - ``OPA_RS1``, ``OPB_RS2``
     - zero
     - ``RES_ALU``
     - rs1, rs2
   * - multiply, divide
     - ``OPA_RS1``, ``OPB_RS2``
     - zero
     - ``RES_MUL``, ``RES_DIV``
     - rs1, rs2
   * - ``csrrw``, ``csrrs``, ``csrrc``
     - idle
     - CSR address
     - ``RES_CSR``
     - rs1
   * - ``csrrwi``, ``csrrsi``, ``csrrci``
     - idle
     - CSR address
     - ``RES_CSR``
     - none
   * - ``fence``, ``fence.i``, ``ecall``, ``ebreak``, ``mret``, ``wfi``
     - idle
     - zero
     - none
     - none

Immediates are sign-extended, with the usual RISC-V bit placement. Shift
immediates keep bits 31:20 of the instruction, so ``srai`` carries 0x400 above
the shift amount. For a CSR instruction ``imm[11:0]`` holds the CSR address and
``imm[31:12]`` is zero. The CSR unit decides whether the address exists and
whether the access is allowed. For the immediate forms decode places the
zero-extended 5-bit ``zimm`` in ``rs1_val``.

Illegal instructions
~~~~~~~~~~~~~~~~~~~~

An instruction is illegal when any of these holds:

- bits 1:0 are not ``11`` (this covers the all-zero word),
- its major opcode is not one of LOAD, MISC-MEM, OP-IMM, AUIPC, STORE, OP, LUI,
  BRANCH, JALR, JAL or SYSTEM,
- ``funct3`` is not defined for the opcode (``jalr`` other than 000, branches
  010 and 011, loads 011, 110 and 111, stores 011 and above, MISC-MEM 010 and
  above, SYSTEM 100),
- ``funct7`` of OP is not 0000000, 0100000 or 0000001, or is 0100000 with a
  ``funct3`` other than 000 and 101,
- ``funct7`` of ``slli`` is not 0000000, or that of ``srli`` and ``srai`` is
  neither 0000000 nor 0100000 (a sixth shift-amount bit is illegal),
- SYSTEM with ``funct3`` 000 is not exactly ``0x00000073`` (``ecall``),
  ``0x00100073`` (``ebreak``), ``0x30200073`` (``mret``) or ``0x10500073``
  (``wfi``).

The reserved fields of ``fence`` and ``fence.i`` (``fm``, ``rs1``, ``rd`` and
the ``fence.i`` immediate) are ignored, as the base ISA requires. The decoder
clears every action flag, ``rd_we``, ``rs1_used`` and ``rs2_used`` of an
illegal instruction and sets ``ctrl.illegal``.

Decode raises ``EXC_ILLEGAL`` for an illegal instruction unless the fetch
already reported an exception or set ``itcm_fatal``, because the bits of a
word with an uncorrectable error are not an instruction and W must see the
fetch fault alone. ``tval``, which becomes ``mtval`` at the trap,
holds the instruction bits as fetched: the 32-bit word, or the 16-bit parcel
zero-extended for a compressed instruction. A fetch exception
(``fetch.pkt.exc``) and ``itcm_fatal`` pass through unchanged. Such an
instruction also leaves D with every action flag clear, so it never waits on a
register, never writes one and never sets ``rf_uncorr``.

Operands and forwarding
~~~~~~~~~~~~~~~~~~~~~~~

Read port A serves ``rs1`` and port B serves ``rs2``. For each source the value
comes from the youngest of X, M, W and the register file that holds ``rd``
equal to the source (``fwd_t.valid`` set). ``x0`` always reads zero and is
never forwarded. A register written by W in the same cycle is taken from
``fwd.w``, because the register file shows the new value only from the next
cycle.

Load data is never taken from M. When the youngest match of a used source is
in M and ``fwd.m_dtcm_load`` is high, that is, M holds a load from the DTCM
region, decode sets ``rs1_bypass`` or ``rs2_bypass`` in the D-to-X packet for
that source and places ``fwd.m.value`` in ``rs1_val`` or ``rs2_val``, where X
ignores it. X takes the value from the M-to-W register instead, as the execute
specification describes. Both sources can be marked when they name the same
register. A source served by X, by W or by the register file, ``x0`` and the
immediate of a CSR instruction are never marked.

``rf_uncorr`` is set in the D-to-X packet when a source that the instruction
uses came from the register file with an uncorrectable error. A source served
by forwarding never sets it. The flag travels with the instruction to W, which
requests a rollback instead of committing.

Branch targets
~~~~~~~~~~~~~~

X has no time for an adder in front of its target compares, so decode forms
every sum and compare that needs no register operand and places it in the
D-to-X packet:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``sequential_pc``
     - ``pc + 2`` for a compressed instruction, ``pc + 4`` otherwise
   * - ``pc_target``
     - ``pc`` plus the J-type immediate if opcode bit 3 is set, else plus the
       B-type immediate, which is ``pc + imm`` for a branch or ``jal``
   * - ``pc_target_predicted``
     - ``pc_target == pred_target``
   * - ``pc_target_sequential``
     - ``pc_target == sequential_pc``, that is ``imm`` equal to the
       instruction length
   * - ``prediction_sequential``
     - ``pred_target == sequential_pc``

The sums wrap at 2^32, as the PC does. Both adders are ``gs_prefix_adder``
instances, and the compares with ``pred_target`` follow them within the cycle.
The offset is taken from the instruction bits beside the decoder rather than
from ``imm``, because more load on the decoder's immediate select slows the
hazard stall. The fields are formed for every instruction. X reads
``pc_target`` and its compares only for a branch or ``jal``, and ignores all of
them for an instruction that traps.

Hazard stall
~~~~~~~~~~~~

``stall_o`` (``stall_d`` in the pipeline control) is high in a cycle when any
of these holds:

- ``ckpt.restore_busy`` is high, whether D holds an instruction or not,
- D holds an instruction, a source it uses is not ``x0``, and the youngest
  stage that matches it has ``fwd_t.ready`` low, unless that stage is M with
  ``fwd.m_dtcm_load`` high,
- D holds an instruction with a marked source (see above), and ``pipe.hold_m``
  or ``pipe.hold_w`` is high,
- D holds an instruction, ``fwd.dev_pending`` is high with
  ``fwd.dev_pending_rd`` not ``x0``, and the instruction reads that register
  through a used source or writes it (``rd_we``).

A marked instruction therefore leaves D only at an edge where M passes its
producer to W, and it waits in D while M or W holds even if X is empty. This
rule does not rely on the pipeline control holding X whenever W holds. Apart
from ``pipe.hold_m`` and ``pipe.hold_w`` in the rule above, ``stall_o`` depends
on none of the hold, bubble or flush decisions. A younger writer of the
register that a DTCM load in M writes does not wait, because the load's value
is final in M.

The number of bubbles before a dependent instruction follows from the cycle in
which its producer's value becomes ready, as tabled for the execute unit. For
a DTCM load followed at once by a consumer:

.. list-table::
   :header-rows: 1

   * - cycle
     - load in
     - consumer in
     - ``stall_o``
   * - *t*
     - X (``fwd.x.ready`` low)
     - D
     - high, X takes a bubble
   * - *t+1*
     - M (``fwd.m_dtcm_load`` high)
     - D, marked
     - high only while ``pipe.hold_m`` or ``pipe.hold_w`` is high
   * - first cycle after *t+1* without a hold
     - W (M-to-W register)
     - X, takes the operand there
     -

A consumer two instructions behind the load finds it in W and takes
``fwd.w.value`` without a bubble. The
front end sees ``fetch.ready`` equal to ``!pipe.hold_d``.

D-to-X register
~~~~~~~~~~~~~~~

At each rising edge, in priority order:

.. list-table::
   :header-rows: 1

   * - condition
     - ``issue.valid``
     - ``issue.pkt``
   * - ``pipe.flush``
     - 0
     - the packet formed in D, unless ``pipe.hold_x``
   * - ``pipe.hold_x``
     - kept
     - kept
   * - ``pipe.bubble_x``
     - 0
     - the packet formed in D
   * - otherwise
     - ``fetch.valid``
     - the packet formed in D

The packet is meaningful only while ``issue.valid`` is high. It loads in every
cycle in which X does not hold, so that the stall and bubble decisions, which
arrive late in the cycle, drive a single flop. Reset clears ``issue.valid`` and
the packet.

Register file
~~~~~~~~~~~~~

Each word of the array is the Hsiao (39,32) codeword of the register value.
``x0`` reads zero with no error flag whatever its stored word holds, and it is
never written. Reset is synchronous. It writes the zero codeword into all 32
words and clears the write-behind register.

The architectural write port (``rf.wen``, ``rf.waddr``, ``rf.wdata``) does not
reach the array in the cycle in which writeback drives it. The edge that ends
that cycle captures it in a voted write-behind register (``u_pending_q``), and
the next edge encodes the pending data and writes it into the array. We do
this because writeback forms ``rf.wdata`` late in the cycle, which leaves no
time for the encode and the array write behind it. The write port therefore
ends at the register's D pins. The register loads at every edge, so a write is
pending for one cycle, and back-to-back writes pass through it one after the
other.

.. list-table::
   :header-rows: 1

   * - field of ``u_pending_q``
     - bits
     - loaded with
   * - ``valid``
     - 1
     - ``rf.wen``
   * - ``addr``
     - 5
     - ``rf.waddr``
   * - ``data``
     - 32
     - ``rf.wdata``

The two read ports are combinational. The read addresses are the ``rs1`` and
``rs2`` fields of the instruction in D in every cycle, whether or not D holds a
valid instruction and whether or not it uses them. A port whose address equals
that of a valid pending write to a register other than ``x0`` is bypassed. It
returns the pending data with ``corr`` and ``uncorr`` low, and it makes no
report and no write-back, whatever the stored word holds. Any other port decodes the stored word and returns the
corrected data with ``corr`` (one bit corrected) and ``uncorr``
(uncorrectable error). A register written by the architectural port in cycle
*t* is read with its new value from cycle *t+1*, as if the array held it.
Correction costs no cycle, because the corrected value is used in the cycle of
the read.

Three write sources update a word at the rising edge, the first that applies
winning:

.. list-table::
   :header-rows: 1

   * - priority
     - source
     - data
   * - 1
     - restore port (``rf.restore_en``, ``rf.restore_addr``, ``rf.restore_data``)
     - rollback copy from the committed bank
   * - 2
     - write-behind register
     - commit or device-load return captured at the previous edge
   * - 3
     - write-back of a corrected word
     - the corrected codeword read in the same cycle

The restore port wins over the write-behind register because the pending write
was driven a cycle earlier, so a restore of the same register is the newer
write. The array then holds after every edge what it would hold if the
architectural port wrote it at once and won over the restore port. For
register ``r``:

- A device-load return writes ``r`` in cycle *t* and the restore copies ``r``
  in cycle *t+1*. The restore lands at the end of *t+1* and ``r`` keeps the
  restored value.
- A commit and a restore of ``r`` arrive in the same cycle *t*. The restore
  lands at the end of *t* and the commit at the end of *t+1*, so ``r`` holds the
  committed value.
- A read of ``r`` corrects a single-bit error in the cycle *t* in which the
  commit of ``r`` is captured. The corrected word is written back at the end of
  *t*, the report leaves as usual, and the commit replaces the word at the end
  of *t+1*.

The write-back slot goes to port A when the word it reads has odd parity, else
to port B when its word has odd parity. A bypassed port counts as even, so a
write-back is never aimed at the register that the write-behind register
writes at that edge. Every Hsiao column has odd weight, so an odd word has one
bit in error or at least three. The slot writes the decoder's corrected
codeword, which for an uncorrectable odd word is the stored word unchanged. We
key the slot on parity because it settles well before the single-error flag,
and we mask it with the bypass compare, which depends only on addresses. When
both ports read odd words of different registers, port B's word stays as it is
and is corrected again on its next read. A write-back is also dropped when the
restore port writes the same register in that cycle. Writes to ``x0`` are
ignored on every port. The checkpoint unit must keep ``ckpt.restore_busy``
high in every cycle in which it drives ``rf.restore_en``, so that decode never
reads a register while the copy is running.

An upset of a stored word in the cycle in which the write-behind register
writes that word is never seen. Every read of the word in that cycle is
bypassed, and the write replaces the word at the end of the cycle. Such an
upset gives no correction, no report and no rollback, and the reference model
and the upset injections must treat it so.

Error behaviour
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - error on a read port
     - data returned
     - array
     - report
   * - none
     - stored value
     - unchanged
     - none
   * - one bit
     - corrected value, ``corr`` high
     - corrected word written back at the edge, unless dropped as above
     - ``ERR_CORRECTED``
   * - two bits
     - raw data bits, ``uncorr`` high
     - unchanged
     - none from the register file
   * - any, on a bypassed port
     - pending data, both flags low
     - written from the write-behind register
     - none

``event_o`` has a slot per read port, slot 0 for port A and slot 1 for port B.
A report has class ``ERR_CORRECTED``, unit ``UNIT_DECODE`` and ``addr`` the
register number. Slot 2 is never used.

The report leaves from a voted register (``u_report_q``) that holds the valid
bit and the register number of each port. A correction read in cycle *t* is
reported in cycle *t+1*, and the safety manager takes it at the edge that ends
that cycle. We register the report because the read addresses arrive late in
the cycle, and the array read and the decoder leave no time for the safety
manager's intake. The read data and the error flags stay combinational.

One single-bit error in a word is one event:

- Both ports reading the same word give one report, in slot 0.
- A port reports its correction even when the write-back is dropped because
  the restore port writes the register in the same cycle.
- When both ports correct different words, both are reported and port B's
  word loses the write-back slot. That word is marked (``reported_q``, one
  voted bit per register) and its next read writes it back without a second
  report. The mark is cleared when the restore port, the write-behind register
  or a write-back writes the word.

An uncorrectable word is not reported here. The instruction that uses it
reaches W with ``rf_uncorr``, and writeback reports the rollback (writeback
specification, Rollback). ``reported_q``,
``u_report_q`` and ``u_pending_q`` flag their replica disagreement on
``STAGE_D``.

A correction is reported exactly once across a reset or a rollback:

- A read while ``rst_ni`` is low is never reported, because the reset clears
  the report register at the end of that cycle.
- A correction read in the last cycle before a reset is reported in the first
  reset cycle. ``event_o`` is not masked with ``rst_ni`` for this reason. A
  controlled reset leaves the safety manager running, so it counts and logs
  the report as usual. Under a system reset the safety manager drops it, as
  it drops every event while its own reset is low, and its counts and log are
  cleared anyway.
- The reset writes the zero codeword into every word, so the corrected word
  is not read or reported again.
- A rollback does not touch the report register or the write-behind
  register, so a report in flight leaves as usual and a pending write lands
  unless the restore port writes the same register at that edge. A restore of a marked word clears its mark, as any write
  does, and a later upset of that word is reported again.
