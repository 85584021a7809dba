gx_nfa NFA step engine
======================

``gx_nfa`` takes the tag events of ``gx_prd``, steps the NFA once per
``START`` and sends accept events to ``gx_res``. Together with ``gx_stk``,
which holds the active sets, it forms the only loop of the block. The unit is
split into nine modules, each in a file of its own name:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gx_nfa``
     - Tag event queue, front and launch, predicate banks and the step
       context of the lanes, idle flag, and the instances of the modules
       below
   * - ``gx_nfa_stream``
     - Tags of the stack operations, stream queue and verdict queue
   * - ``gx_nfa_issue``
     - Issue stage with the bucket hash, parent cache and the stack reads
   * - ``gx_nfa_tbus``
     - Table bus towards the lanes' banks
   * - ``gx_nfa_lane``
     - Header and transition banks, probe pipeline, chain continuations and
       work counts of one lane
   * - ``gx_nfa_iq``
     - Issue queue of one lane, with its bypass, and the lane's verdict FIFOs
       of spread states
   * - ``gx_nfa_offer``
     - Output FIFOs and offer registers of one lane
   * - ``gx_nfa_col``
     - Command queue, collector, operation register, bound on the stack's
       used count, outcome queue and the document-end rule
   * - ``gx_nfa_out``
     - Accept queue, repeat filter and output register

``gx_nfa_lane`` holds one ``gx_nfa_iq`` and one ``gx_nfa_offer``. The dedup
verdict function that the issue queue and the probe pipeline share is in
``rtl/include/gx_nfa_cancel.vh``, as the bucket hash is in
``rtl/include/gx_nfa_hash.vh``.

The large build has eight lanes and the small build one. State ``s`` belongs
to NFA bank ``s mod GX_NBANKS`` and to lane ``s mod GX_LANES``, so each lane of
the large build owns one header bank and one transition bank, and the lane of
the small build owns both of its two banks.

Step flow
---------

A step passes five parts of the unit in order.

#. The front collects the ``PRED`` items of a start tag in the predicate bank
   of the next step (32 IDs and the element symbol) and launches the step at
   its ``START``. It pushes a step command to the back and takes the parent
   set from one of four sources: the start state itself at depth zero, the
   parent cache, the stream queue for a first child, or a read of
   ``gx_stk``.
#. The issue stage takes one parent word of ``GX_SPW`` states a cycle and
   writes every state of the word into the issue queue of its lane in the same
   cycle, with the bucket of (state, element symbol). The bucket is hashed as
   the word enters the issue stage's register, so the issue stage itself adds
   no logic to it. A spread state goes to every lane. A word is taken when
   every lane has room for its share of it.
#. Each lane reads the state's header and the bucket in the same cycle from
   its two banks, decodes the header into the direct targets, compares the
   bucket's entries, and queues a wildcard probe and chain continuations for
   later cycles.
#. The collector takes the targets of the oldest open step from the lanes'
   offer registers, up to ``GX_SPW`` a cycle, and sends them to ``gx_stk`` as
   append operations. The first carries ``begin`` and the last ``commit``.
   Targets below ``ACCEPT_COUNT`` also go to the accept queue.
#. The outcome queue resolves each closed step in order, at its close when
   the step cannot pass ACTIVE and otherwise when ``gx_stk`` answers its
   commit, returns the step's credit and raises a failure.

Steps issue, close and resolve in order. Two steps can be open at once, one
per predicate bank and step tag, so a step's lane work overlaps the
collection of the step before it. A step launches when the issue stage has
finished the previous one and at most one other step is open.

First children
~~~~~~~~~~~~~~

A first child (a start tag whose parent is the newest segment) launches as
soon as its tag event is at the head of the event queue and its parent has
launched, and takes its parent's targets from the stream queue as they leave
for ``gx_stk``. The stream queue (16 words) captures every accepted operation
of the newest segment from its ``begin`` to its ``commit``, each word with
its mask, dedup marks and the tag of its verdict. The ``commit`` word ends
the child's parent set. A ``begin`` empties the queue unless the issue stage
still streams the segment that the queue holds, so the queue holds at most
the end of one segment and the start of the next.

