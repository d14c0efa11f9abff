Mutation testing
================

The mutant table lists one-line faults in the RTL. Each one is a bug planted
on purpose to test the tests. It is applied to a copy of ``rtl/`` under
``build/mutants/<id>/``, never to the shipped sources and never through a
switch in the product, and the test named in its row must then fail. A mutant
that makes its test fail is killed. One that leaves the test passing has
survived and shows a gap in the tests.

Table
-----

``dv/mutants/mutants.tsv`` has one row per mutant, tab separated, with a
header line.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - ``M01`` upwards, in the order of the draws
   * - ``unit``
     - the RTL file that is changed
   * - ``line``
     - the line number of the text at the draw, or after a later move
   * - ``class``
     - ``control`` or ``data``
   * - ``old``
     - the line as drawn, without its indentation
   * - ``new``
     - the line that replaces it
   * - ``test``
     - the test that must fail on the mutant

The rows of the first draw were committed before any of them was run. A row
is removed only if
its mutant does not build or its line is gone from the RTL, and the reason is
then given below. A later draw only adds rows, and an id is never reused.
When an edit above a row moves its line, the row's line number is updated,
and when a split of a unit moves the line into another file, its unit too.
The rows M08, M10, M12, M14, M17 and M25 were drawn in ``bc_bitmap_bank`` and
moved with their lines into ``bc_bank_sram`` and ``bc_bank_issue`` when the
bank was split along its stages.

Draw
----

``dv/mutants/draw.py`` draws the rows. The units are the files of
``rtl/bc_top.f`` other than the packages and the wrappers (``bc_sram_1rw``,
``bc_clock_gate``, ``bc_sync``, ``bc_edge_catch``). A line of logic is a
statement line of a module body. Port lists, declarations, type definitions,
instance connections, ``begin`` and ``end`` lines, loop headers, comments and
assertions are not counted. Each unit gets a share of the rows in
proportion to its lines of logic, rounded by largest remainder.

A line is control if it holds a condition (``if``, ``case``, a case item or a
``?:`` select) or assigns a signal whose name ends in a control word (valid,
ready, state, pop, push, count, hit, done, pointer, write enable and the like).
Every other line is data. Each share is split evenly between the two classes,
and an odd share gives its extra row to control and data in turn.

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
the draw goes on to the next line.

The first draw placed 30 rows over the 943 lines of logic of the units then
built, 15 of each class. Run without options, the script fills the shares of
30 rows that the rows already in the table leave open. A later draw for units
that were added or rewritten is made on their new lines only:

.. code-block:: sh

   dv/mutants/draw.py --since COMMIT --rows N --test UNIT=TEST ... FILE...

It counts only the lines of the named files that were added or changed after
``COMMIT``, shares ``N`` rows among those files, and writes ``TEST`` into the
rows of ``UNIT``. ``N`` is chosen so that the new lines get rows at the
density of the first draw, one row for about 31 lines of logic.

Tests
-----

A row in a file that the bank's unit bench compiles (``bc_bitmap_bank``,
``bc_bank_issue``, ``bc_bank_rmw``, ``bc_bank_sram``, ``bc_bank_window``,
``bc_word_scan``, ``bc_ecc_enc``, ``bc_ecc_dec``) was drawn with ``unit_bank``
as its test. Every other row was drawn with ``random_1``,
because random traffic reaches every built unit. A row that survives its test
gets a new test aimed at it, and its ``test`` column then names that test. A
survivor whose change cannot alter any output of its unit is instead proved
equivalent, and its ``test`` column reads ``equivalence``.
The new tests are in ``dv/tests/test_mutants_kill.cpp``, and those for the
wired arbiter and steering in ``dv/tests/test_wired_races.cpp`` and
``dv/tests/test_steering.cpp``. They are written
from the interface specification, and the scoreboard checks every value they
read against the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
     - Checks
   * - ``err_irq_enable``
     - M05
     - ``ERR_CTRL`` after reset, and ``o_err_irq`` over a double-bit error
       with ``UE_IRQ`` clear and then set
   * - ``err_loc_word``
     - M15, M24
     - single-bit errors injected alternately into the enable word and the
       pending word of random rows, with ``ERR_STATUS``, ``ERR_LOC`` and
       ``ERR_CE_COUNT`` read after each
   * - ``bank_idle_writes``
     - M18
     - ``BANK_IDLE`` read back after its own writes and after writes to other
       registers, and ``BANK_STATUS`` after each idle time
   * - ``claim_pair_latency``
     - M21
     - the 10-cycle claim bound for two claims to one file in consecutive
       cycles, each claim emptying the best word, from a running and from a
       stopped bank

