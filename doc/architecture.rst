Architecture
============

The block is one clock domain. A document enters on the input stream, passes
through a chain of units that each keep it in order, and leaves as one result
packet. Every link between units is a valid/ready handshake, and no side
channel bypasses the ordered stream except the table bus from ``gx_csr``,
which is used only while the block is drained, and the work credits that flow
back to the lexer.

.. code-block:: text

   AXI4-Stream in
        |
     gx_ing  --groups-->  gx_lex  --tokens-->  gx_sym  --tokens+sym-->  gx_prd
     bytes, offsets,      syntax,              name hash,               references,
     UTF-8, length        limits, events       tag stack                predicates
                            ^                                               |
                            | credits                                 tag events
                            |                                               v
     gx_res  <--accept events--  gx_nfa  <--parent states / appends-->  gx_stk
     bitmap, packets             NFA step                               state list,
        |                                                               dedup
   AXI4-Stream out

   AXI4-Lite --> gx_csr --> table bus to gx_sym, gx_prd, gx_nfa, gx_res;
                            control, drain, counters

The top module is ``gx_xpf``. The include file ``gx_params.vh`` selects the
build's sizes from ``gx_params_large.vh`` or ``gx_params_small.vh`` and adds
the shared codes, field positions and derived widths from ``gx_defs.vh``.
Every module that needs them includes ``gx_params.vh`` inside its body.

Each module sits in a file of its own name in ``rtl/``. A unit's top module
carries the unit's name, and the table lists the modules below it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules below the unit's top
   * - ``gx_ing``
     -
   * - ``gx_lex``
     - ``gx_lex_scan``, ``gx_lex_step``, ``gx_lex_ctx``, ``gx_lex_tok``
   * - ``gx_sym``
     - ``gx_sym_front``, ``gx_sym_lookup``, ``gx_sym_check``, ``gx_sym_fifo``
   * - ``gx_prd``
     - ``gx_prd_dec``
   * - ``gx_nfa``
     - ``gx_nfa_stream``, ``gx_nfa_issue``, ``gx_nfa_tbus``, ``gx_nfa_col``
       with ``gx_nfa_out``, and per lane ``gx_nfa_lane`` with ``gx_nfa_iq``
       and ``gx_nfa_offer``
   * - ``gx_stk``
     - ``gx_stk_list``
   * - ``gx_res``
     - ``gx_res_out``
   * - ``gx_csr``
     -

``gx_sym`` and ``gx_prd`` also use ``gx_crc32c``, and ``rtl/ram/`` holds the
reset synchronizer and the memory wrappers.

Clock, reset and memories
-------------------------

``gx_rst_sync`` releases the asynchronous reset synchronously, and every unit
resets on the synchronized ``rst_n``. Memories sit behind ``gx_ram_1rw`` (one
read/write port) and ``gx_ram_1r1w`` (one read and one write port). Both
register the address and the read data, so read data appears two cycles after
the request. A read and a write of one address requested in the same cycle of
``gx_ram_1r1w`` return the old contents. Arrays of up to 4,096 bits stay in
flops, and larger ones are tiled from the ASAP7 fakeram and fakeregfile
macros.

.. list-table:: Memories, large build
   :header-rows: 1

   * - Unit
     - Memory
     - Words x bits
     - Ports
   * - gx_sym
     - name hash, two banks
     - 2 x 2,048 x 184
     - 1RW each
   * - gx_sym
     - name store
     - 16,384 x 64
     - 1RW
   * - gx_sym
     - tag stack
     - 256 x (14 + 8 + 32)
     - 1RW
   * - gx_prd
     - predicate hash, two banks
     - 2 x 512 x 112
     - 1RW each
   * - gx_prd
     - predicate values
     - 2,048 x 275
     - 1RW
   * - gx_nfa
     - state headers, eight banks
     - 8 x 2,048 x 51
     - 1RW each
   * - gx_nfa
     - transition buckets, eight banks
     - 8 x 2,048 x 293
     - 1RW each
   * - gx_stk
     - state list (words of eight states)
     - 1,281 x 120
     - 1R1W
   * - gx_stk
     - dedup table, eight banks
     - 8 x 2,048 x 17
     - 1R1W each
   * - gx_res
     - accept map, query list
     - 4,096 x 32, 4,096 x 70
     - 1RW each
   * - gx_res
     - level-two bitmap, two buffers
     - 2 x 64 x 64
     - flops