Unmarked targets issue at once. A marked target issues at once too, and the
dedup verdict of its operation (``gx_stk_dv_valid``, three cycles after the
operation was accepted) cancels a duplicate wherever it is: in the stream
queue, in the issue stage, in a lane's issue queue or in the lane's first
read stage. A cancelled state passes the lane's pipeline without offering a
target. A streamed word reaches the issue stage no earlier than the cycle
after the operation was accepted, so every state has its verdict before it
reaches the lane's compare stage.

A first child streams when the capture of its parent is whole, or when the
parent's ``begin`` has not yet left, and no earlier child of the same parent
took the stream (an empty first child takes it too). Otherwise it reads the
parent as before: while the parent's commit is on its way, the front sends a
live read request ahead of the launch, and the child launches when the commit
has left. When the stream queue fills while a child streams, the capture
stops. The child issues the words it has, waits until the parent's commit
has been answered, and then reads the committed segment from ``gx_stk``,
dropping as many states from its start as the streamed words kept after
dedup.

The front decides whether a child may stream from the capture's registered
state, so a child can launch in the very cycle in which the capture loses its
first word of the parent. The issue stage notes that loss at the launch, from
the same operation that the capture refuses, and the child falls back like
any other child whose capture broke. This matters most when the lost word is
the parent's commit, because no later word of the parent comes to show the
loss, and the child would otherwise wait for the commit word in the issue
stage forever. The note costs a two-bit compare and a gate in front of the
issue stage's ``gx_nfa_is_broken_q``, from signals that already fed that
register.

A document's root step waits until the back has sent the previous document's
end, so that it does not carry that document's last pops.

Parent cache
~~~~~~~~~~~~

The issue stage keeps the words of the last parent segment read from
``gx_stk`` (up to 16 words). A sibling whose parent is that segment (same
depth, and no pop of that depth or document end since) is issued from the
cache, with the first word loaded at launch.

Lane pipeline
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - Q
     - issue queue (8 states)
     - Take every state of the word that belongs to the lane, with its
       bucket and, for a streamed word, its verdict tag. A state that finds
       the queue empty goes straight to P
   * - P
     - RAM addresses
     - Issue one read a cycle: a chain continuation first, else the head of
       the probe queue, else the next state (its header and its bucket
       together). The queued probes belong to older states, so a streaming
       child's states never hold back its parent's probes
   * - R1
     - ``gx_nfa_r1_*``
     - Wait for the reads, and hash (state, wildcard)
   * - R2
     - ``gx_nfa_r2_*``
     - Decode the header into the self target (marked), the descendant and
       both wildcard children, and discard the bucket when the header has no
       named children or the symbol is unknown. Compare the four entries in
       parallel (valid, state, symbol, and the predicate key against NONE and
       all 32 satisfied IDs), flag the targets below ``ACCEPT_COUNT``, push
       the group of twelve target slots to the output FIFO of its step, queue
       the wildcard probe, and spawn a continuation on the overflow bit
   * - O
     - ``u_offer.g_offer[*].gx_nfa_rf_*_q``
     - Hold the next two targets of each step tag for the collector, and
       refill them from the head of the step's output FIFO

A chain continuation reads the next bucket of the same bank, modulo
``GX_TBKT``, in the cycle after its bucket showed the overflow bit, and the
other reads of the lane keep flowing between its reads. When the 64th bucket
of a walk still has its overflow bit set, the lane flags a table fault for
the step. Each lane keeps one output FIFO of eight groups per step tag, and
stage P issues for a step only while that FIFO and the groups in flight for
it fit. A work counter per step tag tells the collector when the lane holds
no more work of the step. A target can leave the collector four cycles after
its parent state entered stage P.

Spread states
~~~~~~~~~~~~~

A state at or above ``SPREAD_FIRST`` is a spread state. The issue stage
compares each state of the next word with the register and sends a spread
state to every lane. Its home lane does the header work as usual and probes
its own bank. At stage R2 it also publishes a verdict of two bits in a
register that every other lane sees. Bit 0 is header bit 0 with a known
element symbol, and bit 1 is header bit 1 with at least one satisfied
predicate. A cancelled state publishes a verdict that allows nothing.

