gx_sym name resolver
====================

``gx_sym`` sits between ``gx_lex`` and ``gx_prd``. It turns every element and
attribute name of the token stream into a symbol, keeps the tag stack, and
raises MISMATCH, DUPATTR and the DEPTH overflow. Name bytes are absorbed and
each name event leaves with its symbol in ``gx_sym_tok_sym``. Attribute value
bytes and all other events pass through unchanged and in order.

The unit is split into ``gx_sym`` (byte collector, item queue and table bus),
``gx_sym_lookup`` (hash probe, candidate walk and name compare),
``gx_sym_check`` (tag stack, attribute set, exceptions and credits) and
``gx_sym_fifo`` (the small flop queues between them).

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
     - ``gx_sym_*_q`` in ``gx_sym``, item queue (2)
     - Run the CRC-32C over the name bytes (``gx_crc32c``), count the length,
       pack the bytes into 64-bit words and write full words to the name
       ring. A name event queues the name with its length, CRC, first ring
       word and last (tail) word. Value tokens and other events queue as they
       are
   * - P, H1, H2
     - ``gx_sym_probe_*_s1``, ``_s2``, compare queue (4)
     - Read bucket ``c[NHBKT_W-1:0]`` of bank 0 and bucket
       ``c[2*NHBKT_W-1:NHBKT_W]`` of bank 1, then filter the eight entries by
       valid bit, tag ``c[31:22]`` and length into a candidate mask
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

Each open element keeps its identity: symbol, length and CRC-32C (54 bits in
the large build). Two identities are equal exactly when all three fields are
equal. For two known names this is the symbol compare, for two unknown names
it is length and CRC, and a known and an unknown name always differ in the
symbol.

The stack is a ``gx_ram_1rw`` of ``GX_DEPTH`` entries, written through on
every push at address ``level - 1``. The top four levels are also kept in
flops, in slot ``level mod 4``, so an end tag compares against a flop. A pop
from level ``d`` clears slot ``d mod 4`` and, when ``d > 4``, reads level
``d - 4`` back into that slot two cycles later. A refill only fills a slot
that is still empty, so a push into the same slot in the meantime wins. Four
slots cover back-to-back pops, because level ``d - 4`` is needed no sooner
than four pops later and arrives after two cycles. The RAM port is used by at
most one push or one refill read a cycle, since K handles one item a cycle.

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
     - Depth above zero and identity equal to the top of the stack, then pop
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
held off. Once the datapath is idle, the request takes the memory port for one
cycle and ``gx_sym_tbl_ack`` pulses two cycles later, with a read's entry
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
     - 256 x 54
     - 64 x 51
     - ``gx_ram_1rw``

Throughput
----------

An item costs one cycle in every stage except W, where a known name costs one
cycle per 8 bytes. Name byte tokens cost only stage C. On the unit testbench's
typical stream (names of 2 to 20 bytes, a fifth of the start tags with one
attribute, no backpressure, tokens split at random into 1 to ``GX_W`` bytes)
the unit takes about 3.1 document bytes a cycle in the large build and 1.4 in
the small build. This was measured over 8 documents of 150 elements each, with
the document length estimated from the element and attribute sizes.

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
``dv/unit/sym/sym.f``. Give the list the define of one build. It loads a name
table through the table bus, built by its own CRC-32C function and bucket
placement, and compares every outgoing token and the credit count with a
model of the checks written from the interface specification. Its cases are
known names in both banks and in a shared bucket, names of 200 to 255 bytes,
names that differ only in their last byte, decoy entries that agree in tag and
length but not in bytes, name pairs with equal length and CRC-32C (both known,
both unknown, one of each), MISMATCH, DUPATTR, DEPTH at the limit and one
past it, exceptions from upstream, names cut off by ``EXC``, random documents
under three backpressure settings, a random walk of the stack to the depth
limit, a ring-full stall, table readback and throughput. Equal-CRC pairs are
made by appending four bytes computed backwards from the target CRC.

The bound checker ``dv/checkers/gx_sym_chk.sv`` asserts both handshakes, the
four queues and the ring against overflow and underflow, the depth and
attribute bounds, that an end tag always finds the top of the stack in the
flops, one ``EXC`` per document, credits only for start tags, and the table
bus rules (one-cycle ack, own selects only, zero read data without ack, no
access while the datapath is busy).

Limits
~~~~~~

* ``ETAG`` at depth zero gives MISMATCH. ``gx_lex`` reports such an end tag
  as ROOT first, so it is not expected.
* A 33rd ``ATTR_NAME`` is not added to the set. ``gx_lex`` raises ATTRS
  before it.
* A name longer than 255 bytes is not detected here. ``gx_lex`` raises
  NAMELEN first, and the checker asserts the bound.
