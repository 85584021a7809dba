Memories
========

Every memory of the design goes through one of two wrappers in ``rtl/ram``.
``gx_ram_1rw`` has one port that reads or writes, and ``gx_ram_1r1w`` has one
read port and one write port. Both take the parameters ``DEPTH``, ``WIDTH``
and ``AW`` and behave the same whatever they are built from.

Timing
------

.. list-table::
   :header-rows: 1

   * - Rule
     - Both wrappers
   * - Read latency
     - A read requested in cycle t returns ``rdata`` in cycle t+2
   * - Read data
     - Driven from a register, and held until the next read returns
   * - Write
     - A write requested in cycle t is seen by every read requested in cycle
       t+1 or later
   * - Collision (``gx_ram_1r1w``)
     - A read and a write of one address requested in the same cycle return
       the old contents

Flops or macros
---------------

An array of up to 4,096 bits stays in flops. The request is registered, the
array is read or written on the next edge, and the read lands in ``rdata``.

A larger array is tiled from ASAP7 macros: the one-port fakeram7 and fakeram
macros for ``gx_ram_1rw``, and the fakeregfile macros for ``gx_ram_1r1w``.
All of them register their address and data on the clock edge and deliver
read data one cycle later. The wrapper drives the macros straight from the
request, registers the bank that was read, and registers the selected read
data into ``rdata``, which gives the same two cycles as the flop version.

.. list-table:: Tiling
   :header-rows: 1

   * - Part
     - How it is built
   * - Banks in depth
     - The address bits above the macro's depth select one bank, whose chip
       enable alone is raised. The bank read is registered with the request
       and drives an AND-OR mux in front of ``rdata``
   * - Slices in width
     - The macros of one bank sit side by side. Write data above ``WIDTH``
       is tied to zero and those read bits are not used
   * - Hold
     - ``rdata`` loads only in the cycle after a read, so it does not depend
       on what a macro's output does after a write or while it is idle
   * - Write mask
     - The fakeregfile write mask is tied to all ones. The liberty files do
       not state its sense, and the wrapper takes a set bit to mean "write"

Choosing a macro
~~~~~~~~~~~~~~~~

Constant functions in each wrapper pick one macro shape per instance. For
every available shape they count the macros needed
(``ceil(DEPTH / depth) * ceil(WIDTH / width)``) and take the shape with the
least ``count * (area + 300)``, where the area is the cell area from the
shape's liberty file in square microns and 300 stands for the halo and
routing that every macro adds. The first shape in the list wins a tie. The
overhead term keeps the rule from picking dozens of small macros to save a
few percent of area.

``gx_ram_1r1w`` chooses between fakeregfile_64x64 and fakeregfile_32x46
only. The 128-word register file is left out although it would halve the
macro count of the deep memories. Its signal pins lie on M4 at the macro
edge, each one M4 space from the end of a power stripe of the macro, so the
router cannot reach them without spacing faults. In the small build's layout
its 21 macros in gx_stk left 2,206 router DRC violations, nearly all on M4
and V4 at those pins. The 64-word register file ends its stripes 96 nm inside
the edge, and gx_stk routed with none once it was tiled from 42 of them
(``make pnr PNR_UNITS=gx_stk``).

Collisions in the register files
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A same-cycle read and write of one address reach the macro on the same edge.
The wrapper relies on the macro's read returning the old contents then, as
the project's model does. The liberty files do not describe this case, so
you must confirm it with the macro's own data before tape-out.

Simulation models
-----------------

``rtl/ram/models`` holds a behavioural model of each macro, listed in
``rtl/ram/models.f``. The models are for simulation only and are not part of
the synthesis file list, where the macros are black boxes with their liberty
files. They start with unknown contents. A one-port model makes its output
unknown after a write, which the wrapper never passes on. A register file
model writes the bits whose mask bit is set and returns old data on a
collision.

Macros per build
----------------

The table gives the shape that the rule picks for each memory the units
instantiate, and the number of macros. It was worked out from the units'
wrapper parameters with the rule above. The flop arrays are listed too.

.. list-table:: Large build
   :header-rows: 1

   * - Unit
     - Memory
     - Instances x words x bits
     - Macro
     - Macros
   * - gx_sym
     - name hash
     - 2 x 2,048 x 184
     - fakeram7_2048x39, 1 x 5 each
     - 10
   * - gx_sym
     - name store
     - 1 x 16,384 x 64
     - fakeram7_2048x39, 8 x 2
     - 16
   * - gx_sym
     - name ring
     - 1 x 64 x 64
     - flops
     - 0
   * - gx_sym
     - tag stack
     - 1 x 256 x 54
     - fakeram_256x64
     - 1
   * - gx_prd
     - predicate hash
     - 2 x 512 x 112
     - fakeram_256x128, 2 x 1 each
     - 4
   * - gx_prd
     - predicate values
     - 1 x 2,048 x 275
     - fakeram7_2048x39, 1 x 8
     - 8
   * - gx_nfa
     - state headers
     - 8 x 2,048 x 51
     - fakeram7_2048x39, 1 x 2 each
     - 16
   * - gx_nfa
     - transition buckets
     - 8 x 2,048 x 293
     - fakeram7_2048x39, 1 x 8 each
     - 64
   * - gx_stk
     - dedup table
     - 8 x 512 x 64
     - fakeregfile_64x64, 8 x 1 each
     - 64
   * - gx_stk
     - state list
     - 2 x 1,153 x 60
     - fakeregfile_64x64, 19 x 1 each
     - 38
   * - gx_res
     - accept map
     - 1 x 4,096 x 32
     - fakeram7_2048x39, 2 x 1
     - 2
   * - gx_res
     - query list
     - 1 x 4,096 x 70
     - fakeram7_2048x39, 2 x 2
     - 4
   * - gx_res
     - level-two bitmap
     - 2 x 64 x 64
     - flops
     - 0