Every other lane moves the state from the head of its issue queue into its
probe queue as a token, without a read, once any dedup verdict on the state
has come. Each lane keeps a verdict FIFO of 16 entries for every other lane.
Every lane takes the spread states in the same order, so the FIFO from lane
``H`` delivers the verdicts of ``H`` in the order in which the lane meets the
states of ``H``, and an empty FIFO passes the register straight on. A
state that a parent set holds twice, live and as a cancelled duplicate,
publishes two verdicts, and each occurrence takes its own. The
oldest token, at the head of the probe queue or right behind a head that is
no token, takes its verdict and turns into the probes that it allows: the
probe on (state, element symbol) for bit 0 and the probe on (state,
wildcard) for bit 1, each with its chain in the lane's own bank. A token
that is allowed no probe, or whose state was cancelled, leaves without a
read, so no chain walk starts from it. Such a lane's first probe of a spread
state issues four cycles after the home lane entered stage P with it at the
earliest. The probe of a token yields stage P to the next state of the issue
queue when both belong to the same step, so a spread state costs each other
lane one cycle for each probe that its header allows.

A lane never waits for a verdict with its own states behind it, and the home
lane needs no verdict, so every verdict comes. A FIFO holds at most as many
verdicts as the issue queue and the probe queue hold states (8 each), so it
cannot overflow. A document abort or a failed step flushes no lane, and the
tokens and verdicts of a failed document drain like the rest of its work. A
reset empties the FIFOs with the queues.

In the small build the one lane owns both banks, so it queues the named and
wildcard probes of the other bank after the header, as two more probes of
the probe queue, under the same header bits. The bound checker counts only
the home lane's probes, and checks that every token turns into exactly the
probes that its home lane's header allows.

Probe queue order
~~~~~~~~~~~~~~~~~

The probe queue is one FIFO for both steps in flight, and its head issues
only with a credit of its own step. Because the collector returns the newer
step's credits only after the older step closes, no entry of the older step
may wait behind an entry of the newer one. Entries reach the queue in
issue-queue order, which is step order, by two writes. A token is written in
the cycle it leaves the issue queue, and a header's probes are written at R2,
two cycles after the header left it. A token taken in the same cycle as a
header's probes is written behind them. A token of one step therefore waits
while R1 holds a header of the other step, and leaves at the earliest in
the next cycle, behind that header's probes. A token may pass a header of its own step,
because both wait for the same step's credits. The hold also covers a
cancelled header and one that queues no probe, which cost the token one
cycle.

The chain slots cannot all be held by the newer step either. A read of a
step (a state, a queued probe) issues only when no continuation of that step
waits in a slot, and every read in R1 or R2 counts against the four slots. A
step therefore has at most three reads in R1, R2 or a slot at once, and the
fourth slot is left for the other step.

Collector
~~~~~~~~~

Each lane holds two offer registers per step tag, and the collector sees
those of the step it is collecting. Of the 16 offers (2 in the small build)
the collector takes up to ``GX_SPW`` in order and tells each lane which of its
two left. The lane keeps the offers that were not taken and fills the free
places from the head of the step's output FIFO in the same cycle. The refills
are chosen from the FIFO's registers before the take is known, in three
versions: a pair for two free places, and one target beside either held
offer. The take only selects among these versions, and the FIFO's read
pointer and taken slots follow the same selection. A pair is the head's first
target and a second one that avoids its dedup bank when both are marked, or
the first target of the next group when the head holds one. A single refill
likewise avoids the dedup bank of the offer it joins where the head allows.
Because of the offer registers, a group reaches the collector two cycles
after it is pushed into the FIFO.