Running
-------

``dv/mutants/run.sh ID`` copies ``rtl/``, ``dv/`` and ``tools/`` to
``build/mutants/<id>/``, applies the row to the copy of ``rtl/``, builds the
harness of the copied ``dv/`` and runs the row's test against it. The mutant
and its test therefore stay as they were when the run started, even while the
sources are edited. ``run.sh base TEST...`` builds one unchanged copy and runs
every listed test on it. The row's text is looked for at its line, and then
anywhere in the file if it occurs there exactly once. The outcome is the first
word of ``build/mutants/<id>/result``:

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
     - the text is not in the file, or occurs several times and not at the
       row's line
   * - ``equivalent``
     - the mutated unit was proved equal to the unchanged unit at its outputs
   * - ``different``
     - the proof found an output that differs, so the row needs a test
   * - ``unproved``
     - the proof gave no answer within its budget or could not run

A cycle watchdog of a testbench that fires is a failing check, so it kills.
The first failing check already fails a test, so a run is stopped there.

A row whose test is ``equivalence`` is applied to the copy in the same way.
The mutated unit, with the packages that it imports and at its default
parameters, is then synthesized onto the standard cells of the slow corner
and compared with the unchanged unit by the equivalence checker. The claim
covers every output bit of the unit for every input sequence that starts
with one reset cycle, and the registers of the two need not match one to one.
The checker has 60 s of wall-clock time. The commands are kept with the other
tool settings (see Tools, section Unit equivalence). Note that assertions are
not part of the synthesized logic, so a mutant that weakens only an assertion
can be proved equivalent.

The bank bench is built by the team simulator's Verilator front end
(``SIM=team``, see ``tools/README.rst``), with warnings not fatal, because a
mutant often leaves a signal unused and the bench's ``-Wall`` would otherwise
refuse a legal design. The top-level harness is built by the team simulator
too. The testbench's C++ is the same in every copy, so ``ccache`` gives each
build after the first its objects. With ``MUTANT_SIM=verilator`` the harness
is built by Verilator, whose translation alone takes one to two minutes a
mutant: ``make mutants`` then first builds one unchanged copy (the warm build)
with all cores, and every mutant build compiles only the generated C++ files
that its change touches, because each is compiled on its own and the rest
come from the cache.

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS`` of the
top ``Makefile`` and the base runs of their tests in three steps:

#. ``run.sh build TEST...`` builds the unchanged copy alone,
   before anything else runs (the top-level harness and, for ``unit_bank``,
   the bank bench).
#. ``run.sh base TEST`` for each test and ``run.sh ID`` for each row then
   run ``MUTANT_JOBS`` at a time (one for each core by default). The base
   tests come first in the queue and run side by side on the unchanged copy,
   so that the step takes as long as its slowest test, not as their sum.
#. A row counts as passed if it was killed or proved equivalent, or if it
   survived and is waived, and as failed if its test fails on the unchanged
   copy. An equivalence row has no base run.

It prints ``N passed, N failed``, after a line with the number of rows and
base tests, the time they took and the number of builds made alone.
CI runs it after the tests.

Build form
~~~~~~~~~~

