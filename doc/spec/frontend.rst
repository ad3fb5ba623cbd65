Front end
---------

The front end holds stages F1, F2 and F3 and owns the instruction register of
D (``gs_fetch_if``). F1 selects the fetch address and sends one 32-bit ITCM
read per cycle. F2 checks and corrects the read word and applies the fetch
PMP check. F2 writes the useful 16-bit parcels of the word into an 8-parcel
queue, and F3 takes one instruction per cycle from the head of that queue,
joins parcels across word boundaries and expands compressed instructions. The
expanded instruction is loaded into D when D is empty or ``fetch.ready`` is
high. Every register of the unit, the branch target buffer and the return
stack included, is a ``gs_tmr_reg``.

Fetch timing
~~~~~~~~~~~~

F1 sends a request only while ``ctrl.fetch_enable`` and ``scrub.init_done``
are high, the unit is out of reset, and the queue has room for the word and
every word already in flight. Cycle counts below assume that D is never held
and that the scrubber does not take the port after the first request. The
first request after a reset, a hold or a redirect always gets the port (see
the ITCM port).

.. list-table::
   :header-rows: 1

   * - event in cycle *t*
     - ITCM request
     - instruction in D
     - bubbles in X
   * - last cycle of reset
     - *t+1* for ``RESET_PC``
     - *t+4*
     - n/a
   * - last cycle of hold (``ctrl.fetch_enable`` or ``scrub.init_done`` low)
     - *t+1* for the held fetch address
     - *t+4*
     - n/a
   * - redirect accepted (``ctrl.redirect_valid``)
     - *t+1* for the target
     - *t+4*
     - 4
   * - redirect to a 32-bit instruction at an address with bit 1 set
     - *t+1* and *t+2*
     - *t+5*
     - 5
   * - correctly predicted taken transfer
     - next cycle for the target
     - next cycle after the transfer
     - 0, or at most 1 when the target is a 32-bit instruction at an
       address with bit 1 set
   * - sequential instruction
     - as the queue drains
     - next cycle
     - 0

A misprediction resolved in X therefore costs four bubbles. A redirect drops
everything in F1, F2, the queue and D in the cycle it is accepted. Bit 0 of
``ctrl.redirect_pc`` is ignored.

Stopped fetch
~~~~~~~~~~~~~

While ``ctrl.fetch_enable`` is low, F1 sends no request, and the word in F2
and the parcels in the queue still move to D as it takes them. The front end
tells the core when nothing is left that can reach D.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - high when
   * - ``ctrl.empty``
     - output
     - F2 holds no word, no ITCM read is in flight (also one that a redirect
       dropped), and the queue is empty or halted after a trap instruction

``ctrl.empty`` is formed from voted registers and adds no flops. It does not
see a request in the current cycle, so the core reads it only while
``ctrl.fetch_enable`` is low. Once it is high in such a cycle, nothing more
is loaded into D until ``ctrl.fetch_enable`` rises again.

The queue credit leaves at most eight parcels behind the last request, and F3
moves one instruction a cycle. With ``ctrl.fetch_enable`` low and D never
held since the last fetch request, ``ctrl.empty`` is therefore high at most
eight cycles after that request. A stall of D can hold the queue for any
number of cycles, so the core must not count cycles instead.

When fetch is held with F2 empty and only the first parcel of a 32-bit
instruction left in the queue, that parcel can never complete. The front end
drops it and sets the fetch address back to the instruction, as an F3
refetch does but without removing a BTB entry. This lets the queue empty, and
no half of an instruction is kept across a window write to the ITCM. On
release the instruction is fetched again from an address with bit 1 set, so
it reaches D one cycle later than the hold row of the table states.

Instruction packet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - content
   * - ``pc``
     - address of the first parcel
   * - ``instr``
     - the 32-bit instruction, or the 32-bit equivalent of a compressed one.
       A reserved compressed encoding gives ``32'h0``, which decode treats
       as illegal.
   * - ``compressed``
     - the instruction is 16 bits long
   * - ``parcel``
     - the first 16-bit parcel, which is the whole of a compressed
       instruction
   * - ``pred_taken``, ``pred_target``
     - the front end fetched the following instruction from ``pred_target``.
       With ``pred_taken`` low, ``pred_target`` holds the fall-through
       address.
   * - ``bp_meta``
     - predictor state, below
   * - ``exc``
     - instruction access fault, ``cause`` ``EXC_INSTR_ACCESS``
   * - ``itcm_fatal``
     - a parcel came from a word with an uncorrectable error

