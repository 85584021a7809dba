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
       pointers, count
     - Bytes of the current document in order, each with the verdict of its
       checks
   * - Group
     - ``gx_ing_grp_*``
     - The next group, marked at its first failing byte, held until
       ``gx_lex`` takes it

A group is formed from the head of the queue whenever four bytes (one in the
small build) are waiting, or when the document's ``tlast`` has reached the
queue and the rest fits in one group. Groups are therefore always full except
the last one of a document, which is what ``gx_lex`` needs to sustain its rate.
The conditions "a full group is waiting" and "the last group is waiting" are
kept in registers, so the pop decision, which fans out to the whole group
register, starts two gates from a flop. The byte queue is a 16-byte register
file, so the unit has no memories.

``s_axis_tready`` comes from a register that is set only when the queue count
plus the kept bytes of the beat that may be in flight is at most a fill limit.
The limit is 12 in the large build, so the queue still has room for a whole
beat after the one in flight. In the small build it is 2, because the lexer
takes one byte a cycle and every byte queued beyond what covers the two-cycle
ready loop only delays the document end. With full beats the queue then holds
at most six bytes and is never empty while the document has bytes at the
input, so the end group leaves three to six cycles after the ``tlast`` beat is
accepted. The 16-byte register file is kept in both builds. The tready
register is low during reset. The
first beat of a document is accepted only while ``gx_csr_accepting`` is high.
Once a document has started, beats are taken until its ``tlast``
whatever ``gx_csr_accepting`` does.

The queue holds one document at a time. After a ``tlast`` is accepted,
``tready`` stays low until the cycle after that document's end group has been
loaded into the group register. This keeps a document boundary out of the
queue and costs about six cycles per document (the throughput run of the unit
testbench lost 57 cycles over eight documents of 2,000 bytes).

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
``mark_idx`` pointing at it. The queue is flushed in the following cycles, and
the rest of the document is read and dropped up to its ``tlast``. One more
group with ``end`` set and no bytes follows. Its offset is the full document
length, discarded bytes included, so ``DOC_END`` always carries the length.
The length counter saturates at 2^25 - 1, which only a document far past
``DOC_LIMIT`` can reach.

A ``tlast`` inside a multi-byte character is not marked. The lexer reports EOF
at the document length, or ROOT earlier when the character lies after the
root element.

Timing
------

Synthesized alone with the project's synthesis effort, the ASAP7 RVT
slow-corner libraries, a 2,083 ps clock and 60 ps of clock uncertainty (no
input or output delay, before placement), the unit meets timing with 216 ps of
slack in the large build (2,043 cells) and 116 ps in the small build (1,708
cells).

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
   * - ``gx_ing_in_doc``
     - out
     - 1
     - A document has been started at the input and its end group has not
       yet been taken by ``gx_lex``

Verification
------------

The unit is tested together with ``gx_lex`` by the testbench in
``dv/unit/lex`` (see :doc:`gx_lex`). Its checker ``gx_ing_chk`` asserts the
group handshake, the group format (count, empty groups only at the end, a mark
on the last byte), the queue bounds, ``tready`` low in reset and the
admission rule for the first beat. The testbench also rebuilds each document
from the groups and compares it with the bytes sent.
