gx_lex: XML lexer
=================

``gx_lex`` runs the syntax of the XML subset over the groups from ``gx_ing``,
checks every lexical well-formedness rule and limit that the lexer owns, and
turns start tags, attributes and end tags into the token stream for
``gx_sym``. It takes one whole group of up to ``GX_W`` bytes a cycle and never
returns a take count to ``gx_ing``.

The syntax state is never carried through the bytes of a group in series.
Each byte's transition is computed as a map from every state to its next
state, independent of the current state. The maps of a group are composed as
a prefix tree, and the only logic in the loop is one multiplexer that applies
the composed map to the current state. Counters, reference values, name
matching, limit compares and the error checks all sit in later stages, each
with a small carried context of its own.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Queue
     - ``gx_lex``
     - Two-entry group queue behind the registered ``gx_lex_grp_ready``. A
       group that arrives while the queue is empty and S1 can advance goes
       straight to S1
   * - S1 map
     - ``gx_lex_scan``
     - Every byte is classified and its 64-entry next-state map is built, one
       ``gx_lex_step`` per state and byte. Bytes past the count map to
       themselves
   * - S2a prefix
     - ``gx_lex_scan``
     - Large build only. First level of the prefix tree: M1 after M0, M2
       after M1 and M3 after M2 (M0 passes)
   * - S2 prefix
     - ``gx_lex_scan``
     - Large build only. Second level: M2M1 after M0 and M3M2 after M1M0.
       Each map drives the select of one composition only, which halves the
       fan-out of the select bits compared with the usual tree
   * - S3 state
     - ``gx_lex_scan``
     - The loop: one 64-to-1 multiplexer by the current state gives the state
       before each byte and the state after the group. An end group resets it.
       Start tags of the group are counted here, and the group waits here for
       their credits
   * - S4 decode
     - ``gx_lex_ctx``
     - ``gx_lex_step`` again per byte with its real state: events, name and
       value bytes, reference flags and syntax errors. Each digit of a
       character reference is weighed by the digits behind it in the group
   * - S5 context
     - ``gx_lex_ctx``
     - Loops over small context: root region and depth, name length,
       attribute count, entity name length, the declaration prefix. Entity
       names are judged at ``;`` (REFNAME), region-dependent errors are
       resolved and the checks of each byte are ordered. The digit terms are
       added and the step of the reference value is chosen (hold, or append
       one to four decimal or hex digits)
   * - S6 value
     - ``gx_lex_tok``
     - Loop of the character reference value. Token slots are gathered, and
       the offset of every byte position is prepared
   * - S7 select
     - ``gx_lex_tok``
     - REFCHAR is judged at each ``;``, the first violation of the group is
       chosen (ingress mark first at its byte), the tokens behind it are
       dropped and the group's tokens load the event buffer
   * - Output
     - ``gx_lex_tok``
     - The token register, loaded from the event buffer one token a cycle, or
       from S7 directly when the buffer is empty

A one-byte group needs no composition, so the small build has no S2a and S2
and applies the S1 map in S3 directly.

The state map has 64 entries of six bits. The encoding holds 39 markup states
and six reference states in each of three contexts (character data, a value
in double quotes, a value in single quotes), and the unused codes map to the
error state, so synthesis drops their entries.

Several stages are arranged to keep one carry chain or one multiplexer level
per stage:

* The entity name before a ``;`` is always the last bytes of the stream, so
  the four-byte window is a slice of the previous group's bytes and the
  current group. Only the name length (counted from the last ``&``) needs
  logic.
* The reference value is stepped by a single multi-operand add of shifted
  copies of the value and the group's digits. Times 1,000 is formed as 1,024
  - 16 - 8 and times 10,000 as 8,192 + 2,048 - 256 + 16, so at most four
  copies are added. The ones owed by the negated copies are added to the
  digits in S5. Saturation is judged on the registered value against the
  largest value that the new digits cannot carry past 21 bits, beside the
  add. Every value above that bound is already past U+10FFFF.
* The depth steps by the group's start tags less its ends. At most two tag
  events fit in a group, so the five candidates from two down to two up are
  built beside the event count, each saturating at zero and at one past the
  nesting limit.
