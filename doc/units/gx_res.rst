gx_res: result unit
===================

``gx_res`` turns the accept events of ``gx_nfa`` into one result packet per
document. It looks up each accepting state's query list, sets the list's
query IDs in a match bitmap, and at the document end sends the header at once
and then walks the bitmap to send the IDs in ascending order. The unit is
split into ``gx_res`` (input, lists, bitmap fill, table access) and
``gx_res_out`` (walk, ID pairing, output stream).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``gx_nfa_ae_valid``, ``gx_res_ae_ready``
     - in, out
     - 1, 1
     - Accept event handshake. Ready depends on registers only
   * - ``gx_nfa_ae_kind``, ``_state``, ``_off``, ``_status``, ``_code``
     - in
     - 2, ``GX_QID_W``, 25, 2, 4
     - ``ACCEPT`` with its state, ``DOC_END``, or ``EXC`` with its violation
   * - ``m_axis_tdata``, ``m_axis_tlast``, ``m_axis_tvalid``, ``m_axis_tready``
     - out, out, out, in
     - 32, 1, 1, 1
     - Result stream, driven from a four-entry FIFO
   * - ``gx_csr_tbl_*``, ``gx_res_tbl_ack``, ``gx_res_tbl_rdata``
     - in, out
     - see the table bus
     - Selects 10 (accept map) and 11 (query list)
   * - ``gx_res_idle``
     - out
     - 1
     - No event, open document, packet or table access is inside the unit,
       and neither an event nor a request on select 10 or 11 is offered
   * - ``gx_res_ready``
     - out
     - 1
     - The post-reset sweep is done
   * - ``gx_res_done``, ``_status``, ``_code``, ``_count``
     - out
     - 1, 2, 4, 13
     - One pulse in the cycle after a header word is transferred. The code
       is zero for OK and the count is zero otherwise

Pipeline
--------

Accepts and exceptions take the same in-order path. A document end closes its
buffer at the issue stage, or at once when it is taken, and the buffer is
handed to the walk only when none of its items is left between the issuer
and the count, so a document end always follows the updates of its own
accepts.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - The event is taken. An ``ACCEPT`` reads the accept map at its state. A
       ``DOC_END`` that finds P1, P2, the event FIFO and the issuer empty and
       its buffer free closes the buffer here and goes no further
   * - P1, P2
     - The event waits for the accept map entry, which is pushed with it into
       a four-entry event FIFO
   * - Issue
     - The FIFO head starts once the buffer of its document is free. An
       ``ACCEPT`` issues the items of its list one a cycle, reading the query
       list at each, and leaves the FIFO with its last item. An ``EXC`` is
       recorded if it is the document's first, and a ``DOC_END`` closes the
       buffer and switches to the other one. Nothing of it enters Q1
   * - Q1, Q2
     - The item waits for the query list
   * - U0
     - The item's word is read from the level-two buffer and its summary bit
       is sampled. An item whose word index lies past the bitmap is dropped
   * - U1, U2
     - The stored word (zero when the summary bit was clear) is merged with
       the mask and written back, and the summary bit is set. The mask bits
       that were clear in the stored word are kept as the item's new bits
   * - U3
     - The new bits are counted in four quarters
   * - U4
     - The quarter counts are added to the document's count

The issuer never waits for an earlier item, so a list of ``n`` items takes
``n`` issue cycles whether or not its queries were already set. Single-item
lists therefore run at one accept event a cycle, and longer lists at one item
a cycle, which is one accept event every ``n`` cycles because the query list
has a single port.

A closed buffer waits in ``gx_res_closed_q`` while any of Q1 to U4 holds an
item of it, and is handed over (``gx_res_doc_ready_q``) in the cycle after
the last one is counted, or in the cycle after the close when none is in
flight. The items behind the close go to the other buffer, so the wait only
drains. With the output always ready, the header leaves two cycles after a
document end that finds its accepts drained, and about eleven cycles after
one that follows its last accept closely, which still has the accept map,
the query list and the bitmap update ahead of it.

The count of a document is the number of bits its items set for the first
time, so it equals the number of IDs in the bitmap whatever the accept
stream repeats. The accept map's count field is stored and read back but not
used.

Bitmap
------

Each of the two buffers holds ``GX_L2_WORDS`` words of 64 bits in a
``gx_ram_1r1w`` (4,096 bits in the large build, so flops) and
``GX_L2_WORDS`` summary bits in flops. A summary bit is set only by a write
with a non-zero mask, so a set summary bit always stands for a non-zero word.
A word whose summary bit is clear is taken as zero and is never read, so
contents left by reset, by power-up or by an aborted walk cannot reach a
result.

One document fills one buffer while the walk empties the other. The issue
stage waits only when the next document's buffer is still being walked, and
this is the only case in which the input stalls apart from a full event FIFO.

Read-modify-write hazards
~~~~~~~~~~~~~~~~~~~~~~~~~