With ``exc.valid`` or ``itcm_fatal`` set, only ``pc`` and those two fields
are defined.

``pred_taken`` is only ever set on a conditional branch, ``jal`` or ``jalr``.

Branch target buffer
~~~~~~~~~~~~~~~~~~~~

The BTB has 64 direct-mapped entries of {valid, tag, offset, target, kind,
2-bit counter}. An entry is keyed by the halfword that holds the last parcel
of the transfer, so F1 finds it in the word it is fetching: the index is
address bits 7:2, the tag bits 15:8 and the offset bit 1. Only ITCM addresses
and targets are held.

F1 looks up the word it requests. A hit whose offset is below the first
fetched halfword is ignored. The prediction is taken when the entry is a
jump, call or return, or a branch whose counter is 2 or 3. A taken prediction
fetches the entry target next, or the return stack top for a return, and the
parcels after the predicted one are dropped.

Training comes from X (``ctrl.update_*``). A lookup in the cycle after the
update sees it, as if the entry had been written at that clock edge.

.. list-table::
   :header-rows: 1

   * - update
     - entry hit
     - entry missed
   * - taken
     - counter up (saturating at 3), target and kind replaced
     - allocated with counter 2
   * - not taken, kind branch
     - counter down (saturating at 0)
     - no change
   * - not taken, other kind
     - entry invalidated
     - no change

Updates for a transfer outside the ITCM, or taken to a target outside it,
are ignored.

The front end captures each update in a voted register (``u_btb_write_q``)
and writes the entry one cycle later, because the request reaches the unit
too late in its cycle for the 64 entries. While the write is pending, F1 takes
the entry as the write will leave it, so no prediction changes. The cases
around the pending write behave as follows:

- The entry of a pending update is computed from the array in the cycle of
  the write, which already holds the update before it, so two updates of one
  entry in consecutive cycles both take effect, in order.
- A lookup in the cycle of an update does not see that update, and every
  later lookup does.
- Redirects and flushes do not gate training, so a redirect in the cycle of
  the capture or of the write changes nothing.
- A reset clears the pending update with the entries.
- A single replica upset of the pending update is masked like any other.

``gs_frontend_checker`` asserts that every lookup equals the entry that the
array holds after the pending write (``btb_lookup_sees_pending_write``), and
that a removal leaves its entry unable to hit the removed halfword unless an
update of the same entry wins (``btb_removal_takes_effect``). Its cover
properties reach a lookup of a word whose update or removal is pending
(``cover_btb_lookup_pending_update``, ``cover_btb_lookup_pending_removal``),
an update that follows a pending one to the same entry
(``cover_btb_update_behind_pending``) and a removal written in the same cycle
as an update of another entry (``cover_btb_removal_beside_update``).

F3 checks every prediction against the instruction it ends on. When the
predicted parcel is not the last parcel of a transfer of the entry's class
(branch against jump), F3 drops the BTB entry, undoes the return stack
change of that prediction and refetches from the instruction's own address.
This costs three bubbles, or four when the refetched instruction is a 32-bit
instruction at an address with bit 1 set. It is only seen after code in the
ITCM changes, or when a jump lands inside a 32-bit instruction. The entry is
removed through the BTB write register, one cycle later like an update, and
an update wins when both reach one entry in the same cycle. A removal and an
update of different entries in the same cycle both take effect.

Return stack
~~~~~~~~~~~~

The return stack is a circular 4-entry stack of ITCM halfword addresses. An
instruction is a call when it is ``jal`` or ``jalr`` with ``rd`` equal to
``x1`` or ``x5``, and a return when it is ``jalr`` with ``rs1`` equal to
``x1`` or ``x5`` and is not a call. A fifth nested call overwrites the oldest
entry.

- F1 pushes the address after the call when it predicts a call, and pops
  when it predicts a return.
- F3 pushes or pops for a call or return that the BTB did not predict, when
  the instruction moves to D, starting from the pointer recorded for it.
- An X redirect restores the pointer from ``ctrl.redirect_bp_meta``. Entries
  are not restored, so a wrong path that pops and then pushes can leave a
  wrong return address, which a later X redirect corrects.
- A W redirect leaves the stack unchanged.

