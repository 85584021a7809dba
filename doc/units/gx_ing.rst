gx_ing: stream ingress
======================

``gx_ing`` takes document beats from the AXI4-Stream input, drops the null
bytes, numbers the bytes of each document from zero and hands them to
``gx_lex`` in groups of up to ``GX_W`` bytes. On the way it checks the UTF-8
encoding, the Char range of single bytes and ``DOC_LIMIT``, and marks the first
byte that fails.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - Beat
     - ``gx_ing_beat_*_s1``
     - The accepted beat, with its kept bytes packed to the bottom and their
       count
   * - Queue
     - ``gx_ing_queue_q`` (16 bytes), ``gx_ing_verdict_q`` (2 bits a byte),
       read and write pointers
     - Bytes in order, each with the verdict of its checks. Bytes of several
       documents can be queued at once
   * - End list
     - ``gx_ing_ends_*_q`` (four entries)
     - One entry for each document whose ``tlast`` beat has been queued: the
       write pointer after its last byte
   * - Group
     - ``gx_ing_grp_*``
     - The next group, marked at its first failing byte, held until
       ``gx_lex`` takes it

A group is formed from the bytes of the oldest document in the queue (the head
document) whenever four bytes of it (one in the small build) are waiting, or
when its end is in the end list and its remaining bytes fit in one group. A
group never holds bytes of two documents. Groups are therefore always full
except the last one of a document, which is what ``gx_lex`` needs to sustain
its rate. The bytes of the head document that are waiting are the distance
from the read pointer to the head entry of the end list, or the whole queue
while the end list is empty. The take count and the conditions "a full group
is waiting" and "the last group is waiting" are kept in registers, so the pop
decision, which fans out to the whole group register, starts two gates from a
flop. Their next values are computed from registered byte counts rather than
from the read pointer, which drives the read mux, and they take a last group
as the document's end even when it is marked, because the drop that a mark
starts ignores them. The byte queue is a 16-byte register file, so the unit
has no memories.

The end list decouples the input from the group side, so the first beat of
the next document is taken as soon as the queue has room, and its groups
follow the previous end group in the next cycle. The offset, UTF-8 history,
``DOC_LIMIT`` room and length of the input side restart with the beat after a
``tlast``, and the group offset restarts after each end group, so nothing of
one document reaches the checks or offsets of the next.

``s_axis_tready`` comes from a register that is set only when the queued bytes
plus the kept bytes of the beat that may be in flight are at most the fill
limit, and the end list plus a ``tlast`` beat in flight leaves room for one
more end. The fill limit is ``GX_W`` times the two-cycle ready loop plus the
source pause that the queue absorbs (``PAUSE_CYCLES``), and a beat beyond it
must still fit the 16-byte queue.

.. list-table:: Queue sizing
   :header-rows: 1

   * - Build
     - Fill limit
     - Most bytes queued
     - Pause absorbed
   * - Large
     - 12 bytes (``4 * (2 + 1)``)
     - 16
     - none at four bytes a cycle, see below
   * - Small
     - 4 bytes (``1 * (2 + 2)``)
     - 8
     - 2 cycles

A pause is counted in cycles in which ``tready`` is high and the source offers
no beat. In the small build a source that sends whole beats whenever
``tready`` is high gets one beat every four cycles, and a pause of up to two
cycles leaves the lexer busy, because the queue holds four bytes when
``tready`` rises and the next beat reaches the group register two cycles after
it is taken. The queue refills after a pause because it takes a beat (four
bytes) a cycle while it has room. Each pause cycle beyond two costs the lexer
one cycle. The price of a deeper queue is latency, because every byte queued
ahead of a document's last beat is one more cycle before its end group in the
small build, so the end group reaches the lexer up to eight cycles after the
``tlast`` beat is accepted (four queued bytes and four of the beat). With a
fill limit of five bytes (a three-cycle pause) the worst latency of the
payment test in the small build was 49 cycles against the 48-cycle target, and
with four bytes it is 47 (``make test TEST_ONLY=top_payment_small``), so the
small build absorbs pauses of two cycles.

In the large build the input cannot run ahead of a lexer that takes four bytes
a cycle, so no queue depth makes up a pause there. The fill limit of 12 keeps
one whole beat of room behind the beat in flight, and a pause is absorbed only
while the lexer is held back by the units behind it.

The unit testbench measures both (``make test TEST_ONLY=lex_unit``). With the
source sending whole beats and pausing every eight beats for 1 or 2 cycles
of ``tready``, the small build's lexer is never starved on a 2,000-byte
document, and longer pauses starve it about one cycle for each cycle beyond
two. With documents of
40 to 340 bytes sent back to back from a source that never pauses, the gap
from a ``tlast`` beat to the next document's first beat is 1.05 cycles on
average (2 at most) in the large build, against 1.05 between beats inside a
document, and 2.79 cycles on average (4 at most) in the small build, against
4.00 inside a document. In neither build is there a cycle in which the lexer
is ready, the next document's first beat has been taken long enough to reach
the group register, and no group is offered. With marked documents sent back
to back, the drop of a marked document met the next document already queued
in 42 cycles (large) and 7 cycles (small), and every document still matched
the model.

The tready register is low during reset. The first beat of a document is
accepted only while ``gx_csr_accepting`` is high. Once a document has started,
beats are taken until its ``tlast`` whatever ``gx_csr_accepting`` does.

End path
--------

A ``tlast`` beat reaches the group register three cycles after its handshake:
one cycle in the beat register, one in the queue, and the group register. The
queue is not bypassed, because the verdicts of a beat's bytes are ready only
at the end of the beat stage. In the small build the group register takes one
byte a cycle, so the end group follows the beat's last byte, and any bytes
queued ahead of the beat, one a cycle. The lexer unit test times the
``tlast`` handshake to the end group offered, with documents sent one at a
time and the lexer always ready (``make test TEST_ONLY=lex_unit``).