A copy's harness must run in the simulator's fast (handed) form. The
simulator builds that form in a step with a limit of CPU time, and a build
that passes the limit ends in a form many times slower, with the same
results (see Tools, section Simulator forms). Builds beside each other take
more CPU time each, so at most ``MUTANT_BUILDS`` builds (4 by default) run at
once, each with two compiler jobs, and test runs fill the other places. After
every build ``run.sh`` reads the simulator's build report with
``sim_form.sh --strict``. A build in any other form, or one whose form cannot
be read, is deleted and made again while no other build runs, and every later
build of that harness is then made alone too. A copy that is not built in
the handed form leaves its row ``unbuilt`` (or fails every base test of that
harness), which is no kill. Builds made one at a time take about 3 minutes
each, so no build starts once ``MUTANT_TIME`` (4,500 s) has passed since the
step began, and the rows left are ``unbuilt`` too. The limit leaves room for
every top-level row to be built alone within the two hours that a CI run may
take.

On a fresh clone on an otherwise idle 8-core machine, with the two checkers
of ``dv/bind`` in the harness, the first four top-level builds made side by
side all came out in the world form, their build step stopping at its limit
of about 97 s of CPU time. Two copies built side by side without those
checkers stopped the same way. A build made alone stays in the handed form
in about 110 s. ``MUTANT_BUILDS`` is therefore 1, and the step takes about
an hour. A Verilator build through the compiler cache
(``MUTANT_SIM=verilator``) has no such limit but took over 4 minutes a row
with four side by side, because a changed unit changes the generated code of
the whole model, so it was not taken either.
The base runs give the CPU time of each test beside its wall time, because
only the former can be compared between runs on a shared machine.

In one CI run the mutant step took 2,912 s and failed three rows. The old
flow built the unchanged copy beside seven mutant builds and ran its 12 base
tests one after another at the end. That build ended in the slow form, the
base tests ran for 5 to 8 minutes each, and ``mod_random_1`` passed the 600 s limit,
so M34, M35 and M36 failed as ``fails unchanged``. The form check then only
warned, and it did not know the slow form's report, so it said nothing.

Own build
~~~~~~~~~