A U0 read sees every write requested at least one cycle earlier. The two
writes requested in the two cycles before an item reaches U2 are kept with
their buffer, word and data, and the newer matching one replaces the stored
word. The summary bit sampled at U0 covers the same writes as the read, so
the two always agree. Items of consecutive lists can hit one word in
consecutive cycles, and this forwarding is what keeps their new bits, and so
the count, exact.

Output
------

At the hand-over the header is built from the sequence number, the status and
either the count or the code. It is written straight into the output FIFO
when the encode stage before that FIFO is empty, which it always is unless
the previous packet's last word is in it, and goes through that stage
otherwise. For an OK document the walk picks the lowest
set summary bit each cycle, reads that word and writes zero to it in the same
cycle (the read returns the old contents), and clears the summary bit. The
words go through a four-entry FIFO to the pairing stage, which takes the two
lowest bits of the current word each cycle. An odd ID is held as a partner
for the next word, and the last one is padded with 0xFFFF. The pairing
chooses bit masks, and the IDs are encoded one stage later to keep the
priority logic and the encoders in separate cycles. The word counts that the
pairing needs are computed when a word enters the FIFO and when a word is
reduced, so the pairing decision uses registered flags only.

A failed document sends the header and the offset word, and the walk clears
its buffer at one word a cycle without reading. The header of an OK document
carries ``tlast`` when its buffer has no summary bit set. ``tlast`` of every
other packet is set on the word that empties the walk, so the packet length
always agrees with the bitmap.

Table access
------------

A request on select 10 or 11 is served only from the idle state. The memory
port is taken from the datapath for that one cycle, which is safe because
the control unit raises requests only while the block is drained. The
datapath's read, not the request, steers the address mux, so that a reset in
the cycle of a write changes only the enables. A write
stores the entry's low bits. A read returns the entry zero-extended with
``gx_res_tbl_ack``, three cycles after the request. Other selects get no
answer.

Reset
-----

Reset clears the control state, drops any packet part way out, sets the
sequence number to zero and starts the sweep, which writes zero to every word
of both buffers in ``GX_L2_WORDS`` cycles. ``gx_res_ready`` rises when it
ends, and until then ``gx_res_ae_ready`` and ``m_axis_tvalid`` stay low.

Parameters
----------

The sizes come from the build, and only the proof sets smaller ones.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Build value
     - Meaning
   * - ``STATES``
     - ``GX_QUERIES``
     - Accept map entries
   * - ``ITEMS``
     - ``GX_QUERIES``
     - Query list items
   * - ``WORDS``
     - ``GX_L2_WORDS``
     - Bitmap words per buffer, a power of two of at least two
   * - ``WORD_BITS``
     - 64
     - Bits per bitmap word, a power of two of at least four. Mask bits above
       it are ignored
   * - ``SEQ_BITS``
     - ``GX_SEQ_W``
     - Width of the sequence number, which the header zero-extends to 16 bits

Verification notes
------------------

The bound checker ``gx_res_chk`` covers the output handshake, the table ack
pulse and zero read data, the event, word and output FIFOs, the separation
of the filled and walked buffers, the rule that a busy buffer takes no item,
the issuer's rule that it never idles while an event waits for a free
buffer, and the sweep.

The unit test in ``dv/unit/res`` loads a random query set over the table
bus, with one state whose list has an item in every word, states whose list
is a single item and states whose list has four items, and drives documents
of random accepts, first and repeated violations, and back-pressure. Its
expected packets come from the query sets alone. It checks the header latency
with the output always ready, at most 12 cycles right behind the accepts and
at most two once they have drained, one single-item accept a
cycle, one list item a cycle for multi-item lists back to back (once with
every list new to its document and once with every list repeated, so already
taken), a reset part way through a packet, and read-back of both tables. The
properties of ``dv/formal/gx_res_props_sva.sv`` are bound in as well. Run it
with a random start state to exercise the summary-bit rule.

.. list-table:: Unit test figures (``make test TEST_ONLY=res_unit``, large build)
   :header-rows: 1

   * - Case
     - Measured
   * - Header latency from the document end, output always ready
     - at most 11 cycles
   * - Header latency from a document end behind drained accepts
     - 2 cycles
   * - 200 single-item accepts
     - 201 cycles
   * - 180 accepts of lists new to their document (1,920 items, 20
       document ends)
     - 1,931 cycles, 0.994 items and 0.093 accepts a cycle
   * - 225 accepts of lists already taken (2,400 items, one document end)
     - 2,392 cycles, 1.003 items and 0.094 accepts a cycle

The second throughput figure passes one item a cycle only because the
event FIFO and the two input stages still hold events when the last one is
taken.

The synthesis script of ``make synth`` on ``gx_res`` alone in the large build
meets the clock with 7 ps to spare by the layout estimate, on a path from the
walk's buffer select to the summary bits. The same run on the unit before the
early close gave 1 ps on the same kind of path.

The proof ``dv/formal/gx_res.sby`` and its limits are described in
``dv/formal/README.rst``.

Keep in mind when you check results:

* The count in the header is the number of IDs in the bitmap, whatever the
  accept map count fields hold.
* An accept map entry with an item count of zero is treated as one item.