* A byte offset is the group offset's low three bits plus the byte index,
  with one shared increment of the high part.

Throughput and stalls
---------------------

Every stage from S1 to the event buffer moves together. A group that yields
no token or one token passes without a stall. A group yields one token slot
per byte at most (the token whose event sits at that byte, or a name or value
run that continues into the next group), then an exception and a document
end. When it yields more than one, the event buffer holds it and drains one
token a cycle while the pipeline stands. When the buffer is empty and the
output is free, the group's first token goes from S7 straight to the token
register and only the rest enter the buffer. The exception is the one token
that always goes through the buffer, because its offset is selected there.
The token data is loaded from the registered slots whatever the violation
search finds, so only the valid, the event and the buffer load wait for it.
Once the buffer holds a token, later groups pass through it until a group
yields no token. The queue in front of S1 absorbs the
group that arrives in the cycle after the stall begins, so the ready to
``gx_ing`` comes from a register. Note that the bypass adds a two-to-one
multiplexer between the ``gx_ing`` group register and the S1 step logic.

On the payment-shaped documents of the unit testbench the lexer ran at 3.9
bytes a cycle in the large build and 1.0 in the small one, with the stream
always ready and the ingress bubble between documents included.

Work credits
------------

``gx_lex`` starts with ``GX_CREDITS`` credits, spends one for each
``STAG_NAME`` or ``STAG`` token as the token enters the event buffer, and gets
one back for each return pulse. Up to three come back in one cycle. The
credit check sits at the exit of S3, on the start-tag count that the loop
registered with the group. A group leaves S3 unless its start tags (at most
two, one in the small build) outnumber the credits not already reserved by
start tags in S4 to S7, and it then reserves one credit for each. A held
group holds the stages behind it and sends a bubble into S4. A start tag
therefore holds exactly one credit from the scan until its step resolves or
the tag is dropped, and a count of ``GX_CREDITS`` lets that many start tags
out. The check reads only registers, so it adds nothing to the loop. A group
whose start tags are later dropped behind a violation releases its
reservation without spending, so no credit leaks.

In the large build one group can end the open start tag (its ``>``) and start
the next one, whose credit it then waits for. The open tag's own credit comes
back only after its step, which needs that ``>``, so ``GX_CREDITS`` must be at
least two in the large build. Every earlier start tag is closed, and its
credit comes back without any later input.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
     - Note
   * - SYNTAX, COMMENT, CDEND, REFSYNTAX
     - S4, from the byte's state
     - Inside a reference, a byte that is neither part of it nor ``;`` gives
       REFSYNTAX even where it would also break the markup (a quote or ``<``)
   * - ROOT, DOCTYPE
     - S5, with the region before the byte
     - ``<!D`` gives DOCTYPE before the root element and SYNTAX elsewhere
   * - XMLDECL
     - S5
     - The target ``xml`` is allowed only at offset 5 after the bytes
       ``<?xml`` in lower case
   * - NAMELEN
     - S5
     - Start-tag, attribute and end-tag names
   * - ATTRS
     - S5
     - At the first byte of the 33rd attribute name
   * - REFNAME
     - S5
     - The last four entity-name bytes and the length are compared at ``;``
   * - REFCHAR
     - S7
     - A ``;`` that comes before the group's digit run is judged with the
       value carried from the previous group
   * - EOF
     - S7
     - At the end group, unless the state is character data after the root
       element
   * - UTF8, CHAR, DOCLEN
     - ``gx_ing``
     - Merged at the marked byte, ahead of any lexer check at that byte

The depth counter counts a start tag at its first name byte and an end at the
``>`` of ``/>`` or the end of an end-tag name. It saturates at one past the build's
nesting depth (257 or 65), so past that point the region is no longer exact.
That is harmless because ``gx_sym`` raises the nesting OVERFLOW earlier in
the stream and drops everything after it.

After the first violation, one ``EXC`` token is sent and every later token of
the document is dropped except ``DOC_END``. Name or value bytes that precede
the violation in the same group may still be sent without their event, so
``gx_sym`` discards an unfinished name when ``EXC`` arrives.

