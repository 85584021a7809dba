Verification
============

The top-level testbench drives ``gx_xpf`` through its three ports and checks
every result packet against a reference model written from the interface
specification. Expected results never come from the design. The testbench is
class-based SystemVerilog without UVM, and every test runs on a fixed seed.
Bound checkers in ``dv/checkers`` add assertions on the handshakes and the
invariants of each unit, and the units have testbenches of their own under
``dv/unit``. Before the simulations, ``make test`` compiles and runs
``dv/unit/csr/regs_check.c``, which compares the register header's addresses,
fields, entry layouts and build sizes with the specification's figures.

Structure
---------

``tb_top.sv`` instantiates the build selected by ``GX_BUILD_LARGE`` or
``GX_BUILD_SMALL``, the interfaces of ``gx_tb_if.sv`` and one environment.
The classes sit in ``dv/tb`` and are compiled as one package.

.. list-table::
   :header-rows: 1

   * - Class
     - File
     - Role
   * - ``gx_env``
     - ``gx_env.svh``
     - Owns the other classes, loads query sets, queues documents and prints
       the closing summary
   * - ``gx_axis_driver``
     - ``gx_axis_driver.svh``
     - Sends documents on the input stream with random ``tkeep`` holes,
       empty beats and idle cycles, and counts the bytes and cycles sent
   * - ``gx_result_monitor``
     - ``gx_result_monitor.svh``
     - Collects result packets with random output backpressure
   * - ``gx_axil_agent``
     - ``gx_axil_agent.svh``
     - Reads and writes registers and loads table images
   * - ``gx_scoreboard``
     - ``gx_scoreboard.svh``
     - Compares each packet with the model's result, in order, and keeps the
       latency histogram and the match count
   * - ``gx_model``
     - ``gx_model.svh``
     - Reference model of well-formedness, limits and matching
   * - ``gx_compiler``
     - ``gx_compiler.svh``
     - Compiles a query set into the table image the registers load
   * - ``gx_image_sim``
     - ``gx_image_sim.svh``
     - Runs a document through a loaded image as the specification's step
       rules describe
   * - ``gx_docgen``, ``gx_querygen``
     - ``gx_docgen.svh``, ``gx_querygen.svh``
     - Generate documents, mutants and query sets
   * - ``gx_tests``
     - ``gx_tests.svh``, ``gx_tests_corner.svh``, ``gx_tests_ctl.svh``,
       ``gx_tests_loop.svh``, ``gx_tests_stream.svh``,
       ``gx_tests_probe_end.svh``, ``gx_tests_probe_loop.svh``
     - The tests

The model evaluates every document from the specification alone. Where the
tables decide the result (OK, ACTIVE and TABLE), the image simulator runs the
same document through the compiled image, and the two must agree before the
design is compared with them. The model and the generators have their own
self-tests (``dv/model/tb_model.sv`` and ``dv/tb/selftest``), which you can
run without the design.

Running a test
--------------

Every test is a line of ``dv/tests.list`` with its build, top, seed, file
lists and plusargs. The regression runner starts the simulator for each line
and writes one log per test under ``build/``. The tool setup and the
simulator command are described in ``tools/README.rst``. To run the payment
test in both builds, you can type::

   make test TEST_ONLY=top_payment

The build ``large_pnr`` is the large build's structure at the reduced sizes
of its layout variant (``rtl/gx_large_pnr.f``). Under ``GX_BUILD_LARGE_PNR``
the testbench takes that variant's sizes, and ``top_smoke_large_pnr`` runs
the smoke test on it.

``TEST_ONLY`` is a regular expression on test names, and an empty one runs
everything. A top-level test is chosen by ``+GX_TEST=name`` and seeded by
``+GX_SEED=n``. These plusargs change its size:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``GX_DOCS``
     - Documents sent (or document pairs in ``malformed``)
   * - ``GX_QUERIES``
     - Queries in each set
   * - ``GX_SETS``
     - Query sets in the random tests
   * - ``GX_CASES_DIR``
     - Folder of the case files
   * - ``GX_WATCHDOG``
     - Cycles without progress before the test is stopped
   * - ``GX_NUMBERING``
     - How the compiler numbers the states: ``spread`` (the default),
       ``in_order`` or ``one_lane`` (see below)
   * - ``GX_SPREAD_KEYS``
     - ``0`` keeps every state's transitions in its own bank, so that no
       state is spread. Spread states are on by default
   * - ``GX_DOCLIMIT``
     - ``exact`` or ``over`` makes ``doclimit_full`` send only the document
       of exactly 16 MiB or only the one a byte longer, so that the two can
       run in parallel. Both are sent by default