Streams between units
---------------------

Groups (gx_ing to gx_lex)
~~~~~~~~~~~~~~~~~~~~~~~~~

A group carries up to ``GX_W`` consecutive bytes of one document.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gx_ing_grp_valid``, ``gx_lex_grp_ready``
     - 1, 1
     - Handshake. ``gx_lex`` drives ready from a register
   * - ``gx_ing_grp_data``
     - 8 ``GX_W``
     - Byte ``i`` in bits ``8i + 7 : 8i``
   * - ``gx_ing_grp_count``
     - 3
     - Bytes in the group, 0 to ``GX_W``. Zero only with ``end``
   * - ``gx_ing_grp_off``
     - 25
     - Offset of byte 0
   * - ``gx_ing_grp_end``
     - 1
     - The document ends after this group. Its length is ``off + count``
   * - ``gx_ing_grp_mark``
     - 1
     - Byte ``mark_idx`` is the first violation that ``gx_ing`` found. It is
       the group's last byte, and no more bytes of the document follow
   * - ``gx_ing_grp_mark_idx``
     - 2
     - Index of the marked byte
   * - ``gx_ing_grp_mark_status``, ``gx_ing_grp_mark_code``
     - 2, 4
     - MALFORMED UTF8 or CHAR, or OVERFLOW DOCLEN

After a mark, ``gx_ing`` discards the rest of the document and sends one
group with ``end`` set and no bytes when the ``tlast`` arrives.

Tokens (gx_lex to gx_sym, and gx_sym to gx_prd)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A token carries up to ``GX_W`` bytes of one name or one attribute value and at
most one event. The bytes come before the event in stream order. A token holds
bytes and an event together only when the event ends the name or value that
the bytes belong to.

.. list-table::
   :header-rows: 1

   * - Field (prefix ``gx_lex_tok_`` or ``gx_sym_tok_``)
     - Width
     - Meaning
   * - ``valid``, ready
     - 1, 1
     - Handshake
   * - ``data``
     - 8 ``GX_W``
     - Bytes, byte 0 first
   * - ``nbytes``
     - 3
     - Number of bytes, 0 to ``GX_W``
   * - ``isval``
     - 1
     - The bytes belong to an attribute value (raw, before reference
       decoding), otherwise to a name
   * - ``refmask``
     - ``GX_W``
     - Value byte ``i`` lies inside a reference, from ``&`` to ``;``
   * - ``event``
     - 4
     - ``GX_EV_*``
   * - ``off``
     - 25
     - Event offset
   * - ``status``, ``code``
     - 2, 4
     - For ``GX_EV_EXC``
   * - ``sym``
     - ``GX_SYM_W``
     - ``gx_sym`` to ``gx_prd`` only: the resolved symbol on a name event

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Meaning and offset
   * - ``STAG_NAME``
     - Start-tag name ended by whitespace or ``/``, at that byte
   * - ``STAG``
     - Start-tag name ended by ``>``, so the tag has no attributes and is
       closed, at the ``>``
   * - ``ATTR_NAME``
     - Attribute name ended, at the whitespace or ``=`` after it
   * - ``ATTR_VALUE``
     - Attribute value ended, at the closing quote
   * - ``STAG_CLOSE``
     - ``>`` of a start tag after ``STAG_NAME``, at the ``>``
   * - ``STAG_EMPTY``
     - ``/>`` of a start tag after ``STAG_NAME``, at the ``>``
   * - ``ETAG``
     - End-tag name ended, at the whitespace or ``>`` after it
   * - ``DOC_END``
     - Document end, offset is the length. Always sent, exactly once
   * - ``EXC``
     - First violation, with status, code and offset. At most one per
       document, followed by ``DOC_END`` and nothing else

``gx_sym`` absorbs name bytes and forwards name events with ``sym`` set and no
bytes. It turns its own checks into ``EXC``.