Every build is checked to come from its own copy. Each source of the project
that the simulator lists as read (in the build's ``*__verFiles.dat``) must be
a file of the copy with the inode that it has at the check, the mutated unit
must be among them, and every name of the harness file must lie in its own
build folder. The simulator keeps no work outside its build folder, and its
second hard link on each harness is a name in the same folder (see Tools,
section Build folders and caches). A copy that fails the check is
``unbuilt``.

Runs of the step
~~~~~~~~~~~~~~~~

``make mutants MUTANT_JOBS=6`` was run on 8 cores shared with other
engineers' builds and runs, at load averages between 22 and 33. Its figures
are CPU seconds where the load matters.

.. list-table::
   :header-rows: 1

   * - Base test
     - Wall time
     - CPU time
   * - ``wired_mixed_random``
     - 307 s
     - 49.0 s
   * - ``mod_random_1``
     - 228 s
     - 32.8 s
   * - ``random_1``
     - 225 s
     - 31.7 s
   * - ``swap_random_1``
     - 193 s
     - 28.5 s
   * - ``claim_pair_latency``
     - 78 s
     - 11.0 s
   * - ``steer_mixed_sets``
     - 61 s
     - 8.7 s
   * - ``wired_wait_bound``
     - 46 s
     - 6.3 s
   * - ``steer_round_robin``
     - 23 s
     - 2.9 s
   * - ``q_race_doorbell``
     - 12 s
     - 1.7 s
   * - ``err_loc_word``
     - 11 s
     - 1.4 s
   * - ``err_irq_enable``
     - 10 s
     - 1.1 s
   * - ``unit_bank``
     - 5 s
     - 0.8 s

The unchanged copy was built in the handed form in each run, alone, in
148 s and 196 s, with 135 s and 151 s of CPU time in the simulator. Its 12
tests passed side by side. Their CPU times add up to 178 s, of which the
slowest test took 49 s, so the base runs now take about as long as
``wired_mixed_random``. The first four mutant builds, side by side, each
passed the simulator's limit after 300 s to 450 s of wall time, and so did
M01 made again alone, so the run could not pass on the busy machine.

The last run, with the flow as it stands, printed ``10 passed, 32 failed``
after 1,882 s at load averages between 17 and 30. The unchanged copy was
built in the handed form in 135 s and its 12 tests passed again, with the
CPU times of the table within 7 %. All six builds that ran side by side ended
in the world form. Of the top-level builds then made alone, M03 and M15 stayed
in the handed form and were killed with the evidence of the table, and M01,
M02, M04, M05 and M07 ended in the world form. The bank rows that ran (M08,
M10, M14, M17, M19) were killed, M12 survived and is waived, and M37 and M45
were proved equivalent. The other 27 rows were not built, because the
step's 1,800 s had passed. The step therefore still has to pass on a machine
that runs nothing else.

A mutant build costs as much CPU time as the unchanged copy's, because the
simulator rebuilds the whole design for every copy and keeps nothing from
another build. The 32 top-level rows therefore need about 4,300 s to
4,800 s of CPU time for their builds, which is 9 to 10 minutes of all 8
cores at best. The 8-minute aim for the step cannot be met with a full build for each row.
With 4 builds at a time, as by default, the builds take an estimated 15 to
20 minutes on 8 idle cores if none passes the limit. The estimate comes from
the CPU times above, because the step was not run on an idle machine.

Removed rows
------------

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Reason
   * - M13
     - ``bc_select``
     - the line was rewritten when the claim path was restructured for timing
   * - M09
     - ``bc_deliver``
     - the line was rewritten when the line event choice and the slot select
       were split over two stages
   * - M06
     - ``bc_reg_port``
     - the hold of the guest file swap was added to the line's ``o_awready``
       term
   * - M18
     - ``bc_apb_cfg``
     - the width of the ``BANK_IDLE`` field was named in the line (it was
       killed by ``bank_idle_writes`` in every run before, and that test
       stays in the list)

Results
-------

Every row of the table was run by ``make mutants`` on the design as it stood
once the ports of the new units were added, before the wired sources were
built. Every harness was then built by the team simulator, with
``MUTANT_JOBS=2`` on 8 cores shared with other builds, at load averages
between 12 and 22. It printed ``27 passed, 0 failed`` in 24.5 minutes, with
26 rows killed and one survivor waived. The six tests passed on the unchanged copy. The evidence is
the first failing check. Every bank mutant failed first in the small
configuration of the bank bench.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Test
     - Outcome
     - First failing check
   * - M01
     - ``bc_reg_port``
     - control
     - ``random_1``
     - killed
     - register port write to ``0x000ff040`` answered SLVERR, expected OKAY
   * - M02
     - ``bc_apb_cfg``
     - control
     - ``random_1``
     - killed
     - ``REG_ERR_COUNT`` read 3, expected 18
   * - M03
     - ``bc_doorbell_port``
     - control
     - ``random_1``
     - killed
     - doorbell port B id 0x0, expected 0xb9
   * - M04
     - ``bc_reg_port``
     - control
     - ``random_1``
     - killed
     - watchdog, transactions still open at cycle 21031
   * - M05
     - ``bc_apb_cfg``
     - data
     - ``err_irq_enable``
     - killed
     - ``ERR_CTRL`` read 1, expected 0
   * - M07
     - ``bc_doorbell_port``
     - control
     - ``random_1``
     - killed
     - doorbell port B id 0x9, expected 0x9a
   * - M08
     - ``bc_bank_sram``
     - control
     - ``unit_bank``
     - killed
     - cycle 39, response data ``fffffffffffffffe``, expected ``0000000000000006``
   * - M10
     - ``bc_bank_sram``
     - control
     - ``unit_bank``
     - killed
     - cycle 39, injection taken while not armed
   * - M11
     - ``bc_reg_read_buffer``
     - data
     - ``random_1``
     - killed
     - register port R id 0x0, expected 0xc9
   * - M12
     - ``bc_bank_sram``
     - control
     - ``unit_bank``
     - survived, waived
     - none (waived, see below)
   * - M14
     - ``bc_bank_issue``
     - data
     - ``unit_bank``
     - killed
     - cycle 36, SRAM read strobe 0, expected 1
   * - M15
     - ``bc_apb_cfg``
     - data
     - ``err_loc_word``
     - killed
     - ``ERR_LOC`` names a pending word, and the injection was in an enable word
   * - M16
     - ``bc_bank_router``
     - control
     - ``random_1``
     - killed
     - assertion in ``bc_bank_router``, bank 0 granted twice
   * - M17
     - ``bc_bank_sram``
     - data
     - ``unit_bank``
     - killed
     - cycle 61, response data ``fffffffffffffffe``, expected ``0000000000000016``
   * - M18
     - ``bc_apb_cfg``
     - control
     - ``bank_idle_writes``
     - killed
     - ``BANK_IDLE`` read 0xbc, expected 0x20
   * - M19
     - ``bc_bank_window``
     - data
     - ``unit_bank``
     - killed
     - cycle 72, SRAM read strobe 1, expected 0
   * - M20
     - ``bc_select``
     - control
     - ``random_1``
     - killed
     - ``o_irq[197]`` low 64 cycles after the last accepted operation
   * - M21
     - ``bc_select``
     - control
     - ``claim_pair_latency``
     - killed
     - claim pair answered after 11 cycles, bound 10
   * - M22
     - ``bc_reg_port``
     - data
     - ``random_1``
     - killed
     - register port B with no write waiting for one
   * - M23
     - ``bc_coalescer``
     - data
     - ``random_1``
     - killed
     - watchdog, transactions still open at cycle 81567
   * - M24
     - ``bc_apb_cfg``
     - control
     - ``err_loc_word``
     - killed
     - ``ERR_CE_COUNT`` read 12, expected 1
   * - M25
     - ``bc_bank_issue``
     - data
     - ``unit_bank``
     - killed
     - cycle 39, missing file register write
   * - M26
     - ``bc_reg_port``
     - data
     - ``random_1``
     - killed
     - register port R id 0x6, expected 0x13
   * - M27
     - ``bc_doorbell_port``
     - data
     - ``random_1``
     - killed
     - doorbell port R id 0x0, expected 0xa7
   * - M28
     - ``bc_doorbell_port``
     - data
     - ``random_1``
     - killed
     - ``CLAIM`` of file 464 read ``0x1d003f9``, allowed ``0x1d0031a``
   * - M29
     - ``bc_reg_port``
     - data
     - ``random_1``
     - killed
     - register port R id 0xe8, expected 0x24
   * - M30
     - ``bc_word_scan``
     - control
     - ``unit_bank``
     - killed
     - cycle 75, row update ``multi 1 bit 5``, expected ``multi 1 bit 4``

The table was run a second time by ``make mutants`` on a copy of the design
with the swap, moderation, the gateway, steering and power in place, with
the top-level harness built by Verilator through the compiler cache as
described above, ``MUTANT_JOBS=2`` and ``JOBS=2``, at load averages between 5
and 26. It printed ``27 passed, 0 failed`` in 47 minutes. The six tests
passed on the unchanged copy, and every row had the same outcome as in the
table. M16 and M22 then failed first on an assertion
(``bc_bank_router`` and ``bc_reg_port``) and M20 on the same settled line.
The warm build took 9 minutes with a cold cache. Each top-level mutant then
took 2 to 3 minutes, nearly all of it in Verilator's translation (139 s for
M01 at a load average near 20, against 11 s for compiling and linking and
6 s for its test up to the first failing check).

