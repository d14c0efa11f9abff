Mutation testing
================

The mutant table lists one-line faults in the RTL. Each one is a bug planted
on purpose to test the tests. It is applied to a copy of ``rtl/`` under
``build/mutants/<id>/``, never to the shipped sources and never through a
switch in the product, and the test named in its row must then fail at the
size named in its row. A mutant that makes its test fail is killed. One that
leaves the test passing has survived and shows a gap in the tests.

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
     - the test that must fail on the mutant, or ``equivalence``
   * - ``size``
     - the size at which the test runs

The rows of the first draw were committed before any of them was run. A row
is removed only if its mutant does not build or its line is gone from the
RTL, and the reason is then given below. A later draw only adds rows, and an
id is never reused. When an edit above a row moves its line, the row's line number is
updated, and when a split of a unit moves the line into another file, its
unit too. The rows M08, M10, M12, M14, M17 and M25 were drawn in
``bc_bitmap_bank`` and moved with their lines into ``bc_bank_sram`` and
``bc_bank_issue`` when the bank was split along its stages. A row moves to
another test or another size only in its ``test`` and ``size`` columns, and
keeps its old text, new text and line.

Sizes
-----

A top-level row runs at one of the sizes that the testbench is built for
(``make -C dv build SIZE=<size>``), and its test must be listed at that size
in ``dv/tests/tests.list``. A row of the bank bench (``unit_bank``) runs one
of the bench's own configurations, ``small`` (4 cores, 256 identities,
2 banks) or ``full``. A row whose test is ``equivalence`` is proved at the
unit's default parameters, which are those of the full size, and its size
reads ``full``.

A row's size is the smallest at which the unchanged copy passes the row's
test and the mutant fails it, in the order ``reduced``, ``mid``, ``full``.
Most rows therefore run at the reduced or mid size, whose builds are small
enough to run side by side. A row on logic that only exists or only matters at full size
stays at full size.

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
density of the first draw, one row for about 31 lines of logic. New rows of
the bank bench get the size ``small`` and other new rows the size given by
``--size`` (``mid`` unless set).

The script was shortened when the size column was added. On every file of
the RTL at that point it found the same lines of logic, the same classes and
the same fault for each starting operator as the script before it, and with
``--dry-run`` and the options of the first, second and fourth draws both
printed the same rows.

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
The new tests are in ``dv/tests/test_mutants_kill.cpp``, those for the
wired arbiter and steering in ``dv/tests/test_wired_races.cpp`` and
``dv/tests/test_steering.cpp``, and that for the remote counters in
``dv/tests/test_remote_mutants.cpp``. They are written
from the interface specification, and the scoreboard checks every value they
read against the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Written for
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
   * - ``wired_wait_bound``
     - M38
     - 64 busy edge sources, with the messages of other sources that claims
       prove to be ordered after a watched source counted against
       ``NUM_WIRED - 1`` plus 40
   * - ``steer_mixed_sets``
     - M43
     - messages of awake and sleeping core sets whose core numbers lie above,
       below and between each other
   * - ``remote_count_clears``
     - M60
     - ``REMOTE_DROP_COUNT`` and ``REMOTE_ERR_COUNT`` after remote drops and
       errors, after writes to five other registers, after the clear of each
       by its own write and after later events

Running
-------

``dv/mutants/run.sh ID`` copies ``rtl/``, ``dv/`` and ``tools/`` to
``build/mutants/<id>/``, applies the row to the copy of ``rtl/``, builds the
harness of the copied ``dv/`` at the row's size and runs the row's test
against it. The mutant and its test therefore stay as they were when the run
started, even while the sources are edited. ``run.sh base SIZE TEST`` runs a
test on an unchanged copy at that size and leaves ``passed`` or ``failed``
in ``build/mutants/base/<size>/<test>.result``. The first base run of a
size builds that copy, and the others wait for it. The row's text is looked for at its
line, and then anywhere in the file if it occurs there exactly once. The
outcome is the first word of ``build/mutants/<id>/result``:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
   * - ``killed``
     - the test failed, with the first failing check as evidence
   * - ``survived``
     - the test passed on the mutant
   * - ``unbuilt``
     - the copy did not build, or not in the simulator's fast form, which
       is no kill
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
     - the proof gave no answer within its budget or could not run, and
       names ``FLOW_HOME`` when neither it nor ``PLATFORM_DIR`` or
       ``EQUIV_LIBS`` is set

A cycle watchdog of a testbench that fires is a failing check, so it kills.
The first failing check already fails a test, so a run is stopped there.

A row whose test is ``equivalence`` is applied to the copy in the same way.
The mutated unit, with the packages that it imports and the wrappers that it
instantiates, at its default parameters, is then synthesized onto the
standard cells of the slow corner and compared with the unchanged unit by the
equivalence checker. The claim covers every output bit of the unit for every
input sequence that starts with one reset cycle, and the registers of the two
need not match one to one. The checker has 60 s of wall-clock time (see
Tools, section Unit equivalence). Note that assertions are not part of the
synthesized logic, so a mutant that weakens only an assertion can be proved
equivalent.

