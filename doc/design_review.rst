Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan, and again later by a second reading of both. The
change to eight lanes in the large build was reviewed once more with the unit
documents of the NFA, stack and result units (rows R16 to R19), and the
second revision of the step loop in the same way (rows R20 to R24). Rows
R25 and R26 are faults that the random stress test of the step loop found
later, and rows R27 to R33 faults found later in the design, its layout, its
measurements and its bound checkers, all kept in the same form. Each row
gives the failing case, its severity, the fix now in the design or its
testbench, and the test or run that covers it. The tests are named as
``make test`` lists them (``dv/tests.list``), and the runs by their make
target.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Queries ``/a/*`` and ``/a//*`` on ``<a><b/></a>`` gave {0}, because
       both wildcard children competed for one header field
     - high
     - Two unpredicated wildcard fields in the header (own and copied), and
       predicated wildcard children looked up under (state, wildcard)
     - ``top_cases_*`` (cases ``r1_wild_pair*``)
   * - R2
     - Four self-loop parents over a deep ``Nm`` give eight states, so a
       dedup check of one state a cycle set the pace. Two inserts of one
       state inside the table's read latency were missed (``//a//b`` on
       ``<a><a><b/></a></a>``)
     - medium
     - Only states the compiler marks go through dedup, the table is banked
       two ways, and inserts still in flight are compared
     - ``nfa_unit_*`` (deep runs with the set size checked, same-cycle
       duplicates), ``top_cases_*`` (case ``r2_deep_a``)
   * - R3
     - Six ``IntrBkSttlmAmt[@Ccy='...']`` queries and one without a
       predicate on one key were walked hop by hop, 14 cycles for one state
     - medium
     - A probe reads the bucket of (state, symbol) and compares every entry's
       predicate with the whole satisfied set in parallel
     - ``nfa_unit_*`` (predicated keys with the step-cycle check),
       ``top_cases_*`` (cases ``r3_currency*``), ``top_payment_*``
   * - R4
     - 100 queries on one accepting state and a document ending 17 cycles
       later. One ID a cycle could not finish the count in time
     - medium
     - Query lists are (word, 64-bit mask) items, and the count grows by the
       list's query count when the list is first taken
     - ``res_unit_*``, latency figure of ``top_payment_large``
   * - R5
     - Six nested and sibling tags after ``<PstlAdr>`` needed about 80 cycles
       of steps behind a 40-cycle input tail
     - medium
     - Steps issue from a parent's segment while it is written, and work
       credits bound the start tags queued ahead of the document end
     - Latency histogram of ``top_payment_large`` and ``top_payment_small``.
       Met in the small build, missed in the large build (known issue)
   * - R6
     - Random memory after power-up, query ``/Doc``, document ``<Doc/>``.
       Stale level-two bits made a list look taken or were sent under a
       wrong count
     - high
     - A level-two word whose summary bit is clear is taken as zero, and the
       post-reset sweep clears both buffers
     - ``top_random_init_*`` (random start state of every flop and memory)
   * - R7
     - Clearing ``ENABLE`` mid-document and writing a transition bank met the
       NFA's lookups on one single-port memory
     - high
     - Clearing ``ENABLE`` drains at a document boundary, and table accesses
       and image registers are accepted only while drained
     - ``csr_unit_*``, ``top_drain_*`` (ENABLE cleared mid-document, then a
       table write answered with SLVERR)
   * - R8
     - 180 ``//IntrBkSttlmAmt[@Ccy='...']`` queries on one key, and a
       chain-limit stop that only counted a fault while the document still
       returned OK
     - high
     - Unique (state, symbol, predicate) entries, and a walk that reaches the
       chain limit ends the document as OVERFLOW with the TABLE code
     - ``nfa_unit_*`` (looped chain), ``top_table_fault_*`` (a corrupted
       image with every overflow bit of a bank set), ``top_cases_*`` (case
       ``r8_180_pred``)
   * - R9
     - ``<a b='1' b='2'>`` that also needs active entry 8,193, and
       ``<abc></abd\xFF>``. The lowest-offset answer differed from what the
       units could raise
     - medium
     - Each downstream check is raised at the byte of its triggering item,
       and the tie order is stream order
     - ``model_selftest``, ``top_cases_*`` (cases ``r9_order*``),
       ``top_limit_active_*``
   * - R10
     - ``<Doc><k1>...</k2></Doc>`` with ``k2`` equal to ``k1`` XOR a multiple
       of the CRC-32C polynomial passed the CRC-only tag stack
     - medium
     - The tag stack also holds the symbol, so known names compare exactly.
       Unknown names compare by length and CRC-32C, as specified
     - ``sym_unit_*`` (crafted known and unknown pairs), ``top_cases_*``
       (cases ``r10_crc_pair*``)
   * - R11
     - Two header reads a cycle on one single-port memory, and dedup at one a
       cycle
     - high
     - Headers and transitions banked by the low state bit, one bank per
       lane, and banked, filtered dedup
     - Throughput of ``top_payment_large``, missed (known issue)
   * - R12
     - The nested tail ``<RmtInf><Strd><RfrdDocInf><Nb>`` put four commit
       waits in series
     - high
     - Issue from the parent's segment while it is written (R5)
     - Latency histogram of ``top_payment_large``, missed (known issue)
   * - R13
     - The root tag already cost 1 + 16 against a bound of 17, and one
       collision hop broke it
     - high
     - Bucketed probes compared in parallel, banks loaded to at most half,
       and the step measured from its first issued state
     - Step-cycle check of ``nfa_unit_*`` and ``top_payment_*``. Met in the
       small build, 178 late steps in the large build (known issue)
   * - R14
     - The lexer's state carried through four bytes in series does not close
       at 480 MHz
     - high
     - Per-byte maps composed as a tree with one mux by the current state in
       the loop, and counters and checks in later stages
     - ``make synth`` (the lexer timed alone)
   * - R15
     - The name store could not hold 8,192 long names, and the transition
       banks were full before copies
     - medium
     - A name store budget checked by the compiler, and transition banks of
       twice the transition count
     - ``tb_selftest`` (full-size sets, a set past the budget refused)
   * - S1
     - ``<a></b>`` followed by more ``<c/>`` than there are credits. The
       dropped start tags never returned their credits and the input hung
     - high
     - Credits are spent by the lexer on start-tag events, and every unit
       that drops a start tag returns its credit
     - ``lex_unit_*`` (credit return), ``top_cases_*`` (case
       ``s1_credit_leak``)
   * - S2
     - One satisfied predicate and 40 active states with named children
       needed three lookups each, 60 cycles against a bound of 56
     - medium
     - One probe per (state, symbol), with predicates compared in parallel
     - ``nfa_unit_*`` (32 satisfied predicates with the step-cycle check)
   * - S3
     - A reset of the block alone in mid-packet leaves the source in the
       middle of a document and the consumer in the middle of a packet
     - medium
     - The specification requires both stream partners to be reset with the
       block, or the source to restart at a document boundary and the
       consumer to discard its partial packet
     - ``top_reset_*``, which restarts the source at a document boundary and
       discards the partial packet after each reset
   * - R16
     - The ending ``<RmtInf><Strd><CdtrRefInf><Ref>RF18</Ref></CdtrRefInf>``
       ``</Strd></RmtInf></CdtTrfTxInf></PmtInf></CstmrCdtTrfInitn></Document>``
       with an idle loop. A first child issued only after its parent's last
       target was written and read back from the state list, about 18 cycles
       a level, so the header left near 67 cycles after the last byte
     - high
     - A child takes its parent's targets from the append path through a
       forwarding buffer, so a level costs one step pipeline
     - ``top_latency_cases_large`` (cases ``r16_nested_ending`` and
       ``r16_backlog_ending``, header within 48 cycles), latency histogram of
       ``top_payment_large``. Missed at 63 and 140 cycles (known issue)
   * - R17
     - An element steps 129 states and keeps 12, and its first child (bound
       28) started from the parent's first written word and waited on the
       parent's busiest lane, about 33 cycles
     - medium
     - A child starts once its parent has produced its last target, with the
       forwarding of R16
     - ``top_loop_review_*`` (this parent and child with the step monitor
       compared with the counter), step check of ``top_payment_*``. The
       parent and its child meet their bounds. The step before them, 12
       parent states with 117 predicated targets, takes 80 cycles (large)
       and 104 (small) against 28 (known issue)
   * - R18
     - Dedup banked like the lanes leaves the small build one bank. Three
       parents with five marked targets each need about 15 dedup cycles, a
       step of about 26 cycles against a bound of 19
     - medium
     - Dedup has as many banks as lanes, and at least two
     - ``top_loop_review_small`` (three self-loop parents with five marked
       targets each, step check on), ``nfa_unit_small``
   * - R19
     - Queries ``//a`` to ``//a`` sixteen times over, ``//a/*``, ``//c`` and
       ``/r/b`` on ``<r>`` holding 250 nested ``<a>`` with ``<c/>`` at the
       bottom and ``<b/>`` after the run. Each set below level 16 holds 33
       states in five words of eight, so the state list wrapped at its old
       size and the result missed ``//c`` or ``/r/b``
     - high
     - The state list holds the active-state entries over eight, plus one
       word per nesting level and one, and the padding is part of the
       capacity rule
     - ``top_cases_large`` (case ``r19_segments``), ``top_loop_review_large``
       (the same set at the active-state entries exactly and one level past)
   * - R20
     - The R16 ending with the loop idle, and the typed creditor reference
       ending ``<RmtInf><Strd><CdtrRefInf><Tp><CdOrPrtry><Cd>SCOR</Cd>``
       ``</CdOrPrtry></Tp><Ref>`` with six nested levels. Fed from the
       stack's forwarding buffer after dedup, a level costs about 12 cycles
       and the document end waits about 5 more for the last step, so the
       headers leave near 58 and 73 cycles after the last byte
     - high
     - A first child takes its parent's targets from the collector's
       operation register, dedup's in-order verdict cancels a marked target
       in the child's lane, and a step that cannot pass ACTIVE resolves at
       its close
     - ``top_latency_cases_large`` (cases ``r20_nested_ending_idle`` and
       ``r20_typed_reference_ending``, both endings at the end of a credit
       transfer, header within 48 cycles), ``top_stream_*`` for the streaming
       child under overflow, table faults, violations, document ends, reset,
       empty parents, the depth limit and a parent of 258 states. Met at 39
       and 29 cycles
   * - R21
     - Any document with the engine idle took about 40 cycles from the last
       beat to the header in both builds, and the budget named no cuts
     - medium
     - A document end skips the empty lookup stages of the predicate and
       result units, the header leaves within about two cycles of the
       marker, and an end tag is checked against the tag stack and the name
       store. The budget is 24 cycles (large) and 30 (small)
     - ``top_latency_cases_large`` and ``top_latency_cases_small`` (cases
       ``r21_end_path_*``: an ordinary end, an empty document and errors at
       the last byte, with the limits of 24 and 30 cycles). The small build
       meets it at 26 to 30 cycles, and the large build misses it at 27 to
       29 (known issue)
   * - R22
     - One parent state with 32 satisfied predicates yields 65 targets from
       one chain of buckets in one lane, because a bucket's overflow bit is
       known only two cycles after its read, so the step takes about 43
       cycles against a bound of 17
     - medium
     - A lane reads a chain's next bucket as soon as the previous one shows
       that it continues, and the compiler spreads the predicated keys of a
       state that pass one bucket over every bank (spread states, numbered
       from ``SPREAD_FIRST``)
     - ``top_loop_review_*`` (the root step of ``/r[@aj='1']//c`` and
       ``/*[@aj='1']/c`` for 32 values of j, with the step check), buckets
       per probe of ``top_payment_*``. Met at 13 cycles in the large build.
       The small build, whose collector takes two targets a cycle, takes 38
       cycles (known issue)
   * - R23
     - Queries ``/r/a/x[@pi='1']`` and ``/r/a//x[@pi='1']`` for i from 1 to
       32, and ``/r/s``, over ``<r><a><x p1='1' ... p32='1'/></a><s/></r>``.
       The sibling s (one parent state, bound 17) waited in the in-order
       collector behind x for 35 to 40 cycles
     - medium
     - x's keys are spread over the banks so its targets leave at the
       collector's full width. Holding the issue of a step that follows an
       unrelated step was tried and removed, because it did not shorten the
       late steps and cost throughput
     - ``top_loop_review_*`` (this case, with the step check on x and s).
       x takes 16 cycles and s 21 in the large build, and 43 and 41 in the
       small build, against 17 (known issue)
   * - R24
     - Hashing (state, symbol) in the issue stage lands on the path that
       already failed by 111 to 171 ps in trials, and a same-state compare
       across the 16 offers lands on the take path
     - medium
     - The hash is computed where the state enters the issue path, and the
       collapse of duplicate candidates is dropped because the stack's
       in-flight compare already absorbs the second copy
     - ``make synth``, of ``gx_nfa`` alone and of the whole large build,
       with positive slack required at 480 MHz
   * - R25
     - The large build with 64 queries whose states are numbered in trie
       order, on the well-formed document of case
       ``loop_hang_in_order_large`` (nested runs of ``d``). A first child's
       start tag reached the front in the cycle in which its parent's commit
       met a full stream queue. The child was let in to stream by the
       capture's state of the cycle before, the loss of the commit word was
       never noted for it, and it waited for that word in the issue stage
       forever. Its step never closed, its credit never came back, and the
       block stopped taking input
     - high
     - The issue stage notes a word that the capture loses in the launch
       cycle against the launching child's parent segment, and the child
       falls back to the stack. The bound checker asserts that a streaming
       child whose capture broke has noted it (``stream_loss_noted``) and
       waits only for a word that can still come (``stream_wait_fed``)
     - ``top_stress_loop_large`` (the case is replayed first), and
       ``nfa_unit_*`` (late child case, which stops on the unit test's
       watchdog without the fix)
   * - R26
     - The small build with 83 queries, on a document that passes ACTIVE at
       the twelfth nested ``Nm`` and then opens two more ``Nm`` and
       ``<Nm p='EUR'>``. The ``PRED`` item of the last tag entered the step
       engine's front predicate bank before the failure reached the front,
       the tag's ``START`` was dropped, and the bank kept its count, so the
       next document ``<a><a><Nm><a><a/></a></Nm></a></a>`` matched
       ``//a[@p='EUR']//a//Nm//a//*``
     - high
     - The front empties its predicate bank when it drops a ``START`` and
       when it takes a ``DOC_END``
     - ``top_stress_loop_small`` (cases ``loop_after_active_*_small``),
       ``nfa_unit_*`` (predicated tags dropped after ACTIVE), the checker's
       ``launch_own_preds`` and the proof ``gx_nfa_pred``. The large build's
       case (``loop_after_active_*_large`` in ``top_stress_loop_large``)
       passed before the fix too, because the work credits hold the dropped
       tag upstream until the failure has reached the front
   * - R27
     - The large build with queries ``/r/x/c``, ``/r/y``, ``/r/z``,
       ``//*[@k='1']`` and ``//w``, the state of ``/r`` spread, its header
       with bit 0 set and bit 1 clear, and the overflow bit set in 64
       buckets from its wildcard home bucket in another bank, on
       ``<r><q k='1'/></r>``. Every lane that did not own the spread state
       probed the wildcard key without its header and walked the chain, so
       the document ended OVERFLOW TABLE instead of OK [3]. An entry that the
       header excludes, placed in another bank, was delivered
     - high
     - The owner lane sends each spread state's header verdict to the other
       lanes, which keep it in one queue per owner and probe only the keys
       that the verdict allows. The bound checker asserts that no excluded
       key is probed and that the verdict queues never overflow
     - ``top_spread_header_large`` and ``top_spread_header_small`` (four
       cases, four packings), and ``nfa_unit_*`` (spread states whose header
       excludes a key)
   * - R28
     - A table write (``TBL_CMD`` of 1) with ``rst_n`` falling a fraction of
       a period before the clock edge at which the owning unit writes its
       memory. The reset cleared the table select, address and entry
       registers while the memory could still see its write enable, so an
       entry that software never addressed could be written
     - high
     - The table select, address and entry registers have no reset, and the
       memories' address muxes are steered by the datapath's own read, so a
       reset changes only the enables. An entry being written when ``rst_n``
       falls must be written again
     - ``top_reset_table_*`` and ``csr_unit_*`` with the memory checker
       ``gx_ram_chk``, which fails when a memory's address or data moves
       between clock edges during a write, and ``syn/reset_reach.py`` in
       ``make pnr``, which fails when a table register with asynchronous
       reset reaches a macro's address, data or select pins
   * - R29
     - A layout whose hold slack at the slow corner or setup slack at the
       fast corner is negative
     - medium
     - ``make pnr`` fails a block on any negative figure of the four
     - ``make pnr``, with all four figures in its table
   * - R30
     - Port delays given against the ideal clock edge while the inside is
       timed with the propagated clock after the clock tree, so that each
       input gained the tree's insertion delay as setup time and lost it in
       hold, and each output the reverse
     - medium
     - The port delays are referred to a virtual clock that carries the
       measured insertion delay, with a driving cell on every input and a
       load on every output
     - ``make pnr`` of the small build and of the variant's units
   * - R31
     - Compact payment documents, with no whitespace between tags (about 26
       bytes a start tag), which the throughput measurement did not send
     - medium
     - The payment test measures its corpus indented and compact. Both
       builds miss the throughput target on the compact form, which is
       listed as a known issue
     - ``top_payment_large`` and ``top_payment_small``
   * - R32
     - A spread state that a start tag's next set holds twice, live and as a
       duplicate that dedup cancels, with a first child that streams that set
       (``//x//y`` and ``//x/z`` against ``<x><x><y><z/></y></x></x>``): the
       owner lane publishes two verdicts, and the step engine's bound checker
       kept one verdict per step and state, so the cancelled one replaced the
       live one and the checker failed a correct run
     - medium
     - The checker queues each verdict per lane, step and state in the order
       published, each token takes the oldest, and each lane's FIFO count is
       compared with the verdicts published to it and not yet taken
     - ``top_spread_dup_*``, ``top_spread_random_*`` and ``nfa_unit_*``
   * - R33
     - In a lane of the large build, a spread state's token of the newer step
       taken while R1 holds a header of the older step: the token is written
       into the probe queue at once and the header's wildcard probe two
       cycles later at R2, behind it. The token's probe waits for an output
       credit of the newer step, which the collector returns only after the
       older step closes, and the older step waits for its probe, so the
       block takes the document and never sends its result
     - high
     - A token waits while R1 holds a header of the other step. The probe
       queue is written only at R2 and by the token take, both in
       issue-queue order, which is step order, so no entry of the older step
       can then stand behind one of the newer step
     - ``top_spread_order_*``, ``top_stress_mix_s*_large``, ``nfa_unit_large``
       (crossing cases), the bound checker's ``pq_older_first``,
       ``iq_older_first`` and ``chains_not_one_step``