The first run of the 21 rows outside the bank, all against ``random_1``,
killed 15. M09 was gone, and M05, M15, M18, M21 and M24 survived. Random
traffic reads the error and idle registers only after writing ``ERR_CTRL``
and injects no memory error, and a missing early rescan (M21) costs one cycle
that stays within the claim bound in ``random_1``. Each survivor got the new
test named in its row, and each of them passed on the unchanged copy and
failed on its mutant. Of the older tests, ``apb_map`` also fails on M05 and
M18, and ``ecc_single`` on M15. M21 passed ``perf_claim_latency``,
``claim_pipeline`` and ``claim_races``, because their claim pairs never
start from a stopped bank. With no survivor left beyond M12, no equivalence
check (eqy or mcy) was needed.

Waivers
-------

M12 sets the reset value of ``awake_r`` to 1. It was first killed by the
RAM wrapper's ``no_access_in_sleep`` assertion. Since then the bank masks the
SRAM sleep input with the reset, so the light-sleep exit cycle after a reset
falls inside the reset, and the mutant survives. Its only effect is that
initialization ends one cycle earlier, which the interface specification
allows. It is waived in ``dv/mutants/waivers.tsv`` with that reason, and
``make mutants`` counts a waived survivor as passed. No equivalence proof was
run for it, because it is not equivalent. At most two survivors may be
waived, and ``make mutants`` fails with more.