A row may instead have a context, ``dv/mutants/contexts/<id>.sv``, a module
that instantiates the unit with the parameters and tied inputs that its
parent gives it and leaves open the outputs that the parent leaves open. The
proof is then made at the ports of the context, so a change that reaches only
an open output can be proved. Such a proof is made by eqy on the two
flattened contexts, with the registers of the two matched by name, in up
to 600 s. Each partition is first tried by the strategy ``sat`` (Yosys's
temporal induction) at depth 4, and one that it leaves open by ``sby`` at
depth 4. The equivalence checker is not
used there, because it reported ``o_req`` of ``bc_doorbell_port`` different
even between two unchanged copies of the context. The port's push register
has no reset and drives ``o_req`` also while ``o_req_valid`` is low.

Both harnesses are built by the team simulator. The bank bench is built with
warnings not fatal, because a mutant often leaves a signal unused and the
bench's ``-Wall`` would otherwise refuse a legal design.

Builds
~~~~~~

A copy's harness must be built in the simulator's fast (handed) form. The
simulator builds that form in a step with a limit of CPU time, and a build
that passes the limit ends in a form many times slower with the same results
(see Tools, section Simulator forms). Builds beside each other take more CPU
time each, and the full-size harness was seen to pass the limit whenever
another build ran beside it. Every build of the flow therefore takes one
lock file (``MUTANT_LOCK``, ``build/mutants/build.lock`` by default). A
full-size build holds it alone, and every other build holds it shared, so
the smaller copies build side by side and a full-size build waits until none
of them is building. On a machine shared with other builds, ``MUTANT_LOCK``
can name the lock that those builds take. After every build ``run.sh`` reads the simulator's build
report with ``sim_form.sh --strict``. A build in any other form, or one whose
form cannot be read, is deleted and made once more while it holds the lock
alone. A copy that still is not in the handed form leaves its row
``unbuilt``, or fails the base runs of its size, and either fails the step.
The mutant copies of a size are built after its unchanged copy, which fills
the compiler cache (``ccache``, where it is installed) with the testbench's
objects, so that the copies built side by side do not all compile them.