Tag events (gx_prd to gx_nfa)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gx_prd_te_valid``, ``gx_nfa_te_ready``
     - 1, 1
     - Handshake
   * - ``gx_prd_te_kind``
     - 3
     - ``PRED``, ``START``, ``END``, ``DOC_END`` or ``EXC``
   * - ``gx_prd_te_sym``
     - ``GX_SYM_W``
     - ``START``: element symbol
   * - ``gx_prd_te_pred``
     - ``GX_PRED_W``
     - ``PRED``: a satisfied predicate of the next ``START``
   * - ``gx_prd_te_empty``
     - 1
     - ``START``: empty element
   * - ``gx_prd_te_off``
     - 25
     - ``START``: offset of the closing ``>``. ``EXC``: violation offset.
       ``DOC_END``: length
   * - ``gx_prd_te_status``, ``gx_prd_te_code``
     - 2, 4
     - ``EXC``

The ``PRED`` items of a start tag, at most 32 and each predicate once, come
just before its ``START``.

Accept events (gx_nfa to gx_res)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gx_nfa_ae_valid``, ``gx_res_ae_ready``
     - 1, 1
     - Handshake
   * - ``gx_nfa_ae_kind``
     - 2
     - ``ACCEPT``, ``DOC_END`` or ``EXC``
   * - ``gx_nfa_ae_state``
     - ``GX_QID_W``
     - ``ACCEPT``: accepting state. The same state may come more than once
   * - ``gx_nfa_ae_off``, ``gx_nfa_ae_status``, ``gx_nfa_ae_code``
     - 25, 2, 4
     - ``EXC``

Work credits
~~~~~~~~~~~~

``gx_lex`` holds ``GX_CREDITS`` credits. It spends one for every ``STAG_NAME``
or ``STAG`` event it emits, and holds a group only while the group's start
tags outnumber the free credits, so a start tag holds exactly one credit from
the lexer's scan until its step resolves or the tag is dropped. Each
start tag's credit comes back exactly once, on ``gx_sym_credit_ret``,
``gx_prd_credit_ret`` or ``gx_nfa_credit_ret`` (one-cycle pulses, at most one
per unit a cycle). ``gx_nfa`` returns it when the tag's step has finished, and
any unit that drops a start tag, because it follows a violation or because the
unit raises one on it, returns it then. Credits therefore never leak on a
malformed document.

Table bus (gx_csr to the units)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gx_csr_tbl_req``
     - 1
     - Request, held until acknowledged
   * - ``gx_csr_tbl_we``
     - 1
     - Write (else read)
   * - ``gx_csr_tbl_sel``
     - 4
     - Table select
   * - ``gx_csr_tbl_addr``
     - 16
     - Entry address, already range-checked
   * - ``gx_csr_tbl_wdata``
     - 512
     - Entry, bit 0 first
   * - ``gx_<unit>_tbl_ack``
     - 1
     - One-cycle pulse from the owning unit when the access is done
   * - ``gx_<unit>_tbl_rdata``
     - 512
     - Read entry, valid with ack, zero otherwise

``gx_csr`` raises a request only while drained, so each unit can share its
memory ports between the table bus and its datapath with a plain mux.

Unit ports
----------