A test prints its progress as it runs and ends with the line
``N passed, N failed``. The runner takes that line as the verdict, and any
error, failed assertion, time-out or missing line fails the test. A missed
customer target is reported apart from the failures, and a test that misses
one for a known reason is listed in ``dv/known_failures.list`` (see Known
failures below). The runner prints each test as it finishes and ends with its
own ``N passed, N failed`` line, in which a known issue counts as neither. It starts the tests named by
``TEST_FIRST`` (``top_doclimit`` by default) ahead of the others, because
they run longest. A test gets 1,200 s of wall clock. A log keeps its first
16 MiB and its last 64 KiB, with a line that says how many bytes were left
out, because a failing assertion can print millions of lines.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``smoke``
     - A few hand-checked documents, register refusals while enabled, counter
       clearing and ``ENABLE`` cleared inside a document
   * - ``random_wf``
     - Well-formed random documents against child-only query sets, with input
       holes and output backpressure
   * - ``random_full``
     - As ``random_wf`` with ``//``, predicates and wildcards
   * - ``malformed``
     - Mutants of good documents, each followed by a good one, and a run with
       a short ``DOC_LIMIT``. It lists any MALFORMED code or OVERFLOW limit
       that the campaign missed
   * - ``cases``
     - Replays the directed case files (see below), except those with a
       latency limit
   * - ``latency_cases``
     - Replays only the case files with a latency limit, in both builds
   * - ``payment``
     - The performance measurement on the payment corpus
   * - ``corner_split``, ``corner_deep``
     - Every cut of short documents into beats, and nesting up to the depth
       limit
   * - ``limit_active``, ``doclimit_full``, ``dedup_wrap``
     - The active-state entries filled exactly, a document of exactly 16 MiB
       and one a byte longer (run as ``top_doclimit_exact_large`` and
       ``top_doclimit_over_large``), and more start tags than the dedup
       generation counter holds
   * - ``pred_random``
     - Predicate sets over values with references and multi-byte characters
   * - ``table_fault``
     - A transition bank that drives every probe to the chain limit
   * - ``drain``, ``reset``, ``random_init``
     - Drain and table updates at document boundaries, reset in mid-stream,
       and a random start state
   * - ``reset_table``
     - Reset between clock edges during table writes (see Reset during table
       writes below)
   * - ``counters``, ``seq_wrap``, ``axil_bp``
     - Event counters, the wrap of ``SEQ`` and AXI4-Lite timing
   * - ``loop_lanes``
     - A step of many states all in one lane, then the same step split
       evenly over the lanes, with the step monitor compared with the counter
   * - ``loop_overlap``
     - ACTIVE and TABLE raised on one start tag between sibling steps, each
       followed by a checked document
   * - ``loop_exception``
     - Lexer violations arriving behind eight queued large steps
   * - ``loop_end``, ``loop_reset``
     - A document that ends four bytes after a large step, and reset during
       a large step followed by a checked document
   * - ``loop_review``
     - Review cases R17 to R19, R22 and R23 (see below)
   * - ``stream_overflow``
     - ACTIVE, and then TABLE on a corrupted chain, raised by a parent whose
       first child already streams from it, each followed by a checked
       document
   * - ``stream_dedup``
     - ``//a//b`` and ``//a//a`` over runs of 120 (large) or 40 (small)
       nested ``a``, each the first child of the one above, with the step
       monitor compared with the counter
   * - ``stream_cut``
     - Lexer, name and reference violations inside a streaming child, and
       documents that end right after a child or are cut by ``tlast`` after
       a child's start tag, below a nested chain and below the root with 32
       satisfied predicates
   * - ``stream_reset``
     - Reset 4, 12, 20 and 32 cycles after a first child's start tag is
       taken, each followed by the same document, with ``SPREAD_FIRST`` read
       after the reset and after the image load
   * - ``stream_shapes``
     - Empty elements between a parent and its next start tag, a chain of
       first children to the depth limit and one level past it, and a
       parent of 258 states feeding its first child
   * - ``ingress_drain``, ``ingress_rate``, ``ingress_gap``
     - ``DRAIN`` set while the source pauses inside a document and while
       results are owed, a paced source with short pauses, and the gap
       between back-to-back short documents
   * - ``spread_header``
     - A spread state whose header bits 0 and 1 exclude a probe, with 64
       overflow bits or an extra entry placed in another bank for that probe
       only, in four packings, each followed by an ordinary document
   * - ``spread_dup``
     - Spread states that a first child's or a sibling's parent set holds
       twice, live and as a cancelled duplicate (below)
   * - ``spread_random``
     - Random query sets of ``//`` and ``*`` steps over a few names, with
       every state, some prefixes or only the wide keys spread, against nested
       runs of repeated names (below)
   * - ``spread_order``
     - A spread state's step right behind a step with wildcard probes in
       another lane, on a fixed numbering in several pacings and lanes
       (see Spread tokens and step order below)
   * - ``stress_end``
     - Random end tags, document ends, end-tag errors and resets in the end
       path (below)
   * - ``stress_loop``
     - Random query sets and documents that load the step loop, dedup,
       spread states and the active-state and depth limits, reloaded
       between rounds (see Step loop stress below)

``stress_end`` (``dv/tb/gx_tests_probe_end.svh``) draws documents for the end
path from known and unknown names of 1, 8, 9, 16, 17, 32, 33, 64, 254 and 255
bytes, because the name store is compared eight bytes a cycle. It changes one
end tag at any level, the root included, in its last byte, in a middle byte
near an eight-byte boundary or in length by one, cuts or extends it at an
eight-byte boundary, or gives it a neighbouring known name, the enclosing
element's name, a name of equal length and CRC-32C, or an unknown name that
shares the tag, length and one bucket of a known name, so that it is ambiguous
in the name hash. The test counts how many of these neighbours the loaded
image makes ambiguous and fails when none is. The names of equal CRC-32C
differ only in the case of letters. It also sends chains that close all at
once up to the depth limit and one level past it, some below a start tag of 24
to 32 attributes with satisfied predicates, documents that end a few bytes
after such a start tag, documents cut right after a start tag, end tag,
comment, processing instruction, CDATA section or reference or inside their
closing tags, constructs after the root, end tags with bad syntax or names of
256 bytes or more, and elements whose start tag breaks a rule (a repeated
attribute, 33 attributes, a name of 256 bytes or bad syntax). Every drawn
document is followed by a good one. The pairs are sent with input holes and
output backpressure, then back to back without idle cycles on a query set
without wildcards, then with the output held back most of the time, and then
with ``DOC_LIMIT`` set to 384 and each document padded so that the limit falls
in its closing tags. The test then cuts a short document at every byte of its
closing tags, for a known and an unknown name of each length. It sets
``DRAIN`` 12 times between the start of a chain's closing tags and about 40
cycles after its last beat, and fails when ``DRAINED`` is read set before the
chain's result has left. It then resets the block 12 times between the start
of a chain's closing tags and about 48 cycles after its last beat, holding
``rst_n`` low for 1 to 10 cycles, with and without idle cycles at the
source. After each reset it sends the same document again, every
other time offered in the first cycle after the release, and then a drawn
document and a good one. Every result is compared with the model, and the test
prints the results it reached by status and code and the constructions it
drew. It fails when no document reached OK, MISMATCH, EOF, SYNTAX, ROOT,
NAMELEN or DEPTH. It checks results only and measures no customer target. In
``make test TEST_ONLY=top_stress_end`` the large build checked 4,857 documents
in 102 s and the small build 5,344 in 55 s, on a shared machine with a load
average of about 30, and every result agreed with the model. With
``+GX_END_DUMP=file`` the test writes every query set and document in the
lines of a case file, so that you can replay one with the ``cases`` test.