Every build is checked to come from its own copy. Each source of the project
that the simulator lists as read (in the build's ``*__verFiles.dat``) must be
a file of the copy with the inode that it has at the check, the mutated unit
must be among them, and every name of the harness file must lie in its own
build folder. The simulator keeps no work outside its build folder (see
Tools, section Build folders and caches). A copy that fails the check is
``unbuilt``.

The step
~~~~~~~~

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS`` of the
top ``Makefile``. One queue holds a base run for each pair of test and size
that the rows name, then the full-size rows, then the others, and
``MUTANT_JOBS`` of them run at a time (one for each core by default). No
build starts once ``MUTANT_TIME`` (1,200 s) has passed since the step began,
and the rows left are ``unbuilt``. A row counts as passed if it was killed or
proved equivalent, or if it survived and is waived, and as failed if its
test fails on the unchanged copy at its size. An equivalence row has no base
run. The step prints a line with the number of rows, the time they took and
the number of builds made again alone, then ``N passed, N failed``. CI runs
it after the formal step.

Results
-------

Every row of the table was run on the design as it is now. The
outcome is that of the row at its size, and the evidence is the first failing
check.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Test
     - Size
     - Outcome
     - First failing check
   * - M01
     - ``bc_reg_port``
     - control
     - ``random_1``
     - mid
     - killed
     - register port write to ``0x00009028`` answered SLVERR, expected OKAY
   * - M02
     - ``bc_apb_cfg``
     - control
     - ``random_1``
     - reduced
     - killed
     - ``REG_ERR_COUNT`` read 1, expected 14
   * - M03
     - ``bc_doorbell_port``
     - control
     - ``random_1``
     - reduced
     - killed
     - doorbell port B id 0x0, expected 0x55
   * - M04
     - ``bc_reg_port``
     - control
     - ``random_1``
     - reduced
     - killed
     - assertion in ``bc_coalescer``, a pushed set that does not count one
   * - M05
     - ``bc_apb_cfg``
     - data
     - ``err_irq_enable``
     - mid
     - killed
     - ``ERR_CTRL`` read 1, expected 0
   * - M07
     - ``bc_doorbell_port``
     - control
     - ``random_1``
     - reduced
     - killed
     - doorbell port B id 0x92, expected 0x8c
   * - M08
     - ``bc_bank_sram``
     - control
     - ``unit_bank``
     - small
     - killed
     - cycle 39, response data ``fffffffffffffffe``, expected
       ``0000000000000006``
   * - M10
     - ``bc_bank_sram``
     - control
     - ``unit_bank``
     - small
     - killed
     - cycle 39, injection taken while not armed
   * - M11
     - ``bc_reg_read_buffer``
     - data
     - ``random_1``
     - reduced
     - killed
     - register port R id 0x0, expected 0xd8
   * - M12
     - ``bc_bank_sram``
     - control
     - ``unit_bank``
     - small
     - survived, waived
     - none (see Waivers)
   * - M14
     - ``bc_bank_issue``
     - data
     - ``unit_bank``
     - small
     - killed
     - cycle 36, SRAM read strobe 0, expected 1
   * - M15
     - ``bc_apb_cfg``
     - data
     - ``err_loc_word``
     - mid
     - killed
     - ``ERR_LOC`` names a pending word that matches no injection
   * - M16
     - ``bc_bank_router``
     - control
     - ``random_1``
     - reduced
     - killed
     - assertion in ``bc_bank_router``, bank 0 granted twice
   * - M17
     - ``bc_bank_sram``
     - data
     - ``unit_bank``
     - small
     - killed
     - cycle 61, response data ``fffffffffffffffe``, expected
       ``0000000000000016``
   * - M19
     - ``bc_bank_window``
     - data
     - ``unit_bank``
     - small
     - killed
     - cycle 72, SRAM read strobe 1, expected 0
   * - M20
     - ``bc_select``
     - control
     - ``random_1``
     - reduced
     - killed
     - watchdog, transactions still open at cycle 80616
   * - M21
     - ``bc_select``
     - control
     - ``claim_pair_latency``
     - reduced
     - killed
     - claim pair answered after 11 cycles, bound 10
   * - M22
     - ``bc_reg_port``
     - data
     - ``random_1``
     - reduced
     - killed
     - register port B with no write waiting for one
   * - M23
     - ``bc_coalescer``
     - data
     - ``random_1``
     - reduced
     - killed
     - assertion in ``bc_coalescer``, a pushed set that does not count one
   * - M24
     - ``bc_apb_cfg``
     - control
     - ``err_loc_word``
     - mid
     - killed
     - ``ERR_CE_COUNT`` read 12, expected 1
   * - M25
     - ``bc_bank_issue``
     - data
     - ``unit_bank``
     - small
     - killed
     - cycle 39, missing file register write
   * - M26
     - ``bc_reg_port``
     - data
     - ``random_1``
     - reduced
     - killed
     - register port R id 0xd6, expected 0x1e
   * - M27
     - ``bc_doorbell_port``
     - data
     - ``random_1``
     - reduced
     - killed
     - doorbell port R id 0x0, expected 0x89
   * - M28
     - ``bc_doorbell_port``
     - data
     - ``random_1``
     - reduced
     - killed
     - doorbell port write to ``0x00002000`` answered SLVERR, expected OKAY
   * - M29
     - ``bc_reg_port``
     - data
     - ``random_1``
     - reduced
     - killed
     - assertion in ``bc_reg_port``, a request not held stable while it waits
   * - M30
     - ``bc_word_scan``
     - control
     - ``unit_bank``
     - small
     - killed
     - cycle 75, row update ``multi 1 bit 5``, expected ``multi 1 bit 4``
   * - M31
     - ``bc_gateway``
     - control
     - ``wired_mixed_random``
     - reduced
     - killed
     - ``CLAIM`` of file 3 read ``0x300a0``, allowed ``0x303e9``
   * - M32
     - ``bc_remap``
     - data
     - ``swap_random_1``
     - reduced
     - killed
     - a ``SWAP`` of slots 0 and 3 (0 is a host slot) accepted
   * - M34
     - ``bc_moderation``
     - control
     - ``mod_random_1``
     - reduced
     - killed
     - watchdog, transactions still open at cycle 20193
   * - M35
     - ``bc_moderation``
     - data
     - ``mod_random_1``
     - reduced
     - killed
     - ``o_irq[1]`` fell at cycle 2439 while its file was deliverable
   * - M36
     - ``bc_moderation``
     - control
     - ``mod_random_1``
     - reduced
     - killed
     - watchdog, transactions still open at cycle 20193
   * - M37
     - ``bc_steering``
     - data
     - equivalence
     - full
     - equivalent
     - none (proved in 13 s)
   * - M38
     - ``bc_wired_arbiter``
     - control
     - ``wired_wait_bound``
     - mid
     - killed
     - 296 messages of other sources proved since source 255 rose, and its
       identity still not at its line (limit 295)
   * - M39
     - ``bc_gateway``
     - data
     - ``wired_mixed_random``
     - reduced
     - killed
     - ``CLAIM`` of file 3 read ``0x303f2``, allowed ``0x300a0``
   * - M40
     - ``bc_steering``
     - control
     - ``wired_mixed_random``
     - reduced
     - killed
     - ``CLAIM`` of file 2 read ``0x2006b``, allowed ``0x203ea``
   * - M41
     - ``bc_gateway_route``
     - data
     - ``wired_mixed_random``
     - reduced
     - killed
     - ``CLAIM`` of file 2 read ``0x203eb``, allowed ``0x2006b``
   * - M42
     - ``bc_gateway``
     - control
     - ``wired_mixed_random``
     - reduced
     - killed
     - assertion in ``bc_gateway``, outstanding set by a message that was not
       sent
   * - M43
     - ``bc_steering``
     - data
     - ``wired_mixed_random``
     - mid
     - killed
     - assertion in ``bc_steering``, a picked core not among the candidates
   * - M44
     - ``bc_power``
     - control
     - ``q_race_doorbell``
     - reduced
     - killed
     - assertion in ``bc_power``, a request accepted although the block was
       busy in its second held cycle
   * - M45
     - ``bc_power``
     - data
     - equivalence
     - full
     - equivalent
     - none (proved in 3 s)
   * - M46
     - ``bc_deliver``
     - control
     - ``random_1``
     - reduced
     - killed
     - assertion in ``bc_deliver``, the line of a deliverable file that
       moderation releases not asserted in the next cycle
   * - M47
     - ``bc_deliver``
     - data
     - ``random_1``
     - reduced
     - killed
     - assertion of the invariant checker, the line of file 3 low after 16
       quiet cycles
   * - M48
     - ``bc_deliver``
     - data
     - ``random_1``
     - reduced
     - killed
     - assertion in ``bc_deliver``, a frozen file sent
   * - M49
     - ``bc_deliver``
     - data
     - ``line_fair_bank``
     - mid
     - killed
     - scoreboard, the line of a deliverable file still low 64 cycles after
       the last accepted operation
   * - M50
     - ``bc_deliver``
     - control
     - ``random_1``
     - reduced
     - killed
     - assertion in ``bc_deliver``, the line event pipeline out of step
   * - M51
     - ``bc_deliver``
     - control
     - ``line_fair_bank``
     - mid
     - killed
     - scoreboard, the line of the last file of the bank still low 64 cycles
       after the last accepted operation, behind a file whose changes a swap
       holds back
   * - M52
     - ``bc_apb_cfg``
     - data
     - ``remote_errors``
     - reduced
     - killed
     - ``REMOTE_EN[0]`` read ``0x00000003``, expected ``0x0000000f``
   * - M53
     - ``bc_apb_cfg``
     - control
     - ``apb_map``
     - reduced
     - killed
     - ``REMOTE_ERR_COUNT`` read 4294967295, allowed 0
   * - M55
     - ``bc_doorbell_port``
     - control
     - ``remote_close_take``
     - reduced
     - killed
     - assertion in ``bc_doorbell_port``, a set held across a ``REMOTE_EN``
       write not shown as busy
   * - M57
     - ``bc_doorbell_port``
     - control
     - ``random_1``
     - mid
     - killed
     - remote doorbell port B id 0xd8, expected 0x69
   * - M58
     - ``bc_doorbell_port``
     - data
     - ``remote_busy_other_files``
     - reduced
     - killed
     - ``STATUS.REMOTE_BUSY`` read 1 six cycles after the last
       ``REMOTE_EN`` write, with every doorbell that it checked answered or
       refused
   * - M59
     - ``bc_doorbell_port``
     - data
     - equivalence
     - full
     - equivalent
     - none (proved in its context in 470 s)
   * - M60
     - ``bc_apb_cfg``
     - control
     - ``remote_count_clears``
     - reduced
     - killed
     - ``REMOTE_DROP_COUNT`` read 0, allowed 6
   * - M61
     - ``bc_top``
     - data
     - ``q_open_transfers``
     - reduced
     - killed
     - a Q-Channel request accepted with write data of the register port
       held back
   * - M62
     - ``bc_apb_cfg``
     - data
     - ``limit_back_to_back``
     - reduced
     - killed
     - APB write of a ``LIMIT_MATCH`` answered ``PSLVERR``
   * - M63
     - ``bc_apb_cfg``
     - data
     - ``limit_back_to_back``
     - reduced
     - killed
     - APB write of a ``LIMIT_MATCH`` answered ``PSLVERR``
   * - M64
     - ``bc_apb_cfg``
     - control
     - ``limit_tick_phase``
     - reduced
     - killed
     - ``LIMIT_TOKENS[5]`` of the doorbell port read 0, allowed 2
   * - M65
     - ``bc_doorbell_port``
     - control
     - ``limit_reset_traffic``
     - reduced
     - killed
     - doorbell port B id 0xe6, expected 0x19
   * - M66
     - ``bc_apb_cfg``
     - data
     - ``limit_devices``
     - reduced
     - killed
     - assertion in ``bc_apb_cfg``, two limiter writes from one transfer
   * - M67
     - ``bc_rate_limit``
     - data
     - ``limit_devices``
     - reduced
     - killed
     - assertion in ``bc_rate_limit_checker``, the read back of a limiter
       differs from its shadow
   * - M68
     - ``bc_apb_cfg``
     - control
     - ``limit_clear_race``
     - reduced
     - killed
     - ``THROTTLED`` bit 0 of the remote doorbell port read 1 after its
       clear
   * - M69
     - ``bc_rate_limit``
     - control
     - ``limit_back_to_back``
     - reduced
     - killed
     - ``LIMIT_TOKENS[0]`` of the doorbell port read 4, allowed 2 to 3
   * - M70
     - ``bc_doorbell_port``
     - data
     - ``limit_refusal_order``
     - reduced
     - killed
     - ``DB_DROP_COUNT`` read 9, allowed 4
   * - M71
     - ``bc_rate_limit``
     - control
     - ``limit_back_to_back``
     - reduced
     - killed
     - assertion in ``bc_rate_limit_checker``, device 0 hit limiter 0, which
       is not enabled
   * - M72
     - ``bc_apb_cfg``
     - control
     - ``apb_unmapped``
     - reduced
     - killed
     - assertion in ``bc_apb_cfg``, two limiter writes from one transfer
   * - M73
     - ``bc_apb_cfg``
     - data
     - ``apb_unmapped``
     - reduced
     - killed
     - assertion in ``bc_apb_cfg``, two limiter writes from one transfer

The rows of ``random_1`` were run at reduced size first, and all but M01
were killed there. M01 survived at reduced size and was killed at mid size.
The rows of ``claim_pair_latency``, ``swap_random_1``, ``mod_random_1``,
``wired_mixed_random`` and ``q_race_doorbell`` were killed at reduced size,
where each of these tests passes on the unchanged copy. ``err_irq_enable``
and ``err_loc_word`` report none of their injected errors on the unchanged
copy at reduced size, and ``wired_wait_bound`` stops there on a source
number above the reduced size's four, so their rows run at mid size.

M40 and M43 were killed by ``steer_round_robin`` and ``steer_mixed_sets`` at
full size, but both tests fail on the unchanged copy at mid size, on core
numbers above 15. Both rows were moved to ``wired_mixed_random``, which sends
steered messages at every size. It kills M40 at reduced size and M43 at mid
size, and M43 survives it at reduced size, which has one core. Both rows
also survived ``power_traffic``, ``wake_handshake``, ``random_1`` and
``q_line_race`` at reduced and mid size. No row now needs a full-size build.
The bank rows were killed in the small configuration of the bank bench, and
M12 survives in both of its configurations.

With the rate limiter's rows, ``make mutants MUTANT_JOBS=3`` ran on the 64
rows of the table, on 8 cores shared with other work, and printed
``64 passed, 0 failed`` in 817 s of the step (823 s in all, 4,378 s of CPU
time), with M12 waived. No build had to be made again. 60 rows were killed,
M37, M45 and M59 were proved equivalent, and the proof of M59 took 136 s.
Every row of the rate limiting change was run there with the outcome given
above.

Before the rate limiter, ``make mutants`` ran on the 56 rows of the table
with ``MUTANT_JOBS=4``, on 8 cores shared with other work and without a
compiler cache, and printed
``56 passed, 0 failed`` in 465 s, with M12 waived. No build had to be made
again, and the proof of M59 took 120 s of the step. Every row of the
remote port change was run there with the outcome given above. The full-size
harness was not built, and ``remote_count_clears`` was run at reduced and mid
size only.

An earlier run of the 42 rows then in the table, on a fresh clone on 8
cores shared with other builds at load averages between 15 and 23, printed
``42 passed, 0 failed`` in 87 s, with M12 waived. No build had to be made again. The unchanged copies
were built in 4 s (bank bench), 37 s (reduced) and 41 s (mid) from an empty
compiler cache, and each mutant copy then took 18 s or less to build (4 s at
the median).

Before M40 and M43 moved, a run with those two rows at full size printed
``42 passed, 0 failed`` in 476 s. Its three full-size builds (the unchanged
copy, M40 and M43) ran one at a time in about 106 s, 127 s and 46 s, all in
the handed form, after waits for the lock of the other builds of the machine
(``MUTANT_LOCK`` named that lock).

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
   * - M33
     - ``bc_remap``
     - the mutant inverts the parameter check (``FILES_PER_CORE`` must be a
       power of two), and slang refuses to elaborate it, although Verilator
       ignored the elaboration-time ``$error`` and built it
   * - M54, M56
     - ``bc_doorbell_port``
     - the branch of the port without the remote check lost its own skid
       and spare assignments when the rate limiter's check stage was added
       to both ports, so both lines are gone. Both rows had been killed by
       ``random_1`` at reduced size

Waivers
-------

M12 sets the reset value of ``awake_r`` to 1. It was first killed by the
RAM wrapper's ``no_access_in_sleep`` assertion. Since then the bank masks the
SRAM sleep input with the reset, so the light-sleep exit cycle after a reset
falls inside the reset, and the mutant survives in both configurations of
the bank bench. Its only effect is that initialization ends one cycle
earlier, which the interface specification allows. It is waived in
``dv/mutants/waivers.tsv`` with that reason, and ``make mutants`` counts a
waived survivor as passed. No equivalence proof was run for it, because it
is not equivalent. At most two survivors may be waived, and ``make mutants``
fails with more.

Equivalent rows
---------------

M37 sets the default of ``entry_row`` in ``bc_steering`` to all ones. The
default is overwritten in every cycle, because ``core_set`` has
``CORE_SET_W`` bits and the full size has ``2 ** CORE_SET_W`` core sets, and
at smaller sizes the route table refuses a core set that does not exist. It
survived ``steer_round_robin`` and was first waived with that reason. The
mutated ``bc_steering`` was then proved equal to the unchanged unit at its
default (full) size, and the waiver was withdrawn. The proof does not cover
the smaller sizes, where the argument above rests on the route table.

M45 changes the update of ``late_ack_r`` in ``bc_power`` from an AND to an
OR, so the register keeps its reset value of all ones. The register is read
only by the assertion that a wake acknowledge rises after a request, or once
after a reset, and that assertion is not part of the synthesized logic. M45
survived ``q_race_doorbell``, whose power controller never acknowledges
without a request. The proof showed the mutated ``bc_power`` equal to the
unchanged unit at its 132 output bits (``NUM_CORES`` = 128), because
synthesis reduced the 128 bits of ``late_ack_r`` to constants and removed
them. M44, proved the same way as a check of the step, was reported as
different. Under M45 the assertion would miss every acknowledge that rises
without a request, and no test drives such a power controller.

M59 ties ``o_remote_en`` of ``bc_doorbell_port`` to all ones in the branch
without the remote check, which is the port's default and that of the
doorbell port instance in ``bc_top``. The top leaves that output open, so the
change cannot reach a port of the block. It survived ``random_1``. Its
context, ``dv/mutants/contexts/M59.sv``, connects the unit as the top does,
and the mutated context was proved equal to the unchanged one by eqy at the
full size in 120 s. As a check of the context, the change of M54 in the same
branch was reported as different in the partition of ``skid_load``.

Later draws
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
``bc_power`` shares rounded to no row. Note that these rows were run before
the table that holds them was committed, so for this draw the rule that the
table is committed first was not kept.

M38 holds the group pointer of the wired arbiter, so the groups are served in
a fixed order. It survived ``wired_mixed_random``, whose sources never keep a
group busy for long, and ``wired_wait_bound`` was written for it. On the
unchanged design that test's count stays between 0 and 13. It cannot tell a
moderately unfair arbiter from a fair one, only a starving one.

M43 holds the candidate row of steering when a message finds no awake and no
waking member, so a later pick can use cores of another set. It survived
``steer_round_robin``, ``steer_sleep_race`` and ``wake_handshake``, whose
messages never follow one to another set, and ``steer_mixed_sets`` was
written for it. Built without assertions, the mutant also fails that test's
own checks (a line of a core of the other set asserted).

The second draw gave ``bc_power`` no row, because its 13 lines of logic
earn less than half a row at the density of the first draw. Two rows, M44
and M45, one of each class, were drawn on it alone with

.. code-block:: sh

   dv/mutants/draw.py --since 1ce3529 --rows 2 \
     --test bc_power=q_race_doorbell rtl/bc_power.sv

and committed before either was run.

The first draw gave ``bc_deliver`` one row, M09, which left the table when
its line was rewritten, and the second draw gave it none. Two rows, M46 and
M47, one of each class, were drawn on all of its lines with

.. code-block:: sh

   dv/mutants/draw.py --since 3215909^ --rows 2 \
     --test bc_deliver=random_1 rtl/bc_deliver.sv

Commit ``3215909`` added the unit, so every one of its 49 lines of logic
counts, which gives 1.6 rows at the density of the first draw. The table
with M46 and M47 was committed before either row was run.

When the line event choice of ``bc_deliver`` became round robin, four rows
(M48 to M51, two of each class) were drawn on its changed lines and
committed before any of them ran. The first draw offered a line of the
wait counter in the unit's assertion section, which is checker code, so
``draw.py`` now skips everything between ```ifndef SYNTHESIS`` and its
```endif``, and the row drawn there was replaced before the table was
committed. M49 (a broken prefix of the search) and M51 (a pointer held at
file 0, which is the old lowest-first choice) survive ``random_1``, so their
test column names ``line_fair_bank`` at full size. That test now runs at mid
size as well, but with eight files to a bank the lower files there do not
change often enough to hold the last file's line past its bound under the
lowest-first choice. Run with ``dv/mutants/run.sh`` on a copy whose table
gives mid size, M49 was killed and M51 survived, so both rows stay at full
size. With the later start of the count in the first two rounds of
``line_fair_bank``, ``make mutants`` run on these two rows alone killed both
at full size again, M49 by the scoreboard's line check and M51 by the wait
assertion of ``bc_deliver``. The first two rounds of ``line_fair_bank`` were
then made to hold line changes of local files 0 and 1 back in a swap while
the last file of the bank waits. The bank takes a held file in its turn and
sends nothing, so under M51, which always searches from file 0, it takes
the held file every cycle and the last file's line stays low until the swap
ends, about 200 cycles later. Both rows were killed at mid size with
``dv/mutants/run.sh``, so their size is now mid. Run to its end, the test
under M51 also reports its own line check in both rounds (the line 213
cycles after the doorbell, due after 18). M45 is
the one earlier row whose line lies in an assertion section. It stays in the
table, and its proof of equivalence says nothing about the design.

When the remote doorbell port was added to ``bc_doorbell_port``, with its
enables and counters in ``bc_apb_cfg`` and its busy term in ``bc_top``, ten
rows (M52 to M61) were drawn on the changed lines of the four files with

.. code-block:: sh

   dv/mutants/draw.py --since 419cb82 --rows 10 --test bc_doorbell_port=random_1 \
     --test bc_apb_cfg=remote_errors --test bc_top=random_1 --test bc_bank_router=random_1 \
     rtl/bc_doorbell_port.sv rtl/bc_apb_cfg.sv rtl/bc_bank_router.sv rtl/bc_top.sv

and committed before any of them ran. Commit ``419cb82`` is the last one
before the remote doorbell port. The one changed line of ``bc_bank_router``
drew no row. Three of the rows (M54, M56
and M59) lie in the branch of ``bc_doorbell_port`` without the remote check,
which is the doorbell port, and the others in the remote port's check, its
enables, its counters and the block's idle term. ``bc_top`` joined the units
of ``make mutants`` with M61.

All ten rows were first run at mid size with their drawn tests. M52, M54,
M55, M56 and M57 were killed, and five rows survived:

* M53 starts ``REMOTE_ERR_COUNT`` at all ones after reset, and
  ``remote_errors`` clears the counter before it counts. ``apb_map``, which
  reads every register after reset, kills it.
* M58 leaves the busy mark of the spare entry set when the entry moves up,
  and ``random_1`` writes no ``REMOTE_EN`` while remote sets are held.
  ``remote_busy_other_files`` kills it (``remote_close_take`` also does).
* M59 changes only an output that the top leaves open and was proved
  equivalent (see Equivalent rows).
* M60 makes every configuration write other than its own clear
  ``REMOTE_DROP_COUNT``. ``remote_errors`` clears ``REMOTE_ERR_COUNT`` just
  before ``REMOTE_DROP_COUNT``, so the mutant's clear comes one write early
  and is not seen. ``remote_count_clears`` was written for it.
* M61 lets an idle doorbell port stand for the busy terms of the remote
  port, the register port, the swap, the gateway, steering and the APB in
  the block's idle condition, and ``random_1`` makes no Q-Channel request. ``q_open_transfers`` kills it, in the round whose register port
  write holds its data back.

The rows were then run at reduced size, where each of their tests passes on
the unchanged copy. All but M57 were killed there, so their size is now
reduced. M57 survives ``random_1`` at reduced size and stays at mid size.

In the run of ``make mutants`` that took these rows in, M32 survived
``swap_random_1`` at reduced size, although it was killed there before. M32
makes every slot a guest slot, so a swap that names a host slot is accepted.
The kill was lost to a change of stimulus, and the scoreboard's check of a
refused ``SWAP`` is unchanged. Commit ``a23a6d9`` added remote doorbell
traffic to ``swap_random``. Its doorbells pick files from the bench's main
random stream and shift the cycles at which the other agents draw from it,
so every later swap of the test names other slots. At reduced size only
slots 0 to 3 of the 26 drawn slots are in range, and a round pairs the host
slot with a guest slot with a chance of about 1 in 113, which seed 77
reached before the change (slots 1 and 0 at cycle 7813) and no longer
reaches. With the remote traffic taken out of the test again, the seed kills
the mutant at that same cycle. Before the changes below, seeds 100 to 119
killed the mutant in 9 runs of 20.

The same commit let the remote traffic close files above the built size,
whose enable bits lie past the bench's table of ``REMOTE_EN`` values. Below
full size ``swap_random`` read outside that table, and at reduced size it
also wrote there, so its runs differed from run to run with the same seed.
Such files are no longer closed, and the runs repeat. This alone does not
bring the kill back, because seed 77 still misses the case, and seeds 77 and
100 to 119 kill the mutant in 12 runs of 21.

``swap_random`` now offers each host slot in range with a drawn guest slot,
in both fields, after its random rounds and while no swap is in progress.
``swap_random_1`` kills M32 there at reduced size (slots 0 and 3), and so do
seeds 100 to 119, so the row names it again. At mid and full size its random
rounds already kill it.

When the rate limiter's check stage was added to both doorbell ports, the
lines of M54 and M56 left the RTL, and so did those rows (see Removed rows).
The line numbers of every row were brought up to date with the RTL. The
texts of M55 and M58 occur more than once in ``bc_doorbell_port``, so their
rows now name the lines where their reset and ``main_free`` branches of the
busy marks moved. The context of M59 now also connects the port's device
ID, throttle and limiter ports, which the top connects to the configuration
port. The lines of M03, M27, M55, M58 and M59 moved again when the remote
enable select was taken into the pairing cycle, and their rows name the new
lines.

When per-device rate limiting was added, with the rate limiter in both
doorbell ports, its registers and prescaler in ``bc_apb_cfg``, the fill at
the end of a quiescence in ``bc_power`` and the wiring in ``bc_top``, ten
rows (M62 to M71) were drawn on the changed lines with

.. code-block:: sh

   dv/mutants/draw.py --since 36230fe --rows 10 --size reduced \
     --test bc_rate_limit=limit_back_to_back --test bc_doorbell_port=limit_refusal_order \
     --test bc_apb_cfg=limit_back_to_back rtl/bc_rate_limit.sv rtl/bc_doorbell_port.sv \
     rtl/bc_apb_cfg.sv rtl/bc_power.sv rtl/bc_top.sv

Commit ``36230fe`` is the last one before the rate limiter. The new unit
``bc_rate_limit`` has 51 lines of logic, and the changed lines of
``bc_doorbell_port`` and ``bc_apb_cfg`` hold 30 and 79, so the 160 lines got
three, two and five rows, one row for 16 lines, twice the density of the
first draw. The changes of ``bc_top`` are port connections only. The one new
line of ``bc_power`` (``o_fill``) is not seen by the draw, because the
script takes the ``unique case`` line above it for the start of an instance
and skips to the end of the module. The script is kept as it is, so that
the earlier draws stay reproducible. Each row's test was then chosen from
the rate limiter tests, by reading them, as one that should catch its
fault: ``limit_tick_phase`` for the prescaler count, ``limit_devices`` for
a remote ``LIMIT_MATCH`` written by every transfer and for the ``LIMIT_MATCH``
read mux, and ``limit_clear_race`` for the remote ``THROTTLED`` clear. The
table with these rows, and ``bc_rate_limit`` in the units of
``make mutants``, was committed before any of them was run.

Each of the ten rows was run with ``dv/mutants/run.sh`` at reduced size,
where each of their tests passes on the unchanged copy, and nine were
killed with the tests that they were drawn with. M65 survived
``limit_refusal_order``. It loads the spare entry behind the skid entry in
every cycle but the one in which a checked doorbell moves into it, so the
spare holds an older doorbell's entry. In the coverage data of
``limit_refusal_order`` at mid size no doorbell of either port enters the
spare entry. ``limit_random_1``
and ``limit_reset_traffic`` fill the spare entry on both ports, and both
kill M65 at reduced size. ``random_1`` and ``limit_remote_closed`` do not.
The row now names ``limit_reset_traffic``, which kills it at cycle 264
with a response ID out of order. M66 and M67
are killed by assertions, the first by the configuration port's own check
that a transfer makes one limiter write, the second by the shadow model of
the bound rate limiter checker.

The context of M59, with the limiter ports added, was proved equivalent
again by eqy at full size. The proof took 470 s alone, against 120 s before,
because the 32 limiters add their own partitions, each run through the
formal flow, and in a run of ``make mutants`` with three jobs beside it the
proof ran past its budget of 600 s (``EQY_TIMEOUT``) and the row was
``unproved``. ``run.sh`` now tries each partition with Yosys's temporal
induction (the strategy ``sat``) first, which proved all 969 partitions of
M59 in 143 s. As a check of the strategy, the change of M70 applied to the
same context was reported as different, in the partition of
``txn_arriving``.

In that run of ``make mutants`` M55 survived ``random_1`` at reduced size,
although the doorbell port's own assertion had killed it there before. M55
clears the busy marks of the remote port in every cycle out of reset, so
``STATUS.REMOTE_BUSY`` never rises. ``random_1`` at mid size still kills it,
and so do ``remote_close_take`` and ``remote_busy_other_files`` at reduced
size, each by that assertion. ``limit_remote_busy`` does not, because its
closing writes meet throttled doorbells, which hold no set. The row now
names ``remote_close_take``, the test of the rule that the marks serve.

When the limiter register decodes of ``bc_apb_cfg`` were qualified by their
windows, the lines of M05, M15, M24, M53, M62, M63, M64, M66 and M68 moved,
and their rows name the new lines. Two rows, M72 and M73, were then drawn on
the six changed lines of logic with

.. code-block:: sh

   dv/mutants/draw.py --since 3c807ac --rows 2 --test bc_apb_cfg=apb_unmapped \
     --size reduced rtl/bc_apb_cfg.sv

Commit ``3c807ac`` is the last one before the change. Both rows name
``apb_unmapped``, which writes every limiter register of both ports and then
reads unmapped addresses of each kind. The table with them was committed
before either was run. ``apb_unmapped`` killed both in the set-up of the
limiters, before its first unmapped read, because under either fault one
write to the limiter window decodes as two limiter writes, which the port's
own assertion refuses. In the CI run on the design as it is now, all 66 rows
passed in 222 s: 62 killed, 3 proved equivalent and M12 waived.

When every assertion section gained its exclusion of the first cycle after a
reset, the line of M45, which lies in the assertion section of ``bc_power``,
moved from 183 to 195, and its row names the new line. No other row lies in
an assertion section.
