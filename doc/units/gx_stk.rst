gx_stk active-state stack
=========================

``gx_stk`` holds the active set of every open non-empty element as one
contiguous segment per depth of a state-list memory. It streams a parent
segment to ``gx_nfa``, appends the next set after dedup, commits it at the
end of the step, pops it at the end tag and returns to depth zero at every
document end. Depth zero is the start state alone and is not stored, because
``gx_nfa`` issues the start state itself. The newest list words are also kept
in a forwarding buffer of flops, so that a child reads its parent's states
without a round trip through the memory.

The unit is split in two files. ``rtl/gx_stk.v`` holds the operation
pipeline, dedup, the append path and the segment table, and
``rtl/gx_stk_list.v`` (module ``gx_stk_list``) holds the state-list memory,
the forwarding buffer, the parent reader and its word queue.

Interface
---------

``gx_nfa`` defines the port list and protocol of the interface in its own
unit document. The operation and parent-word ports are ``GX_SPW`` slots wide,
and "one marked target per dedup bank" means per value of the state modulo
``GX_DBANKS``. A read request whose segment is already open may start in the
cycle it arrives, and ``gx_stk`` takes a request only while no read is in
progress, as before.

Sizes
-----

The unit takes two sizes from the build's include file: ``GX_SPW``, the
states per list word and the width of the operation and parent-word ports,
and ``GX_DBANKS``, the number of dedup banks. The logic uses only these two,
and they need not be equal. ``GX_DBANKS`` must be a power of two of at least
two.

For proofs, every size can be overridden with a module parameter. A value of
zero, the default, takes the build's value.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Build value
   * - ``GEN_W``
     - ``GX_GEN_W``, the generation width (15)
   * - ``STATE_BITS``
     - ``GX_STATE_W``. The dedup table has ``2 ** STATE_BITS`` entries
   * - ``DEPTH_MAX``
     - ``GX_DEPTH``
   * - ``ACTIVE_MAX``
     - ``GX_ACTIVE``
   * - ``WORD_SLOTS``
     - ``GX_SPW``
   * - ``DEDUP_BANKS``
     - ``GX_DBANKS``
   * - ``FWD_WORDS``
     - ``GX_ACTIVE / 32 / GX_SPW`` (at least two). Must be a power of two

State list
----------

A word holds ``GX_SPW`` slots, each a valid bit and a state. Every segment
starts on a word boundary, and the last word of a segment is padded with
invalid slots, so a segment is a range of words and the reader needs no
count. The capacity is counted in states and never in words: ``used`` is one
(the start state) plus the states of every open segment, and an append that
would take it past ``GX_ACTIVE`` sets the step's overflow flag and is
dropped. The padding therefore never causes ACTIVE and never costs an entry.
The memory holds ``GX_ACTIVE / GX_SPW + GX_DEPTH + 1`` words, because at most
``GX_DEPTH`` segments are open and each wastes less than one word, so the
deepest segment of a stack that is full of small padded segments still fits.

The list is split into two ``gx_ram_1r1w`` banks by the low word address, so
the stage that completes a word can also write the padded last word of a
committing segment in the same cycle.

.. list-table:: Segment table (flops, ``GX_DEPTH + 1`` rows)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``gx_stk_seg_start_q[d]``
     - First word of segment ``d``. Row ``d + 1`` is the word after the end
       of segment ``d`` once it is committed
   * - ``gx_stk_seg_used_q[d]``
     - ``used`` before segment ``d`` was opened, restored by the pop

The write pointer always equals the start row above the top, so a pop
restores it from the table and a commit writes the next row.

Append pipeline
---------------

