gx_prd predicate unit
=====================

``gx_prd`` sits between ``gx_sym`` and ``gx_nfa``. It decodes every attribute
value, looks the pair of attribute symbol and decoded value up in the
predicate tables, and turns the token stream into tag events. The unit is
split into ``gx_prd_dec`` (token decoder) and ``gx_prd`` (accumulator, lookup,
event queue and table bus).

Pipeline
--------

Every item travels in stream order through the stages below. An item is an
attribute value to look up or one of the events ``STAG``, ``STAG_CLOSE``,
``STAG_EMPTY``, ``ETAG``, ``DOC_END`` and ``EXC``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - D
     - ``gx_prd_dec_*_q``
     - Decode the token at the input port into up to four bytes and pass its
       event on
   * - A
     - ``gx_prd_acc_*_q``, slot queue
     - Append the bytes to the 32-byte value buffer, the length and the
       CRC-32C, and write a slot at ``ATTR_VALUE`` or at an event
   * - I, H1, H2
     - ``gx_prd_h1_*_q``, ``gx_prd_h2_*_q``
     - Read bucket ``c[PBKT_W-1:0]`` of bank 0 and bucket
       ``c[2*PBKT_W-1:PBKT_W]`` of bank 1, then filter the eight entries by
       valid bit, tag ``c[31:22]`` and length into a candidate mask
   * - Q, V1, V2
     - ``gx_prd_v1_*_q``, ``gx_prd_v2_*_q``
     - Read the value entry of one candidate a cycle and compare attribute
       symbol, length and all 32 bytes
   * - Out
     - event queue, ``gx_prd_te_*_q``
     - Queue the tag event and drive the registered output

A token without reference bytes is decoded whole in one cycle. Each literal
tab, LF and CR becomes a space, and an LF that follows a literal CR is removed,
also when the CR ended the previous token. A token with reference bytes
(``refmask`` set on a present byte) is stepped one byte a cycle. Its plain
bytes are normalized as above, and its reference bytes drive a small state
machine that accumulates the decimal or hexadecimal value (21 bits) or records
the first two letters of an entity name. The ``;`` emits the character as one
to four UTF-8 bytes. The state machine is cleared by every event, so a
reference cut off by ``EXC`` leaves nothing behind and nothing waits for its
``;``.

The CRC starts at ``ATTR_NAME`` from the two bytes of the zero-extended
attribute symbol and then runs over the decoded bytes, four a cycle. The
length saturates at 33. A value is looked up only when its symbol is known
and its length is at most 32. Other values still take a slot, so that order
is kept, but they read no memory.

Slot queue
~~~~~~~~~~

The slot queue holds the items between stages A and V2 (eight slots in the
large build, four in the small). A slot keeps the value buffer, length, key
bits and event fields until the compare frees it, so only the slot index
travels down the pipeline. Four pointers walk the queue in order: write (A),
issue (I), sequence (Q) and free (V2). The filter in H2 writes the candidate
mask and the eight predicate IDs back into the slot, and Q clears one
candidate a cycle. An item with no candidate passes Q in one cycle. An item that reads no hash
bucket (an event, or a value that is not looked up) is marked filtered with
an empty mask as it issues, so it can pass Q in the next cycle instead of
waiting for H2. It still overtakes nothing, because Q walks the slots in
order. Its own H2 write follows before V2 can free the slot and writes the
same empty mask. An item
with several candidates keeps the first full match and ignores the rest, so
each attribute yields at most one ``PRED``.

Event queue
~~~~~~~~~~~

The event queue has 64 entries with three pointers. ``PRED`` items are written
at the write pointer but stay invisible to the reader until their ``START``
moves the commit pointer past them. ``EXC`` and ``DOC_END`` are written at the
commit pointer, which drops any ``PRED`` items of a start tag that never
closed. Stage I issues an item only while the entries in use plus the items
in flight are fewer than 64, so V2 never finds the queue full and the
pipeline needs no stall after I.

When no entry is visible and the output register can load, an event other
than ``PRED`` leaves V2 straight into the output register and the three
pointers step past it. A ``START`` does so only when no ``PRED`` item of its
tag waits uncommitted, while ``EXC`` and ``DOC_END`` may drop such items on
the way.

An event that finds no item at all between stages A and V2 (the slot queue
empty) goes one step further and passes the lookup stages. It leaves stage A
straight into the output register under the same conditions, and its slot is
written but not taken, so the slot pointers do not move. An ``EXC`` or
``DOC_END`` that passes this way moves the write pointer of the event queue
back to the commit pointer, which drops the ``PRED`` items of an unclosed tag
as the queued path does. Order is kept, because nothing is queued ahead of
the event. Most end tags and every document end whose start tag has left
take this path, and so does a start tag without attributes that follows an
empty unit.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits, large (small)
     - Wrapper
   * - Predicate hash bank 0 and bank 1
     - 512 x 112 (64 x 100) each
     - ``gx_ram_1rw``
   * - Predicate values
     - 2,048 x 275 (256 x 272)
     - ``gx_ram_1rw``

