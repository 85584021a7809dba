Interface specification
=======================

gaur-xpf takes XML documents on an AXI4-Stream input, checks each one for
well-formedness, matches it against the loaded query set and returns exactly
one result packet per document on an AXI4-Stream output. You load the tables
and control the block over AXI4-Lite. Everything on this page is visible at
the ports and registers, and the testbench's reference model is written from
it.

Two builds share one RTL source. The define ``GX_BUILD_LARGE`` or
``GX_BUILD_SMALL`` in the build's file list selects the sizes below.

.. list-table:: Build sizes
   :header-rows: 1

   * - Size
     - Large
     - Small
   * - Queries (query IDs 0 to N-1)
     - 4,096
     - 512
   * - NFA states
     - 16,384
     - 2,048
   * - NFA lanes (``BUILD`` bits 15:8)
     - 8
     - 1
   * - NFA banks
     - 8
     - 2
   * - Transition buckets per bank (four entries each)
     - 2,048
     - 1,024
   * - Name symbols
     - 8,192
     - 1,024
   * - Name hash buckets per bank (four entries each)
     - 2,048
     - 256
   * - Name store words (64 bits)
     - 16,384
     - 2,048
   * - Predicates
     - 2,048
     - 256
   * - Predicate hash buckets per bank (four entries each)
     - 512
     - 64
   * - Nesting depth
     - 256
     - 64
   * - Active-state entries
     - 8,192
     - 1,024
   * - Input bytes per cycle
     - 4
     - 1

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released inside through a
       synchronizer
   * - ``s_axis_tdata``
     - in
     - 32
     - Document bytes, ``tdata[7:0]`` first
   * - ``s_axis_tkeep``
     - in
     - 4
     - Byte ``i`` is part of the document when ``tkeep[i]`` is set
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a document
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - Input handshake
   * - ``m_axis_tdata``
     - out
     - 32
     - Result words
   * - ``m_axis_tlast``
     - out
     - 1
     - Last word of a result packet
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - Output handshake
   * - ``s_axil_awaddr``, ``s_axil_awvalid``, ``s_axil_awready``
     - in, in, out
     - 12, 1, 1
     - Write address channel
   * - ``s_axil_wdata``, ``s_axil_wstrb``, ``s_axil_wvalid``,
       ``s_axil_wready``
     - in, in, in, out
     - 32, 4, 1, 1
     - Write data channel. ``wstrb`` is ignored and every write is a
       whole word
   * - ``s_axil_bresp``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, out, in
     - 2, 1, 1
     - Write response, OKAY (0) or SLVERR (2)
   * - ``s_axil_araddr``, ``s_axil_arvalid``, ``s_axil_arready``
     - in, in, out
     - 12, 1, 1
     - Read address channel
   * - ``s_axil_rdata``, ``s_axil_rresp``, ``s_axil_rvalid``,
       ``s_axil_rready``
     - out, out, out, in
     - 32, 2, 1, 1
     - Read data channel

Both streams follow AXI4-Stream. A transfer happens in a cycle where valid
and ready are both high, and the output holds its data and valid until that
cycle. Address bits 1 to 0 of AXI4-Lite are ignored.

Document input
--------------

A document is the sequence of bytes whose ``tkeep`` bit is set, from the first
beat after the previous ``tlast`` up to and including the beat with ``tlast``.
A document starts with its first transferred beat, even one that carries no
bytes, and from then on it is taken to its ``tlast`` whatever ``CTRL`` says.
A beat whose ``tkeep`` is all zero carries no bytes, and holes may fall
anywhere in a beat. A beat with ``tlast`` and no bytes ends the document, so a
single such beat is a document of length zero, which is MALFORMED (no root
element). Byte offsets count the document's bytes from zero.

The block accepts beats only while the post-reset sweep is done, ``ENABLE``
is set and ``DRAIN`` is clear, or while it is inside a document that it
started to accept. It may lower ``tready`` at any time for flow control. Input
is never dropped except the rest of a document after its first violation,
which is read and discarded up to its ``tlast``.