.. list-table::
   :header-rows: 1

   * - ``bp_meta`` bits
     - content
   * - 1:0
     - return stack pointer after this instruction's own push or pop
   * - 2
     - the instruction was predicted taken by the BTB
   * - 3
     - the predicted target came from the return stack
   * - 7:4
     - zero

ITCM port
~~~~~~~~~

The ITCM port is shared by fetch, the scrubber and the write-back buffer, in
this order of priority:

1. fetch, in the first cycle after a redirect and in a restart cycle,
2. the scrubber, whenever ``scrub.req`` is high,
3. fetch,
4. the write-back buffer.

A restart cycle is the first cycle in which the unit is out of reset with
``ctrl.fetch_enable`` and ``scrub.init_done`` high, after a cycle in which it
was in reset or one of the two was low. This covers the end of a system or
controlled reset, the release of the core by ``boot_run_i`` or the RUN
command, and the end of initialization. The first fetch after a reset or a
hold is therefore sent in the restart cycle whatever the scrub phase, and the
restart latency is one constant.

``scrub.gnt`` is combinational from ``scrub.req`` and is low only in the
first cycle after a redirect and in a restart cycle. A refused request is
granted in the next cycle that is neither. Read data appears on
``scrub.rdata`` in the cycle after the grant. The arbiter keeps granting the
scrubber while the front end is held in reset or by a low enable.

After a reset, and when the core is first released, the pipeline is empty,
so a restart cycle is a single refused cycle. When fetch resumes after
``ctrl.fetch_enable`` fell in mid-program, the restart cycle can join the
refusals of redirects just before and after it into one run, one cycle
longer than the two together. The scrubber needs every run of refusals to
stay within 15 cycles.

ITCM errors
~~~~~~~~~~~

F2 decodes every word that was read for fetch, also one whose instruction a
redirect has dropped since.

A single-bit error is corrected in line and costs no cycle. The corrected
codeword is taken into a one-entry write-back buffer, which writes it in a
cycle where neither fetch nor the scrubber uses the port. The entry is
dropped if the scrubber writes that word first, and it is lost when the front
end is reset. While the buffer holds a word, another word with a single-bit
error is corrected but not written back.

A double-bit error sets ``itcm_fatal`` on every instruction with a parcel from
that word. After an instruction with ``itcm_fatal`` or ``exc`` has moved to D,
the front end stops fetching until the next redirect.

Each read of a word with an error gives one ``event_o`` in the second cycle
after the read request, with ``unit`` ``UNIT_FRONTEND`` and ``addr`` the byte address of the
word. The class is ``ERR_CORRECTED`` for a single-bit error and ``ERR_FATAL``
for a double-bit error. The report sits in slot 0 of the ``UNIT_FRONTEND``
row of ``gs_core.event_o``, and the other two slots stay zero.

One event is one read of a faulty word, with one exception. A single-bit
error in the word held by the write-back buffer is not reported again, so an
upset that is captured for write-back gives one corrected event. A word that
finds the buffer holding another word is corrected but not written back, and
each later read of it reports it again until it is captured. A double-bit
error is reported on every read of the word, like the ``itcm_fatal`` flag it
raises.

Access faults
~~~~~~~~~~~~~

Only the ITCM is fetchable. A fetch address outside it, or a word that the
PMP denies for execution at ``pmp.fetch_priv``, gives an instruction with
``exc.valid`` set. The PMP check is made once per fetched word, which covers
both halves of an instruction that crosses a word boundary. ``exc.tval`` is
``pc`` when the first parcel faulted and ``pc + 2`` when only the second one
did.

Replica disagreement
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``tmr_err_o`` bit
     - registers
   * - ``STAGE_F1``
     - fetch address, redirect and hold flags, BTB and its write register,
       return stack
   * - ``STAGE_F2``
     - word in F2
   * - ``STAGE_F3``
     - parcel queue, F3 address, halt flag, write-back buffer, error event
   * - ``STAGE_D``
     - instruction in D

Unit test results
~~~~~~~~~~~~~~~~~

``make test-frontend`` runs the unit testbench, which builds programs from
named seeds and checks every instruction that reaches X against a
program-order reference. Each scenario commits 3,000 instructions. The
binary takes ``+seed=NAME`` to run every scenario on other seeds.

