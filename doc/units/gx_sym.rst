gx_sym name resolver
====================

``gx_sym`` sits between ``gx_lex`` and ``gx_prd``. It turns every element and
attribute name of the token stream into a symbol, keeps the tag stack, and
raises MISMATCH, DUPATTR and the DEPTH overflow. Name bytes are absorbed and
each name event leaves with its symbol in ``gx_sym_tok_sym``. Attribute value
bytes and all other events pass through unchanged and in order.

The unit is split into ``gx_sym`` (byte collector, item queue and table bus),
``gx_sym_front`` (the end-tag compare beside the collector),
``gx_sym_lookup`` (hash probe, candidate walk and name compare),
``gx_sym_check`` (tag stack, attribute set, exceptions and credits) and
``gx_sym_fifo`` (the small flop queues between them).

Start-tag and attribute names are looked up in the name hash. End-tag names
are not. An end tag is compared with the entry of the element it closes,
which the tag stack keeps, and for a known name with that symbol's bytes in
the name store. The compare runs while the end tag's bytes arrive, so the end
tag usually leaves the unit three cycles after its last byte (see End-tag
check).

Pipeline
--------

Every token that leaves the unit, and every name, becomes one item. Items
travel in stream order through the stages below, and each stage takes one item
a cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - C
     - ``gx_sym_*_q`` in ``gx_sym`` and ``gx_sym_front``, item queue (2)
     - Run the CRC-32C over the name bytes (``gx_crc32c``), count the length,
       pack the bytes into 64-bit words and write full words to the name
       ring. Compare each finished word with the open element's word. A name
       event queues the name with its length, CRC, first ring word and last
       (tail) word, and an end tag also with its verdict. Value tokens and
       other events queue as they are
   * - P, H1, H2
     - ``gx_sym_probe_*_s1``, ``_s2``, compare queue (4)
     - Read bucket ``c[NHBKT_W-1:0]`` of bank 0 and bucket
       ``c[2*NHBKT_W-1:NHBKT_W]`` of bank 1, then filter the eight entries by
       valid bit, tag ``c[31:22]`` and length into a candidate mask. Only
       start-tag and attribute names and undecided end tags are probed
   * - W
     - ``gx_sym_walk_*_q``
     - Issue one name store read and one ring read a cycle, word by word
       through each candidate, lowest entry first
   * - R1, R2
     - ``gx_sym_cmp_*_s3``, ``_s4``, resolved queue (4)
     - Compare the store word with the ring word (or the tail word for the
       last one) under the length mask, and resolve the item when its last
       word is back
   * - K
     - ``gx_sym_check`` state, output queue (2)
     - Check the end tag, the attribute set and the depth, move the tag
       stack, and queue the outgoing token

A stage issues only when the queue behind the read latency has room for
everything it has in flight (P counts H1 and H2 against the compare queue, W
counts R1 and R2 against the resolved queue). No stage ever holds a read
result, so none of them needs a skid buffer.

An item that needs no lookup (a value token, an event other than a name, or
an end tag decided in C) skips P to R2 when the compare queue and the four
read stages are empty, and goes from the item queue straight into the
resolved queue. It frees its ring words as it passes. When only W, R1, R2 or
the compare queue hold items, it skips P, H1 and H2 and joins the compare
queue at once, so it leaves one cycle behind the item ahead of it. Otherwise
it flows through the stages as before, one stage a cycle and without memory
reads. The order of items never changes.

Name ring
~~~~~~~~~

Every name starts at a word boundary of a 64-word ring (``gx_ram_1r1w``, 64 x
64 bits). A word is written only when the bytes of the next word begin to
arrive, so the last word of a name, 1 to 8 bytes, never goes to the ring and
travels with the item instead. This keeps the writes to one a cycle even when
a token completes a word and ends the name at once. A name of ``L`` bytes
holds ``ceil(L / 8) - 1`` ring words, which W frees when it issues the item's
last read. The input takes a token only while the ring has a free word and the
item queue has room.

A name that an event other than a name event cuts off (``EXC``,
``DOC_END``) is dropped, and its ring words are returned at once.

Candidate walk
~~~~~~~~~~~~~~

For a name with ``n`` candidates of ``w`` words each, W spends ``n * w``
cycles on the store port, all back to back. A name without candidates, an
unknown name whose tag and length match nothing, and every passing token take
one cycle. The first candidate (in entry order, bank 0 before bank 1) whose
every byte agrees gives the symbol. W compares every candidate even after one
has matched, because the result is two cycles behind the issue. This costs
store cycles only when two entries agree in tag and length, which needs a
10-bit tag collision in the two buckets. A name that no entry equals gets
``GX_SYM_UNKNOWN``.