Second draw
-----------

The rows M31 to M43 were drawn after moderation, the swap, the gateway,
steering and power had landed, with

.. code-block:: sh

   dv/mutants/draw.py --since 1ce3529 --rows 13 rtl/bc_moderation.sv \
     rtl/bc_deliver.sv rtl/bc_remap.sv rtl/bc_reg_port.sv rtl/bc_gateway.sv \
     rtl/bc_gateway_route.sv rtl/bc_wired_arbiter.sv rtl/bc_steering.sv \
     rtl/bc_power.sv --test bc_moderation=mod_random_1 ...

Commit ``1ce3529`` is the last one before the ports of these units were
added. Their files then held about 420 new lines of logic, which gives 13
rows at the density of the first draw. Each unit's rows name its random test
(``mod_random_1``, ``swap_random_1``, ``wired_mixed_random``) or, for
steering, ``steer_round_robin``. The ``bc_deliver``, ``bc_reg_port`` and
``bc_power`` shares rounded to no row.

The rows were run from the table as drawn, by ``run.sh`` with the top-level
harness built by Verilator through the compiler cache, four at a time. Note
that these rows were run before the table that holds them was committed, so
for this draw the rule that the table is committed first was not kept.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Test
     - Outcome
     - First failing check
   * - M31
     - ``bc_gateway``
     - control
     - ``wired_mixed_random``
     - killed
     - ``CLAIM`` of file 160 read ``0xa0038d``, allowed ``0xa003eb``
   * - M32
     - ``bc_remap``
     - data
     - ``swap_random_1``
     - killed
     - a ``SWAP`` naming host slot 0 was accepted
   * - M34
     - ``bc_moderation``
     - control
     - ``mod_random_1``
     - killed
     - assertion in ``bc_moderation``
   * - M35
     - ``bc_moderation``
     - data
     - ``mod_random_1``
     - killed
     - ``o_irq[131]`` still low, its window open since cycle 1771
   * - M36
     - ``bc_moderation``
     - control
     - ``mod_random_1``
     - killed
     - assertion in ``bc_moderation``
   * - M37
     - ``bc_steering``
     - data
     - ``equivalence``
     - equivalent
     - none (survived ``steer_round_robin``, then proved equivalent)
   * - M38
     - ``bc_wired_arbiter``
     - control
     - ``wired_wait_bound``
     - killed
     - 296 messages of other sources proved since source 255 rose, and its
       identity still not at its line (limit 295)
   * - M39
     - ``bc_gateway``
     - data
     - ``wired_mixed_random``
     - killed
     - ``CLAIM`` of file 160 read ``0xa003f8``, allowed ``0xa0038d``
   * - M40
     - ``bc_steering``
     - control
     - ``steer_round_robin``
     - killed
     - ``o_irq[37]`` rose with nothing deliverable
   * - M41
     - ``bc_gateway_route``
     - data
     - ``wired_mixed_random``
     - killed
     - ``CLAIM`` of file 87 read ``0x5703eb``, allowed ``0x570248``
   * - M42
     - ``bc_gateway``
     - control
     - ``wired_mixed_random``
     - killed
     - assertion in ``bc_gateway``, outstanding set by a message that was
       not sent
   * - M43
     - ``bc_steering``
     - data
     - ``steer_mixed_sets``
     - killed
     - assertion in ``bc_steering``, first core of the candidates not among
       them