Both hash banks are read in the same cycle for every probe. The value store
has one read a cycle, which is shared by the candidates of consecutive items.

Throughput and latency
----------------------

A token is taken every cycle unless it carries reference bytes, which cost
one cycle a byte. Lookups are pipelined, and a new item can enter stage I
every cycle. Only a collision with several candidates adds a cycle for each
candidate after the first. The unit testbench drives 100 start tags of the
form ``<Amt Ccy="EUR"/>`` back to back, and then 100 with a second attribute,
and measures no stall cycle at the input in either build.

With the consumer always ready, an end tag or a ``DOC_END`` that enters an
empty unit leaves two cycles after its token is taken (stage D, then the
output register), and a ``DOC_END`` right behind an attribute lookup leaves
after ten (``make test TEST_ONLY=prd_unit``, both builds). The unit test
fails if the first figure passes two.

Synthesis of the unit alone meets 480 MHz at the slow corner in both builds by
the layout estimate. The longest path is the four-byte CRC-32C update in
stage A. With the direct path from stage A, the synthesis script of
``make synth`` on ``gx_prd`` alone in the large build meets the clock with
0 ps to spare by the layout estimate, against 2 ps on the same run without
it. The small build was not synthesized again.

Table bus
---------

Selects 3 (``PRED_HASH0``), 4 (``PRED_HASH1``) and 5 (``PRED_VALUE``) are
served. A request to one of them holds ``gx_prd_tok_ready`` low and is started
once the datapath is empty and no document is open. The access takes the
memory port through a plain mux, steered by the datapath's own read so that a
reset changes only the enables, and ``gx_prd_tbl_ack`` pulses three cycles
after the start, with the entry zero-extended on ``gx_prd_tbl_rdata``. Other
selects get no acknowledgement, and ``gx_prd_tbl_rdata`` is zero whenever ack
is low. Note that a request raised in the middle of a document would wait
for a ``DOC_END`` that the held input cannot deliver. ``gx_csr`` prevents
this because it raises requests only while the block is drained.

Exceptions and credits
----------------------

``EXC`` passes through as an ``EXC`` tag event, and every token after it is
dropped up to ``DOC_END``, which passes. ``gx_prd_credit_ret`` pulses one
cycle after each dropped ``STAG_NAME`` or ``STAG`` token. It also pulses after
an ``EXC`` that arrives while a start tag is open (``STAG_NAME`` taken and no
``STAG_CLOSE`` or ``STAG_EMPTY`` yet), because that tag will never reach
``gx_nfa`` as a ``START``. Units upstream must therefore not return the
credit of a start tag whose ``STAG_NAME`` they have already forwarded.

Reset
-----

Reset clears every queue and pointer, so a document in flight is lost without
output. The memories keep their contents. ``gx_prd_tok_ready`` stays low
while ``rst_n`` is low and for the first cycle after it rises.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields that carry data
   * - ``PRED``
     - ``te_pred``
   * - ``START``
     - ``te_sym``, ``te_empty``, ``te_off`` (the ``>``)
   * - ``END``
     - none
   * - ``DOC_END``
     - ``te_off`` (the length)
   * - ``EXC``
     - ``te_off``, ``te_status``, ``te_code``

Fields not listed for a kind are undefined. ``te_pred`` and the low bits of
``te_sym`` share one register.

Verification
------------

The unit testbench is in ``dv/unit/prd``. Give the simulator the file list
``dv/unit/prd/prd.f``, the define ``GX_BUILD_LARGE`` or ``GX_BUILD_SMALL`` and
the top ``tb_gx_prd``, and run it from the repository root. It prints one line
for each case and ends with ``N passed, N failed``.

The testbench builds the table image with its own CRC-32C and placement, loads it over
the table bus and reads entries back. A decoder written from the XML 1.0
rules gives the expected values. The directed cases cover the predefined
entities, character references of one to four UTF-8 bytes, references that
decode to a predicate value, 32 and 33 decoded bytes, long raw values, literal
white space against referenced characters (also split across tokens and in
tokens with references), two satisfied predicates in one tag, a value under
another attribute name, a crafted tag and length collision, empty values,
exceptions with the drop and the credits, throughput, reset in mid-traffic
followed by a token or a table read at once, 32 predicates in one tag
behind a stalled consumer, and the end path of an end tag and a document
end into an empty unit and behind a lookup. Random documents then run with backpressure on
both sides.

The collision case does not search for a real CRC-32C collision. It writes a
hash entry with the probed value's tag and length that points at another
predicate, which is what the hardware sees in a real collision.

The checker ``gx_prd_chk`` covers both handshakes, the slot and event queue
bounds and order, at most 32 ``PRED`` items before a ``START``, and the table
acknowledgement rules.