Synthesis of the large build (``make synth``) counted 419 macros: 120
fakeram7_2048x39, 4 fakeram_256x128, 1 fakeram_256x64 and 294
fakeregfile_64x64. That run came before the dedup entries were packed four
to a word, and the whole build has not been synthesized since. The gx_stk
step of ``make synth`` counts 108 fakeregfile_64x64 in the unit alone, 64
for the dedup table and 44 for the state list at ``GX_SPW = 8``, against 300
before the packing.

.. list-table:: Small build
   :header-rows: 1

   * - Unit
     - Memory
     - Instances x words x bits
     - Macro
     - Macros
   * - gx_sym
     - name hash
     - 2 x 256 x 160
     - fakeram_256x64, 1 x 3 each
     - 6
   * - gx_sym
     - name store
     - 1 x 2,048 x 64
     - fakeram7_2048x39, 1 x 2
     - 2
   * - gx_sym
     - name ring, tag stack
     - 64 x 64, 64 x 51
     - flops
     - 0
   * - gx_prd
     - predicate hash
     - 2 x 64 x 100
     - fakeram7_128x64, 1 x 2 each
     - 4
   * - gx_prd
     - predicate values
     - 1 x 256 x 272
     - fakeram_256x64, 1 x 5
     - 5
   * - gx_nfa
     - state headers
     - 2 x 1,024 x 42
     - fakeram_256x64, 4 x 1 each
     - 8
   * - gx_nfa
     - transition buckets
     - 2 x 1,024 x 233
     - fakeram7_256x256, 4 x 1 each
     - 8
   * - gx_stk
     - dedup table
     - 2 x 256 x 64
     - fakeregfile_64x64, 4 x 1 each
     - 8
   * - gx_stk
     - state list
     - 2 x 289 x 24
     - fakeregfile_64x64, 5 x 1 each
     - 10
   * - gx_res
     - accept map
     - 1 x 512 x 29
     - fakeram7_256x32, 2 x 1
     - 2
   * - gx_res
     - query list
     - 1 x 512 x 70
     - fakeram_256x128, 2 x 1
     - 2
   * - gx_res
     - level-two bitmap
     - 2 x 8 x 64
     - flops
     - 0

Synthesis of the small build (``make pnr``) counted 79 macros before the dedup
entries were packed: 2 fakeram7_2048x39, 8 fakeram7_256x256, 2
fakeram7_256x32, 4 fakeram7_128x64, 2 fakeram_256x128, 19 fakeram_256x64 and
42 fakeregfile_64x64. That is the count of the rows above with 24 more
register files in the dedup row, which packing takes off, and the small build
has not been synthesized since.

The one-read one-write memories dominate the large build's count, because the
deepest register file in use holds 64 words. ``gx_stk`` therefore packs its
dedup entries into the 64-bit width. An entry is a valid bit and a
``GX_GEN_W``-bit generation, and a word holds the largest power of two of
entries that fit in 64 bits. The 15-bit generation gives four entries a word
and 512 words a bank in the large build, so each of the eight banks takes
eight macros and feeds an 8-way mux in front of ``rdata``. A 16-bit
generation would fit only two entries a word and double the count.

Testing
-------

``dv/unit/ram`` runs random reads and writes against both wrappers in eleven
shapes and compares every cycle's ``rdata`` with a behavioural array, once a
read has returned written data. The shapes cover flop arrays of odd size and
of exactly 4,096 bits, and macro tilings in depth, in width and in both, with
odd depths and widths. The one-read one-write shapes favour a few addresses,
so same-cycle reads and writes of one address occur about a hundred times a
run. Run the simulator from the repository root with the file list
``dv/unit/ram/ram.f`` and top ``tb_ram``.

The bound checker ``gx_ram_chk`` sits in every instance of both wrappers and
acts on the ten memories that the table bus writes (the name hash banks, the
name store, the predicate hash banks and values, the NFA headers and
transition banks, the accept map and the query list), whose contents must
survive a reset. It fails when a write is set up, or the address or write data
of a set-up write changes, at a time that is not a rising clock edge. In
zero-delay simulation that is how an asynchronous reset shows that reaches a
memory's address, data or select. A reset may only withdraw the write. The
other memories are scratch space that every reset abandons, so the checker
leaves them alone. The register unit test asserts ``rst_n`` half a period
before the edge at which a table write reaches a stand-in of the query list.