The case files in ``dv/tests/cases`` each hold one query set, one document and
the result the specification gives. Their format is described in the
``README.rst`` of that folder, and the generated ones are written by the
scripts in ``dv/tests/gen``.

Tables and lanes
----------------

The compiler numbers the states with the accepting states first, below
``ACCEPT_COUNT``, then the other states, then the spread states from
``SPREAD_FIRST`` up. A state sits in the NFA bank and lane given by its
number modulo ``CAP_NFA_BANKS``, so the compiler first chooses a bank for
every state and then numbers each bank's states in turn. It walks the trie
along each query's own path, taking ``*`` as a name no query holds and ``//``
as a child step, and records the states active together at each element on
the way. A state then takes the bank that holds the fewest of the states it
shares such a set with, of the states reached by the same step, of the
descendant states of its path and of the states with the same name test.
Ties go to the bank with the fewest states and transitions. A bank may take
a quarter more than its even share of each group while the state numbers
last, and the numbers left over stay unused. A set whose groups, each
rounded up to a whole row of banks, would not fit the state numbers is
numbered densely in trie order instead.

A state that holds more than four keys on one symbol is a spread state,
unless it is accepting. Its keys are placed across the banks at the same
home bucket, each in the bank that holds the fewest keys of that symbol and
preferably one whose home bucket still has room, and each by the chain rule
within its bank. Every other state keeps its transitions in its own bank.
The compiler writes ``SPREAD_FIRST`` with the image, as the value
``CAP_STATES`` when no state is spread. Transitions are placed by linear
probing from the home bucket, wrapping inside the bank, and a set that needs
more than the chain limit of 64 buckets in one bank, or leaves a run of 64
overflow bits, is refused with a placement-failure message instead of a
partial image. A test can also ask for the states in trie order
(``in_order``) or all in bank 0 (``one_lane``, with the numbers between them
unused), and spread states then come last in the same order. A test can
also name states to spread by their query prefix, or spread every state that
accepts no query. It can also give every state its number by query prefix,
with the first spread state, and give names their symbols. The compiler then
refuses a map that misses a state, names a prefix the set does not hold,
repeats a number or puts a state that accepts no query below an accepting
one or an accepting state at or above ``SPREAD_FIRST``.

The image simulator reads the image back through the specification's
addressing, its own bank and home-bucket arithmetic included. A probe of a
spread state walks the home bucket and its chain in every bank, and the
buckets of every bank count as read. The simulator records the lane load of
every step it runs: the states of the parent set in each lane, the largest
step, and the busiest lane against an even split. ``tb_selftest`` prints
these figures for the payment sets and for a chain of descendant states, and
fails when that chain's busiest lane holds more than two states above an
even split.

``make test TEST_ONLY=top_payment`` measured the busiest lane's share of the
large build's steps at 0.139 on average and 0.222 at worst with this
numbering (an even split is 0.125), where the numbering by step, path and
name test alone gave 0.180 and 0.276. The payment sets hold no spread state,
and a probe reads 1.00 buckets on average in both builds.

Spread-state verdicts
---------------------

In the large build the owner lane of a spread state reads its header and
publishes a verdict, and every other lane turns the state into the probes
that the verdict allows. A start tag's next set can hold one state twice,
live and as a duplicate that dedup cancels, and a first child streams its
parent set with the cancelled duplicate still in it, so the owner publishes
two verdicts for one step and state. The bound checker ``gx_nfa_chk``
therefore queues every verdict for each other lane by step and state in the
order published, and each token that a lane resolves takes the oldest. Its
assertions check these rules:

* A live token gets a live verdict and writes exactly the probes that it
  allows. A cancelled token writes none.
* A token's probe reads only a key that the verdict of its own occurrence
  allows, as kept with the probe queue slot that the token was written into.
* Each lane's verdict FIFO from each owner holds exactly the verdicts
  published to that lane and not yet taken, counting one on its way in.
* No verdict is left untaken when the step engine is idle.

When a simulation ends the checker prints how many verdicts the lanes took,
how many of those came from a FIFO that already held them, how many of those
while another verdict arrived, and the fullest FIFO.

``spread_dup`` (``dv/tb/gx_tests_spread.svh``) loads eight query sets, among
them ``//x//y`` with ``//x/z``, ``//*//y``, ``//x//*``, ``//x[@k='1']//y`` and
``//x//y`` with ``//*//z``, whose spread states' headers allow the named key,
the predicated key, both or neither. Each set is loaded once with the states
of named prefixes spread and once with every state spread. Each document,
such as ``<x><x><y><z/></y></x></x>`` where ``<y>`` adds the descendant state
of ``//x`` twice and ``<z/>`` streams that set, runs in four packings and
then as random beats with 40% output backpressure, each followed by an
ordinary document. The expected results are written in the test from the
specification and compared with the model. The test replays the next-set
rule on the loaded image and fails when no step meets a doubled spread
state, when a set never shows the header bits it was written for, or when
the two-state set never doubles both in one step. ``spread_random``
(``dv/tb/gx_tests_spread_random.svh``) draws 10 rounds (large) or 70 (small)
of query sets over two to four names with many ``//`` and ``*`` steps and some
predicates, spreads every state, a random set of prefixes or only the states
with wide keys, and sends nested runs of repeated names up to the depth limit
with random holes, idle cycles and output backpressure. Every result is
compared with the model and the image simulator. The test fails when no
first child streams a set that holds a spread state twice. ``nfa_unit`` has
ten cases of the same kind at the unit's ports, among them two spread states
that share an owner or not, and a lane held busy by three long chain walks,
so that verdicts queue in the FIFOs. In the large build it fails when no
verdict was taken with a later one behind it.