A marked offer is kept only when no earlier candidate of the same
cycle is marked in the same dedup bank (state mod ``GX_DBANKS``), so an
operation never carries two marked states of one bank. Each offer is
compared with every earlier one rather than through a chain across the
lanes. The taken offers are packed into the operation slots in order. The
step closes in the cycle that takes its last offers, once its issue has
finished and every lane holds no work, group or offer of it besides those.
The operation register has a skid register behind it, and the collector only
looks at whether the skid register is full, so ``gx_stk_op_ready`` reaches no
choice of targets. The front does not launch a step while the skid register
holds an operation.

The collector only runs while the accept queue, counted one cycle ahead, has
room for two cycles of pushes.

Resolve at the close
~~~~~~~~~~~~~~~~~~~~

The collector keeps a bound on the stack's used count: one for the start
state plus the targets that each open segment took before dedup, with the
close cycle counted as a full operation of ``GX_SPW`` targets, kept per
depth in flops (``GX_DEPTH + 1`` counts) and followed through every
``begin``, ``commit``, pop and reset that it sends. A step whose taken
targets, added to the bound, cannot pass ACTIVE resolves in the cycle after
its close, so a document end does not wait for the stack's commit response
after its last step. Its commit response is dropped when it arrives. Every
other step still resolves on its commit response, so ACTIVE overflow is
reported exactly as before, at the ``>`` offset of the start tag whose set
did not fit. The bound saturates instead of wrapping, and a saturated bound
resolves no step early until the document's reset. The parameter
``EARLY_RESOLVE`` (1 by default) turns the rule off for the proof, which
models a stack that may overflow at any commit.

Accept events and document ends
-------------------------------

An accepting state is sent at most once per document. The output stage keeps
one seen bit per accepting state (4,096 in the large build, 512 in the
small) and drops a target whose bit is set or that an earlier slot of the
same cycle carries. It clears the bits when the document's ``DOC_END`` is
queued.

A document end sends its reset operation to ``gx_stk`` when it reaches the
back, and then waits in a register of its own until the steps of its document
have resolved. Only then is ``DOC_END`` queued for ``gx_res``. Meanwhile the
collector goes on with the next document, but leaves its accepting targets in
the lanes, so no accept event of the next document is queued ahead of the
``DOC_END``. An upstream ``EXC`` waits until every earlier step has resolved,
because one of them may still fail at a lower offset.

Failures are tied to documents by order, not by a document number. While a
document end waits, every step that resolves belongs to that document, and
otherwise to the document the back is working on. A failing step (table fault
first, else ACTIVE overflow) raises the document's exception once. The output
stage counts the ``DOC_END`` events in its queue, so a failure belongs to the
document after the ``DOC_END`` events that were queued when it was raised. It
sends the exception as soon as those have gone out, ahead of the document's
queued accept events, and then drops the document's accept events up to its
``DOC_END``. The front counts the document ends it has sent to the back that
the back has not yet queued for the output. A failure raised while that count
is zero belongs to the front's own document, and the front drops the rest of
its tag events up to ``DOC_END``, returning the credit of each dropped
``START`` at once. The ``PRED`` items of a start tag can reach the front's
predicate bank before the failure does, while the tag's ``START`` waits to
launch. The front therefore empties its bank when it drops a ``START`` and
again when it takes a ``DOC_END``, so the next document's root step sees
only its own predicates. A second document's failure waits until the first
one's exception has gone out.

``gx_res`` takes one accept event a cycle.

Hazards
-------

* Steps of both tags share the lanes. The output FIFO per step tag keeps a
  chain walk of one step from blocking the other one's groups.
* A predicate bank is reused only after the collector has closed the step
  that used it, so a lane never compares against a later step's predicates.
* A start tag dropped after a failure may already hold predicates in the
  front's bank. The drop and every document end empty the bank, because no
  step of the failed document will close it.
* Two copies of one marked state never reach the dedup table in one
  operation. The collector defers the second to a later cycle, where the
  in-flight compare of ``gx_stk`` catches it.
* Table accesses come only while the block is drained, so the RAM ports are
  muxed between the table bus and the lanes without arbitration. The lane's
  own read steers the address mux, so that a reset in the cycle of a table
  write changes only the write enable.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Banks
     - Words x bits (large)
     - Words x bits (small)
     - Wrapper
   * - Header bank
     - one per NFA bank
     - 2,048 x 51
     - 1,024 x 42
     - ``gx_ram_1rw``
   * - Transition bank
     - one per NFA bank
     - 2,048 x 293
     - 1,024 x 233
     - ``gx_ram_1rw``