A short name therefore waits behind a long one only for the long one's store
reads, and the next name's bytes are collected into the ring meanwhile.

Tag stack
~~~~~~~~~

Each open element keeps its identity (symbol, length and CRC-32C) and what
the end-tag check needs to compare the bytes of a known name. The layout is in
``rtl/include/gx_sym_entry.vh``.

.. list-table:: Tag stack entry (large build, small build in parentheses)
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - CRC-32C of the name
   * - 39:32
     - Name length in bytes
   * - 53:40 (50:40)
     - Symbol, ``GX_SYM_UNKNOWN`` for an unknown name
   * - 67:54 (61:51)
     - First name store word of the symbol, zero for an unknown name
   * - 68 (62)
     - Ambiguous: at least one valid entry of the name's two buckets has its
       tag and length. Only the end-tag check of an unknown name reads it
   * - 132:69 (126:63)
     - First eight bytes of the name, zero past its length

Two identities are equal exactly when symbol, length and CRC are equal. For
two known names this is the symbol compare, for two unknown names it is length
and CRC, and a known and an unknown name always differ in the symbol. The
walker takes the first word from the ring (or from the tail of a name of up
to eight bytes) on the first cycle that it spends on the item, and reads ring
word 0 for that purpose even when the name has no candidate.

The stack is a ``gx_ram_1rw`` of ``GX_DEPTH`` entries, written through on
every push at address ``level - 1``. The top four levels are also kept in
flops, in slot ``level mod 4``, so an end tag compares against a flop. A pop
from level ``d`` clears slot ``d mod 4`` and, when ``d > 4``, reads level
``d - 4`` back into that slot two cycles later. A refill only fills a slot
that is still empty, so a push into the same slot in the meantime wins. Four
slots cover back-to-back pops, because level ``d - 4`` is needed no sooner
than four pops later and arrives after two cycles. The RAM port is used by at
most one push or one refill read a cycle, since K handles one item a cycle.

End-tag check
~~~~~~~~~~~~~

``gx_sym_front`` keeps the depth that the check stage will have once every
queued item has passed it, assuming that every queued end tag matches. A
mismatch drops every later item of the document, so a wrong assumption is
never used. It also counts the start tags between C and K and keeps the
lowest level that one of them will push, until all of them have passed. When
none of them will push the open element's level or a level below it, the
entry of the open element is in one of K's four top flops,
and ``gx_sym_check`` shows it to the collector through its peek port
(``gx_sym_peek_level``, ``_valid``, ``_entry``). The collector then holds a
copy of the entry and is armed. Any name event, ``STAG_EMPTY``, ``DOC_END`` or
``EXC`` disarms it, and it arms again in the same cycle when the next open
element's entry is available.

While armed on a known name, the collector reads the name store words 1 to
``ceil(L / 8) - 1`` of the open element into a four-word buffer, at the lowest
priority of the store port (walker, then table bus, then collector). A table
access comes only while the walker is idle, and the collector is held off for
as long as a store request is pending. Word 0
comes from the entry. Each word of a name that the collector finishes is
compared with the matching store word, and a word read in the same cycle is
taken straight from the read data. The tail is compared under the mask of
the name's own length, which is the open name's length whenever the lengths
agree.

The end tag is decided in C, and skips the hash probe, in these cases:

.. list-table::
   :header-rows: 1

   * - Open element
     - Decided when
     - Match
   * - Any
     - The collector was armed and the lengths differ
     - No
   * - Known
     - Every word was compared in time
     - Every byte equal
   * - Unknown, not ambiguous
     - Always
     - Equal CRC-32C

The byte compare of a known name is exact. An unknown name without an
ambiguous bit cannot be closed by a known name of equal length and CRC,
because that name would sit in one of the same two buckets with the same tag
and length. The CRC compare of an unknown open element is made at the head of
the item queue, from the CRC that the item carries and a copy of the open
element's CRC.

Every other end tag is probed and checked at K by identity as before. This
covers an end tag that follows its start tag so closely that the start tag
was still being looked up, a collector that was not armed in time or whose
store word was late, and the ambiguous unknown name. K takes a decided end
tag's verdict from the item, and such an end tag leaves with the symbol of
the element it closes, which is the symbol the probe would have given it.

Attribute set
~~~~~~~~~~~~~

Up to 32 attribute identities of the current start tag are kept in flops with
a valid bit each. ``ATTR_NAME`` compares against all of them at once, then
adds its own. ``STAG_NAME`` and ``STAG`` clear the set.