M33 inverted the parameter check of ``bc_remap`` (``FILES_PER_CORE`` must be
a power of two), so its ``$error`` fires at elaboration. slang refuses to
elaborate the mutant, and Verilator ignored the elaboration-time ``$error``
and built it. The row left the table because it does not build.

M37 sets the default of ``entry_row`` in ``bc_steering`` to all ones. The
default is overwritten in every cycle, because ``core_set`` has
``CORE_SET_W`` bits and the full size has ``2 ** CORE_SET_W`` core sets, and
at smaller sizes the route table refuses a core set that does not exist. It
was first waived with that reason. Once the equivalence step was in place, the
row was given the test ``equivalence``, and the mutated ``bc_steering`` was
proved equal to the unchanged unit at its default (full) size in 11 s, so the
waiver was withdrawn. The proof does not cover the smaller sizes, where the
argument above rests on the route table.

M38 holds the group pointer of the wired arbiter, so the groups are served in
a fixed order. It survived ``wired_mixed_random``, whose sources never keep a
group busy for long. ``wired_wait_bound`` keeps 64 edge sources busy, with
more messages offered than the path takes, and counts the messages of other
sources that claims prove to have been ordered after a watched source rose.
It fails once that count passes the bound of ``NUM_WIRED - 1`` of the
Wired sources section, plus 40 for the latency of the watched message. On
the unchanged design the count stays between 0 and 13. The test cannot tell
a moderately unfair arbiter from a fair one, only a starving one.

M43 holds the candidate row of steering when a message finds no awake and no
waking member, so a later pick can use cores of another set. It survived
``steer_round_robin``, ``steer_sleep_race`` and ``wake_handshake``, whose
messages never follow one to another set. ``steer_burst_wake`` stops on the
same assertion as ``steer_mixed_sets`` but passes its own checks on the
mutant. ``steer_mixed_sets`` sends messages of awake and sleeping sets whose
core numbers lie above, below and between each other. Built without
assertions, the mutant also fails the test's own checks (a line of a core of
the other set asserted).

``bc_moderation``, ``bc_remap``, ``bc_gateway`` and ``bc_gateway_route``
joined ``MUTANT_UNITS`` with the second draw, because all their rows were
killed. ``bc_wired_arbiter`` and ``bc_steering`` joined it once M38 and M43
were killed and M37 proved equivalent.

With the harness built by Verilator, its translation (60 to 140 s for each
mutant, by load) was most of a mutant's cost, and a killed mutant's test
stops within seconds. Since the harness is built by the team simulator, a
mutant costs about a minute, nearly all of it the simulator's own build (the
testbench's C++ taken from the compiler cache saved no wall time for one
build alone). ``make
mutants`` on the design with all rows of the three draws in
``MUTANT_UNITS`` printed ``40 passed, 0 failed`` in 11.8 minutes on 8 cores
at load averages near 19, with every row killed, proved equivalent (M37,
M45) or waived (M12). In the last run of ``.ci/run`` it took 561 s.

Third draw
----------

The second draw gave ``bc_power`` no row, because its 13 lines of logic
earn less than half a row at the density of the first draw. Two rows, one of
each class, were drawn on it alone with