The issue queues (8 states per lane), probe queues (8 items per lane), chain
slots (4 per lane), output FIFOs (two step tags of eight groups per lane),
offer registers (two step tags of two targets per lane),
predicate banks (two), event queue (two), parent cache (16 words), stream
queue (16 words in the large build, 32 in the small), verdict queue (four),
the used-count bound (``GX_DEPTH + 1`` counts of ``GX_ACT_W + 3`` bits), command
queue (eight), outcome queue (eight), commit note queue (eight) and accept
queue (64 in the large build, 32 in the small) are flops. Every register of
the unit has a reset value, so no unknown value reaches an output or a
memory address.

Table bus
---------

The unit answers selects 6 and 8. The header of state ``s`` (select 6,
address ``s``) sits in bank ``s mod GX_NBANKS`` at row ``s / GX_NBANKS``, and
transition bucket ``h`` of bank ``b`` (select 8, address ``b * GX_TBKT + h``)
at row ``h`` of that bank. A request is registered with its lane, bank and
row, which have no reset, and starts one RAM access in the next cycle, and ``ack`` is raised for
one cycle four cycles after the request was first seen, with the entry
zero-extended in ``rdata``. The request line is not sampled again before the
cycle after ``ack``. Other selects get no ack and zero data, and ``gx_csr``
answers selects 7 and 9 with SLVERR.

Interface to gx_stk
-------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``gx_nfa_op_valid``, ``gx_stk_op_ready``
     - out, in
     - 1, 1
     - Operation handshake
   * - ``gx_nfa_op_begin``
     - out
     - 1
     - Open a segment above the top and start a new dedup generation, before
       this operation's appends
   * - ``gx_nfa_op_mask``, ``gx_nfa_op_marks``, ``gx_nfa_op_states``
     - out
     - ``GX_SPW``, ``GX_SPW``, ``GX_SPW * GX_STATE_W``
     - Targets to append. A marked target goes through dedup, and at most
       one marked target per dedup bank (state mod ``GX_DBANKS``) may come in
       one operation
   * - ``gx_nfa_op_commit``
     - out
     - 1
     - After the appends, close the segment and make it the top
   * - ``gx_nfa_op_pop``, ``gx_nfa_op_reset``
     - out
     - 1, 1
     - Pop the top segment, or return to depth zero. Neither comes with
       appends
   * - ``gx_stk_cm_valid``, ``gx_stk_cm_ovf``, ``gx_stk_cm_count``
     - in
     - 1, 1, ``GX_ACT_W + 1``
     - Commit response: the set passed the active-state capacity, and the
       number of states appended
   * - ``gx_stk_dv_valid``, ``gx_stk_dv_dup``
     - in
     - 1, ``GX_SPW``
     - Dedup verdict, one per accepted operation with appends, in order,
       three cycles after the operation was accepted. Bit ``k`` is set when
       slot ``k`` was marked and is a duplicate
   * - ``gx_nfa_rd_req``, ``gx_nfa_rd_depth``
     - out
     - 1, ``GX_DEPTH_W``
     - Stream the parent segment at this depth (one at least)
   * - ``gx_nfa_rd_live``, ``gx_nfa_rd_seq``
     - out
     - 1, 2
     - The parent is the newest segment, opened by the non-empty step whose
       ``begin`` brings the begin count (modulo 4) to ``rd_seq``
   * - ``gx_stk_pw_valid``, ``gx_nfa_pw_ready``
     - in, out
     - 1, 1
     - Parent word handshake
   * - ``gx_stk_pw_mask``, ``gx_stk_pw_states``, ``gx_stk_pw_last``
     - in
     - ``GX_SPW``, ``GX_SPW * GX_STATE_W``, 1
     - Valid slots, states, and the segment's last word (possibly empty)