The supported language is UTF-8 XML 1.0 without a document type declaration,
with these rules of the subset:

* A byte-order mark is not accepted. It is content before the root element.
* Names are opaque. A name starts with ``A``-``Z``, ``a``-``z``, ``_``, ``:``
  or any byte from 0x80 up, and continues with those and ``0``-``9``, ``.``
  and ``-``. The Unicode classes of non-ASCII name characters are not checked.
* The XML declaration is a processing instruction with the target ``xml`` at
  byte 0. Its pseudo-attributes are not checked. The target ``xml`` in any
  mix of case anywhere else is an error.
* The name-length limit counts the bytes of element names, in start and end
  tags, and of attribute names. A processing-instruction target and an
  entity name have no length limit.
* Entity names are case-sensitive, a hexadecimal character reference starts
  with a lower-case ``&#x``, and leading zeros in character references are
  accepted.

Result output
-------------

Every document gets exactly one result packet, in document order. A packet is
a header word followed by zero or more words, and ``tlast`` is set on its last
word.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``SEQ``
     - Document sequence number, 0 for the first document after reset,
       wrapping at 65,536
   * - 17:16
     - ``STATUS``
     - 0 OK, 1 MALFORMED, 2 OVERFLOW
   * - 30:18
     - ``FIELD``
     - OK: the number of matching queries. MALFORMED: the error code.
       OVERFLOW: the limit code
   * - 31
     - reserved
     - 0

For OK, ``ceil(FIELD / 2)`` words follow. Each holds two query IDs, the lower
in bits 15:0 and the next in bits 31:16. The IDs are in ascending order and
each appears once. An odd count pads bits 31:16 of the last word with 0xFFFF.
A count of zero gives a header alone.

For MALFORMED and OVERFLOW one word follows with the byte offset of the
violation in bits 24:0 and zero above.

MALFORMED codes
~~~~~~~~~~~~~~~