End path
--------

The document end leaves the lexer as the last token of its end group, behind
the group's other tokens, one a cycle. The unit test sends 32 short documents
with eight different endings one at a time, with the stream always ready and
prompt credits, and times the end group taken by the lexer to ``DOC_END``
offered to ``gx_sym`` (``make test TEST_ONLY=lex_unit``).

.. list-table::
   :header-rows: 1

   * - Build
     - Cycles
     - Most allowed by the test
   * - Large
     - 8 to 12
     - 12
   * - Small
     - 6 to 7
     - 7

A group that yields only ``DOC_END`` takes the fewest cycles. An end tag in the
end group adds one, and a group of two tokens shortly before the end adds one
more while its second token keeps the event buffer in use.

Timing
------

Each stage was laid out to stay near 12 to 15 gate levels. The unit was
synthesized alone in the unit's build folder, with the project's synthesis
effort, the ASAP7 RVT slow-corner libraries, a 2,083 ps clock and 60 ps of
clock uncertainty, with no input or output delay and before placement. Only
internal paths were therefore timed.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Worst slack
     - Where
   * - Large
     - 31,970
     - -7 ps
     - S6 reference value loop. The next worst path has +60 ps
   * - Small
     - 3,213
     - -15 ps
     - S6 reference value loop

The value loop is the only path that misses. It is one multi-operand add
whose select bits each gate about 80 loads. Runs at the lower synthesis effort
varied by up to 150 ps from one run to the next on this path and on S2, so the
margin must be checked again after placement. If the loop still misses there,
the value can be kept in carry-save form, with the carry-propagate add moved
into a stage of its own ahead of S7.

The synthesis script of ``make synth``, run on ``gx_lex`` alone in the large
build with the block's constraints, gives 32,081 cells and meets the clock
with 21 ps to spare by the layout estimate (-132 ps before repair). The worst
estimated path runs from ``gx_sym_tok_ready`` through the event buffer's
accept to the S1 and S2 enables. Before the credit check moved behind the
loop and the token register took its direct load, the same script gave
32,073 cells, 12 ps to spare and -239 ps before repair, with the worst path
from the loop state to the credit reservation. The small build was not
synthesized again.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``gx_ing_grp_*``, ``gx_lex_grp_ready``
     - in, out
     - see the architecture
     - Group stream. Ready is a register and is low in reset
   * - ``gx_lex_tok_*``, ``gx_sym_tok_ready``
     - out, in
     - see the architecture
     - Token stream
   * - ``gx_sym_credit_ret``, ``gx_prd_credit_ret``, ``gx_nfa_credit_ret``
     - in
     - 1 each
     - Credit returns
   * - ``gx_lex_idle``
     - out
     - 1
     - No group or token in the unit, and the last group taken ended its
       document

Verification
------------

The testbench in ``dv/unit/lex`` drives ``gx_ing`` and ``gx_lex`` together.
The file list ``lex.f`` gives the command in its first lines. It sends beats
with random ``tkeep`` holes, idle cycles and empty ``tlast`` beats, drains
tokens with random ready, and returns credits after random delays on the
three return lines. The tokens of each document are folded into one record
per event (the name or value bytes with their reference mask, the offset, and
status and code for ``EXC``) and compared with a sequential reference model
written from the interface specification. The directed cases carry
hand-derived status, code and offset, which are also checked against the
model. The phases cover every code that the two units raise, NAMELEN, ATTRS,
DOCLEN with a lowered limit, ``tlast`` inside a tag, a name, a value, a
reference and a multi-byte character, slow credit returns, toggling
``gx_csr_accepting``, random and mutated documents, and a throughput
measurement with a floor of 3.0 bytes a cycle (large) and 0.9 (small).

The exact-credit phase holds every return and checks that exactly
``GX_CREDITS`` start tags leave, and then that each credit given back lets
exactly one more through. The end-path phase times the document end through
both units (see End path).

``gx_lex_chk`` asserts the token handshake and format, that only ``DOC_END``
follows an ``EXC``, the queue bounds, the ready low in reset, and that the
credit count stays within zero and ``GX_CREDITS`` and covers the
reservations.