A read request is a one-cycle pulse and comes only while no earlier read is
in progress. A child that fell back from its stream reads the committed
parent segment without ``rd_live`` once the parent's commit response has
arrived. A live request for a first child comes while its parent's last
operations, up to and including the commit, may still be on their way, and
``gx_nfa_pw_ready`` may stay low until the child launches. ``gx_stk`` serves
such a read from its forwarding buffer and holds the words at its output.

Budgets
-------

The step bound is the parent count plus 16 cycles. The window opens at the
step's first parent state entering a lane's stage P, or for a first child at
its parent's close if that comes later, and closes when the step resolves.
A step with one parent state and a few targets resolves about 8 cycles after
its first issue. A nesting level costs about seven cycles when the child's
own load is small: a target leaves the collector, is accepted by ``gx_stk``
in the next cycle, reaches the issue stage one cycle later through the stream
queue, and the child's first targets leave the collector four cycles after
they enter stage P.

The lanes take one state a cycle each, the collector takes ``GX_SPW``
targets a cycle and at most two from one lane, and dedup takes one marked
target per bank a cycle. Because lane and dedup bank both follow the low
state bits, a lane's own self-loop targets go through dedup one a cycle.
These cases exceed the bound:

* Every further bucket of a chain adds one read to its lane.
* A start tag with many satisfied predicated targets on one key (a chain of
  several buckets) or more than two targets per parent state in one lane.
  Spread states remove the chain once the image places their keys over the
  banks.
* A step whose first state issues while an unrelated step with a large fan-out
  is still being collected waits for that step in the collector.
* A streaming child passes every streamed duplicate through its lanes before
  the verdict cancels it there, so a parent set with many duplicates costs
  the child more lane cycles than its parent count.
* The collector waits while the accept queue lacks room, so a step is late
  when ``gx_res`` falls behind the accept events of a document.
* A first child that falls back to the stack reads its parent's whole
  segment again and drops the states it streamed, so it spends one read
  cycle on every word of the segment besides its own states. The fallback
  needs a full stream queue, which in the small build holds 32 words of two
  states, so such a child exceeds the bound there. In ``nfa_unit_small`` a
  child of 66 parent states that fell back takes 99 cycles against 82 (known
  issue).

Figures on the payment corpus
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test TEST_ONLY=top_payment`` runs the corpus in both builds with no
output backpressure and the input always valid, once indented (41 bytes a
start tag) and once compact, with no whitespace between tags (26 bytes a
start tag). The figures below are from that target with ``GX_CREDITS`` at 3,
streaming first children and the shorter end path.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, indented
     - Large, compact
     - Small, indented
     - Small, compact
     - Target
   * - Throughput, bytes a cycle
     - 2.718
     - 1.726
     - 0.997
     - 0.848
     - 2.5 large, 0.9 small
   * - Cycles a start tag
     - 15.1
     - 15.3
     - 41.3
     - 30.7
     -
   * - Result header after the last beat, cycles
     - 24 to 82
     - 24 to 84
     - 24 to 28
     - 24 to 29
     - 48
   * - Documents with the header over 48 cycles
     - 3 of 96
     - 13 of 96
     - none of 96
     - none of 96
     - none
   * - Steps past parent count plus 16
     - 36 of 12,918, worst by 27 cycles
     - 19 of 19,299, worst by 4 cycles
     - none of 13,221, worst slack 7 cycles
     - 17 of 20,979, worst by 1 cycle
     - none

The large build's engine takes a start tag about every 15 cycles in both
forms, so the throughput follows the bytes a start tag. A compact step of
66.7 parent states takes 16.0 cycles, about 4 from its launch to the first
header read, 8 issuing and 7 from the last issue to its close, and
consecutive steps barely overlap (the step cycles add up to 1.04 times the
run). The compact form would need 10.6 cycles a start tag.

The late steps of the large build are siblings that issue behind an
unrelated step of 68 to 81 parent states whose targets still fill the
collector, and the streaming children of such siblings. A step that holds
its launch until the other open step's states have passed the lanes did not
shorten them and cost throughput, so it was not kept.