The unit accepts one operation a cycle. ``gx_stk_op_ready`` is low only
during the post-reset sweep and for a ``begin`` while the generation is held
(see Dedup).

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Accept
     - Take an operation. Each dedup bank reads the word that holds the
       entry of the one marked target in that bank, found by an AND-OR over
       the slots. A ``begin`` advances the generation
   * - S1
     - Wait for the dedup words, and compare each word address with the
       bank's writes in flight
   * - S2
     - Decide duplicates, write the inserts, drop the duplicate slots and
       rank the kept slots (the count of kept slots below each one)
   * - S3
     - Open the segment on ``begin``, place the kept states behind the
       partial word at ``fill + rank``, check the capacity, write a completed
       word, and on ``commit`` write the padded last word, make the segment
       the top and answer with the overflow flag and the set size. Pop and
       reset act here too

An operation carries at most ``GX_SPW`` targets and the partial word holds
fewer than ``GX_SPW``, so one operation completes at most one word, and a
commit adds at most the padded last word in the other bank. Unmarked targets
skip dedup and are appended directly.

Dedup
~~~~~

Only marked targets go through dedup. The table has one entry per state,
split into ``GX_DBANKS`` ``gx_ram_1r1w`` banks by the state modulo
``GX_DBANKS``. An entry is a valid bit (bit 0) and the generation of the step
that last inserted the state. The entries of a bank are packed into words of
at most 64 bits, the width of the register file that the banks are tiled
from, as many to a word as fit in a power of two. With the 15-bit generation
a word holds four 16-bit entries. Above the bank bits, the low state bits
select the entry in the word and the rest select the word.

``gx_nfa`` sends at most one marked target per bank in an operation, so each
bank makes one lookup a cycle. A marked state is a duplicate when its entry
is valid with the current generation. Otherwise S2 writes the word back with
the entry set to the current generation and every other entry unchanged, so
an insert is a read-modify-write of a word that other states share.

A word read at Accept does not hold the writes that its bank issues in the
same cycle and the next one, because a write is seen only by reads issued
after it. S2 therefore takes the
word from the newest of the bank's last two writes to the same address, and
from the read data when neither matches. Each write carries the whole word,
so the newest one holds every earlier change. The address compares are made
in S1 against the write issued in that cycle and the one before, and are
registered, so S2 only selects. Inserts and sweep clears are written from
this view of the word, and neither can lose the other's change.

.. list-table:: Writes in flight
   :header-rows: 1

   * - Case
     - Outcome in S2
   * - Same state inserted one or two cycles earlier
     - Duplicate, because the forwarded word holds the new generation
   * - Another state of the word inserted one or two cycles earlier
     - The new insert keeps that entry
   * - Word cleared by the sweep one or two cycles earlier
     - The insert keeps the clear
   * - State inserted after the sweep read its word
     - The sweep sees the new generation and keeps the entry

The generation has ``GEN_W`` bits. Each bank has its own sweep pointer, which
reads one word in every cycle in which that bank has no lookup. In S2 it
clears every entry of the word whose age is at least half the generation
range less three, and writes the word back if it cleared one. Each bank also
records the generation at which its last lap ended, and
``gx_stk_op_ready`` is held low for a ``begin`` while the generation has
advanced a quarter of the range since the lap end of any bank. Between two
visits of one entry the generation advances at most half the range, and an
entry that was not cleared was younger than half the range less three, so it
is cleared before its generation value can come round again, with three
generations to spare for the lookups still in the pipeline.

``GEN_W`` must be at least three, for that margin, and the entry must fit a
64-bit word. The build uses ``GX_GEN_W = 15``, the widest generation at which
four entries share a word. A lap then takes 512 cycles without a lookup in
the bank in the large build (256 in the small), against 8,192 steps that may
begin during it, so the sweep holds a step only when lookups occupy a bank
in nearly every cycle of a long run of steps. A 16-bit generation would halve
the entries a word and double the macros. Eight entries a word would need a
7-bit generation, whose quarter range of 32 steps is shorter than a lap of
256 cycles, so a run of short sibling elements could be held. The unit test
uses ``GEN_W = 4`` (eight entries a word) to wrap the generation inside
documents.