In ``make test TEST_ONLY='top_spread|nfa_unit'`` every result agreed with the
model and no assertion fired. In the large build, ``spread_dup`` checked 500
documents, and its lanes took 18,550 verdicts, 355 of them from a FIFO that
held them. ``spread_random`` checked 60 documents, 4,353 of whose 6,078 steps
met a doubled spread state (3,445 of them first children that streamed it),
and its lanes took 218,638 verdicts, 30,546 from a FIFO that held them and
1,543 of those while another one arrived, with at most 3 in one FIFO.
``nfa_unit_large`` took 7,994 verdicts, 1,238 of them queued, with at most 4
in one FIFO. Before the checker kept a verdict per occurrence, the large
build's ``spread_dup`` failed with 220 ``spread_probe_allowed`` and 15
``spread_token_follows_owner`` failures, and ``spread_random`` with 605 and
273, while every result was right.

Nine deliberate pairing faults were each applied to a copy of the RTL, never
to the design, and run against ``nfa_unit_large``, ``top_spread_dup_large``,
``top_spread_header_large`` and ``top_spread_random_large`` with this checker.
They swap the verdict bits at the resolve, probe every key, resolve a
cancelled token as live, read a FIFO at its newest entry, take from the
wrong owner's FIFO, publish verdicts of live states only, take a verdict
before it has come, store the neighbouring owner's verdict, and publish a
cancelled state's verdict with its header bits. The first eight fail
``nfa_unit_large``, ``top_spread_dup_large`` and ``top_spread_random_large``
at the checker's assertions, and ``top_spread_header_large`` misses four of
them. The ninth passes every test and changes no probe, because a cancelled
token writes no probe whatever its verdict says. These faults are not rows
of the planted-fault table and are not run in CI.

Spread tokens and step order
----------------------------

``spread_order`` (``dv/tb/gx_tests_spread_order.svh``) loads eleven queries
with given symbols (``d`` 1, ``c`` 2, ``zz`` 3, ``p`` 4) and a given number
for every state:

.. list-table::
   :header-rows: 1

   * - States
     - Numbers
   * - Accepting state of query ``i``, with ``ACCEPT_COUNT`` 11
     - ``i``, for the queries ``/*//*[@p='EURO']``, ``/d/c//*[@p='EURO']``,
       ``/*/c//*[@p='EURO']``, ``/d/*//*[@p='EURO']``, ``/*/*//*[@p='EURO']``,
       ``/d/c/c//*[@p='EURO']``, ``/*/c/c//*[@p='EURO']``,
       ``/d/*/c//*[@p='EURO']``, ``/*/*/c//*[@p='EURO']``,
       ``/d/c/*//*[@p='EURO']`` and ``/d//c/zz``
   * - Start state
     - 130
   * - After ``/d``, ``/*``, ``/d/c``, ``/*/c``, ``/d/*``, ``/*/*``,
       ``/d/c/c``, ``/*/c/c``, ``/d/*/c``, ``/*/*/c``, ``/d/c/*``
     - 20, 29, 38, 47, 50, 59, 68, 77, 86, 95, 98
   * - Descendant states after ``/*``, ``/d/c``, ``/*/c``, ``/d/*``,
       ``/*/*``, ``/d/c/c``, ``/*/c/c``, ``/d/*/c``, ``/*/*/c``, ``/d/c/*``
       (bank 1)
     - 145, 153, 161, 169, 177, 185, 193, 201, 209, 217
   * - Descendant state after ``/d``, the only spread state
     - 16000 and ``SPREAD_FIRST`` 16000 (large), 1664 (small)
   * - After ``/d//c``
     - 139

It checks the image before it sends anything. Every state must be reached at
its number through its parent's header or transitions, the ten descendant
states must have header bits 2 to 0 set to 110 and the spread state 101, and
``START_STATE``, ``ACCEPT_COUNT``, ``SPREAD_FIRST`` and the headers of the
spread state and of the descendant state after ``/*/*/c`` are read back. It then sends
``<d><c><c><c><c p='EURO'></c><c></c></c></c></c></d>`` and
``<d><c p='EURO'/></d>`` back to back in whole beats, with ``tvalid`` and
``m_axis_tready`` held high, and expects OK with IDs 0 to 9 and then OK with
ID 0. The expected results are written in the test and compared with the
model and the image simulator. The test replays the step rule on the image
and fails when the first document holds no crowded crossing pair. Such a pair
is two consecutive start tags in which the older step probes a header in
one bank and the newer step holds a spread state of another bank whose header
allows a probe, together with at least eight states of the first bank. Here
``<c p='EURO'>`` makes ten wildcard probes in bank 1 and its sibling ``<c>``
holds state 16000 with ten states of bank 1, so the spread state's token
meets the older probes in lane 1 of the large build.

The same two documents then run one byte a beat, a beat per tag, in random
packings, as random beats with holes, empty beats and idle cycles under 40%
output backpressure, and in whole beats under 70% output backpressure, each run
followed by ``<d><c><zz/></c></d>`` (OK, ID 10). Six variants move the
descendant states to banks 0, 2, 4, 5, 6 and 7 and the spread state to banks
1, 0, 3, 4, 1 and 5 (state ``16000 + b``), and each runs in whole beats and
as random beats under backpressure. The small build keeps every number but
the spread state's, which is ``1664 + b``, so its two banks see one other
arrangement and skip the rest. The case as numbered runs once more at the
end. ``+GX_CASE=0`` runs only the case as numbered and ``+GX_CASE=n`` only
variant ``n``.

In ``make test TEST_ONLY=top_spread_order`` the large build checked 49
documents in 11 s and the small build 24 in 4 s, every result agreed with the
model and no assertion fired. Each case's first document held exactly one
crowded crossing pair in the large build, ``<c p='EURO'>`` then ``<c>``.

Step order in the lanes
-----------------------

