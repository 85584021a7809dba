gx_nfa NFA step engine
======================

``gx_nfa`` takes the tag events of ``gx_prd``, steps the NFA once per
``START`` and sends accept events to ``gx_res``. Together with ``gx_stk``,
which holds the active sets, it forms the only loop of the block. The unit is
split into ``gx_nfa`` (event front, issue stage, collector, outcome queue and
table bus), ``gx_nfa_lane`` (header and transition banks with their probe
pipeline) and ``gx_nfa_out`` (accept queue and output register). The large
build has two lanes, lane ``b`` owning the header and transition banks of the
states whose low bit is ``b``. The small build has one
lane that owns both banks.

Step flow
---------

A step passes four parts of the unit in order.

#. The front takes the ``PRED`` items of a start tag into one of two
   predicate banks (32 IDs each, with the element symbol) and launches the
   step at its ``START``. It sends a step command to the back and a read
   request to ``gx_stk`` for the parent segment, or issues the start state
   itself when the parent is depth zero.
#. The issue stage takes parent words from ``gx_stk`` (four states a word in
   the large build, two in the small) and hands each state to the lane of its
   low bit, one state per lane and cycle.
#. Each lane reads the state's header, builds the direct targets and probe
   keys, hashes the keys and walks the transition buckets.
#. The back (collector) takes the targets of the oldest step from the lanes,
   up to ``2 * GX_LANES`` a cycle, sends every target below ``ACCEPT_COUNT``
   to the accept queue and, for a non-empty element, the targets to
   ``gx_stk`` as append operations. The last append carries the commit.

Steps issue in order and at most two are in flight in the lanes, one per
predicate bank. A step launches as soon as the previous one has issued its
last parent state and the predicate bank of the step before that is free, so
its lane work overlaps the previous step's tail. When the parent is the
segment that the previous step is still writing, the read request is marked
live and ``gx_stk`` streams each word once it is written.

The issue stage keeps the words of the last parent segment it read in a
parent cache of four words. A sibling whose parent is that segment (same
depth, and no end tag or document end has popped it since) is issued from the
cache without a stack read, which saves the read latency of about six cycles.
A segment of more than four words is not cached.

Lane pipeline
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - H0
     - RAM address
     - Accept a parent state and read its header
   * - H1
     - ``gx_nfa_h1_*``
     - Wait for the header, and compute the bucket of (state, element symbol)
       and of (state, wildcard) with a CRC-32C XOR network
   * - H2
     - ``gx_nfa_h2_*``
     - Decode the header into the self target (marked), the descendant and
       both wildcard children, and the two probe flags. Write the item to the
       probe queue unless it issues from here (see P)
   * - P
     - probe queue, chain slots
     - Issue one probe a cycle: a chain continuation first, else the next
       probe of the queue head, else the item in H2 when the queue is empty.
       An item with no probe passes as a slot that carries its direct
       targets. P shares its cycle with H2 for an item that issues from H2
   * - R1
     - ``gx_nfa_r1_*``
     - Wait for the bucket
   * - R2
     - ``gx_nfa_r2_*``
     - Compare the four entries in parallel (valid, state, symbol, and the
       predicate key against NONE and all 32 satisfied IDs), mask the eight
       targets, flag the targets below ``ACCEPT_COUNT``, push the group of
       twelve target slots to the output FIFO of the step's parity, and spawn
       a continuation when the overflow bit is set

A probe reads one bucket every three cycles while it walks a chain, and the
other probes of the lane keep flowing between its reads. Each lane holds up
to four probes between P and R2, so the large build keeps eight in flight. When the 64th bucket
of a walk still has its overflow bit set, the lane flags a table fault for
the step's parity.

Each lane keeps two output FIFOs of eight groups, one per step parity, so the
next step's groups never wait behind the previous step's chain walks. Stage P
issues a slot of parity ``p`` only while the FIFO of ``p`` plus the slots in
flight for ``p`` stays below five. A per-parity work counter tells the back
when a lane holds no more work of a step.

Back and accept events
~~~~~~~~~~~~~~~~~~~~~~

The back holds its current command in a register. For a step, the collector
takes up to two targets a cycle from the FIFO head of each lane. When both
are marked they must lie in different dedup banks (low state bit), and a
marked target whose bank an earlier lane took in the same cycle waits for a
later cycle, so an operation never carries two marked states of one bank. A
non-empty step's first operation carries ``begin``, and the operation that
takes its last targets carries ``commit``. An empty element's targets go to
the accept queue only.

A closed step waits in the outcome queue for the commit response of
``gx_stk`` (overflow flag and set size). Steps resolve in order, and a step
whose response arrives while no earlier response is queued resolves in the
same cycle. A resolved
step returns its credit, and when it failed (table fault first, else ACTIVE
overflow) it raises the document's exception once, with the offset of the
``START``. Accepting targets are staged for a cycle and then written to the
accept queue (32 entries), which feeds the output register. The collector
only runs while the queue, counted one cycle ahead, has room for two cycles
of pushes.

An accepting state is sent at most once per document. The staging stage
keeps one seen bit per accepting state (4,096 in the large build, 512 in the
small, in flops), drops a target whose bit is set or that an earlier slot of
the same cycle carries, sets the bits of the states it queues and clears all
of them when the document's ``DOC_END`` passes. An accepting state that is
also a descendant state stays active at every level below the element that
reached it, and sibling elements reach the same states again, so most accept
events repeat (three in four on the payment corpus of the top-level test), and
``gx_res``, which takes about one event every two to three cycles there,
would otherwise hold the collector back through the accept queue.