.. list-table::
   :header-rows: 1

   * - scenario
     - checked
   * - ``rvc-mix``, ``wide-stream``
     - stream, four bubbles after every X redirect, no bubble otherwise, then
       the same run with single-bit ITCM errors gives an identical trace and
       one event per upset
   * - ``predictor``, ``call-chain``, ``ras-repair``
     - every prediction equals a program-order BTB and return stack model,
       including a call chain six deep and a branch that mispredicts on every
       visit with a call or a return on its wrong path
   * - ``redirect-sweep``, ``backpressure``
     - stream with W redirects 1 to 12 cycles apart, ``fetch.ready`` low
       30% and 60% of cycles, and ``ctrl.fetch_enable`` low 10% of cycles in
       the second
   * - ``reset-mid``
     - reset in mid-stream, first instruction in D four cycles later
   * - ``double-bit``, ``pmp-deny``, ``outside-itcm``
     - ``itcm_fatal`` with its event, access faults with their ``tval``
   * - ``scrub-slots``
     - scrubber grants, read data and stream under scrub traffic
   * - ``restart-scrub``
     - the first fetch after the end of reset, of a low
       ``ctrl.fetch_enable``, of a low ``scrub.init_done``, of a controlled
       reset and of a hold with a redirect two cycles before the release,
       each with the scrub window in all 16 phases. The reset PC is read in
       the release cycle and reaches D three cycles later, a scrub request
       of that cycle is granted in the next one, every walk slot is granted
       within its window, and the grant follows the stated priority in
       every cycle
   * - ``btb-upsets``
     - a single replica flip in a random BTB entry, or in one flip of four in
       the BTB write register, raises only the F1 bit of ``tmr_err_o``,
       clears one cycle later and leaves the trace identical. At least one
       flip must hit the write register while an update is pending.
   * - ``stale-entry``
     - a trained branch overwritten by a non-branch, and a trained compressed
       branch overwritten by a 32-bit instruction, each refetched by F3 at
       the stated cost
   * - ``fetch-holds``
     - ``ctrl.fetch_enable`` held about once in 40 cycles, for 10 to 20
       cycles or, in one hold of four, for 1 to 3. Once ``ctrl.empty`` is
       high with fetch held, it stays high and nothing reaches D. It is high
       eight cycles after the last fetch read when fetch and D were held
       since, and the stream stays intact. A hold that ends with the front
       end and D empty and no redirect puts the held instruction in D four
       cycles after its last cycle, or five for a 32-bit instruction at an
       address with bit 1 set. At least one hold must reach the bound, one
       must drop the first parcel of a 32-bit instruction, and one such
       instruction must have its release timed
   * - ``removal-pair``
     - a trained jump one instruction after a loop head, replaced by a no-op
       and restored in turn, so that F3 drops its entry in the cycle X trains
       the loop branch. After each such write the removed entry is invalid
       and the trained entry equals the program-order model, the no-op costs
       three bubbles once, and every prediction equals the model.

Formal proof of the ITCM port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-formal-tcm`` proves the ITCM port of the front end with
SymbiYosys. The harness (``dv/formal/tcm``) connects the whole
``gs_frontend`` at full size to a real ``gs_scrub_lane``. Redirects,
training, ``ctrl.fetch_enable``, ``fetch.ready``, the PMP settings, the ITCM
read data and the core reset are free, within these assumptions:

- no redirect before the end of initialization,
- while a window request is raised or waits in the lane, the core is held
  (``ctrl.fetch_enable`` low) and no redirect comes,
- every run of refusal cycles (the first cycle after a redirect and restart
  cycles) is at most 15 cycles long,
- a window request is held with its fields until ``gnt``.

The harness scrub timer ends initialization after 16 cycles instead of
16,384 and then keeps the window phases of ``gs_scrubber``. These properties
are proved by k-induction at depth 20:

- at most one of fetch, scrubber and write-back buffer uses the port in a
  cycle, and the port is used only by one of them,
- ``scrub.gnt`` equals ``scrub.req`` except in a refusal cycle, also while
  the front end is in reset,
- at most one walk slot is granted in each 16-cycle scrub window, and the
  walk slot of every window is granted within it,
- a window write granted on the scrub port is written to the array with its
  address and codeword.

The concurrent forms are ``one_port_user``, ``port_use_granted``,
``scrub_grant_on_request`` and ``scrub_slot_performed`` in
``gs_frontend_checker``, and the slot rules in ``gs_scrubber_checker``. The
task ``long_refusals`` allows runs of 16 refusal cycles and must fail, and
does, by bounded model checking at depth 40, with a walk slot that misses its
window.