Checks and exceptions
---------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Check
     - On failure
   * - ``STAG_NAME``, ``STAG``
     - Depth below ``GX_DEPTH`` (256 large, 64 small), else push
     - OVERFLOW DEPTH at the event's offset
   * - ``ATTR_NAME``
     - Identity not in the attribute set
     - MALFORMED DUPATTR at the event's offset
   * - ``ETAG``
     - Depth above zero and the collector's verdict, or identity equal to
       the top of the stack, then pop
     - MALFORMED MISMATCH at the event's offset
   * - ``STAG_EMPTY``
     - Pop (no check)
     -

A violation replaces its event with one ``EXC`` token (status, code, offset,
no bytes, symbol 0). From then on, and after an ``EXC`` from ``gx_lex``
(which passes unchanged), every token is dropped up to ``DOC_END``.
``DOC_END`` always passes. ``DOC_END``, an ``EXC`` from upstream and an own
violation all empty the stack and the attribute set.

``gx_sym_credit_ret`` pulses, one cycle after K, for every ``STAG_NAME`` or
``STAG`` that is dropped or raises DEPTH. A dropped token needs no room in the
output queue, so the drop runs at one token a cycle even while ``gx_prd``
holds ``gx_prd_tok_ready`` low.

Outgoing tokens
~~~~~~~~~~~~~~~

A name event leaves with no bytes, ``isval`` clear and its symbol. A value
token leaves with its bytes, and the bytes and ``refmask`` bits at or above
``nbytes`` are cleared. Other events leave with no bytes and symbol 0.
``status`` and ``code`` are passed on from the input token.

Table bus
---------

``gx_sym`` owns selects 0 (``NAME_HASH0``), 1 (``NAME_HASH1``) and 2
(``NAME_STORE``). While a request for one of them is pending, the input is
held off. A copy of the request in a flop without reset selects the store's
address, so the access waits one cycle for it. Once the datapath is idle, the
request takes the memory port for one cycle and ``gx_sym_tbl_ack`` pulses two
cycles later, with a read's entry
zero-extended on ``gx_sym_tbl_rdata``. A write stores bits ``width - 1 : 0``
of ``gx_csr_tbl_wdata``. One cycle after the ack is always idle, in case the
request is still high. Other selects get no ack, and the read data is zero
whenever ack is low.

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Large build
     - Small build
     - Wrapper
   * - Name hash, two banks
     - 2 x 2,048 x 184
     - 2 x 256 x 160
     - ``gx_ram_1rw``
   * - Name store
     - 16,384 x 64
     - 2,048 x 64
     - ``gx_ram_1rw``
   * - Name ring
     - 64 x 64
     - 64 x 64
     - ``gx_ram_1r1w``
   * - Tag stack
     - 256 x 133
     - 64 x 127
     - ``gx_ram_1rw``

The tag stack of the small build no longer fits the 4,096 bits that the RAM
wrapper keeps in flops, so it now maps to a macro.

Throughput and end path
-----------------------

An item costs one cycle in every stage except W, where a known name costs one
cycle per 8 bytes for each candidate. A decided end tag costs one cycle in W.
Name byte tokens cost only stage C. On the unit testbench's typical stream
(names of 2 to 20 bytes, a fifth of the start tags with one attribute, no
backpressure, tokens split at random into 1 to ``GX_W`` bytes) the unit takes
3.08 document bytes a cycle in the large build and 1.40 in the small build.
The same stream took 3.07 and 1.40 bytes a cycle when every end tag was
probed.
This was measured over 8 documents of 150 elements each, with the document
length estimated from the element and attribute sizes.

The unit's share of the document-end path runs from the handshake of the
token that carries an end tag's last name byte and its event to the handshake
of that end tag at the output, with the unit otherwise idle and the output
always ready. The document end is timed the same way from its own token. Both
are measured by ``make test TEST_ONLY=sym_unit`` in both builds.

.. list-table:: Share of the end path, in cycles
   :header-rows: 1

   * - Case
     - Hash probe of every end tag
     - End tag decided in the collector
   * - End tag of 1 to 9 bytes, and the document end behind it
     - 8 to 9
     - 3
   * - End tag of 255 bytes
     - 38 to 39
     - 3
   * - Seven end tags back to back, each
     - 8 to 34
     - 3
   * - A leaf opened just before four end tags, the last end tag and the
       document end
     - 11 (large), 8 (small)
     - 3

