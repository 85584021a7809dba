gx_csr register unit
====================

``gx_csr`` is the AXI4-Lite slave of the block. It holds the control, status
and image registers, stages table entries and runs them over the table bus,
decides when the block is drained, and keeps the event counters. The register
map and its rules are those of the interface specification, and
``sw/gx_xpf_regs.h`` gives the same map to software.

Slave
-----

Each of the three request channels (AW, W, AR) has a holding register, and
its ready is high while the unit is ready, no request is being served and the
holding register is empty. Ready therefore depends on flops only, never on a
valid, and AW and W can arrive in either order or together. A request is
served once it is complete, one at a time:

* A write is served when both its address and its data are held. A complete
  write goes ahead of a held read.
* A read is served when it is held and no complete write is waiting. A read
  that arrives while only half of a write is held is served first, so a
  master that holds back W until its read returns cannot hang the slave.

A plain write is performed in the cycle it is served, and ``bvalid`` rises in
the next cycle. A read is looked up in the cycle after it is served and
``rvalid`` rises in the cycle after that, with ``rresp`` always OKAY. The
extra cycle lets a counter event reach its counter, so that a read includes
every result whose header word left before the read address was taken. Bits 1
to 0 of both addresses and all of ``wstrb`` are ignored.

.. list-table:: Timing of one write with AW and W together
   :header-rows: 1

   * - Cycle
     - Event
   * - t
     - AW and W handshakes
   * - t + 1
     - The write is served: registers change at the end of the cycle, a
       counter clear enters the counter stage
   * - t + 2
     - ``bvalid`` (not for a table command, see below)

Readies stay low from reset until both ``gx_stk_ready`` and ``gx_res_ready``
are high. ``READY`` is a register set in the cycle after that, and a request
can be taken in that same cycle.

Registers
---------

``CTRL``, ``TBL_SEL``, ``TBL_ADDR``, ``TBL_DATA0`` to ``TBL_DATA15`` and the
counters can be written at any time. ``START_STATE``, ``ACCEPT_COUNT``,
``DOC_LIMIT`` and ``SPREAD_FIRST`` are written only while ``DRAINED`` is set,
and ``DOC_LIMIT`` only
with a value from 1 to 16,777,216. Any other write to them is answered with
SLVERR, changes nothing and counts in ``CNT_REJECTED``. The capability
registers come from the build's include file.

.. list-table:: Reset values and stored widths
   :header-rows: 1

   * - Register
     - Reset value
     - Bits kept
   * - ``CTRL``
     - 0
     - 1:0
   * - ``START_STATE``
     - 0
     - ``GX_STATE_W - 1`` : 0
   * - ``ACCEPT_COUNT``
     - 0
     - ``GX_STATE_W`` : 0
   * - ``DOC_LIMIT``
     - 16,777,216
     - 24:0
   * - ``SPREAD_FIRST``
     - ``GX_STATES``, so that no state is spread
     - ``GX_STATE_W`` : 0
   * - ``TBL_SEL``
     - None, unknown after power-up
     - 3:0
   * - ``TBL_ADDR``
     - None, unknown after power-up
     - 15:0
   * - ``TBL_DATA0`` to ``TBL_DATA15``
     - None, unknown after power-up
     - 31:0
   * - Counters
     - 0
     - 31:0

Note that the image registers are reset with the rest of the control state,
so that no unknown value reaches the datapath. The table select, address and
stage have no reset, because they drive the memories' address and data, and a
reset that falls in the cycle of a table write must change only the write
enable. Their unknown value after power-up reaches only the memory inputs,
which the request (reset) gates, and the register reads. A command taken
before ``TBL_SEL`` and ``TBL_ADDR`` were written after power-up is checked
against unknown values, so software writes them first. The interface specification
only promises that they hold unknown values after power-up, but you must
write ``START_STATE``, ``ACCEPT_COUNT`` and ``SPREAD_FIRST`` again after every
reset, not only
after power-up, and load the tables after power-up.

Table access
------------

Writing 1 (write) or 2 (read) to ``TBL_CMD`` starts a table command with the
staged select, address and entry. Any other value is ignored and answered
OKAY. The command is checked in the cycle it is served:

* ``DRAINED`` must be set,
* the select must be one of 0 to 6, 8, 10 and 11 (7, 9 and 12 to 15 are
  invalid),
* the address must be below the table's size.

