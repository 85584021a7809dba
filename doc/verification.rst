Verification
============

The top-level testbench drives ``gx_xpf`` through its three ports and checks
every result packet against a reference model written from the interface
specification. Expected results never come from the design. The testbench is
class-based SystemVerilog without UVM, and every test runs on a fixed seed.
Bound checkers in ``dv/checkers`` add assertions on the handshakes and the
invariants of each unit, and the units have testbenches of their own under
``dv/unit``.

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
     - ``gx_tests.svh``, ``gx_tests_corner.svh``, ``gx_tests_ctl.svh``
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

A test prints its progress as it runs and ends with the line
``N passed, N failed``. The runner takes that line as the verdict, and any
error, failed assertion, time-out or missing line fails the test. Tests that
fail for a known reason are listed in ``dv/known_failures.list``.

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
     - Replays the directed case files (see below)
   * - ``payment``
     - The performance measurement on the payment corpus
   * - ``corner_split``, ``corner_deep``
     - Every cut of short documents into beats, and nesting up to the depth
       limit
   * - ``limit_active``, ``doclimit_full``, ``dedup_wrap``
     - The active-state entries filled exactly, a 16 MiB document, and more
       start tags than the dedup generation counter holds
   * - ``pred_random``
     - Predicate sets over values with references and multi-byte characters
   * - ``table_fault``
     - A transition bank that drives every probe to the chain limit
   * - ``drain``, ``reset``, ``random_init``
     - Drain and table updates at document boundaries, reset in mid-stream,
       and a random start state
   * - ``counters``, ``seq_wrap``, ``axil_bp``
     - Event counters, the wrap of ``SEQ`` and AXI4-Lite timing

The case files in ``dv/tests/cases`` each hold one query set, one document and
the result the specification gives. Their format is described in the
``README.rst`` of that folder, and the generated ones are written by the
scripts in ``dv/tests/gen``.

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

The active-set and lookup figures come from running each document through
the loaded image with the image simulator, so they follow the specification's
step rules and not the design's own counts. A lookup is one probe: one per
active state whose header has bit 0 set when the element's symbol is known,
and one more when bit 1 is set and a predicate is satisfied. The bucket count
adds the extra buckets of overflow chains. The progress line needs the
design's step monitor on the progress interface, and the test says so when
the monitor is not connected.

The test fails when the throughput is below 2.5 bytes a cycle (large) or 0.9
(small), when any header comes more than 48 cycles after its document's last
beat, when a step misses its progress bound, when the shares differ from a
quarter and a fifth, or when the corpus leaves its size or depth range. The
output carries two query IDs a cycle, so a document with more IDs than twice
its input cycles delays the next header whatever the design does. Read the
latency figures beside the ``matches:`` lines for that reason.

Proofs, coverage and planted faults
-----------------------------------

``make formal`` proves properties of gx_ing, gx_lex, gx_sym, gx_nfa and
gx_csr at the small build's sizes, and the same properties run as concurrent
assertions with the unit tests. The gx_sym proofs cover the tag stack (push
and pop against the token stream, depth zero at every document end, and the
end tag compared with the identity its start tag pushed). The gx_nfa proofs
are written against the unit's ports, with ``gx_stk`` and the table memories
replaced by free inputs, and cover the order in which steps resolve, the
credit of every start tag and the first exception of a document. The runner
proves every ``.sby`` file in ``dv/formal`` in parallel, and
``dv/formal/README.rst`` gives each proof's mode, depth, run time and
assumptions.
``make coverage`` runs the unit and top-level tests under Verilator and
reports line and branch coverage of the RTL and the test plan's cover points
(``dv/coverage/README.rst``, with every exclusion and its reason in
``dv/coverage/exclusions.txt``). ``make mutants`` applies each of the 30
planted faults of ``dv/mutants/mutants.tsv`` to a copy of the RTL and runs
the test named in its row (``dv/mutants/README.rst``).