The three cycles are C, the item queue with the skip into the resolved queue,
and K. In the last case the leaf's own end tag follows its start tag while
the start tag is still being looked up, so it is probed and takes 8 cycles in
both builds. The end tags behind it close elements whose entries are already
in K's flops, so they are decided in the collector and leave right behind it.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``gx_lex_tok_*``, ``gx_sym_tok_ready``
     - in, out
     - as in the architecture
     - Tokens from ``gx_lex``. Ready depends on registered queue and ring
       counts and on a pending table request
   * - ``gx_sym_tok_*``, ``gx_prd_tok_ready``
     - out, in
     - as in the architecture, ``sym`` ``GX_SYM_W``
     - Tokens to ``gx_prd``, driven from the output queue
   * - ``gx_csr_tbl_*``
     - in
     - 1, 1, 4, 16, 512
     - Table bus request
   * - ``gx_sym_tbl_ack``, ``gx_sym_tbl_rdata``
     - out
     - 1, 512
     - Table bus answer
   * - ``gx_sym_credit_ret``
     - out
     - 1
     - Credit of a dropped start tag, a registered pulse
   * - ``gx_sym_idle``
     - out
     - 1
     - No name being collected, every queue and read stage empty

Verification
------------

The unit testbench is ``dv/unit/sym/tb_gx_sym.sv`` with the file list
``dv/unit/sym/sym.f``. You give the list the define of one build. It loads a
name table through the table bus, built by its own CRC-32C function and bucket
placement, and compares every outgoing token and the credit count with a
model of the checks written from the interface specification. Its cases are
known names in both banks and in a shared bucket, names of 200 to 255 bytes,
names that differ only in their last byte, decoy entries that agree in tag and
length but not in bytes, name pairs with equal length and CRC-32C (both known,
both unknown, one of each), MISMATCH, DUPATTR, DEPTH at the limit and one
past it, exceptions from upstream, names cut off by ``EXC``, random documents
under three backpressure settings, a random walk of the stack to the depth
limit, a ring-full stall, table readback, throughput and the end path. Equal-CRC
pairs are made by appending four bytes computed backwards from the target CRC.

The end-tag cases open an element, wait until the unit is idle and close it,
and they check which route the end tag took by counting the check stage's
decided and probed end tags. They cover known names of 1, 4, 8, 9 and 255
bytes that match, a known name closed by an unknown one, by a known one that
differs in its last byte (9 and 255 bytes), by a known one of equal length and
CRC-32C (16 and 230 bytes), by an unknown one of equal length and CRC-32C and by
a longer and a shorter known one, an unknown name that matches, an unknown
name closed by its forged twin (which passes as specified) and by a known
name, and the three probed cases of an ambiguous unknown open element. Each
random document run checks that both routes were taken.

The bound checker ``dv/checkers/gx_sym_chk.sv`` asserts both handshakes, the
four queues and the ring against overflow and underflow, the depth and
attribute bounds, that an end tag always finds the top of the stack in the
flops, one ``EXC`` per document, credits only for start tags, and the table
bus rules (one-cycle ack, own selects only, zero read data without ack, no
access while the datapath is busy). It also asserts that an item skips the
lookup stages only when they are empty, that the read-ahead buffer never
holds more than four words or takes a word while full, and that every end tag
decided in the collector meets, at K, the depth of the level it was compared
against.

The proofs of ``dv/formal/gx_sym.sby`` take ``gx_sym_check`` alone, with the
collector's verdict as a free input. They show that a decided end tag raises
MISMATCH exactly when its verdict says so and an undecided one exactly when
its identity differs from the one its start tag pushed, and that the peek
port shows exactly the entry that the start tag of that level pushed. The
compare in ``gx_sym_front`` itself has no proof and is checked by the unit
test only.

The proofs read a model of the RAM wrapper in flops
(``dv/formal/gx_sym_ram.sv``), with the wrapper's timing of a registered
request and the array access on the next edge. The small build's tag stack
now maps to a macro, whose model would add 128 rows of 64 bits for each slice
to the proof. The bounded tasks also drop the stack bits that the narrow
harness ties to zero before the solver sees them. With
``python3 dv/formal/run_formal.py`` two at a time, the unbounded proof of the
tag stack (``gx_sym_prove``) passed in 199 s, and the cover task
(``gx_sym_cover``) reached the read-back compare at step 11, a decided end tag
that matches at step 4 and a document end after an exception at step 3, in
502 s. The end-tag compare (``gx_sym_etag``) is bounded at 13 cycles on the
SMT engine, down from 15, and passed in 1,166 s. With the wider entry a
15-cycle run found no counterexample in its first 13 steps in 20 minutes and
then spent more than four minutes on the next one, so it could not finish
within the runner's 30-minute limit, and the bit-level engine was slower
still. The cover task reaches the read-back compare at step 11, so 13 cycles
still include one read-back.
