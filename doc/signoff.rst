Sign-off runs
=============

This guide describes how the checks of the README's results are run and how
their figures are read. The README gives the figures themselves.

Continuous integration
----------------------

``.ci/run`` installs the packages it uses, checks that every tool is on the
path, and starts three branches at once: coverage, the proofs, and lint,
elab, tests and planted faults one after another. Coverage and the proofs
take half of the cores each and the third branch 3/8, so the machine is
oversubscribed while all three run (``CI_COVERAGE_JOBS``, ``CI_FORMAL_JOBS``
and ``CI_JOBS`` change the shares). Each step prints its lines with its name
in front, and the run ends with a table of every step's wall and CPU time
and verdict. A step that leaves no verdict fails the run.

The proofs start longest first, in the order of the measured times in
``dv/formal/proof_times.list``. Coverage builds its models and runs its tests
from one queue of ``JOBS`` workers, so the other models are built while the
large build's top-level model is compiled. Its longest runs, the two halves
of the 16 MiB limit test (``top_doclimit_exact_large`` and
``top_doclimit_over_large``, one document each), start first, as soon as that
model exists (``dv/coverage/README.rst``). A top-level test of the large build
spends most of its cycles on its first table load over AXI4-Lite (about
235,000 cycles), so the large build's 35 top-level tests set the length of
the coverage step.

Coverage
--------

``make coverage`` builds every testbench under Verilator with line,
branch and user coverage, runs the tests of ``dv/coverage/tests.list``,
merges the results per build and compares them with 90% of the RTL's lines
and branches and with every bin of the test plan's cover groups.
``build/coverage/<build>/report.txt`` quotes every missed line and branch.
Each exclusion in ``dv/coverage/exclusions.txt`` carries its reason, and an
exclusion that matches no coverage point fails the run. Constant functions
that only set parameters (``rtl/include/gx_ram_pick.vh`` and the dedup
packing function of ``gx_stk``) are excluded, because no simulation cycle
runs them. A test that Verilator cannot run is left out with its reason in
the list. ``nfa_unit_large`` and ``nfa_unit_small`` are left out this way.
Verilator commits two nonblocking assignments that one process makes to one
signal in the same time step in source order, and that testbench clears the
tag event's valid after each handshake and sets it again for the next event
in the same step, so under Verilator only the first tag event of each case
reaches the design.

Constraints
-----------

Synthesis and every stage of the layout read the same constraints,
``syn/gx_xpf.sdc``. They time the one clock, ``clk``, at 2,083 ps with 60 ps
of uncertainty, and give the logic outside the block a fifth of the period
(420 ps) as the maximum delay of every data port and 50 ps as its minimum.
The reset input gets the same delays once placement has buffered its net,
and is untimed before that.

The port delays are referred to a virtual clock, ``clk_outside``, of the
same period. Its source latency (``gx_clock_insertion``) stands for the clock
tree's insertion delay at the registers outside the block, which sit at
about the same depth of the tree as those inside. After the clock tree the
layout times the inside with the propagated clock, and an input is launched
and an output captured at that latency rather than at the ideal edge, so
each port keeps the budget that the file gives it. The value is given as
source latency because the flow propagates every clock after the clock tree,
which drops a virtual clock's network latency. Until the tree exists,
``clk`` carries the same value as ideal latency, so synthesis and placement
see the same budget, and the propagated clock replaces it afterwards.

The value is 148 ps, the mean over four layouts of the small build's
``gx_res`` alone (``python3 syn/pnr/run_pnr.py --build small --units gx_res
--cores 2``, given 60, 109, 133 and 176 ps) of the median clock arrival at its
3,035 registers at the slow corner. These medians ranged from 109 to 176 ps,
because the tree and the repairs after it follow the timing, and a fifth
layout with the final value gave 137 ps. One value serves both corners, and
at the fast corner the same registers see the clock at 52 to 87 ps. There
the layout charges an output about 80 ps more hold than the logic outside
needs and spares an input as much, and the reverse for setup, while the two
sides of a port between two units still add up to the budget. A unit whose
own tree is deeper or shallower than that of ``gx_res`` sees the difference
at its ports, as setup time gained or lost at its inputs and the reverse at
its outputs.

Every input but the clock is driven by a ``BUFx2_ASAP7_75t_R`` (pin ``Y``),
and every output drives 2 fF, about four inputs of that buffer. The clock
port has no driving cell, because the clock tree starts there. The flow
writes the driving cell with the slow corner's library, so at the fast
corner the inputs are driven by the slow buffer too.