.. list-table:: Table sizes
   :header-rows: 1

   * - Select
     - Table
     - Size
   * - 0, 1
     - Name hash banks
     - ``GX_NHBKT``
   * - 2
     - Name store
     - ``GX_NSTORE``
   * - 3, 4
     - Predicate hash banks
     - ``GX_PBKT``
   * - 5
     - Predicate values
     - ``GX_PREDS``
   * - 6
     - State headers
     - ``GX_STATES`` (``CAP_STATES``)
   * - 8
     - Transition buckets of every bank
     - ``GX_NBANKS * GX_TBKT`` (``CAP_NFA_BANKS`` x ``CAP_TRANS_BUCKETS``)
   * - 10
     - Accept map
     - ``GX_QUERIES``
   * - 11
     - Query list
     - ``GX_QUERIES``

A failed check gives SLVERR in the next cycle and counts in ``CNT_REJECTED``.
A passed check raises ``gx_csr_tbl_req`` in the next cycle with ``_we``,
``_sel``, ``_addr`` and ``_wdata`` taken straight from the staging registers,
which cannot change while the request is open. The request stays high up to
and including the cycle of an ack from any unit. For a read, the acknowledging
unit's ``tbl_rdata`` is loaded into the stage in the ack cycle. ``bvalid``
rises in the cycle after the ack with OKAY, so a read of ``TBL_DATA`` issued
after the response sees the entry. The read data of the four units are
combined through their acks, so a unit that drives its data outside its ack
does no harm. Masking the entry to its width is the owning unit's work.

No table command waits for a unit forever in a correct design, but the unit
has no time-out. A unit that never acknowledges hangs the slave until reset,
and the checker reports a wait of more than 4,096 cycles.

Drain
-----

``gx_csr_accepting`` is a register that follows ``READY``, ``ENABLE`` and not
``DRAIN`` with one cycle of delay, and ``STATUS.ACCEPTING`` reads that
register. ``gx_ing`` finishes a document it has started and takes no new one
while the signal is low.

``DRAINED`` is a register. It is set in the cycle after a cycle in which
``READY`` is set or rising, ``gx_csr_accepting`` and its next value (``READY``,
``ENABLE`` and not ``DRAIN``) are both low, and all seven idle flags
(``gx_ing_idle`` to ``gx_res_idle``) are high. There is no settle time, so
``DRAINED`` rises with ``READY`` after a reset, and two cycles after a
``CTRL`` write that stops the input is served when nothing is inside the
block and no beat arrives in the last accepting cycle. A read of ``STATUS``
issued after that write's response therefore returns ``DRAINED`` set.

Once set, ``DRAINED`` is cleared only when the input opens, in the cycle after
``gx_csr_accepting`` or its next value is seen high or ``gx_ing_idle`` is seen
low. A unit can leave idle while it serves a table access, and a following
command must not be rejected because of it. This is safe because no document
can enter while the input is closed.

The rule is exact only if no document, token, event or result can be between
two units while every flag reads idle. The idle flag of ``gx_ing`` is low while
a document is partly accepted, so a high flag also means the input is at a
document boundary. The table lists every link and the flag that covers an item
on it.

.. list-table:: Links and idle flags
   :header-rows: 1

   * - Link
     - Item in transit
     - Covered by
   * - Input stream to ``gx_ing``
     - A beat taken in the last accepting cycle
     - ``gx_ing_idle``, which is loaded from the unit's next state and falls
       in the cycle after any beat is taken
   * - Groups, ``gx_ing`` to ``gx_lex``
     - ``gx_ing_grp_valid``
     - ``gx_ing_idle``. A group taken is in the lexer's input queue or scan
       stage in the next cycle, which ``gx_lex_idle`` includes. The lexer
       also stays busy from a document's first group to its end group
   * - Tokens, ``gx_lex`` to ``gx_sym``
     - ``gx_lex_tok_valid``
     - ``gx_lex_idle``. A token taken is in the resolver's name state or
       queue in the next cycle
   * - Tokens, ``gx_sym`` to ``gx_prd``
     - The head of the resolver's output queue
     - ``gx_sym_idle``, because ``gx_prd`` pops it only when it is done with
       it, and ``gx_prd_idle`` is low from a document's first token to its
       ``DOC_END``
   * - Tag events, ``gx_prd`` to ``gx_nfa``
     - ``gx_prd_te_valid``
     - ``gx_prd_idle``, and ``gx_nfa_idle`` after the event is taken (see
       below)
   * - Operations and responses, ``gx_nfa`` and ``gx_stk``
     - ``gx_nfa_op_valid``, ``gx_stk_pw_valid``, ``gx_stk_cm_valid``
     - ``gx_nfa_idle`` for operations, ``gx_stk_idle`` for the parent words.
       A commit response is not in ``gx_stk_idle``, but ``gx_nfa`` counts the
       step as outstanding from the edge that issues the commit until the
       response is resolved, so its flag covers it
   * - Accept events, ``gx_nfa`` to ``gx_res``
     - ``gx_nfa_ae_valid``
     - ``gx_nfa_idle``, then ``gx_res_idle``
   * - Result output
     - A packet owed or part way out
     - ``gx_res_idle``, which includes the output FIFO that drives
       ``m_axis_tvalid``
   * - Work credits to ``gx_lex``
     - A one-cycle return pulse
     - Nothing needs to cover it. The lexer counts the pulse at the same edge
       that sets ``DRAINED``, and ``gx_nfa_idle`` includes its own pulse