After reset every bank writes its words invalid, one a cycle, and
``gx_stk_ready`` rises after ``GX_STATES / GX_DBANKS / 4`` cycles: 512 in the
large build and 256 in the small one.

Dedup verdict
~~~~~~~~~~~~~

Every accepted operation that carries appends gets exactly one verdict on
``gx_stk_dv_valid`` and ``gx_stk_dv_dup``, in operation order,
``DV_LATENCY`` (three) cycles after the cycle in which it was accepted. Bit
``k`` of ``gx_stk_dv_dup`` is set when slot ``k`` was marked and found to be
a duplicate in S2. Both outputs are registers, and ``gx_stk_dv_dup`` is zero
while ``gx_stk_dv_valid`` is low. An operation without appends gets no
verdict. ``gx_nfa`` uses the verdict to cancel a streamed duplicate in a
first child's lanes.

Forwarding buffer
-----------------

The forwarding buffer is a direct-mapped copy of the newest list words,
written through by the append stage. Entry ``a mod FWD_WORDS`` holds the last
word written to list address ``a``, with ``a`` as its tag and a valid bit
that only reset clears. Because the segments of the stack are contiguous and
the write pointer only rises between pops, the newest ``FWD_WORDS`` words
written are all in the buffer. That covers the segment being appended, the
segment after its commit, and the parents below it while they fit. A word
that was overwritten in the buffer is still in the list, so a segment larger
than the buffer, or an older segment read after a nested child, falls back
to the list without any special case.

A word enters the buffer when it is complete, so a live reader can take it
the cycle after the append stage writes it. The buffer holds 256 states in
the large build (32 words of eight, or 64 words of four at ``GX_SPW = 4``)
and 32 states in the small one (16 words of two).

Parent reader
-------------

A read request names the parent depth. A request whose segment is already
open starts in the cycle it arrives, and a live request waits until the
segment's ``begin`` has reached S3. A committed parent is read from its start
row up to the next row, one word a cycle, and its last word carries
``last``. An empty segment yields one empty word with ``last``. A live
request (the parent is the newest segment) reads each word once the write
pointer has passed it, and switches to the committed rule in the cycle after
the segment's commit, which is also the first cycle in which the padded last
word can be read.

Each word is read from the buffer on a tag hit and from the list otherwise.
A buffer word goes into the word queue at the end of its cycle, and a list
word two cycles later, so a buffer read waits while a list read is in flight
to keep the words in order. Four words are queued towards ``gx_nfa``, and a
read is issued only while the queue and the list words in flight fit.

The last word of a live parent is offered to ``gx_nfa`` five cycles after the
parent's committing operation is accepted (three stages, then one cycle to
read the buffer into the queue), against eight when it was read from the
list.

Segment end of a sibling read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A committed read takes the end of its segment from the table row above it,
and a commit writes that row in S3. A read that is neither live nor waiting
for its commit could therefore use a stale end for one cycle if it started
in the cycle of its segment's commit. This cannot occur. A read that is not
live follows an end tag, so an earlier child of the same parent has already
been stepped. That child got its parent words either from a live read, whose
last word is only read after the commit has reached S3, or from the parent
cache of ``gx_nfa``, which is filled only by a completed read of the
segment. The checker asserts that no commit of the segment being read
arrives during a committed read or while a read that is not live waits to
start.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Large build
     - Small build
     - Kind
   * - State list, two banks
     - 2 × 641 words × 120 bits (1,281 words at ``GX_SPW = 8``).
       2 × 1,153 words × 60 bits at ``GX_SPW = 4``
     - 2 × 289 words × 24 bits (577 words)
     - ``gx_ram_1r1w``
   * - Dedup table
     - 8 banks × 512 words × 64 bits (four entries a word), 64 register
       files
     - 2 banks × 256 words × 64 bits, 8 register files
     - ``gx_ram_1r1w``
   * - Dedup writes in flight
     - 8 banks × 2 × 64 bits, with a 9-bit address for the newest
     - 2 banks × 2 × 64 bits, with an 8-bit address
     - Flops
   * - Forwarding buffer
     - 32 words × 120 bits, with 11-bit tags (64 × 60 with 12-bit tags at
       ``GX_SPW = 4``)
     - 16 words × 24 bits, with 10-bit tags
     - Flops
   * - Segment table
     - 257 rows × (11 + 14) bits (12 + 14 at ``GX_SPW = 4``)
     - 65 rows × (10 + 11) bits
     - Flops
   * - Word queue
     - 4 × 121 bits
     - 4 × 25 bits
     - Flops