Timing
~~~~~~

The unit is synthesized alone for the large build at 480 MHz (2,083 ps) with
the project's synthesis script, the ``synth`` target's command with
``gx_nfa`` as the top (``$(SYNTH_CMD) large gx_nfa build/synth_nfa``). The
script writes the worst paths of synthesis's own timing (ideal clock, wires
by fan-out, before any repair) to ``gx_nfa_large.paths.rpt`` and its layout
estimate to ``gx_nfa_large.estimate.rpt``, whose worst path
``syn/report_synth.py`` reports.

``make synth`` gives these figures for the unit alone.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Worst slack, layout estimate (``report_synth.py``)
     - +12.1 ps
   * - Whole design, synthesis's own note
     - met with 12 ps to spare
   * - Worst slack, synthesis's own figure (ideal clock, wires by fan-out,
       before repair)
     - -1,043 ps
   * - Cells, registers
     - 308,570, 55,719

Both estimates name the path from the issue stage's parent word through the
hash of the next word into its bucket register (``gx_nfa_is_bkts_q``), and
the next one runs from a lane's offer FIFO read pointer (``gx_nfa_of_rd_q``)
through the refill choice to the FIFO's count (``gx_nfa_of_count_q``,
+14.7 ps). These two are the next to split, the hash by taking it from the
word one stage earlier and the FIFO path by choosing the refills one cycle
ahead from the FIFO's registers. In the layout of the reduced-size variant
(``make pnr PNR_BUILD=large_pnr PNR_UNITS=gx_nfa``) the unit meets setup at
the slow corner by 87.3 ps.

Work credits
~~~~~~~~~~~~

The credits bound the start tags between ``gx_lex`` and a resolved step, and
so the backlog at a document's last byte. A start tag holds one credit from
the lexer's scan until its step resolves or the front drops it, and the unit
returns each credit with one ``gx_nfa_credit_ret`` pulse. The lexer holds a
group only while its start tags outnumber the free credits, so ``C`` credits
admit ``C`` start tags. The count was chosen with
``make test TEST_ONLY='top_payment_large|top_latency_cases_large'`` on the
whole block with the short end path, each row in a copy with ``GX_CREDITS``
changed:

.. list-table::
   :header-rows: 1

   * - ``GX_CREDITS``
     - Bytes a cycle
     - Headers over 48 cycles
     - Worst header
     - Late steps
   * - 3
     - 2.718
     - 3
     - 82
     - 36
   * - 4
     - 3.022
     - 9
     - 98
     - 37
   * - 5
     - 3.130
     - 43
     - 107
     - 37

On the compact form four credits give 1.862 bytes a cycle (28 headers over
48) and five 1.901 (59), and the small build gives 0.884 and 0.898. A start
tag of the indented corpus brings 41 bytes on average, so 2.5 bytes a cycle
allows 16.4 cycles a step. Three admitted start tags give the engine about 3
x 16.4 = 49 cycles of work in flight at the corpus rate, which still keeps it
busy, and the backlog at the last byte is at most three steps, most of them
nested levels of about seven cycles each, on top of the end path of about 26
cycles. ``GX_CREDITS`` is 3, the count that keeps the throughput target with
the fewest late headers. A document whose last steps are long (document 82 of
the corpus, 82 cycles) and the review's backlog ending still miss the
latency target.

Idle flag
---------

``gx_nfa_idle`` is a register. It is set the cycle after the unit holds no
event, step, operation, accept event, credit, waiting document end or table
access, and it is cleared the cycle after a tag event is offered, so that it
never reads idle while an event is entering the unit.

Step timer
----------

The unit has no observation registers. The bound checker
``dv/checkers/gx_nfa_chk.sv`` times every step from the unit's own
handshakes: the launch, the words taken by the issue stage (the parent count,
without the streamed duplicates that a verdict cancels), the first state of
the step entering stage P in any lane or, for a first child, its parent's
close if that is later (its start), the home lanes' first bucket reads of
each (state, symbol) key (its probes), the collector's close, the resolve,
and the commit response (its set size), which may come after the resolve. It keeps the results
of the last resolved step in ``step_done_q``, ``step_cycles_q``,
``step_states_q``, ``step_probes_q``, ``step_set_q`` and ``step_doc_q`` for the
testbenches, and counts late steps. The top-level testbench connects its
progress hook to these. With ``+gx_nfa_trace_steps`` the checker prints every
step with its launch, start, finish, close and resolve cycles.