Every unit has ``clk`` and ``rst_n``. Outputs carry the ``gx_<unit>_`` prefix
of the unit that drives them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
   * - gx_ing
     - AXI4-Stream input, ``gx_csr_accepting``, ``gx_csr_doc_limit[24:0]``,
       ``gx_lex_grp_ready``
     - ``s_axis_tready``, groups, ``gx_ing_bytes[2:0]`` (bytes accepted this
       cycle), ``gx_ing_idle``
   * - gx_lex
     - groups, ``gx_sym_tok_ready``, the three credit returns
     - ``gx_lex_grp_ready``, tokens, ``gx_lex_idle``
   * - gx_sym
     - tokens from gx_lex, ``gx_prd_tok_ready``, table bus
     - ``gx_sym_tok_ready``, tokens to gx_prd, ``gx_sym_credit_ret``,
       ``gx_sym_idle``, table ack and data
   * - gx_prd
     - tokens from gx_sym, ``gx_nfa_te_ready``, table bus
     - ``gx_prd_tok_ready``, tag events, ``gx_prd_credit_ret``,
       ``gx_prd_idle``, table ack and data
   * - gx_nfa
     - tag events, ``gx_res_ae_ready``, ``gx_csr_start_state``,
       ``gx_csr_accept_count``, the gx_stk ports, table bus
     - ``gx_nfa_te_ready``, accept events, ``gx_nfa_credit_ret``,
       ``gx_nfa_idle``, ``gx_nfa_table_fault``, table ack and data
   * - gx_stk
     - the gx_nfa ports
     - the gx_nfa ports, ``gx_stk_idle``, ``gx_stk_ready`` (sweep done),
       ``gx_stk_depth``
   * - gx_res
     - accept events, ``m_axis_tready``, table bus
     - ``gx_res_ae_ready``, AXI4-Stream output, ``gx_res_idle``,
       ``gx_res_ready`` (sweep done), ``gx_res_done``,
       ``gx_res_done_status[1:0]``, ``gx_res_done_code[3:0]``,
       ``gx_res_done_count[12:0]`` (one pulse per header transferred),
       table ack and data
   * - gx_csr
     - AXI4-Lite, idle and ready flags, ``gx_ing_bytes``,
       ``gx_res_done*``, ``gx_nfa_table_fault``, table acks and data
     - ``gx_csr_accepting``, ``gx_csr_doc_limit``, ``gx_csr_start_state``,
       ``gx_csr_accept_count``, table bus

Performance budgets
-------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - How it is met
   * - Throughput, large build, 4,096 queries
     - at least 2.5 input bytes a cycle
     - lexer at four bytes a cycle, eight NFA lanes with per-lane issue
       queues, a collector of eight targets a cycle, eight dedup banks and
       overlapped steps
   * - Throughput, small build, 512 queries
     - at least 0.9 input bytes a cycle
     - one byte a cycle, one lane
   * - Latency
     - result header within 48 cycles of a document's last byte
     - the end path below, a first child launched once its parent's last
       target has left the collector and fed from the stack's forwarding
       buffer, and work credits that bound the start tags queued ahead of the
       end
   * - Progress
     - each start tag's step within its active-state count plus 16 cycles
     - lanes steered by the state's low bits to their own header and
       transition banks, one probe per state and symbol with the predicates
       compared in parallel, and a pipeline of at most 16 cycles

End path
~~~~~~~~

With the step engine idle, the result header must leave at most 24 cycles
after the last input beat in the large build and at most 30 in the small
build, whose lexer takes a byte a cycle. The rest of the 48 cycles is left for
start tags whose steps are still queued at the document end. The document end
passes every unit in order behind the items of its own document. A unit's
share runs from the handshake in which the end enters it (the ``tlast`` beat
for ``gx_ing``) to the cycle in which the unit offers it to the next one, with
every stream ready. The table gives the shares that the unit tests measure.

.. list-table::
   :header-rows: 1

   * - Unit
     - Large
     - Small
     - What the end waits for
     - Measured by
   * - ``gx_ing``
     - 3
     - 4 to 8
     - beat register, byte queue and group register, and in the small build
       the bytes ahead of it, one a cycle
     - ``make test TEST_ONLY=lex_unit``
   * - ``gx_lex``
     - 8 to 12
     - 6 to 7
     - the lexer pipeline, and the other tokens of the end group, one a cycle
     - ``make test TEST_ONLY=lex_unit``
   * - ``gx_sym``
     -
     -
     - the end-tag check (see the unit document)
     -
   * - ``gx_prd``
     - 2
     - 2
     - the decode stage, and the output register, which an end takes
       directly when no lookup is in flight
     - ``make test TEST_ONLY=prd_unit``
   * - ``gx_nfa``
     -
     -
     - the last step's resolve (see the unit document)
     -
   * - ``gx_res``
     - 2
     - 2
     - the hand-over of the closed buffer, and the output FIFO, which the
       header enters directly
     - ``make test TEST_ONLY=res_unit``

In the worst case these four units take 19 cycles in the large build and 19
in the small build, which leaves 5 and 11 cycles for ``gx_sym`` and
``gx_nfa`` together. The end of ``gx_res`` is timed from ``DOC_END`` taken
to the header taken, once the document's accepts have drained.