Hold is repaired after the clock tree and again after global routing, each
time to 20 ps past the constraints (``HOLD_SLACK_MARGIN``), because detailed
routing took up to 16 ps of hold slack from paths that the estimate of global
routing had judged met. It took up to 40 ps at the fast corner from paths
into the memory macros' data and address pins, so the clock pins of the
macros carry 40 ps more hold uncertainty from the clock tree to the end of
global routing
(``syn/pnr/pre_cts.tcl`` and ``syn/pnr/post_grt.tcl``). Detailed routing and
the final figures use the constraints alone.

Synthesis
---------

``make synth`` synthesizes the full-size large build at 480 MHz at the slow
corner, whole and each unit alone with the block's port delays on its
ports, and ``syn/report_synth.py`` prints cells, macros and slack per block.
The script fails on a missing report or section, an unparsed line, a clock
period other than the SDC's or a negative estimate.

Synthesis gives two estimates of layout. The first is the worst of the paths
that its estimate report lists, and the second is its own whole-design
figure, which times every path with longer wires and less repair and is the
stricter one. The whole block's worst path runs from the collector's
accepted states (``gx_nfa_acc_states_s1``) to the step engine's idle
register (``gx_nfa_idle``), and meets the clock with 18 ps to spare in the
whole-design figure.

Layout
------

``make pnr`` lays out the small build whole, from one config
(``syn/pnr/config.mk``) and the SDC that synthesis also uses
(``syn/gx_xpf.sdc``). ``make pnr PNR_BUILD=large_pnr`` lays out a variant of
the large build at reduced sizes. The variant keeps the large build's
structure (four bytes a cycle, eight NFA lanes and banks, words of eight
states, eight dedup banks) and cuts the tables to the small build's sizes
with 256 transition buckets a bank. It still has about 485,000 cells after
synthesis, so it is laid out unit by unit, as the flow does for a block past
40,000 cells.

The run synthesizes the top, runs the top-level smoke test on its netlist
from unknown state, checks that every control output is known on every clock
edge after reset, and then lays out each block. It also lists, with
``syn/reset_reach.py``, the registers with asynchronous reset that reach a
memory macro's address or write data pins through logic alone, and those that
reach its enable pins. The run fails when a table register (a name holding
``tbl`` or ``_lt_``) reaches an address or data pin, or when one that carries a
table select, address or entry reaches an enable pin, because a reset in the
cycle of a table write must change only the write enable. You can run the
script on any flat netlist, for example
``python3 syn/reset_reach.py build/pnr/small/gx_xpf/gx_xpf.v``. A block passes
when every net is routed, the router reports no DRC violation, none of the
four slack figures (setup and hold at the slow corner, WC, and at the fast
corner, BC) is negative, every port bit but the clock has a minimum and a
maximum delay in the final constraints, and the equivalence check of the
routed netlist against the RTL ends equal. A missing report, figure or
verdict fails the block. The run prints a table with these figures and the
minutes each block took. ``PNR_UNITS=gx_sym,gx_nfa`` lays out only the units
named, and ``PNR_STOP_AFTER=synthesis`` stops after synthesis of the blocks,
which you can use to check that a run starts. Such a run ends with exit code
2 and ``pnr: INCOMPLETE``. The README counts cells after synthesis, and the
cells that the layout adds are mostly hold buffers.

Equivalence
-----------

The equivalence check compares unknown values strictly, and the whole-block
reference of the small, large and ``large_pnr`` builds holds no unknown
value. The units take their clear from a port and keep every check on. For
the whole block the check for glitches on clocks and clears is turned off,
so its result does not cover them. Every clear comes from the second
register of the reset synchronizer, and the check needs a partner of the
same polarity for that register. The PDK's only flip-flop with an
asynchronous set or clear (``DFFASRHQNx1``) stores the complement of its
data, synthesis maps every register with an asynchronous reset to it, and
with the check on the run ends undecided. Pairing every register one to one
accepts the complement, but it did not decide either, even with synthesis
keeping every register that is read. It reported registers that do not
pair, and the 158 register bits of the reference that synthesis removes as
having no effect on the outputs have no partner in the netlist.
``tools/README.rst`` lists the runs.

The step engine's RTL was split into more files with no change of logic. The
check of the small build's ``gx_nfa`` synthesized from the RTL before the
split against the split RTL ended equal. The same check of the variant's
``gx_nfa`` ended undecided, because it found no relation between the
registers of the two, whose names differ. The variant's layout row of
``gx_nfa`` in the README was made from the final RTL, so it does not rest on
that check.