Verification
------------

The unit testbench ``dv/unit/nfa`` drives ``gx_nfa`` with ``gx_stk``. You run
it with ``make test TEST_ONLY=nfa_unit`` (both builds), and with
``GX_NFA_TB_GEN_W`` you choose the generation width of ``gx_stk`` (4 by
default, so that the generation wraps inside documents). It writes small
hand-built images through the table bus in the banked addressing, and
compares the accept events of each document with the model's set of
accepting states (each state once), and per step the parent count, set size
and probe count with a behavioural model of the step. It checks the progress
bound on every step, allowing cycles of accept backpressure, and skips the
check for steps in flight during a chain walk or a generation hold of
``gx_stk`` (it prints how many). Besides the cases of the single-lane design
it runs a tree whose last level has 81 states (64 in the small build) spread
evenly over the lanes, the same tree with every state of the last level in
lane 0, a table fault in one lane among overlapping steps, an ACTIVE
overflow with sibling steps in flight around it, and predicated start tags
dropped after an ACTIVE overflow followed by a document whose root step
matches only with their predicate. The streaming cases are an
ACTIVE limit reached exactly and passed by one in a parent whose first
child streams, a table fault in a parent whose child streams, a document
end and an upstream exception while a child streams, an empty first child
followed by its siblings, a spread state with 32 predicated keys over the
banks, and a parent set of 512 states that overflows the
stream queue and sends its child back to the stack. In the late child case
the parent's last operation, its commit, meets a full stream queue, and the
child's start tag comes a different number of cycles after the queue is
nearly full in each document, so that one child launches in the cycle the
capture loses the commit word. The descendant and copy
cases stream marked duplicates that the verdict cancels in the lanes. The
test prints how many children streamed, how many of them launched as the
capture lost a word, fell back to the stack and had duplicates cancelled,
and fails when any of the four is zero. A step that fell back to the stack
and exceeds its bound is reported as a missed progress target
(``MISS progress``) rather than a failure, for the reason given under
Budgets.

The checker holds the handshake, queue, lane queue, credit and idle
assertions, and checks that each accepting state is sent once per document,
that nothing but ``DOC_END`` follows an exception, that an operation carries
at most one marked state per dedup bank, that the collector takes only
offered targets and closes a step with no offer of it left, and that a first
child that reads its parent from the stack launches only after its parent's
commit has left. Two assertions keep a streaming child from waiting on a
word that cannot come: ``stream_loss_noted`` checks that a child whose
parent's capture lost a word has noted the loss and will fall back, and
``stream_wait_fed`` checks that a child waits for its parent's next word only
while the parent's segment has not begun or is still open.
It also checks that every step launches with exactly the
predicates written since the last ``START`` or ``DOC_END`` left the front
(``launch_own_preds``).

The crossing cases drive a spread state's token into a lane right behind a
header of the other step. The first has ten queries ``//*[@p='EURO']``
below child-step prefixes, whose descendant states all sit in bank 1, and
``/d//c/zz`` through the spread descendant state of ``/d``, with two short
documents, and it runs in both builds. The others, in the large build only, place ten self-loop states with
a predicated wildcard key in each of three lanes behind the spread state in
the parent set, with the sibling's first tag event 0 to 24 cycles after the
first child's end. Between them they reach a token ready while R1 holds a
header of the older step that queues a probe, in all three lanes, a token
taken while such a header queues its probe at R2, a token ahead of a probe
of its own step, and a token behind a cancelled header and behind a header
without a wildcard key. The testbench counts each kind in the lanes, and a
case fails when its kind is not reached. A crossing case ends at 20,000
cycles without progress, below the watchdog, and the testbench resets the
block, so the cases after it still run.