Two steps can be in flight in the step engine, and the collector closes them
in launch order. Both steps share each lane's issue queue and probe queue,
which are FIFOs, so an entry of the older step that waits behind one of the newer
step can wait for an output credit that only the older step's close returns.
``gx_nfa_chk`` keeps the open steps in launch order from the engine's launch
and close, rather than from the lanes' take-step input, which follows the
collector's command. Its assertions check these rules:

* A step closes only as the oldest open step (``close_in_launch_order``), and
  launches only while a step is free (``launch_step_room``).
* No lane's issue queue holds a state of the older step behind one of the
  newer step, counting the states written in the cycle at its tail
  (``iq_older_first``).
* No lane's probe queue holds an entry of the older step behind one of the
  newer step (``pq_older_first``). A header's probes written at R2 and a token
  taken in the same cycle count at the tail in their write cycle, so the
  assertion fails in the cycle that breaks the order. A header in R1 does not
  count, because whether it writes probes is known only at R2.
* One step never holds all four chain slots of a lane, counting its waiting
  continuations and its reads in R1 and R2 (``chains_not_one_step``). A step's
  new read issues only while none of its own continuations waits, and this
  assertion checks that the other step is always left a slot.

When a simulation ends the checker prints the cycles in which a token was
ready while R1 held a header of the other step, the cycles in which a probe
queue held entries of both steps, the most entries of the newer step queued
behind the older one, and the most chain slots that one step held.

The figures below were measured with the regression runner
(``dv/regress.py``, which ``make test`` calls) on the ``nfa_unit``,
``top_spread_header``, ``top_spread_dup``, ``top_spread_random``,
``top_stream_dedup``, ``top_loop_overlap``, ``top_stress_loop`` and
``top_payment`` lines of ``dv/tests.list`` in both builds, and on the mix
rounds of ``stress_loop`` (``+GX_TEST=stress_loop +GX_THEME=mix``) with seeds
2, 3, 6, 7, 8 and 9 in the large build, 16 rounds each where the
``top_stress_mix`` lines run eight. No assertion
fired, and every test passed or missed only the targets that
``dv/known_failures.list`` gives it. The mix rounds miss the progress bound
as ``top_stress_loop_large`` does. These are the large build's counts:

.. list-table::
   :header-rows: 1

   * - Test
     - Token met a header of the other step in R1 (cycles)
     - Probe queue held both steps (cycles)
     - Most newer-step entries behind the older step
     - Most chain slots held by one step
   * - ``nfa_unit_large``
     - 215
     - 1,031
     - 6
     - 3
   * - ``top_spread_random_large``
     - 292
     - 14,377
     - 6
     - 2
   * - ``top_spread_dup_large``
     - 0
     - 60
     - 1
     - 2
   * - ``top_stress_loop_large``
     - 19
     - 2,006
     - 2
     - 3
   * - ``stress_loop`` mix rounds, six seeds
     - 1,075 to 4,574
     - 1,402 to 4,027
     - 2 to 4
     - 3

``top_spread_header_large``, ``top_stream_dedup_large``,
``top_loop_overlap_large`` and ``top_payment_large`` never held both steps in
a probe queue, and one step held at most 3 chain slots. The small build makes
no tokens. Its probe queue held both steps in 43 cycles of
``top_spread_random_small`` and 88 of ``top_stress_loop_small``, and one step
held at most 3 chain slots.

With the token's wait for a header of the other step in R1 taken out of a
copy of the RTL, as a deliberate test fault that is not a row of the
planted-fault table and is not run in CI, ``pq_older_first`` fails
``nfa_unit_large`` and ``top_stress_loop_large``, whose results are still
right, and all six mix seeds. In the mix seeds it first fails 199,977 to
219,389 cycles before the testbench's watchdog stops the hung run.

Under Verilator, ``python3 dv/coverage/run_coverage.py --only top_spread_dup
--builds large`` compiles the checker, and ``top_spread_dup_large`` passes
with the same counts as in the simulator. That run misses the coverage goals,
which only the whole list of tests is meant to meet.

Latency and step checks
-----------------------

The scoreboard measures every document from the handshake of its ``tlast``
beat to the handshake of its result header. A case file can set a limit with
a ``latency`` line, and the case then runs alone with no output backpressure
in the ``latency_cases`` test, which the ``cases`` test leaves out. A header
later than the limit is a latency miss. The ``r16_*`` and ``r20_*`` cases use
48 cycles in the large build, and the ``r21_end_path_*`` cases 24 cycles
(large) and 30 (small), the budget from the last input beat to the header
with the step loop idle. The ``r20_*`` and ``r21_*`` files are written by
hand.

The ``loop_*`` tests compare the parent set size that the design's step
monitor reports for every start tag with the compiler's counter, and report a
progress miss when any step takes longer than its parent set size plus 16
cycles. The set sizes
are compared only on documents whose result is OK, because the steps after a
violation depend on where the design stops. Late steps on the deliberately
corrupted image of ``loop_overlap`` are reported and not counted, because its
probes walk up to the chain limit. When the step monitor is not connected the
tests say so and check results only. Every test prints the first late steps
with the document still owed a result, and the ``loop_*`` tests also name the
start tag.

The ``stream_*`` tests compare the set sizes in the same way on their OK
documents, and report every step past its bound as a missed progress target.
A first child streams from its parent's targets, so each of them places the
child's start tag right after its parent's and makes the parent's step large
or faulty.

The review cases are covered as follows:

* R16: ``r16_nested_ending`` (the credit transfer ending) and
  ``r16_backlog_ending`` (a two-level ending after 200 start tags of 42 parent
  states each) with the 48-cycle limit, in the large build.
* R17: an element whose parent set holds 129 states and whose next set keeps
  12, then its first child, in ``loop_review``.
* R18: three self-loop parents with five marked targets each on one start
  tag, in ``loop_review``, with the small build's bound of 19 cycles.
