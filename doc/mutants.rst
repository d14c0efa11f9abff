Mutation testing
================

The mutant table was drawn with 30 deliberate one-line faults in the RTL. Each one is
a bug planted on purpose to test the tests: it is applied to a copy of
``rtl/`` under ``build/mutants/<id>/``, never to the shipped sources and never
through a switch in the product, and the test named in its row must then
fail. A mutant that makes its test fail is killed. One that leaves the test
passing has survived and shows a gap in the tests.

Table
-----

``dv/mutants/mutants.tsv`` has one row per mutant, tab separated, with a
header line.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - ``M01`` to ``M30``, in the order of the draw
   * - ``unit``
     - the RTL file that is changed
   * - ``line``
     - the line number at the time of the draw
   * - ``class``
     - ``control`` or ``data``
   * - ``old``
     - the line as drawn, without its indentation
   * - ``new``
     - the line that replaces it
   * - ``test``
     - the test that must fail on the mutant

The table was committed before any mutant was run. A row is removed only if
its mutant does not build or its line is gone from the RTL, and the reason is
then given below. A later draw only adds rows.

Draw
----

``dv/mutants/draw.py`` draws the rows. The units are the files of
``rtl/bc_top.f`` other than the package and the three wrappers
(``bc_sram_1rw``, ``bc_clock_gate``, ``bc_sync``). A line of logic is a
statement line of a module body. Port lists, declarations, type definitions,
instance connections, ``begin`` and ``end`` lines, loop headers, comments and
assertions are not counted. Each unit gets a share of the 30 rows in
proportion to its lines of logic, rounded by largest remainder.

A line is control if it holds a condition (``if``, ``case``, a case item or a
``?:`` select) or assigns a signal whose name ends in a control word (valid,
ready, state, pop, push, count, hit, done, pointer, write enable and the like).
Every other line is data. Each share is split evenly between the two classes,
and an odd share gives its extra row to control and data in turn, so the table
holds 15 of each.

All lines of logic are shuffled once by ``shuf``, with a random source made
by SHA-256 in counter mode from the seed ``bushchat-mutants-1``. The draw walks
the shuffled list and takes a line if its unit still needs a row of its class.
The fault comes from a fixed list of operators:

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - invert condition
     - ``if (x)`` to ``if (!(x))``
   * - equality
     - ``==`` to ``!=`` and back
   * - logical
     - ``&&`` to ``||`` and back
   * - relational
     - ``<`` to ``<=``, ``>`` to ``>=`` and back
   * - arithmetic
     - ``+`` to ``-`` and back
   * - constant
     - ``1'b0`` to ``1'b1``, ``'0`` to ``'1`` and back
   * - drop OR term
     - the first ``| x`` or ``|| x`` is removed
   * - bitwise
     - ``&`` to ``|``, ``|`` or ``^`` to ``&``
   * - drop negation
     - the first ``!`` or ``~`` is removed
   * - hold register
     - ``x_r <= y;`` to ``x_r <= x_r;``

The n-th row starts at operator n modulo 10 and takes the first one that
changes its line, acting on the right-hand side of an assignment or on the
condition of an ``if``. A drawn line that no operator changes is skipped, and
the draw goes on to the next line. Rows already in the table count against
their unit's share, so a second run of the script adds nothing.

Tests
-----

A row in a file that the bank's unit bench compiles (``bc_bitmap_bank``,
``bc_bank_window``, ``bc_word_scan``, ``bc_ecc_enc``, ``bc_ecc_dec``) is
tested by ``unit_bank``. Every other row is tested at the top level by
``random_1``, because random traffic reaches every built unit.

``dv/mutants/run.sh ID`` copies ``rtl/``, ``dv/`` and ``tools/`` to
``build/mutants/<id>/``, applies the row to the copy of ``rtl/`` and runs the
test of the copied ``dv/`` against it. The mutant and its test therefore stay
as they were when the run started, even while the sources are edited. ``run.sh base TEST`` runs a test on an unchanged
copy. The row's text is looked for at its line and then anywhere in the file,
because edits above it move it. The outcome is the first word of
``build/mutants/<id>/result``:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
   * - ``killed``
     - the test failed, with the first failing check as evidence
   * - ``survived``
     - the test passed on the mutant
   * - ``unbuilt``
     - the copy did not build, which is no kill
   * - ``timeout``
     - the test ran past 600 s of wall-clock time, which is no kill
   * - ``gone``
     - the line is no longer in the file