The offset of a lexical check is the first byte at which the document can no
longer be completed into a document of the subset, except for references,
which are judged at their ``;``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Violation and offset
   * - 1
     - UTF8
     - A byte that cannot continue a valid UTF-8 sequence: a stray
       continuation byte, a lead byte 0xC0, 0xC1 or 0xF5 to 0xFF, a lead byte
       not followed by a continuation byte (offset of the byte that is not a
       continuation), an overlong three- or four-byte form (offset of the
       second byte, E0 followed by 80 to 9F, F0 followed by 80 to 8F), a
       surrogate (ED followed by A0 to BF, second byte), or a value above
       U+10FFFF (F4 followed by 90 to BF, second byte)
   * - 2
     - CHAR
     - A character outside the XML Char production. Bytes 0x00 to 0x08, 0x0B,
       0x0C and 0x0E to 0x1F at their own offset. U+FFFE and U+FFFF at the
       offset of their last byte
   * - 3
     - EOF
     - The document ended before it was complete, including a document with
       no root element and a ``tlast`` inside a multi-byte character. The
       offset is the document length
   * - 4
     - DOCTYPE
     - ``<!D`` before the root element, at the ``D``
   * - 5
     - XMLDECL
     - A processing-instruction target equal to ``xml`` in any case, other
       than the declaration at byte 0. The offset is the byte that ends the
       target
   * - 6
     - SYNTAX
     - Any other markup error: a bad name start, a missing ``=`` or quote,
       missing whitespace between attributes, ``<`` inside an attribute value,
       a bad byte after ``</name``, ``<!`` followed by anything but ``--`` or
       (inside the root) ``[CDATA[``, and a processing-instruction target that
       is not a name. The offset is the first byte that the grammar rejects
   * - 7
     - ROOT
     - Content outside the root element: non-white text, a reference, CDATA,
       a second element, or an end tag. The offset is the first byte that
       cannot appear there (the text byte, ``&``, the ``[`` of ``<![``, the
       ``/`` of ``</``, or the first name byte of a second element)
   * - 8
     - CDEND
     - ``]]>`` in character data, at the ``>``
   * - 9
     - REFSYNTAX
     - ``&`` not followed by a name start or ``#``, ``&#`` not followed by a
       digit or ``x``, ``&#x`` not followed by a hex digit, or a byte inside a
       reference that is neither part of it nor ``;``. The offset is that byte
   * - 10
     - REFNAME
     - An entity name other than ``lt``, ``gt``, ``amp``, ``apos`` and
       ``quot``, at its ``;``
   * - 11
     - REFCHAR
     - A character reference whose value is not an XML Char, at its ``;``
   * - 12
     - MISMATCH
     - An end-tag name that differs from the open element's name. The offset
       is the byte after the end-tag name (whitespace or ``>``)
   * - 13
     - DUPATTR
     - An attribute name repeated within one start tag. The offset is the byte
       after the repeated name (whitespace or ``=``)
   * - 14
     - COMMENT
     - ``--`` inside a comment not followed by ``>``, at the byte after
       ``--``

Two names are equal for MISMATCH and DUPATTR when they resolve to the same
known symbol. Two unknown names are equal when their lengths and CRC-32C
values are equal, so a crafted pair of different unknown names with equal
length and CRC-32C passes as equal. A known and an unknown name are never
equal.

OVERFLOW limits
~~~~~~~~~~~~~~~

A document that passes a limit gets OVERFLOW and never a partial OK.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Limit and offset
   * - 1
     - NAMELEN
     - An element or attribute name longer than 255 bytes, at its 256th byte
   * - 2
     - ATTRS
     - A 33rd attribute in one start tag, at the first byte of its name
   * - 3
     - DOCLEN
     - A document longer than ``DOC_LIMIT`` bytes, at offset ``DOC_LIMIT``
   * - 4
     - DEPTH
     - A start tag that would open nesting level 257 (large) or 65 (small).
       The root element is level 1. The offset is the byte after the
       start-tag name
   * - 5
     - ACTIVE
     - A non-empty element whose active set does not fit in the active-state
       entries, at the ``>`` that closes its start tag
   * - 6
     - TABLE
     - A transition probe that reads the chain limit of 64 buckets and still
       finds the overflow bit set, at the ``>`` that closes the start tag

Order of violations
~~~~~~~~~~~~~~~~~~~

The result reports the violation that comes first in stream order, which is
the order of offsets with these refinements:

* At one byte, DOCLEN comes first, then an encoding violation (UTF8, CHAR),
  then a markup check, then NAMELEN or ATTRS. A byte that cannot continue a
  UTF-8 sequence is UTF8 even when it is also a control character.
* A name is complete only when a legal delimiter ends it. A name cut off by a
  violation or by the end of the document gives no MISMATCH, DUPATTR or DEPTH
  check, and the violation or EOF is reported.
* A check made at the end of a name (MISMATCH, DUPATTR, DEPTH) comes before a
  markup check at the same or a later byte.
* ACTIVE and TABLE are checked only when the start tag is complete, so any
  violation inside the tag comes first. When one start tag passes both, TABLE
  is reported.

Everything after the first violation is ignored up to the document's end, and
it cannot change the next document's result.

Matching
--------

A query is an absolute XPath 1.0 location path of child (``/``) and
descendant (``//``) steps. A step's test is a name or ``*``, and a step may
carry one ``[@name='value']`` predicate with a value of at most 32 bytes. An
element matches a query when the path from the root to the element satisfies
the steps, and a step's predicate holds when the element has an attribute of
that name whose normalized value equals the predicate's value byte for byte.
A document's result lists every query that matches at least one element.

An attribute value is normalized as XML 1.0 prescribes for CDATA attributes.
Each literal tab, line feed and carriage return becomes a space, a literal
CR LF pair becomes one space, and a character or entity reference is replaced
by the character it names, which is kept as it is. A value whose normalized
form is longer than 32 bytes satisfies no predicate.

Registers
---------

All registers are 32 bits wide. Reads of an unused address return zero, and
writes to an unused or read-only address are ignored. Both answer OKAY.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x47585046
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000, major version in bits 31:16
   * - 0x008
     - ``BUILD``
     - RO
     - Bits 7:0 input bytes per cycle, bits 15:8 NFA lanes, bit 16 set for the
       small build
   * - 0x010
     - ``CAP_QUERIES``
     - RO
     - Number of queries
   * - 0x014
     - ``CAP_STATES``
     - RO
     - Number of NFA states
   * - 0x018
     - ``CAP_TRANS_BUCKETS``
     - RO
     - Transition buckets per bank
   * - 0x01C
     - ``CAP_SYMS``
     - RO
     - Number of name symbols
   * - 0x020
     - ``CAP_NAME_BUCKETS``
     - RO
     - Name hash buckets per bank
   * - 0x024
     - ``NAME_STORE_WORDS``
     - RO
     - The name store budget in 64-bit words
   * - 0x028
     - ``CAP_PREDS``
     - RO
     - Number of predicates
   * - 0x02C
     - ``CAP_PRED_BUCKETS``
     - RO
     - Predicate hash buckets per bank
   * - 0x030
     - ``CAP_DEPTH``
     - RO
     - Nesting depth
   * - 0x034
     - ``CAP_ACTIVE``
     - RO
     - Active-state entries
   * - 0x038
     - ``CHAIN_LIMIT``
     - RO
     - 64
   * - 0x03C
     - ``CAP_NFA_BANKS``
     - RO
     - Number of NFA banks
   * - 0x040
     - ``CTRL``
     - RW
     - Bit 0 ``ENABLE``, bit 1 ``DRAIN``. Bits 31:2 read as zero and writes
       to them are ignored. Reset value 0
   * - 0x044
     - ``STATUS``
     - RO
     - Bit 0 ``DRAINED``, bit 1 ``READY``, bit 2 ``ACCEPTING``
   * - 0x048
     - ``START_STATE``
     - RW, drained only
     - The NFA start state
   * - 0x04C
     - ``ACCEPT_COUNT``
     - RW, drained only
     - States below this number are accepting states
   * - 0x050
     - ``DOC_LIMIT``
     - RW, drained only
     - Longest accepted document in bytes, 1 to 16,777,216. Reset value
       16,777,216. A write outside that range gets SLVERR
   * - 0x054
     - ``SPREAD_FIRST``
     - RW, drained only
     - States from this number up are spread states (bits 14:0, or 11:0 in
       the small build). Reset value ``CAP_STATES``, so that no state is
       spread
   * - 0x080
     - ``TBL_SEL``
     - RW
     - Table select (bits 3:0). Reset leaves it unchanged, and after
       power-up it is unknown until written
   * - 0x084
     - ``TBL_ADDR``
     - RW
     - Entry address (bits 15:0). Reset leaves it unchanged, and after
       power-up it is unknown until written
   * - 0x088
     - ``TBL_CMD``
     - WO
     - Write 1 to write the staged entry, 2 to read the entry into the stage
   * - 0x0C0 to 0x0FC
     - ``TBL_DATA0`` to ``TBL_DATA15``
     - RW
     - The 512-bit entry stage. Bit ``i`` of an entry is bit ``i mod 32`` of
       ``TBL_DATA[i / 32]``. Reset leaves it unchanged, and after power-up it
       is unknown until written
   * - 0x100
     - ``CNT_DOCS``
     - RW
     - Result packets sent
   * - 0x104
     - ``CNT_OK``
     - RW
     - OK results
   * - 0x108
     - ``CNT_MALFORMED``
     - RW
     - MALFORMED results
   * - 0x10C
     - ``CNT_OVERFLOW``
     - RW
     - OVERFLOW results
   * - 0x110
     - ``CNT_BYTES``
     - RW
     - Document bytes accepted at the input, including the discarded rest of
       a document after its first violation
   * - 0x114
     - ``CNT_MATCHES``
     - RW
     - Query IDs sent in OK results
   * - 0x118
     - ``CNT_TABLE_FAULTS``
     - RW
     - Documents whose result is OVERFLOW TABLE, counted once each when the
       fault is found, before the header word is transferred
   * - 0x11C
     - ``CNT_REJECTED``
     - RW
     - Writes answered with SLVERR
   * - 0x140 + 4c
     - ``CNT_MAL[c]``
     - RW
     - MALFORMED results with code ``c``, for ``c`` from 1 to 14
   * - 0x180 + 4l
     - ``CNT_OVF[l]``
     - RW
     - OVERFLOW results with limit ``l``, for ``l`` from 1 to 6

Counters are 32 bits wide and wrap. Writing any value to a counter clears it.
A result counts when its header word is transferred on the output, and a
counter read includes every result whose header word was transferred before
the read address was taken. ``CNT_TABLE_FAULTS`` is the exception, so a
clearing write can fall between its count and the ``CNT_OVF[6]`` count of the
same document. When an event and a clearing write meet in one cycle, the
counter ends at zero and the event is lost.

``READY`` is set once the post-reset sweep is done, and ``DRAINED`` is set in
the same cycle. ``ACCEPTING`` is set while
``READY`` and ``ENABLE`` are set and ``DRAIN`` is clear. ``DRAINED`` is set
while the block is not accepting, no document has been partly accepted, and
no document or result is inside the block, including a result packet not yet
fully transferred. It is set without a settle time, one cycle after the block
has become empty with the input closed. When nothing is inside the block, no
document is partly accepted and the source offers no beat, a read of
``STATUS`` issued after the write response of a ``CTRL`` write that sets
``DRAIN`` or clears ``ENABLE`` returns ``DRAINED`` set. With the input closed
and no document partly accepted, a read of ``STATUS`` whose address is taken
two or more cycles after the last word of the last result has been
transferred returns ``DRAINED`` set.

Drain and table updates
~~~~~~~~~~~~~~~~~~~~~~~

Setting ``DRAIN`` or clearing ``ENABLE`` takes effect at the next document
boundary. A document already partly accepted is taken to its ``tlast``, and
then ``tready`` stays low. Once the last result has left, ``DRAINED`` is set.
Clearing ``DRAIN`` with ``ENABLE`` set starts accepting again.

Table accesses (``TBL_CMD``) and writes to ``START_STATE``, ``ACCEPT_COUNT``,
``DOC_LIMIT`` and ``SPREAD_FIRST`` are performed only while ``DRAINED`` is set. Otherwise they
get SLVERR, change nothing and count in ``CNT_REJECTED``. A table access with
a select above 11, select 7 or 9, or an address at or past the table's size
also gets SLVERR and counts. ``TBL_SEL``, ``TBL_ADDR`` and ``TBL_DATA`` can be written at any
time.

The write response of ``TBL_CMD`` is returned once the access is complete, so
a read of ``TBL_DATA`` after it sees the entry. An entry read returns exactly
the bits written, with zero above the entry's width. Bits written above the
entry's width are dropped.

The block handles one AXI4-Lite request at a time. When a read and a write are
both waiting, the write is served first. Table contents are not changed by
reset, and after power-up they hold unknown values until you load them.
Reset sets ``START_STATE`` and ``ACCEPT_COUNT`` to 0, ``DOC_LIMIT`` to
16,777,216 and ``SPREAD_FIRST`` to ``CAP_STATES``, so you must write the image
registers again after every reset.

Reset
~~~~~

Asserting ``rst_n`` aborts every document in flight without a result, drops a
result packet part way out without its remaining words, and clears the
sequence number, ``CTRL``, the image registers and the counters. A table
entry being written when ``rst_n`` falls must be written again. While
``rst_n`` is low and until ``READY`` is set, ``s_axis_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low and
``m_axis_tvalid``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low. The post-reset sweep takes at most 16,384 cycles
in the large build and 2,048 in the small one, counted from the first clock
edge with ``rst_n`` high. After it, AXI4-Lite works at once, and documents are
accepted once you set ``ENABLE``.

The stream partners and the AXI4-Lite master must be reset with the block.
If the block alone is reset, the source must restart at a document boundary
and the consumer must discard the partial packet it was receiving, because
neither stream carries a marker that would let the block or the consumer find
its place again. An AXI4-Lite request in flight when ``rst_n`` falls gets no
response, and AXI4-Lite has no time-out.

Tables
------

Software builds the table image from a query set and writes it entry by entry
through ``TBL_SEL``, ``TBL_ADDR``, ``TBL_DATA`` and ``TBL_CMD``. Every field is
little-endian within the entry, and unused entries must be written as zero
(valid bit clear). The widths below are given for the large build, with the
small build's in parentheses where they differ.

CRC-32C is the Castagnoli CRC with the reflected polynomial 0x82F63B78,
initial value 0xFFFFFFFF and final XOR 0xFFFFFFFF, so the CRC-32C of the
ASCII string ``123456789`` is 0xE3069283.

Symbols
~~~~~~~

Every element and attribute name of the query set gets a symbol from 0 to
8,191 (1,023). A name that the table does not hold resolves to the unknown
symbol 8,192 (1,024), which only ``*`` matches. The wildcard symbol 8,193
(1,025) appears only in transition keys. Symbol fields in the NFA tables are
14 (11) bits wide, and those in the name and predicate tables 13 (10).

Name hash (selects 0 and 1) and name store (select 2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A name with CRC-32C ``c`` over its bytes may sit in bucket ``c[10:0]``
(``c[7:0]``) of bank 0 or bucket ``c[21:11]`` (``c[15:8]``) of bank 1, in any
of the bucket's four entries. Entry ``k`` occupies bits ``46k + 45 : 46k``
(``40k + 39 : 40k``) of the bucket.

.. list-table:: Name hash entry
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 10:1
     - tag, ``c[31:22]``
   * - 18:11
     - name length in bytes, 1 to 255
   * - 31:19 (28:19)
     - symbol
   * - 45:32 (39:29)
     - first name store word

The name's bytes are stored from that word on, eight to a word, byte ``k`` in
bits ``8(k mod 8) + 7 : 8(k mod 8)`` of word ``first + k / 8``. A name resolves
to an entry only when the valid bit, tag, length and every byte agree. The
name store holds 16,384 (2,048) words, which is the budget in
``NAME_STORE_WORDS``.

Predicate hash (selects 3 and 4) and predicate values (select 5)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A predicate is identified by its attribute symbol ``a`` and its value ``v``,
and the pair is unique in an image. Its key CRC ``c`` is the CRC-32C of the
bytes ``a[7:0]``, ``a[15:8]`` (with ``a`` zero-extended to 16 bits) followed
by the bytes of ``v``. It may sit in bucket ``c[8:0]`` (``c[5:0]``) of bank 0
or bucket ``c[17:9]`` (``c[11:6]``) of bank 1. Entry ``k`` occupies bits
``28k + 27 : 28k`` (``25k + 24 : 25k``).

.. list-table:: Predicate hash entry
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 10:1
     - tag, ``c[31:22]``
   * - 16:11
     - value length, 0 to 32
   * - 27:17 (24:17)
     - predicate ID

.. list-table:: Predicate value entry, addressed by predicate ID
   :header-rows: 1

   * - Bits
     - Field
   * - 255:0
     - value, byte ``k`` in bits ``8k + 7 : 8k``, zero past the length
   * - 261:256
     - value length
   * - 274:262 (271:262)
     - attribute symbol

An attribute satisfies predicate ``p`` when both hash fields agree and the
value entry of ``p`` holds the same attribute symbol, length and bytes.

NFA
~~~

A transition target is a 16-bit (13-bit) field: bit 0 valid, bit 1 the dedup
mark, and the state number above. The transitions and wildcard children of a
state include copies of those of its descendant child, so that a ``//`` step
also matches a child. The mark must be set on every reference to a descendant
state or to a state that some copied transition targets, the original
transition from the descendant state included, and nowhere else.

The NFA tables are split into banks by the low bits of the state number.
State ``s`` belongs to bank ``s mod B``, where ``B`` is the number of NFA banks
(``CAP_NFA_BANKS``), and both its header and its transitions sit in that
bank.

.. list-table:: State header, select 6, at address ``state``
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - has named or predicated children on a name (probe on the element
       symbol)
   * - 1
     - has predicated wildcard children (probe on the wildcard symbol)
   * - 2
     - self-loop (a descendant state, active again one level down)
   * - 18:3 (15:3)
     - first unpredicated wildcard child
   * - 34:19 (28:16)
     - second unpredicated wildcard child
   * - 50:35 (41:29)
     - descendant child

.. list-table:: Transition entry
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 14:1 (11:1)
     - source state
   * - 28:15 (22:12)
     - symbol, a name symbol or the wildcard symbol
   * - 40:29 (31:23)
     - predicate key, a predicate ID or 2,048 (256) for none
   * - 56:41 (44:32)
     - first target
   * - 72:57 (57:45)
     - second target

The transitions are select 8. Bucket ``h`` of bank ``b`` is at address
``b * N + h``, where ``N`` is the number of transition buckets per bank
(``CAP_TRANS_BUCKETS``), and the transitions of state ``s`` sit in bank
``s mod B``. A transition bucket holds four entries, entry ``k`` at bits
``73k + 72 : 73k`` (``58k + 57 : 58k``), and the overflow bit at bit 292
(232). A probe for state ``s`` and symbol ``y`` starts at bucket
``h = c[10:0]`` (``c[9:0]``) of the state's bank, where ``c`` is the CRC-32C
of the four bytes ``s[7:0]``, ``s[15:8]``, ``y[7:0]``, ``y[15:8]`` with both
zero-extended to 16 bits. It reads bucket ``h``, then ``h + 1`` and onward,
modulo ``N`` within the same bank, for as long as the bucket just read has
its overflow bit set, and it reads at most 64 buckets. Every valid entry read whose state and symbol equal
the probe's contributes when its predicate key is none or a predicate that the
element satisfies. The same (state, symbol, predicate key) must not appear
twice in the whole table.

A state whose number is at or above ``SPREAD_FIRST`` is a spread state. Its
header stays in bank ``s mod B``, but its transitions may sit in any bank, at
the same home bucket ``h`` and with the same chain rule in each bank. A probe
for a spread state reads bucket ``h`` and its chain in every bank, so the
keys of one state with many predicated children can be placed across the
banks and are found in parallel. Only the states that need it should be
spread, because each probe of a spread state costs one read in every bank.
A state below ``ACCEPT_COUNT`` should not be a spread state, and the compiler
numbers spread states last.

On every start tag, each state ``t`` of the parent's active set contributes
to the element's next set:

* ``t`` itself, when its self-loop flag is set,
* its descendant child and both wildcard children, when valid,
* when bit 0 is set and the element's symbol is known, every target of the
  probe on (``t``, element symbol),
* when bit 1 is set and the element satisfies a predicate, every target of the
  probe on (``t``, wildcard).

The next set is a set, with no state twice. The parent's active set of the
root element is the start state alone. Every state in the next set whose
number is below ``ACCEPT_COUNT`` is an accepting state and adds its query
list to the result. The active-state entries hold the start state and the
next set of every open non-empty element, and an element whose next set does
not fit gets ACTIVE. The count is exact in states. The block stores each set
padded to whole words of eight (large) or two (small) states, and it holds
enough words for the padding of every open set at the nesting limit, so the
padding never causes ACTIVE and never costs an entry.

Accept map (select 10) and query list (select 11)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The accept map entry of accepting state ``s`` (address ``s``) gives the
state's query list. Bits 11:0 (8:0) hold the first item, bits 18:12 (15:9)
the number of items from 1 to 64, and bits 31:19 (28:16) the number of query
IDs in the list. A query list item holds a 64-bit mask in bits 63:0 and a
word index in bits 69:64. Bit ``b`` of the mask stands for query ID
``64 * word + b``. Every query belongs to exactly one accepting state, and the
items of one list have distinct word indices.

Resources shared between requests
---------------------------------

* A table access and document processing never meet, because table accesses
  are served only while drained.
* A query reached through several elements or several accepting paths is
  reported once.
* Counter events and clearing writes meeting in one cycle are resolved as
  stated under Registers.