* R19: ``r19_segments`` (sixteen ``//a`` steps over 250 nested ``a``, whose
  OK result must include ``//c`` and ``/r/b``), and in ``loop_review`` the same
  set with a longer ``//a`` chain at the active-state entries exactly and one
  level past them. The test prints how many sets are padded and how many
  words of eight states they take.
* R20: ``r20_nested_ending_idle`` (the R16 ending after a long text and a
  comment at the end of a credit transfer, so that the loop is idle) and
  ``r20_typed_reference_ending`` (six nested levels down to ``Cd`` and then
  ``Ref``) with the 48-cycle limit, in the large build.
* R21: ``r21_end_path_large`` and ``r21_end_path_small``, whose last start
  tag is followed by about 150 bytes of text and two end tags, and in each
  build the empty document (``r21_end_path_empty_*``), ``<a>`` and 300 bytes
  of text closed by ``</b>`` (``r21_end_path_mismatch_*``, MISMATCH at the
  last byte) and the same text cut by ``tlast`` after ``</a``
  (``r21_end_path_cut_tag_*``). The test prints the worst header of each
  latency limit.
* R22: in ``loop_review``, the root ``<r>`` with 32 attributes that satisfy
  32 predicates under ``/r[@aj='1']//c`` and ``/*[@aj='1']/c``, one parent
  state and 65 targets, with the step checked against its bound of 17.
* R23: in ``loop_review``, ``<r><a><x p1='1' ... p32='1'/></a><s/></r>``
  under ``/r/a/x[@pi='1']``, ``/r/a//x[@pi='1']`` and ``/r/s``, with the
  steps of x and s checked against their bound of 17.

Step loop stress
----------------

``stress_loop`` draws a new query set and image for every round, loads it
through the drain handshake and sends the round's documents with random
``tkeep`` holes, empty beats, idle cycles and output backpressure, or with
none of these in a quarter of the rounds. The rounds rotate through five
kinds. Runs of one name put ``//a//a``, ``//a//b``, ``//*//a``, ``/a/*/*``
and random paths over three or four names against nesting up to the depth
limit. Mixes draw up to 400 queries (large) or 120 (small) over three to six
names, half of whose steps are ``//`` and a third ``*``, for large sets with
many duplicates. Spread rounds put up to 31 predicates and the values of a
pool on one element and its wildcard, so that their states are spread over
the banks, and write the values with character and entity references, tabs,
line ends and lengths of 32 and 33 bytes, up to 32 attributes to an element.
Fan-out rounds give the root up to 300 children (large) or 120 (small), most
of them empty, with siblings right after wide steps. Limit rounds search a
path of ``//t<i>//c`` steps whose sets fill the active-state entries
exactly, pass them by one element and by a parent whose first children
stream from it, fill them again after each, and reach and pass the depth
limit and 32 attributes. The states are numbered ``spread``, ``in_order`` or
``one_lane`` at random. Every result is compared with the model and the
image simulator, and the documents whose result is OK run under the step
check of the ``loop_*`` tests. The test prints the parent and next set sizes,
the active-state entries, the targets that dedup removes and, after each
round, the late steps counted so far. It replays the reduced failures in
``dv/tests/cases/stress_loop`` first, in name order, so that a file can
follow the document that it needs ahead of it, and
``GX_DUMP_DIR`` writes every document it sends as a case file. ``GX_SETS``
sets the rounds (16), ``GX_DOCS`` the documents of a random round (16),
``GX_THEME`` holds every round to one kind and ``GX_DIRECTED=0`` skips the
replay.

In ``make test TEST_ONLY=top_stress_loop`` the small build sent 298 random
documents against 847 queries in 16 rounds in 47 s, with parent sets of up
to 68 states, next sets of up to 75, the active-state entries filled to
1,024, nesting to 64 levels, and 24,611 of 148,262 targets removed as
duplicates, at most 32 in one step. The large build sent 268 documents
against 1,524 queries in 141 s, with parent sets of up to 237 states, the
active-state entries filled to 8,192, nesting to 256 levels, and 220,609 of
1,019,865 targets removed as duplicates, at most 101 in one step. Every
result agreed with the model in both builds, and both miss the progress
bound on some steps, as listed in ``dv/known_failures.list``. The replayed
cases hold the documents of two faults that are now mended: a query reported
after an ACTIVE overflow for a start tag of the next document
(``loop_after_active_*``) and a large-build stall on a well-formed document
(``loop_hang_in_order_large``).

Six more entries run the large build's mix rounds alone
(``+GX_THEME=mix``) on seeds 2, 3, 6, 7, 8 and 9, eight rounds each
(``+GX_SETS=8``), after the replay of the reduced cases
(``top_stress_mix_s2_large`` to ``top_stress_mix_s9_large``). Their rounds
load 65 to 390 queries with up to three spread states each. With the
token's wait for a header of the other step in R1 taken out of a copy of the
RTL (a deliberate test fault, not run in CI), each of these seeds stops the
large build at the cycle watchdog, in round 0 (seeds 6 and 8), 1 (seed 2),
4 (seeds 7 and 9) or 5 (seed 3) as the test counts them, so every seed runs
at least two rounds past that point. Each entry must run to its end with
every result equal to the model's.

In ``make test TEST_ONLY=top_stress_mix`` the six entries sent 929 random
documents against 11,514 queries in 48 rounds, with parent sets of up to 253
states and up to 102 duplicates in one step, and every result agreed with the
model. The runs took 36 to 45 s each and 5.5 minutes of CPU together. Seed 2
met the progress bound on every step. The other five miss it, almost only in
rounds whose states are numbered ``one_lane``, as listed in
``dv/known_failures.list``.

Ingress and drain
-----------------

``ingress_drain`` sets ``DRAIN`` while the source holds ``tvalid`` low for 300
cycles inside a document, and checks that the document is taken to its end,
that the next document is held, and that ``DRAINED`` is set once the result
has left. It then sets ``DRAIN`` right after the last of four slow documents
and reads ``STATUS`` back to back. No read may show ``DRAINED`` before the last
result word, and the first one that does must complete within 8 cycles of
that word.

``ingress_rate`` sends payment documents as whole beats, one every four
cycles in the small build and one a cycle in the large build, with a pause of
2 to 4 idle cycles after a fifth of the beats. It reports the input bytes per
cycle outside the pauses, which must be at least 0.9 in the small build. In
the small build it then leaves 2 to 4 idle cycles after every beat, which
offers one beat every four cycles on average, and the input bytes per cycle
over the whole run must be at least 0.9. A lower figure is a throughput miss.
The large build's figure is reported only.

``ingress_gap`` sends 64 short documents that each end on a full beat, and
then a stream of 200 documents, ``<a/>`` with ``<a><b/></a>`` every fourth,
each time with a continuous source and no output backpressure. It reports
the cycles from each ``tlast`` handshake to the next document's first beat,
with the worst gap and the document before which it came, the range after
the stream's first 50 documents as its steady state, and a histogram. More
than one cycle (large) or four (small, one byte a cycle) is a gap miss.

Reset during table writes
-------------------------

``reset_table`` loads an image and then, 60 times (``GX_ROUNDS``), writes an
entry of a random table with a value that differs from the image, stages the
image value and issues ``TBL_CMD``. It lowers ``rst_n`` from the cycle of the
command's handshake to two cycles past the write response that it measured
for that table, at a random point between 5% and 95% of a clock period
before an edge, holds it 1 to 6 cycles and releases it between edges too.
In the first cycle after the release it offers a write of ``TBL_ADDR`` and a
read of ``STATUS``, which must return ``READY`` and ``DRAINED`` once the
sweep is done. While drained it reads back the cut entry, which may hold the
old or the new value but must hold the new one when its write was answered
before the reset, and 30 to 60 other entries from every table: the same
address, the address with some bits cleared, address 0, the neighbours and
random ones, which must all be unchanged. It then writes the cut entry and
the image registers again and checks three documents. The test prints each
reset with the table request of the register unit as its checker sees it,
and fails when no reset fell while that request was high. Because the
simulation has no delays, the read-back passes whether or not the reset
reaches the table address and data, and that hazard shows only to a check
that compares a memory's address and data between edges while a write is
requested. In ``make test TEST_ONLY=top_reset_table`` 22 of the 60 resets in
the large build and 27 in the small one fell while the table request was
high, and every entry read back and every document agreed.

Measuring the targets
---------------------

The ``payment`` test generates 96 payment-shaped documents of 2 to 8 KB and
depth up to 12: customer and institution credit transfers, account
statements, FX trade instructions, payment status reports and trade
confirmations. They carry currency codes on amounts, scheme attributes on
identifiers, ``href`` party references and ``xml:lang`` on free text, with
comments, references and now and then a CDATA section. A query set of 4,096
(large) or 512 (small) queries is drawn along paths of these documents.
Exactly a quarter of the queries use ``//`` and a fifth carry a predicate,
rounded to the nearest query, and some name an element that no document
holds. The documents are sent back to back with no output backpressure.

The test measures the corpus twice, each time with its own query set: first
indented, with a line break and indentation before every element (about 41
bytes a start tag), then compact, with no whitespace between tags (about 26
bytes a start tag). Each form is held to the throughput target, and every
line below is printed once per form, with the bytes per start tag beside the
throughput. The ``cycles:`` lines split each form's cycles into those in
which the block holds ``tready`` low, those with every work credit held and
those with start tags queued ahead of the step engine.

The test prints these lines, which you can quote:

.. list-table::
   :header-rows: 1

   * - Line begins with
     - Figure
   * - ``corpus:``
     - Documents, sizes, depth, elements, attributes, comments, CDATA
       sections and references
   * - ``query set:``
     - Queries with ``//`` and with a predicate, as counts and shares
   * - ``active set:``
     - Parent active-set size of every start tag, as an average, the largest
       and a histogram
   * - ``lookups:``
     - Transition probes and buckets read per active state
   * - ``throughput:``
     - Input bytes per cycle from the first to the last input beat
   * - ``matches:``
     - Query IDs reported per input byte, and documents with more IDs than
       two per input cycle
   * - ``latency from last input beat to header``
     - Histogram in steps of 8 cycles, and the worst document
   * - ``progress:``
     - Steps that took longer than their active-state count plus 16 cycles
   * - ``lanes:``
     - The lanes of the largest step, and the busiest lane's share of every
       step of at least one state a lane

The active-set and lookup figures come from running each document through
the loaded image with the image simulator, so they follow the specification's
step rules and not the design's own counts. A lookup is one probe: one per
active state whose header has bit 0 set when the element's symbol is known,
and one more when bit 1 is set and a predicate is satisfied. The bucket count
adds the extra buckets of overflow chains. The progress line needs the
design's step monitor on the progress interface, and the test says so when
the monitor is not connected.

The test reports a throughput miss when the throughput is below 2.5 bytes a
cycle (large) or 0.9 (small), a latency miss when any header comes more than 48
cycles after its document's last beat, and a progress miss when a step misses
its progress bound. It fails when the shares differ from a quarter and a
fifth, or when the corpus leaves its size or depth range. The
output carries two query IDs a cycle, so a document with more IDs than twice
its input cycles delays the next header whatever the design does. Read the
latency figures beside the ``matches:`` lines for that reason.

Known failures
--------------

A test checks the customer's targets beside its results, and a missed target
is not a failed check. The scoreboard records it with ``note_miss`` as a miss
of one of four kinds, prints it on a line of its own that begins with
``MISS <kind>:`` and counts it apart from the failures.

.. list-table::
   :header-rows: 1

   * - Kind
     - Target
     - Tests that check it
   * - ``throughput``
     - 2.5 input bytes a cycle (large) or 0.9 (small) on the payment corpus,
       and 0.9 for the small build's paced and jittered sources
     - ``payment``, ``ingress_rate``
   * - ``latency``
     - A result header within 48 cycles of its document's last input beat
     - ``payment``, ``latency_cases``
   * - ``progress``
     - Every step within its parent set size plus 16 cycles
     - ``payment`` and every ``loop_*`` and ``ingress_*`` test
   * - ``gap``
     - At most 1 cycle (large) or 4 (small) from a ``tlast`` handshake to the
       next document's first beat
     - ``ingress_gap``

Everything else stays a failure, for example a result that differs from the
model, a model check, a protocol check, an assertion of a bound checker, the
cycle watchdog or a construction that does not give what the test needs. A
test closes with the misses by kind, then ``misses only`` when it missed a
target and failed no check, then the summary, which counts failures only::

   MISS throughput: 2.493 bytes per cycle below 2.5
   MISS latency: worst header 117 cycles after its last input beat, over 48
   MISS progress: 25 of 12918 steps over their active-state count plus 16, worst by 26 cycles
   misses: latency 1 progress 1 throughput 1
   misses only
   96 passed, 0 failed

A test with misses and no failure raises one ``$error`` of its own, with the
text ``customer targets missed, no check failed``, so that a test run alone
still exits non-zero. A test with no miss prints ``misses: none``.

Each line of ``dv/known_failures.list`` names a test, the kinds of target it
may miss, separated by commas, and the reason, for example::

   top_payment_large   throughput,latency,progress   The large build runs the corpus at ...

The runner refuses a list with an unknown kind, a line without a reason or a
test that ``dv/tests.list`` does not hold. It gives every test one of three
verdicts.

.. list-table::
   :header-rows: 1

   * - Verdict
     - When
   * - PASS
     - The simulator exits with 0, the summary counts at least one check and
       no failure, the test reports no miss, and the log holds no error line.
   * - KNOWN
     - The test is listed, the summary counts no failure, every miss is of a
       kind listed for it, the log holds ``misses only``, and its only error
       line is the testbench's own for the misses, with the simulator's exit
       code for an error.
   * - FAIL
     - Anything else: a failed check, a miss of a kind not listed or of a test
       not listed, any other error line (a failed assertion of a bound
       checker fails the test even when the summary counts no failure), the
       watchdog, a crash, a time-out, no summary line, or a ``MISS`` or
       ``misses`` line that the runner cannot read.

The runner reads every line of the output for this, the part left out of a
long log included. It tells the simulator's error lines by the pattern and
exit code that ``tools/README.rst`` describes. A listed test that passes is
reported as such, so that its line can be removed. The unit tests print no
``misses`` line and are judged as before. The NFA unit test checks the
progress bound of each step as a failed check, not as a miss, so a late step
there fails ``nfa_unit_large`` or ``nfa_unit_small`` outright. Both pass
(``make test TEST_ONLY=nfa_unit``). ``make coverage`` judges its runs by the same rule, with Verilator's
error lines, and the planted faults of ``mutants.tsv`` run with no
known-failure list at all.

The rule is shown by a fault of its own. ``dv/mutants/rule_faults.tsv`` holds
one deliberate test bug, ``r01``, in the table format of the planted faults.
It changes the result unit's ID output (``rtl/gx_res_out.v``) so that query
ID 0 is delivered as 1. ``make mutants`` applies it to a copy of the RTL, runs
``top_payment_large`` with its line of the known-failure list in force, and
counts the row as passed only when the test fails. In the run of
``make mutants MUTANTS_ONLY=r01`` on this RTL, the test without the fault was
a known failure with its three misses (throughput, latency and progress), and
with the fault 20 of its 96 documents differed from the model beside the same
three misses, so the test failed although it is listed and the row was
killed. Before this rule, any failure of a listed test was reported as a
known issue, so the same fault would have passed CI.

Proofs, coverage and planted faults
-----------------------------------

``make formal`` proves properties of gx_ing, gx_lex, gx_sym, gx_nfa, gx_stk
and gx_csr at the small build's sizes, and of one gx_nfa lane at the large
build's, and the same properties run as concurrent
assertions with the unit tests. The gx_sym proofs cover the tag stack (push
and pop against the token stream, depth zero at every document end, and the
end tag compared with the identity its start tag pushed). The gx_nfa proofs
are written against the unit's ports, with ``gx_stk`` and the table memories
replaced by free inputs, and cover the order in which steps resolve, the
credit of every start tag and the first exception of a document. In the
large build's lane, spread states of other lanes reach the probe queue as
tokens, and the gx_nfa_lane proofs show to 12 cycles that
no entry of the older step in flight waits in the probe queue behind an
entry of the newer step, and without a bound that one step never holds
every chain slot. The unit test checks the same properties in all eight
lanes. The runner
proves every ``.sby`` file in ``dv/formal`` in parallel, and
``dv/formal/README.rst`` gives each proof's mode, depth, run time and
assumptions.
``make coverage`` runs the unit and top-level tests under Verilator and
reports line and branch coverage of the RTL and the test plan's cover points
(``dv/coverage/README.rst``, with every exclusion and its reason in
``dv/coverage/exclusions.txt``). It builds the models and runs the tests from
one queue of ``JOBS`` workers, so the other models are built while the large
build's model is compiled, and it starts the longest runs first
(``COVERAGE_FIRST``, the two halves of the 16 MiB limit test and then the
large build's random tests). With ``JOBS=4`` at most four builds or runs go
at once, and a top-level build runs up to four compiler processes of its
own. ``make mutants`` applies each of the 30
planted faults of ``dv/mutants/mutants.tsv`` to a copy of the RTL and runs
the test named in its row (``dv/mutants/README.rst``). When a change to the
RTL retires rows, ``make mutants-draw UNIT=name`` draws their replacements.

Continuous integration
----------------------

``.ci/run`` installs the packages it needs, checks that every tool is on the
path and runs lint, elab, test, mutants, formal and coverage. The proofs and
the coverage run start first and go on beside lint, elab, test and then
mutants. Coverage and the proofs take half of the cores each as ``JOBS`` and
the tests and planted faults 3/8, so the machine is oversubscribed while all
three run. ``CI_COVERAGE_JOBS``, ``CI_FORMAL_JOBS`` and ``CI_JOBS`` change the
shares when you share the machine. Every line of output is marked with the
name of its step. At the end the script prints the wall-clock and CPU time
and the exit code of each step and the total, and it exits with 1 when any
step failed or left no status.