``gx_nfa_idle`` is the only registered flag. It reads the unit's state one
cycle late, but it is also cleared in the cycle after ``gx_prd_te_valid`` is
seen. A high flag in cycle t therefore means that the unit held nothing in
cycle t - 1 and was offered no tag event then, and since only a tag event (or
a table access, which needs ``DRAINED``) brings work into it, it holds nothing
in cycle t either. An event offered in cycle t keeps ``gx_prd_idle`` low in
t, keeps the registered flag low in t + 1 and sits in the NFA queue from
t + 1. The lag can only make the unit read busy one cycle longer, so
``gx_xpf`` passes the flag on unchanged. The other flags are decoded from the
unit's registers in the same cycle. These statements come from reading the
idle expressions and the link registers of every unit, and the checkers
assert the ``gx_ing`` flag against its state in every cycle. No proof or test
covers the flags of the units behind the lexer one by one.

Counters
--------

The counters are 32 bits wide and wrap. Events are decoded into one enable a
counter and registered together with ``gx_ing_bytes``, ``gx_res_done_count``
and the clear of a served counter write (stage s1). In the next cycle each
counter is cleared or advanced (stage s2), so the 32-bit adders sit in a stage
of their own.

.. list-table:: Counter events
   :header-rows: 1

   * - Counter
     - Event
     - Step
   * - ``CNT_DOCS``
     - ``gx_res_done``
     - 1
   * - ``CNT_OK``, ``CNT_MALFORMED``, ``CNT_OVERFLOW``
     - ``gx_res_done`` with that status
     - 1
   * - ``CNT_BYTES``
     - every cycle
     - ``gx_ing_bytes``
   * - ``CNT_MATCHES``
     - ``gx_res_done`` with OK
     - ``gx_res_done_count``
   * - ``CNT_TABLE_FAULTS``
     - ``gx_nfa_table_fault``, every cycle it is high
     - 1
   * - ``CNT_REJECTED``
     - a write answered with SLVERR
     - 1
   * - ``CNT_MAL[c]``, ``CNT_OVF[l]``
     - ``gx_res_done`` with MALFORMED and code ``c`` (1 to 14), or OVERFLOW
       and limit ``l`` (1 to 6)
     - 1

A status of 3, a MALFORMED code of 0 or 15 and an OVERFLOW limit outside 1
to 6 count only in ``CNT_DOCS`` and, for a known status, its status counter.

An event is in the same cycle as a clearing write when it is at the inputs in
the cycle the write is served (t + 1 in the table above). The clear then wins
and the event is lost. An event in the handshake cycle t is counted and then
cleared, and an event in cycle t + 2 counts after the clear. A read returns
the counter as it is in the cycle after the read is served, which includes
every event up to the cycle before the read is served.

Verification
------------

The testbench in ``dv/unit/csr`` drives the slave with randomly ordered and
delayed channels, answers the table bus from stub memories with a random
latency and masks entries to the specification's widths. It stands in for
``gx_ing`` and ``gx_lex`` with one-beat documents and a lexer that goes busy
a set number of cycles after a beat. Expected values are the specification's
numbers and a counter model written in the testbench. It runs under the
simulator and Verilator, in both builds, with the unit checker bound and the
AXI4-Lite checker on the slave ports.

The checker ``dv/checkers/gx_csr_chk.sv`` covers the slave's quiet time
before ``READY``, one request at a time, the table request held with stable
fields until an ack, one ack at a time, an ack answered with OKAY, the drain
rules, the range of ``DOC_LIMIT`` and the clear winning over an event. The drain
rules are that ``DRAINED`` is set only the cycle after every idle flag was high
with the input closed, that it is then set without delay, that it is set
together with ``READY``, and that the input is closed while it is set. It also
checks that ``gx_stk_ready`` and ``gx_res_ready`` stay high once both are set,
because ``READY`` never falls.

Not covered by the testbench: counter wrapping past 2^32 (it would take
about 2^30 cycles), and the real ``gx_ing`` and lexer timing of the drain,
which needs the top-level tests.
