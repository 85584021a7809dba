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
the next cycle. A read is looked up in the cycle it is served and
``rvalid`` rises in the next cycle, with ``rresp`` always OKAY. Bits 1 to 0 of
both addresses and all of ``wstrb`` are ignored.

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
counters can be written at any time. ``START_STATE``, ``ACCEPT_COUNT`` and
``DOC_LIMIT`` are written only while ``DRAINED`` is set, and ``DOC_LIMIT`` only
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
   * - ``TBL_SEL``
     - 0
     - 3:0
   * - ``TBL_ADDR``
     - 0
     - 15:0
   * - ``TBL_DATA0`` to ``TBL_DATA15``
     - 0
     - 31:0
   * - Counters
     - 0
     - 31:0

Note that the image registers are reset with the rest of the control state,
so that no unknown value reaches the datapath. The interface specification
only promises that they hold unknown values after power-up, but you must
write ``START_STATE`` and ``ACCEPT_COUNT`` again after every reset, not only
after power-up, and load the tables after power-up.

Table access
------------

Writing 1 (write) or 2 (read) to ``TBL_CMD`` starts a table command with the
staged select, address and entry. Any other value is ignored and answered
OKAY. The command is checked in the cycle it is served:

* ``DRAINED`` must be set,
* the select must be 0 to 11,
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
   * - 6, 7
     - State headers
     - ``GX_STATES / 2``
   * - 8, 9
     - Transition banks
     - ``GX_TBKT``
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

``DRAINED`` is a register. It is cleared in the cycle after any of these is
seen: ``READY`` low, ``ENABLE`` and not ``DRAIN`` (the next value of
``gx_csr_accepting``), ``gx_csr_accepting`` itself, ``gx_ing_in_doc``, or a
nonzero ``gx_ing_bytes``. It is set after the input is closed in that sense
and all six idle flags (``gx_lex_idle`` to ``gx_res_idle``) have been high
for 16 cycles in a row (the settle counter runs up to ``GX_CSR_SETTLE``, 15).

The settle time covers a beat taken in the last accepting cycle. Such a beat
can be a whole document (one beat with ``tlast``), so ``gx_ing_in_doc`` never
rises for it, and it can sit in the input unit for a few cycles before the
lexer drops its idle flag. ``DRAINED`` stays clear if the lexer goes busy
within 16 cycles after the beat's cycle, and you must keep that gap when you
change ``gx_ing`` or ``gx_lex``. The unit testbench checks gaps of 1 to 12
cycles.

Once set, ``DRAINED`` is cleared only by the input conditions above, not by
an idle flag. A unit can leave idle while it serves a table access, and a
following command must not be rejected because of it. This is safe because
no document can enter while the input is closed.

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
the counter as it is in the cycle the read is served, which does not yet
include events of the previous cycle.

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
rules, the range of ``DOC_LIMIT`` and the clear winning over an event. It also
checks that ``gx_stk_ready`` and ``gx_res_ready`` stay high once both are set,
because ``READY`` never falls.

Not covered by the testbench: counter wrapping past 2^32 (it would take
about 2^30 cycles), and the real ``gx_ing`` and lexer timing of the drain,
which needs the top-level tests.
