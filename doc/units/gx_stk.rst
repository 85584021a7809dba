gx_stk active-state stack
=========================

``gx_stk`` holds the active set of every open non-empty element as one
contiguous segment per depth of a state-list memory. It streams a parent
segment to ``gx_nfa``, appends the next set after dedup, commits it at the
end of the step, pops it at the end tag and returns to depth zero at every
document end. Depth zero is the start state alone and is not stored, because
``gx_nfa`` issues the start state itself. ``gx_nfa`` defines the port list of
the interface in its own unit document.

State list
----------

A word holds ``SPW = 2 * GX_LANES`` slots (four in the large build, two in
the small), each a valid bit and a state. Every segment starts on a word
boundary, and the last word of a segment is padded with invalid slots, so a
segment is a range of words and the reader needs no count. The capacity is
still counted in states: ``used`` is one (the start state) plus the states of
every open segment, and an append that would take it past ``GX_ACTIVE`` sets
the step's overflow flag and is dropped. The memory holds
``GX_ACTIVE / SPW + GX_DEPTH + 1`` words so that the padding of one word per
segment always fits.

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

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Accept
     - Take an operation. For each dedup bank, read the entry of the one
       marked state in that bank. A ``begin`` advances the generation
   * - S1
     - Wait for the dedup entries
   * - S2
     - Decide duplicates and write the inserts
   * - S3
     - Open the segment on ``begin``, compact the kept states behind the
       partial word, check the capacity, write a completed word, and on
       ``commit`` write the padded last word, make the segment the top and
       answer with the overflow flag and the set size. Pop and reset act here
       too

Dedup
~~~~~

Only marked targets go through dedup, and the others are appended directly. The
table has one entry per state, split into two ``gx_ram_1r1w`` banks by the
low state bit, each entry a valid bit and the generation of the step that
last inserted the state. A marked state is a duplicate when its entry is
valid with the current generation, or when one of the inserts of the last two
cycles in its bank has the same state and generation. Those inserts are
compared in S2 because the table's read data does not yet hold them. Two
copies of one state in one operation cannot occur, because ``gx_nfa`` sends at
most one marked state per bank per operation.

The generation has ``GEN_W`` bits (a module parameter, default 16, the value
of ``GX_GEN_W``). A sweep pointer reads one entry per bank in every cycle in
which neither bank has a lookup, and clears an entry whose age is at least
half the generation range, unless it was inserted in the last two cycles. A
``begin`` may advance the generation by at most a quarter of the range during
one lap of the sweep, and ``gx_stk_op_ready`` is held low for a ``begin``
while that would be exceeded. An entry is therefore cleared before its
generation value comes round again. With ``GEN_W = 16`` a lap needs 8,192 cycles
without a lookup in the large build (1,024 in the small), against 16,384
steps that may begin during it, so the sweep holds a step only when lookups
occupy the banks in nearly every cycle of a long run of steps. The unit test uses ``GEN_W = 4``
to wrap the generation inside documents.

After reset the sweep writes every entry invalid, one per bank and cycle, and
raises ``gx_stk_ready`` after 8,192 cycles in the large build and 1,024 in the
small one.

Parent reader
-------------

A read request names the parent depth. A committed parent is read from its
start row up to the next row, one word a cycle, and its last word carries
``last``. An empty segment yields one empty word with ``last``. A live
request (the parent is the newest segment) first waits until the segment's
``begin`` has reached S3, then reads each word once the write pointer has
passed it, and switches to the committed rule at the segment's commit. Four
words are queued towards ``gx_nfa``, and a read is issued only while the queue
and the two words in flight fit.

Segment end of a sibling read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A committed read takes the end of its segment from the table row above it,
and a commit writes that row in S3. A read that is neither live nor waiting
for its commit could therefore use a stale end for one cycle if the read
started in the cycle of its segment's commit. This cannot occur. A read that
is not live follows an end tag, so an earlier child of the same parent has
already been stepped. That child got its parent words either from a live
read, whose last word is only read after the commit has reached S3 and been
seen a cycle later, or from the parent cache of ``gx_nfa``, which is filled
only by a completed read of the segment. ``gx_nfa`` launches the next
sibling only after the earlier child has issued its last parent state, so
the sibling's read starts at least three cycles after the commit wrote the
row. A live read changes to the committed rule only in the cycle after the
commit. The checker asserts that no commit of the segment being read reaches
S3 during a committed read or while a read that is not live waits to start,
and that a committed read never reaches the deepest segment, whose end is
the write pointer.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``gx_stk_ready``
     - The reset sweep is done
   * - ``gx_stk_idle``
     - No operation in S1 to S3, no read in progress and no word queued
   * - ``gx_stk_depth``
     - Committed depth (top segment)

Verification
------------

``gx_stk`` is tested with ``gx_nfa`` in ``dv/unit/nfa``, and you set its
generation width there with ``GX_NFA_TB_GEN_W``. The testbench checks
the set size of every step, that the depth is zero before the reset of every
document that ended without a failure and after every reset, and that the
in-flight compare, the table compare and a generation wrap inside a document
are each reached. The checker ``dv/checkers/gx_stk_chk.sv`` holds the
operation, capacity, reader and queue assertions.