The
exception is sent ahead of the rest of the document's queued events, after
which the output drops the document's accept events up to its ``DOC_END``. A
``DOC_END`` is not sent while a step of its document is unresolved. After a
failure the front drops the document's tag events up to ``DOC_END``,
returning the credit of each dropped ``START`` at once.

An upstream ``EXC`` waits until every earlier step has resolved, because one
of those may fail at a lower offset. ``DOC_END`` and ``EXC`` send a reset
operation that returns ``gx_stk`` to depth zero.

Hazards
-------

* Steps of the two parities share the lanes. The split output FIFOs and the
  per-parity credit keep a chain walk of the older step from blocking the
  newer one and the newer one from taking the older one's space.
* A predicate bank is reused only after the step that used it has been
  collected, so a lane never compares against a later step's predicates.
* Two copies of one marked state never reach the dedup table in one
  operation. The collector defers the second to a later cycle, where the
  in-flight compare of ``gx_stk`` catches it.
* Table accesses come only while the block is drained, so the RAM ports are
  muxed between the table bus and the lanes without arbitration.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits (large)
     - Words x bits (small)
     - Wrapper
   * - Header bank, per low state bit
     - 8,192 x 51
     - 1,024 x 42
     - ``gx_ram_1rw``
   * - Transition bank, per low state bit
     - 8,192 x 293
     - 1,024 x 233
     - ``gx_ram_1rw``

The probe queue (eight items per lane), chain slots (four per lane), output
FIFOs, predicate banks, event queue (two), command queue (eight), outcome
queue (four) and accept queue (32) are flops.

Table bus
---------

The unit answers selects 6 to 9. A request is registered and starts one RAM
access in the next cycle, and ``ack`` is raised for one cycle four cycles
after the request was first seen, with the entry zero-extended in ``rdata``.
The request line is not sampled again before the cycle after ``ack``. Other
selects get no ack and zero data.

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
     - ``SPW``, ``SPW``, ``SPW * GX_STATE_W``
     - Targets to append. A marked target goes through dedup, and at most
       one marked target per dedup bank may come in one operation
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
     - ``SPW``, ``SPW * GX_STATE_W``, 1
     - Valid slots, states, and the segment's last word (possibly empty)

``SPW`` is ``2 * GX_LANES``.

Budgets
-------

A step with one parent state and a few targets finishes about 11 cycles after
its first issue. Back-to-back sibling steps with two parent states run at
about one step every five cycles in the unit test (the sibling step rate
case), limited by the two predicate banks. The lanes issue ``GX_LANES`` parent states a cycle, the collector
takes ``2 * GX_LANES`` targets a cycle, and dedup takes one marked target per
bank a cycle. A step therefore meets its bound of parent count plus 16 cycles
while its targets per parent stay within those rates and its probes read one
bucket each. Three cases can exceed it:

* Every further bucket of a chain adds three cycles to its step and to the
  step behind it.
* A parent set with several marked targets per parent is limited by the two
  dedup banks and by two targets per lane and cycle. The heavy fan-out case
  of the unit test (five or more per parent) meets the bound with no cycle
  to spare in the small build.
* The collector waits while the accept queue lacks room, so a step is late
  when ``gx_res`` falls behind the accept events of a document.

In the unit test ``DOC_END`` leaves six cycles after it enters when no step
of its document is in flight. Otherwise it waits for the document's last step
to resolve, about twelve cycles after that step's ``START``.

Idle flag
---------

``gx_nfa_idle`` is a register. It is set the cycle after the unit holds no
event, step, operation, accept event, credit or table access, and it is
cleared the cycle after a tag event is offered, so that it never reads idle
while an event is entering the unit.

Observation registers
---------------------

These registers drive no logic. You read them hierarchically from a
testbench for the step-cycle check.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - ``gx_nfa_obs_first_q``
     - Pulse the cycle after a step issues its first parent state, or after
       a step with an empty parent set finishes issuing
   * - ``gx_nfa_obs_done_q``
     - Pulse the cycle after a step resolves (last accept queued and last set
       entry written)
   * - ``gx_nfa_obs_count_q``
     - Parent active count of the step of the last ``done`` pulse
   * - ``gx_nfa_obs_probes_q``
     - Probes the step made, one per (state, symbol) key, chain buckets not
       counted
   * - ``gx_nfa_obs_set_q``
     - States appended to the next set (zero for an empty element)
   * - ``gx_nfa_obs_doc_q``
     - Document number modulo 16 of the step
   * - ``gx_nfa_obs_cycles_q``
     - Cycles of the step of the last ``done`` pulse, from its ``first``
       pulse to its ``done`` pulse

The unit stamps every step's first issue with a free-running 16-bit cycle
count and keeps up to eight stamps in order, so the cycle figure is valid
for steps of up to 65,535 cycles. The top-level testbench connects
``gx_nfa_obs_done_q``, ``gx_nfa_obs_cycles_q`` and ``gx_nfa_obs_count_q`` to
its progress hook, which checks every step against its parent count plus 16
cycles without allowing for backpressure.

Verification
------------

The unit testbench ``dv/unit/nfa`` drives ``gx_nfa`` with ``gx_stk``. You run
it with the command at the top of its file list, once per build, and with
``GX_NFA_TB_GEN_W`` you choose the generation width of ``gx_stk`` (4 by
default, so that the generation wraps inside documents). It writes small hand-built images through the table
bus and compares the accept events of each document with the model's set of
accepting states (each state once), and per step
the parent count, set size and probe count, with a behavioural model of the
step written from the interface specification. It checks the progress bound
on every step, allowing cycles of accept backpressure and of a generation
hold, and skips the check for steps in flight during a chain walk (it prints
how many). The checker ``dv/checkers/gx_nfa_chk.sv`` holds the handshake,
queue and pulse assertions.