A cycle watchdog of a testbench that fires is a failing check, so it kills.
The bank bench is built for a mutant with Verilator's warnings not fatal,
because a mutant often leaves a signal unused and the bench's ``-Wall`` would
otherwise refuse a legal design.

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS`` of the
top ``Makefile``, four at a time, together with each of their tests on an
unchanged copy. A killed row counts as passed, and every row counts as failed
if its test fails on the unchanged copy. It prints ``N passed, N failed``. CI
runs it after the tests.

Status
------

Only the bank's share is in CI. The rows of the other units are in the table
but are not yet run or in CI, and their unit joins ``MUTANT_UNITS`` once its
tests pass and its rows have been run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Test
     - Run
   * - ``bc_bitmap_bank``
     - M08, M10, M12, M14, M17, M25
     - ``unit_bank``
     - yes, in CI
   * - ``bc_bank_window``
     - M19
     - ``unit_bank``
     - yes, in CI
   * - ``bc_word_scan``
     - M30
     - ``unit_bank``
     - yes, in CI
   * - ``bc_reg_port``
     - M01, M04, M06, M22, M26, M29
     - ``random_1``
     - no
   * - ``bc_apb_cfg``
     - M02, M05, M15, M18, M24
     - ``random_1``
     - no
   * - ``bc_doorbell_port``
     - M03, M07, M27, M28
     - ``random_1``
     - no
   * - ``bc_select``
     - M13, M20, M21
     - ``random_1``
     - no
   * - ``bc_deliver``
     - M09
     - ``random_1``
     - no
   * - ``bc_reg_read_buffer``
     - M11
     - ``random_1``
     - no
   * - ``bc_bank_router``
     - M16
     - ``random_1``
     - no
   * - ``bc_coalescer``
     - M23
     - ``random_1``
     - no

The other units (``bc_ecc_enc``, ``bc_ecc_dec``, ``bc_remap``,
``bc_line_router``, ``bc_power``, ``bc_reg_fifo``, ``bc_top``) have fewer
lines of logic than a share of one row.

Results
-------

The bank's rows were run by ``make mutants`` on 8 cores. It printed
``8 passed, 0 failed`` in 77 seconds, seven rows killed and one survivor
waived. ``unit_bank`` passed on the unchanged copy. The evidence is the first failing check, and every
mutant failed first in the small configuration of the bench.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Outcome
     - First failing check
   * - M08
     - ``bc_bitmap_bank``
     - control
     - killed
     - cycle 39, row update ``file 1 word 0 nz 1 multi 1 bit 1``, expected
       ``nz 0``
   * - M10
     - ``bc_bitmap_bank``
     - control
     - killed
     - cycle 39, injection taken while not armed
   * - M12
     - ``bc_bitmap_bank``
     - control
     - survived, waived
     - none (see below)
   * - M14
     - ``bc_bitmap_bank``
     - data
     - killed
     - cycle 36, SRAM read strobe 0, expected 1
   * - M17
     - ``bc_bitmap_bank``
     - data
     - killed
     - cycle 61, response tag 7 data ``fffffffffffffffe``, expected
       ``0000000000000016``
   * - M19
     - ``bc_bank_window``
     - data
     - killed
     - cycle 72, SRAM read strobe 1, expected 0
   * - M25
     - ``bc_bitmap_bank``
     - data
     - killed
     - cycle 39, missing file register write
   * - M30
     - ``bc_word_scan``
     - control
     - killed
     - cycle 75, row update ``multi 1 bit 5``, expected ``multi 1 bit 4``

M12 sets the reset value of ``awake_r`` to 1. It was first killed by the
RAM wrapper's ``no_access_in_sleep`` assertion. Since then the bank masks the
SRAM sleep input with the reset, so the light-sleep exit cycle after a reset
falls inside the reset, and the mutant survives. Its only effect is that
initialization ends one cycle earlier, which the interface specification
allows. It is waived in ``dv/mutants/waivers.tsv`` with that reason, and
``make mutants`` counts a waived survivor as passed. No equivalence proof was
run for it, because it is not equivalent.

M13 left the table because its line in ``bc_select`` was rewritten when the
claim path was restructured for timing. M14's line moved in the same change,
and its row now gives the new line. The table holds 29 rows, and a later draw
adds rows only.

Open points
-----------

The 21 rows of the other units have not been run. ``random_1`` passed on the
unchanged RTL in a build without C++ optimization, but the top-level builds of
the mutants did not finish in the time available. Their cost is the build
rather than the run. Each top-level mutant needs its own build of the
full-size harness, which took 6 minutes without C++ optimization (and over
25 minutes, unfinished, with the default optimization) on 8 cores shared with
other builds, while ``random_1`` itself ran in 15 seconds. The 22 rows will
therefore not fit the 10 minute aim of ``make mutants`` with one full build
each, and a cheaper build of the harness is needed before they join CI.