.. list-table::
   :header-rows: 1

   * - Build
     - Cycles
     - Most allowed by the test
   * - Large
     - 3
     - 3
   * - Small
     - 4 to 8
     - 8

Idle flag
---------

``gx_ing_idle`` is a register, loaded from the next state of the unit. It is
high exactly when no beat is in the beat stage, the queue and the end list are
empty, no document is being dropped, no group is offered to ``gx_lex`` and no
document has been partly accepted (a first beat taken and its ``tlast`` not
yet taken). It falls in the cycle after any beat is accepted, and a group
taken by ``gx_lex`` is inside the lexer in the next cycle, so no document can
be between the input and the lexer while both units read idle. ``gx_csr``
uses the flag for ``DRAINED``.

Checks and marks
----------------

Each byte is checked as its beat enters the queue, and a two-bit verdict is
stored beside it. The UTF-8 check of a byte looks only at the byte and the
three bytes pushed before it in the same document (the beat's own bytes and a
three-byte history register), not at a decoder state. Because the first
violation ends the document, every earlier byte may be assumed valid, and a
window of four bytes is enough to know whether a continuation byte is due and
which range the second byte of a sequence must fall in. The four bytes of a
beat are therefore checked in parallel. The limit is compared against a
remaining-room register that is loaded from ``gx_csr_doc_limit`` with the
first beat of each document and steps down by each beat's byte count. When a
group is formed, only the verdicts of its bytes are read and the first failing
one is picked.

.. list-table:: Marks
   :header-rows: 1

   * - Result
     - Byte marked
   * - OVERFLOW DOCLEN
     - The byte at offset ``DOC_LIMIT``
   * - MALFORMED UTF8
     - A stray continuation byte, a lead byte 0xC0, 0xC1 or 0xF5 to 0xFF, a
       byte that is not a continuation where one is due, or a second byte out
       of range after 0xE0, 0xED, 0xF0 or 0xF4
   * - MALFORMED CHAR
     - A control byte other than tab, line feed and carriage return, or the
       last byte of U+FFFE or U+FFFF

When one byte fails more than one check, DOCLEN is reported, then UTF8, then
CHAR.

A group that contains a failing byte ends at that byte, with ``mark`` set and
``mark_idx`` pointing at it. The rest of the document is then dropped up to
its ``tlast``. While its end is not yet in the end list, every queued byte
belongs to it, so the queue is flushed and arriving beats are not queued. Once
its end is in the list, the read pointer jumps to the end's position, so the
bytes of the next document already queued stay. One more group with ``end``
set and no bytes follows. Its offset is the full document length, discarded
bytes included, so ``DOC_END`` always carries the length. When the document's
end was known at the mark, every byte after the mark is still queued, and the
length is the offset of the marked group plus the document's queued bytes.
Otherwise the document is the one at the input, and the length comes from the
input-side length counter with its ``tlast`` beat. That counter saturates at
2^25 - 1, which only a document far past ``DOC_LIMIT`` can reach.

A ``tlast`` inside a multi-byte character is not marked. The lexer reports EOF
at the document length, or ROOT earlier when the character lies after the
root element.

Timing
------

The synthesis script of ``make synth``, run with the top ``gx_ing`` and the
block's constraints (480 MHz, 60 ps of clock uncertainty and 420 ps of input
and output delay on every port), gives these figures at the slow corner.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Slack, estimate of layout
     - Worst slack before repair
   * - Large
     - 2,259
     - +77.1 ps
     - -77.5 ps
   * - Small
     - 1,975
     - +27.0 ps
     - -152.4 ps

The worst estimated paths start at ``gx_lex_grp_ready`` and end at
``gx_ing_tready_q`` (large) and ``gx_ing_off_q`` (small). Before repair the
worst paths run from ``gx_lex_grp_ready`` to ``gx_ing_last_group`` (large) and
from ``gx_csr_doc_limit`` through the 25-bit room subtracter (small). Inside
the block all of these inputs come from flops, so the 420 ps of input delay
makes them pessimistic. Before the back-to-back change the same run gave
+246.1 ps estimated and +134.5 ps before repair in the large build, and
+47.2 ps and -97.2 ps in the small build. The unit was not laid out again.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``,
       ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 32, 4, 1, 1, 1
     - Document input
   * - ``gx_csr_accepting``
     - in
     - 1
     - A new document may start
   * - ``gx_csr_doc_limit``
     - in
     - 25
     - ``DOC_LIMIT``, stable while a document is in flight
   * - ``gx_ing_grp_*``, ``gx_lex_grp_ready``
     - out, in
     - see the architecture
     - Group stream
   * - ``gx_ing_bytes``
     - out
     - 3
     - Kept bytes accepted, one cycle after the handshake
   * - ``gx_ing_idle``
     - out
     - 1
     - The unit holds nothing and no document is partly accepted (see Idle
       flag)

Verification
------------

The unit is tested together with ``gx_lex`` by the testbench in
``dv/unit/lex`` (see :doc:`gx_lex`). Its checker ``gx_ing_chk`` asserts the
group handshake, the group format (count, empty groups only at the end, a mark
on the last byte), the queue and end list bounds, the idle flag against the
unit's state in every cycle, ``tready`` low in reset and the admission rule
for the first beat. The testbench also rebuilds each document from the groups
and compares it with the bytes sent, and it measures the gap between
documents sent back to back and the pauses of a paused source (see Pipeline).