Synthesized alone for the large build (the gx_stk step of ``make synth``),
the unit has 108 fakeregfile_64x64 macros, 64 in the dedup table and 44 in
the state list, against 300 before the dedup entries were packed. Its
estimate of layout slack is +22.6 ps (+3.2 ps before), and its worst paths
run from the top of the stack through the segment table, not through dedup.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Rate
   * - Operations
     - One a cycle, sustained, each with up to ``GX_SPW`` targets
   * - Dedup
     - One marked target per bank and cycle, and the bank's sweep in every
       cycle without one
   * - List writes
     - One complete word a cycle, plus the padded last word at a commit
   * - Parent words
     - One a cycle, from the buffer or the list

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``gx_stk_ready``
     - The reset sweep is done
   * - ``gx_stk_idle``
     - No operation or read request is offered, no operation is in S1 to
       S3, no commit response is out, no read is in progress and no word is
       queued
   * - ``gx_stk_depth``
     - Committed depth (top segment)

Verification
------------

``gx_stk`` is tested with ``gx_nfa`` in ``dv/unit/nfa``, and you set its
generation width there with ``GX_NFA_TB_GEN_W``. The testbench checks the set
size of every step, that the depth is zero before the reset of every document
that ended without a failure and after every reset, and that a duplicate
found in a word changed by a write in flight, an insert into such a word, a
duplicate found in the table and a generation wrap inside a document are each
reached. The checkers in ``dv/checkers/gx_stk_chk.sv`` hold the operation,
capacity, dedup, list, reader and queue assertions, with one module bound
into each of the two files. For dedup, the checker keeps a mirror of every
bank and asserts that the word S2 works on equals the mirror, that an insert
changes only its own entry and that a sweep write clears only stale entries.

``dv/formal/gx_stk_props_sva.sv`` holds the proved properties as concurrent
SVA, and the unit test reads it through ``dv/formal/stk_props.f``. In
simulation they are checked for every state and every list word: a committed
segment holds each state it was sent once (an unmarked state as often as it
was sent), the overflow flag and the set size match a model of the stack,
the depth is zero after every reset, and every parent word read was written
since the write pointer last fell to its address and comes out as written.

``dv/formal/gx_stk.sby`` proves them on small sizes given as parameters
(``GEN_W = 3``, two dedup banks, depth two, a buffer of two words, and two
or four slots a word), with a witness state and a witness list word. The
``pack`` tasks and the cover task have eight states, so each bank packs two
entries into each of its two words, and the other tasks have four states and
one entry a word. Dedup, the append path, the capacity check and the reader are
proved in separate tasks, and the last three take the dedup read data as
free. The reader tasks (``dv/formal/gx_stk_list.sby``) are bounded at 24
cycles, the ``pack`` tasks at 16, and the others are unbounded. You run them with ``python3 dv/formal/run_formal.py --only gx_stk``.
``dv/formal/README.rst`` lists the tasks, their assumptions and what they
leave out.

The unit test reads every parent word from the forwarding buffer (its sets
stay within the buffer), so the list read path and the ordering of buffer
reads behind list reads are exercised by the top-level random tests and by
the ``read`` proof only.