.. code-block:: sh

   dv/mutants/draw.py --since 1ce3529 --rows 2 \
     --test bc_power=q_race_doorbell rtl/bc_power.sv

and committed before either was run. ``bc_power`` then joined
``MUTANT_UNITS``.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Test
     - Outcome
     - First failing check
   * - M44
     - ``bc_power``
     - control
     - ``q_race_doorbell``
     - killed
     - assertion in ``bc_power``, a request accepted although the block was
       busy in its second held cycle
   * - M45
     - ``bc_power``
     - data
     - ``equivalence``
     - equivalent
     - none (survived ``q_race_doorbell``, then proved equivalent)

Both rows were run by ``run.sh`` with the top-level harness built by
Verilator through the compiler cache. M45 changes the update of
``late_ack_r`` from an AND to an OR, so the register keeps its reset value
of all ones. The register is read only by the assertion that a wake
acknowledge rises after a request, or once after a reset, and that
assertion is not part of the synthesized logic. M45 therefore survived
``q_race_doorbell``, whose power controller never acknowledges without a
request, and its row was given the test ``equivalence``.

The proof showed that the mutated ``bc_power`` equals the unchanged unit at
its 132 output bits (``NUM_CORES`` = 128) for every input sequence that
starts with one reset cycle. Synthesis reduced the 128 bits of
``late_ack_r`` to constants and removed them. The equivalence step took 3 s
alone and 4 s within ``make mutants``, of which the check itself was 2 s.
As a check of the step, M44, run the same way, was reported as different
after 8 s. The proof covers the outputs only. Under M45 the assertion would
miss every acknowledge that rises without a request, and no test drives
such a power controller.

``make mutants MUTANT_UNITS=rtl/bc_power.sv`` printed ``2 passed, 0 failed``
in 5.3 minutes, most of it the warm build and the base run of
``q_race_doorbell``.

Fourth draw
-----------

The first draw gave ``bc_deliver`` one row, M09, which left the table when
its line was rewritten, and the second draw gave it none. Two rows, one of
each class, were drawn on all of its lines with

.. code-block:: sh

   dv/mutants/draw.py --since 3215909^ --rows 2 \
     --test bc_deliver=random_1 rtl/bc_deliver.sv

Commit ``3215909`` added the unit, so every one of its 49 lines of logic
counts, which gives 1.6 rows at the density of the first draw. The table
with M46 and M47 was committed before either row was run. ``bc_deliver`` was
already listed in ``MUTANT_UNITS``.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Test
     - Outcome
     - First failing check
   * - M46
     - ``bc_deliver``
     - control
     - ``random_1``
     - killed
     - assertion in ``bc_deliver``, the line of a deliverable file that
       moderation releases (as every file without moderation settings) not
       asserted in the next cycle
   * - M47
     - ``bc_deliver``
     - data
     - ``random_1``
     - killed
     - ``o_irq[0]`` rose at cycle 1582 with nothing deliverable

M46 drops the release by moderation from the line's next level, so only
files whose best identity is below their urgency mark raise their line. M47
ORs no slot into the line event, so every event names slot 0. Both rows were
first run by hand, each on a copy built by the team simulator in its slow
(world) form, because every build on the busy machine passed the
simulator's limit, and with ``random_1`` run to its first failing check by
``make -C dv run T=random_1``. The slow form gives the same results, more
slowly. After its first failing check, M47 also trips the
``bc_line_router`` assertion that two banks never drive one slot.

Each row was then run by ``run.sh`` with ``MUTANT_BUILDS=1``. The first
build of M46 ended in the world form, the build made again alone stayed in
the handed form and passed the own build check (380 s for both builds at a
load average near 28), and ``random_1`` stopped at the same ``bc_deliver``
assertion after 3 s. Three builds of M47, none with another build of the
flow beside it, ended in the world form (at load averages between 24 and
30), so its kill rests on the run by hand in that form.
