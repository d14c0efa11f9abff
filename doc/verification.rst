Verification
============

The top-level testbench is a C++ harness around ``bc_top``, built at the full
size or at one of three smaller sizes (see Sizes). It is built with the team
simulator's Verilator front end, or with Verilator, and steps the clock one
cycle at a time. In every cycle the bus-functional models
drive their inputs, the combinational outputs settle, every handshake is
sampled before the rising edge, and the scoreboard is told of each handshake,
of each APB transfer and of ``o_irq`` and ``o_err_irq``. The transaction-level
reference model behind the scoreboard is written from the interface
specification and gives every expected value. The tests drive traffic, ask
the scoreboard at the end whether every check passed, and add a few checks of
their own where the specification fixes a value directly.

Every test is a named run of one harness binary with a test name and a seed.
A test prints what it checked, the scoreboard summary and ``PASSED`` or
``FAILED``, and exits non-zero on any mismatch, protocol fault, assertion or
hang. A cycle limit per test fails a test that hangs, and every wait for a
response or a line has its own limit.

Running
-------

.. list-table::
   :header-rows: 1

   * - command
     - action
   * - ``make -C dv list``
     - print the runs, one a line, ``<name>`` at full size and ``<name>@<size>`` at another size
   * - ``make -C dv run T=<name>``
     - build the full-size harness into ``build/dv/full/`` if needed and run one test
   * - ``make -C dv run T=<name>@<size>``, ``make -C dv run SIZE=<size> T=<name>``
     - the same at another size, with the harness in ``build/dv/<size>/``
   * - ``make -C dv test``
     - run every test and close with ``N passed, N failed``
   * - ``make -C dv run T=<name> SIM=verilator``
     - the same run with a harness built by Verilator
   * - ``make -C dv run T=<name> COVERAGE=1``
     - a run of a separate Verilator build that counts lines and branches
   * - ``make formal``
     - run the formal proofs side by side and close with ``N passed, N failed``
   * - ``make formal-bugs``
     - run each proof against its deliberate test bug, outside CI

The harness is built once for each size and every test runs from that
build, with ``--assert`` on. The testbench C++ is compiled first, into
objects of its own, and only ``dv/tb/main.cpp``, which binds the ports of the
generated model to the testbench's view of them in ``dv/tb/top.h``, is
compiled with the design. Each object is a make target with its source and
headers as dependencies. An object or a harness is dated from the start of
its build, so a source that is edited while the build runs is built again by
the next make. The team simulator builds the full-size harness in
about a minute and runs the tests about three times as fast as Verilator,
with the same results (see Tools). A Verilator build spends most of its time
in the C++ compiler, which compiles the generated model and the harness at
``-O1`` and the model's run-once code at ``-O0``, with ``--output-split`` at
10,000 and one compiler job per core. On an 8-core machine that build took 278 s at a load average
near 20 and 537 s at one near 37.

A property that calls a function with loops moves the whole design into a
slower form of the team simulator, many times slower than Verilator. The
assertions therefore read such values from nets, and the build of ``dv/``
warns when the simulator reports the slow form. Every concurrent assertion
also adds to the CPU time of the simulator's build step, so a rule that holds
for each file of a bank is asserted once for the bank, over a vector with one
bit per file. A rule with a window of cycles keeps a cycle count per file in
one process, and the bank's counts are asserted at once.

Every assertion section of the RTL and every checker of ``dv/bind`` disables
its properties while ``i_rst_n`` is low and in the first cycle after it,
through a flop that reset clears (``checks_on_r``), because an attempt in
that cycle would compare the cleared state with values from before the
reset. The disable reads the flop's sampled value, so that Verilator and the
team simulator leave out the same cycle. The few properties that look
further back are guarded by counts that reset clears. The tests
``reset_pulse_wake``, ``reset_pulse_random`` and ``reset_pulse_swap`` give
resets of one cycle with assertions on.

The test names, their seeds, the sizes they run at and extra arguments are
listed in ``dv/tests/tests.list``. The runs ``random_init_1`` and ``random_init_2`` start
the design from random flop and memory contents
(``+verilator+rand+reset+2`` with the run's seed). Tests that fail on the
current design are listed with their reason in ``dv/known_issues.txt``.

Sizes
-----

The harness is built for one size at a time, and the harness, the reference
model and the scoreboard take that size from the build. ``dv/sizes.mk`` holds
the RTL parameters of each size. The build passes them to the design as
``-G`` overrides and to the C++ as ``BC_<parameter>`` defines, and each size is
built in a folder of its own.

.. list-table::
   :header-rows: 1

   * - size
     - ``NUM_CORES``
     - ``FILES_PER_CORE``
     - ``NUM_IDS``
     - ``NUM_BANKS``
     - ``NUM_WIRED``
     - ``NUM_CORE_SETS``
     - files
   * - ``full``
     - 128
     - 4
     - 1,024
     - 8
     - 256
     - 16
     - 512
   * - ``mid``
     - 16
     - 4
     - 1,024
     - 8
     - 256
     - 16
     - 64
   * - ``reduced``
     - 1
     - 4
     - 1,024
     - 1
     - 4
     - 2
     - 4
   * - ``proof``
     - 1
     - 2
     - 64
     - 2
     - 2
     - 1
     - 2

The full size is the design's default. The mid size keeps the structure of
every unit, all eight banks and all wired sources at an eighth of the files,
and the reduced size is the top of the layout. The proof size is that of the
formal proofs (``PROOF_PARAMS`` in the top ``Makefile``): one core with a host
and a guest slot, one word of 64 identities per file and one file in each of
two banks. Its harness builds in about 25 s with three compiler jobs.
``make test`` builds the full-size harness first and alone, because the team
simulator builds a much slower form when its build step passes its limit of
CPU time (see Tools), and then the smaller harnesses side by side. It prints
the form of each harness, and the CI log repeats those lines. The runs start
longest first, so that no long run is left to the end: ``random_long``, then
the other tests whose name contains ``random``, then the rest, each group by
size in the order full, mid, reduced and proof and otherwise in list order
(``LONG_RUNS`` in the top ``Makefile``). The order of ``dv/tests/tests.list``
is not changed.

Tests written for the full size name some files and slots above those of the
smaller sizes. Where the number is only a choice, ``fold()`` maps it to that
number modulo ``NUM_FILES``, which leaves every full-size run unchanged. Core,
wired source and core set numbers are folded in the same way where their
order does not matter. The steering tests expect picks that follow from the
order of the members, so their cores go through ``CoreMap``. It keeps the
numbers when every one is a core of the size built, and otherwise spreads
them evenly over the cores in their own order, clear of core 0 and of core
``NUM_CORES - 1``, where the steering pointers start. An identity that a
test names for 1,024 identities goes through ``fold_id()``, which keeps it
below ``NUM_IDS`` and maps it to ``1 + (n - 1) mod (NUM_IDS - 1)`` above, so
that only the proof size sees a change. A test that keeps a
backlog in one bank takes the backlog files and its own files from
``split_bank()``, which keeps the local indices that the test names at full
size and gives the backlog at most half of a smaller bank. A random test with
fewer files than its hot picks lowers its traffic rates in proportion, so
that each file carries the load of one hot file at full size. Without that,
the operations racing on each of the four files of the reduced size gave the
scoreboard more than its 4,096 allowed states of a file.

At mid size 195 tests run, and at reduced size 161. These tests run at full
size only:

.. list-table::
   :header-rows: 1

   * - tests
     - reason
   * - ``perf_throughput``, ``perf_line_latency``, ``perf_claim_latency``, ``perf_storm``, ``perf_idle``, ``perf_throughput_dual``, ``perf_remote_latency``, ``perf_storm_dual``, ``perf_idle_remote``, ``perf_limit_isolation``, ``perf_limit_isolation_remote``, ``perf_limit_throughput``, ``perf_limit_throughput_dual``, ``perf_limit_latency``, ``perf_limit_storm``, ``perf_limit_idle``
     - the targets are stated for the full-size block
   * - ``model_selftest``, ``wired_model_selftest``, ``unit_bank``
     - they check a reference model or the bank unit alone, at sizes that they set themselves
   * - ``swap_line_backlog``
     - it toggles the thresholds of four host files in each of two banks, and a bank holds two host files at mid size
   * - ``queue_merge_limit``, ``steer_membership_backlog``, ``wired_level_to_edge``
     - they queue traffic during initialization, which takes 1,024 cycles at full size and 128 at mid size, where it ends before their set-up does
   * - ``wired_mixed_random_s1``
     - the seed was added for the allowed states that it took past the scoreboard's limit at full size, and it stayed within it at mid size

At reduced size the ECC tests (``ecc_single``, ``ecc_double``,
``ecc_double_twice``, ``ecc_forward_stage``, ``err_irq_enable``,
``err_loc_word``) are left out because they push a row out of the forwarding
window with writes to five other files of its bank, and the bank holds only
four files. ``swap_bound_load``, ``swap_bound_stretch``, ``swap_line_queue``,
``swap_queued``, ``swap_lines``, ``swap_queued_init`` and ``line_fair_swap``
are left out there because they swap files of two different banks, and
``line_fair_bank`` because it needs more lower files in its bank than the
four of the reduced size. ``line_rescan_chain`` is left out there as well,
because a chain of at most 3 files is all that a bank of four holds, and the
mid size runs it. ``steer_burst_wake``, ``steer_round_robin``,
``steer_sleep_race`` and ``steer_mixed_sets`` pick among several member
cores, and the reduced size has one. ``idle_all_units``, ``idle_bank_min``,
``mod_limits``, ``q_level_race``, ``q_stopped_edge``, ``q_stopped_gap``,
``wired_route_traffic``, ``wired_wait_bound``, ``router_register_wait``,
``router_wired_wait`` and ``init_queue_wait`` are left out because they name
files, banks, cores or wired sources above those of the reduced size.
``random_ecc_kinds_1`` and ``random_ecc_kinds_2`` are left out there because
a double-bit error whose row is not yet known, in the one bank of four files
with traffic racing on each, took the scoreboard past its 4,096 allowed
states of a file with both listed seeds, also with the files read out after
each injection.

``inject_missing_bank`` runs at reduced size only, because the mid and full
sizes have all eight banks that the ``INJECT`` bank field can name.

At proof size 18 tests run: ``smoke``, ``apb_map``, ``same_cycle``,
``claim_races``, ``reset_traffic``, ``reset_pulse_wake``,
``reset_pulse_random``, ``random_1``, ``random_init_1``, ``power_traffic``,
the wake and Q-Channel tests ``wake_handshake``, ``power_short_sleep``,
``q_race_doorbell``, ``q_sleep_after_accept``, ``q_count_window``,
``q_released_timer``, ``q_open_transfers`` and ``q_apb_hold``. The other tests
are not listed there, because most of them name identities above 63, words
above 0 or slots above 1 of a core. Of those tried at this size, ``same_word``
is left out because it fills word 3 of a file, and ``wake_late_ack``,
``wake_qactive_open`` and ``q_line_race`` because they use slot 2 or 3 of a
core. ``q_reset_request`` expects a request held through a reset to be denied
during initialization, which at one row per bank may end before the request is
taken. No guest file swap is possible with one guest slot, so the swap tests
are left out as well, ``reset_pulse_swap`` among them, which skips its checks
at such a size.

Where a moderation test waits on a transfer between the operation that sets
a bound and its look at the line, it records the first cycle in which the line
is high with a monitor that runs in every cycle from that operation. A look
that starts only after the wait takes its own first cycle as the rise. At
reduced size the timer bound is short, and the line of ``mod_prescale_raise``
often rises before its ``MOD_PRESCALE`` write completes, in 8 of 24 rounds of
``make -C dv run T=mod_prescale_raise@reduced``. Its rounds therefore record
the line from the doorbell on. The test passes at all three sizes with its
listed seed and with seeds 1, 2 and 3. ``mod_openers`` records the line from
before its register write, because the line can rise before the write's B
response, and ``mod_urgency`` records the fall of the line from before its
claim in the same way.

Scoreboard
----------

The scoreboard turns every handshake into operations on one file and keeps,
for each file, every state that the ordering rules of the interface
specification allow. A read is checked at its data handshake against every
order of the open writes that those rules permit, and only the states that
give the value seen are kept. The rules are applied as follows:

* Each beat of a write is an operation from the cycle in which both its
  address and its own data have been accepted. A doorbell is one such beat.
* Each beat of a read is checked on its own at its data handshake. It may
  see any write beat accepted up to that cycle, and must see every write
  answered before the read's address handshake.
* A write answered before the address handshake of another operation on the
  same file is ordered before it. Other writes to one file may be ordered
  either way, except that the register port's write channel keeps its order
  per file, beats in address order.
* An injection through ``INJECT`` may land on the row of any operation of
  the chosen bank that may execute after it is armed, up to the late bound
  (below) of the first operation accepted after the arming that surely
  changes its row. An operation accepted before the arming counts unless its
  late bound, or the response of a read, came before the arming. For a
  double-bit error the states before and after the repair are both kept until
  a read tells them apart. ``INJECT`` may read 0 only after an operation of
  the bank accepted after the arming or up to 128 cycles before it.

An allowed state holds the file's contents, the open writes that have
executed in it, the injections whose repair it has seen and the picks of
wired choices. Wired sets of one identity in one file that carry no choice
or injection differ only in their acceptance and settling cycles. The
earlier accepted of two such sets can stand in for the later one in any
order that executed the later one, and it binds no less, as long as it
settles no later and no open write must precede the later one alone. Within
each run of such sets that no open write separates, the scoreboard therefore
keeps only how many have executed, and takes them as the earliest accepted.
A set that settles before an earlier one whose states were merged with it
is flagged, because the merge no longer holds then. A run fails when a file
has more than 4,096 allowed states or a search more than 65,536 orders.
Injections since reset have no limit.

A line may rise only within 64 cycles of an allowed state in which its file
was deliverable, and fall likewise. Each line must equal its file's state 64
cycles after the last accepted operation, from the cycle in which its file has
no open operation. That is stricter than the rule of the interface
specification (section Interrupt lines), which counts ``64 +
FILES_PER_BANK`` cycles from the last response, so the check can flag a
design that keeps the rule. The 16-cycle bounds are checked on
single-beat operations that meet no other operation of their bank within 64
cycles and no earlier open transaction of their port. They allow
``FILES_PER_BANK - 1`` more cycles when a file of the bank was moderated or
took part in a swap within 64 cycles, because such a file may have a line
change waiting without an operation. Counters and status bits are checked against a window of 4 cycles
around the events that they count.

The register port's pages are mapped to files with the slot map in force at
each address handshake. An accepted ``SWAP`` changes the map for handshakes
after the cycle of its transfer, and a register port address accepted while
``STATUS.SWAP_BUSY`` or ``SWAP.BUSY`` reads 1 is flagged. The two lines of a
swap are not checked until 16 cycles after the last read of the busy bit as
1, or the 64-cycle swap bound, and are then checked against their new files.

A remote doorbell is checked against a window of ``REMOTE_EN`` values. The
window starts with the value in force at the end of the cycle in which the
doorbell's address and data have both been accepted, because a transfer is
reported after the handshakes of its cycle. It also takes in the value of
every later ``REMOTE_EN`` transfer whose setup phase began no later than the
doorbell's response. Such a transfer may still be in its access phase, so a
response is judged 8 cycles after its handshake.
A window of 1s expects OKAY, one of 0s SLVERR, and one with both allows
either. Until then the set is a choice that may or may not land, and it takes
no 16-cycle bound while it may be refused. The response settles it: a set
answered OKAY must land, and a refused one must not. Each possible refusal or
drop is an event in the window of ``REMOTE_ERR_COUNT`` or
``REMOTE_DROP_COUNT`` that the response keeps or removes. Errors of form
count at once, as on the doorbell port.

``STATUS.REMOTE_BUSY`` is checked from one side. A read of 1 is flagged
unless some remote doorbell was paired before the cycle of the last
``REMOTE_EN`` transfer, may have passed its check with a set to make, and was
unanswered, or answered OKAY after the first cycle of the read's access phase.
A read of 0 is never flagged, because the interface specification does not
bound when an unanswered doorbell enters its queue. It ends the late bound of
every remote set of a file whose bit is 0, so every later read of that file
must see the set. How long the bit may stay at 1 is checked by
``remote_busy_other_files`` alone. Each of the port's 32 writes enters its
queue after at most 14 operations of 2 cycles, and a ``STATUS`` read takes at
least 2 cycles, so the test allows 449 reads (32 times 14 times 2 over 2, plus
the read of 0).

Rate limiting is judged by a model of the token buckets of both doorbell
ports beside the scoreboard. The cycle in which a doorbell is checked is not
seen at the ports, so the model keeps every token state that the interface
specification allows. A state holds the token count of each limiter of the
port and the cycle of the port's last check. A doorbell that would set is
judged at its response, and responses come in address order, which is the
order of the checks. Each state is carried to every cycle from the one after
the later of the doorbell's handshakes, and after the state's last check, to
the cycle before the response. On the way it takes the ticks, the fills of
``LIMIT_CFG`` writes and the fill at the end of a quiescence. In each such
cycle the doorbell meets the hit limiter of the fields written before the
cycle in which it was paired, and either takes a token or, with none, is
throttled. The response must fit one of these outcomes, and only the states
that give it are kept. An answer that fits no state is flagged, and the
states then follow the design's answer. Checks in successive cycles give the
same counts unless a tick, a fill or a field change lies between them, so
only the cycles at those events are tried. Of two states with equal counts
whose last checks have no such event between them, the later adds nothing
and is dropped. Both outcomes are thus accepted only where the doorbell's
possible check cycles hold a tick, a fill or a field change, or where the
take of the last token by the doorbell before may fall on either side of one.
Everywhere else the outcome is exact. Above 1,024 states of a port, the
states with one last check are folded into ranges of counts, which accept
more and never less. None of the tests reached that limit.

A ``LIMIT_TOKENS`` read is judged once no unanswered doorbell of its port can
have been checked before the read completed. It must return a count that an
allowed state holds at the start of that cycle. The set of a doorbell that its
hit limiter may throttle lands as a choice, like the set of a remote doorbell
that may be refused, and the response decides it. The limit tests read the
pending words of their files after their doorbells, so a throttled set that
lands is flagged. A throttled doorbell counts
in ``THROTTLE_COUNT`` and in no error counter, in a window from its earliest
check to 4 cycles after its response. A ``THROTTLED`` bit must read 1 once a
throttle by that limiter alone is 4 cycles past its response and no clear of
the bit came after the throttle's earliest check. It may read 1 while a
throttle that may have hit the limiter is not surely cleared. ``o_err_irq``
is held to the same bounds 3 cycles later while ``ERR_CTRL.THROTTLE_IRQ`` is
1. A SLVERR of a remote doorbell that may be a refusal or a throttle may
count in ``REMOTE_ERR_COUNT`` or in ``THROTTLE_COUNT``. A throttled remote
doorbell answered SLVERR holds no set, so it cannot explain a
``STATUS.REMOTE_BUSY`` of 1. Reset clears every state and register of the
limiters.

Moderation is checked by bounds rather than cycles, from both sides. The
scoreboard follows each file's possible window, which opens no earlier than
the first cycle in which the file may be deliverable after a cycle in which it
surely was not. The sets that may count in it are those accepted since the
last cycle in which the file was surely closed and every earlier set, claim
or other operation that can close the window had surely shown on the lines.
A set still queued in its bank, one merged with the set that opens the
window and one that meets the rescan after a claim therefore all may count.
A held line may rise only from the cycle after a state in which the file may
be released: limits off, an urgent best identity, ``COUNT`` sets accepted, or
``TIMER`` ticks at the shortest period in force since the earliest opening
(the lower timer bound of the interface specification). It may still rise
up to 64 cycles after such a state has ended.

The late side uses a bound for each operation, the cycle by which it has
executed. It is 16 cycles after the address and data handshakes, or after
the response when an earlier transaction of its port was still open, plus
the queue wait of the operations that may be ahead of it in its bank. Every
other operation of the bank accepted up to that handshake or response may be
ahead, unless its own bound came before the operation's first handshake or
it is a read answered by then. Each counts with the most that the interface
specification lets it add: 2 cycles, 5 more for a read, and for an
operation that can empty a word (``CLEAR_PEND``, ``CLEAR_EN``, ``PENDING``
and ``ENABLE`` writes, ``TAKE`` and ``CLAIM``) two rescans of 7 cycles each.
One is the rescan that the operation causes itself. The other is the one
more that a rescan of its file causes when it finds the emptied word, since
a rescan only finds its word empty after an operation ahead or a double-bit
error has emptied it. Once a double-bit injection into an enable word has
been armed on a bank, every such operation of that bank counts a chain of
up to ``WORDS_PER_FILE`` rescans instead, until the next reset, because each
word that the error clears can add one. At most 13 operations can be ahead
of one (8 in the queue, 3 executing and 2 taken first by the bank router),
so only the 13 costliest of them count. The queue wait is therefore at most
26 cycles under steady doorbells to one bank, and at most 273 cycles when
every operation ahead is a claim (1,547 at full size in a bank with an
enable word injection). An operation that has left the scoreboard's history
of 1,024 cycles still counts while its bound lies ahead.

A wired message counts as unfinished until it is taken as ordered, and from
then on it is bounded like an operation that left its port in that cycle.
The testbench takes a message as ordered a fixed time after it was raised,
which each test sets above the waits of its traffic. A fixed-file message
raised at least 12 cycles before initialization can end is taken as ordered
``ROWS_PER_BANK + 50`` cycles after the release of reset if that is earlier.
This is the figure of the interface specification with 7 other messages and
2 port operations ahead. It is used only when no bank gets more than 8 such
messages and the gateway, which sends one message a cycle, can have sent
all of them 12 cycles before initialization can end, because otherwise the
gateway may still hold some of them when it ends.

The interface specification bounds the way of a wired message into its bank
queue only when no other wired message is on its way. A fixed-file message
is taken as alone when no other message was raised from its edge until 12
cycles after it, and every earlier one had been taken as ordered by its
edge. Its line is then bounded like that of an operation that left its port
14 cycles after the edge: 12 cycles until it enters the queue and 2 for the
restart of a stopped bank clock. A steered message whose core the wired
model knows is taken as alone in the same way over 16 cycles, and bounded
from 18 cycles after the edge, because its line bound in the specification
is 4 cycles longer than that of a fixed-file message. A wait at the bank router for room counts
as queue wait. A window opened by any other wired message, or a count
release that needs one of its sets, is not checked late. A release that
comes before the message has been taken as ordered, as an urgent one
usually does, is not timed by the scoreboard either, and only its test
checks it.

The window was opened by one of the operations accepted since the
file was last surely closed, and is taken as open at the latest of their
bounds. While the window has surely stayed open, a low line is flagged from
the first of these cycles:

* that opening, when both limits are 0,
* the latest bound of the operations accepted since the best identity was
  last surely not urgent, when it is urgent now,
* that opening, plus ``TIMER`` tick periods at the longest ``PRESCALE`` in
  force and ``FILES_PER_BANK`` cycles for the comparison,
* the latest bound of the first ``COUNT`` sets that surely count and have
  a bound, from the ports or from wired messages alone in the gateway.
  These are the sets accepted after the window surely opened, or the sets
  that would open the window alone and were accepted after the bound of the
  last operation that can close the window or enable an identity.

None of these comes earlier than 16 cycles after the transfer of the last
``MODERATION`` write (16 + ``FILES_PER_BANK`` for the timer), and a tick
period that runs when ``MOD_PRESCALE`` is written ends at its old length.
The bound that results is extended by ``FILES_PER_BANK - 1`` cycles for the
other files of the bank that may be taken ahead of the file's line change. The
settled-line check accepts a low line on a file that is still held, and the
16-cycle rising bound applies only to unmoderated files.

Bus-functional models
---------------------

.. list-table::
   :header-rows: 1

   * - model
     - behavior
   * - AXI master (one per AXI port)
     - random IDs, write data before, with or after its address (up to two
       writes ahead), random valid gaps, random ``bready`` and ``rready``.
       Checks that responses come in address order with the right ID, that
       ``rlast`` marks the last beat, that no response precedes the last data
       beat and that B and R hold steady until taken.
   * - mesh master
     - doorbells at a set rate to chosen files and identities, dropped
       identities, and illegal addresses, sizes, strobes, bursts and reads
   * - cores
     - each core watches the lines of its four slots and claims at a set rate,
       with a limit of claims open per slot, and writes ``COMPLETE`` with the
       claim result. The rate is set per cycle, or as a share of the doorbells
       accepted on both doorbell ports. With a share, a claim that finds no
       asserted line within its limit is started as soon as one is found
   * - save and restore
     - saves a file with ``ENABLE`` and ``TAKE`` bursts of random lengths and
       restores it with ``ENABLE``, ``THRESHOLD``, ``DELIVER`` and
       ``RESTORE``
   * - APB master
     - setup and access phases with random gaps. Checks that the registers
       below ``0x1000`` and the erroneous window addresses answer without wait
       states, and that the unit windows insert at most 8. Wait states are not
       counted from the third cycle after the edge that first samples
       ``i_qreqn`` low until ``o_qdeny`` rises or, after an acceptance,
       ``o_qacceptn`` rises, because a Q-Channel request holds
       ``o_apb_pready`` low for that time
   * - wired devices
     - edge devices that pulse for whole cycles or for less than a cycle
       (between two clock edges), with rising edges at least 8 cycles apart
       when they fire at random, and level devices that hold their input high
       until serviced. Every input change is passed to the wired model as the
       clock edge samples it
   * - wired cores
     - claim at the lines of their slots. A claim that returns the message of
       a level source services the device (its input falls, or stays high on
       request) and writes ``COMPLETE`` with the claim result at least 12
       cycles later
   * - power controller
     - answers ``o_wake_req`` with ``i_wake_ack`` after a wake latency, wakes
       the core with the acknowledge, drops the acknowledge once the request
       has fallen, lets cores fall asleep at random or on command, and can
       hold an acknowledge through a reset or raise a late one after it at
       a chosen cycle. A late acknowledge that rises while a new request is
       high is kept until that request falls
   * - power inputs inside the cycle
     - a test can place a change of any input at an eighth of the clock
       period after the rising edge, with the clock running or stopped. The
       design settles after each change and the next rising edge samples it
   * - Q-Channel controller
     - lowers ``i_qreqn`` on request and raises it once denied. Once accepted
       it stops ``i_clk``, and restarts it and ends the quiescence when
       ``o_qactive`` rises or a set time has passed. With the clock stopped
       the bus masters and devices keep driving, and the outputs are settled
       without a clock edge

The wired model takes the route and core set writes from the configuration
port, raises the messages of the sources from the device inputs and the
completions, and makes the steering pick when a message is raised, from
``i_core_awake``, ``o_wake_req`` and the lines as they stand then. The
design takes ``i_core_awake`` through its view, but never from before the
edge that samples the trigger, so the input at that edge is the one that
counts. Each message
is handed to the scoreboard as a set that may be ordered from the cycle it is
raised, and is taken as ordered 40 cycles later (600 cycles in the tests with
many sources at once). A test that checks a pick keeps the steering inputs
steady for that time. A ``ROUTE`` write of its source before then gives the
message the new entry as a second target, or none for a write that disables
the source, and a message raised after the write's cycle has the new entry
only. A steered message has one target for each core that the set's pointer
may lead to, which is more than one once an earlier message may or may not
have taken a steered entry. The scoreboard keeps every outcome until reads
and lines tell them apart, and flags a message that lands as two targets or,
unless it may be lost, as none. An edge seen within 4 cycles of the write that
enables its source may be lost as well. A ``CORE_SET`` write before a steered
message is taken as ordered adds the picks from the new members as targets,
or lets the message be lost when the set is now empty, and a message that the
model dropped may then land after all. ``WIRED_DROP_COUNT`` is checked against
the range that these messages allow until they are all taken as ordered. The
model takes a ``COMPLETE`` once its address and last data beat have been
accepted, so the next message of a level source still high may be ordered
from then on, before the master accepts the response.

The block may take the steering inputs of any cycle from the trigger's edge
until 4 cycles before the message enters its bank queue, which the testbench
cannot see. A test whose cores sleep and wake under steered traffic can set a
steering window of some cycles. In each cycle of that window after a steered
message is raised, and before it is taken as ordered, the pick that the inputs
of that cycle give from each pointer the set may have held before the message
is added as a target, as a pointer for later messages and as a file whose
``COMPLETE`` ends a level message. Without it, a waking member of the set made
``everything_random`` flag a message that the block had steered to that
member 4 cycles after the trigger's edge, which the interface specification
allows.

The power checker runs in every test. It takes ``i_qreqn``, ``i_wake_ack``
and ``i_core_awake`` as the clock edge samples them and derives from them the
views that the block acts on, each the value sampled two edges earlier, which
hold while the clock is stopped. In every cycle it checks that ``o_qactive``
is high while a valid input or ``PSEL`` is high, a watched wired input (one of
an enabled source) differs from its last sample, a line of a core whose
``i_core_awake`` or its view is low is asserted, or an ``o_wake_req`` is high,
also with the clock stopped. In every cycle with the clock stopped it checks
that ``i_qreqn`` and ``o_qacceptn`` are both low. This is a rule of the clock
controller, so the check guards the tests that stop the clock.
It follows each Q-Channel request through its states, counted from the edge
``Q`` that first samples ``i_qreqn`` low: no answer before the cycle after edge
``Q + 2`` and an answer within 6 cycles of edge ``Q``, no ready output high
from the cycle after edge ``Q + 2`` until the request is denied or ended, no
acceptance with a transaction open, a wake request or acknowledge view high,
an asserted line of a core whose awake view is low, or ``o_qactive`` high in
both of the two cycles before (unless a watched wired input changed or a core
with an asserted line fell asleep in the 4 cycles before), ``o_qdeny`` held
until the view of ``i_qreqn`` rises and dropped within 4 cycles of the edge
that samples it high, and ``o_qacceptn`` raised likewise, neither of them
before that view rises. For each core it checks that ``o_wake_req`` rises
only after an asserted line on a core whose awake and acknowledge views are
low, within 2 cycles once that has held for 2 cycles, never falls before the
acknowledge view is high, and is low once that view has been high for 2
cycles. A request that rises while ``i_wake_ack`` was sampled high at its
rising edge or the edge before, which only a late acknowledge after reset
does, must be high for at most 2 cycles.

Reset checks run in the harness for every test. From the second cycle of a
reset every ready and valid output, ``o_irq``, ``o_wake_req``, ``o_err_irq``,
``o_qdeny``, ``o_qactive`` and ``o_apb_pready`` must be low and ``o_qacceptn``
high. After every reset ``STATUS`` is polled, no AXI ready may be seen while
it reads ``INIT_DONE`` as 0, and initialization must end within 1,044 cycles
of the reset (the specification's bound plus the polling interval). The AXI
masters drop any response that they held off when a reset ends, so a B or R
that a reset of one cycle withdraws is not taken for a dropped one.

A reset of one cycle has no second cycle, so the ``reset_pulse`` tests check
the same outputs in the cycle after the edge of each of their resets. They
show a ``STATUS`` read, a doorbell and a ``TOP`` read in that cycle, and a
``STATUS`` read answered before ``ROWS_PER_BANK`` cycles have passed must
read ``INIT_DONE`` as 0. Every configuration register is then compared with a
reference model that has seen only the reset and these accesses, apart from
``SRAM_READS``, ``SRAM_WRITES`` and ``BANK_STATUS``, which the scoreboard
judges.

Tests
-----

Unless a test says otherwise, handshakes have random valid gaps, and the B and
R channels of both ports are held off at random.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``smoke``
     - two doorbells claimed in priority order, line rises and falls
   * - ``reg_map``
     - every register of the slot page on six slots, identities 0 and above
       ``NUM_IDS - 1``, ``COMPLETE``, bit 0 of word 0, save and restore
   * - ``reg_errors``
     - every error rule of the register port: address space, unmapped
       offsets, size, length, burst type, bursts that leave their array, reads
       of write-only and writes of read-only registers, a bad strobe within a
       legal burst, ``REG_ERR_COUNT``
   * - ``db_errors``
     - 300 illegal doorbell port accesses of every kind, dropped identities,
       legal doorbells, ``DB_ERR_COUNT`` and ``DB_DROP_COUNT``
   * - ``apb_map``
     - reset values, writes and clears of every configuration register,
       unmapped addresses with ``PSLVERR``. In the limiter windows of both
       doorbell ports, every register's reset value, the fields of four
       limiters, writes to the read-only ``LIMIT_TOKENS``, ``THROTTLED``
       written 1 to clear, and the unmapped offsets of each window
   * - ``apb_unmapped``
     - unmapped addresses read while every limiter register of both doorbell
       ports holds a value other than 0. Each port has 32 limiters set with
       their buckets filled and three doorbells throttled, and ``REMOTE_EN``,
       ``MODERATION``, ``SWAP``, ``CORE_SET``, ``ROUTE`` and several plain
       registers are written as well. The test reads every unmapped byte
       address below ``0x1000`` and in both limiter windows, every unmapped
       word of the unit window pages with the unaligned bytes of the mapped
       words, and from ``0x5800`` up every word whose low ten bits are a
       limiter register offset and every sixteenth other word (15,339
       addresses at reduced size, 17,747 at full size). Each must be answered
       with ``PSLVERR`` and 0, as the models give, and a misaligned word of a
       unit window in the first cycle of the access phase. Every unmapped word
       is then written, the registers written before are read back, and the
       reads are repeated. The models must map exactly the addresses of the
       register table
   * - ``array_bursts``
     - 200 bursts of 1 to 16 beats on the four arrays of four slots, INCR and
       single-beat FIXED, with doorbells in between
   * - ``outstanding``
     - 40 doorbells with B held off: exactly 32 are accepted. The register
       port with B and R held off holds 8 reads and 8 writes
   * - ``bank_full``
     - doorbells at one a cycle to eight files of one bank with claims
   * - ``same_cycle``
     - a doorbell and a claim of the same identity, offset by -3 to +3 cycles
   * - ``same_word``
     - 200 back-to-back doorbells to one word, then 400 more with claims.
       ``TAKE`` must return every identity set
   * - ``queue_merge_limit``
     - 20 edge sources routed to one word of a file fire during
       initialization, while the banks take nothing from their queues, so
       their sets merge in one queue entry past its largest count of 15.
       Every identity must be claimed once, best first
   * - ``init_queue_wait``
     - 9 edge sources routed to distinct rows of bank 3 fire during
       initialization, so 8 sets fill its queue and one waits at the bank
       router. A ``CLAIM`` posted before initialization ends must be answered
       within 10 cycles plus 2 for each message, and ``PENDING`` reads
       accepted after ``ROWS_PER_BANK + 32`` cycles plus 2 for each message
       ahead of the last must see every identity
   * - ``router_register_wait``
     - doorbells to rows that miss the forwarding window and 32 edge sources
       keep the queue of bank 3 full, while 150 ``CLAIM`` reads of a quiet
       file of that bank wait at the bank router. Each must be answered
       within 10 cycles plus 2 for each of the 13 operations that can be ahead
   * - ``router_wired_wait``
     - doorbells and ``SET_PEND`` writes keep the queue of bank 3 full, while
       one edge source fires 40 times at a quiet, enabled file of that bank.
       Each time its line must rise within the fixed-file bound of 28 cycles
       plus 2 for each of the 13 operations that can be ahead
   * - ``claim_pipeline``
     - claim pairs on one file in consecutive cycles, then claims under
       back-pressure. No pair returns one identity twice
   * - ``claim_races``
     - a claim whose address follows at once the response of a set of a
       better identity, of a ``CLEAR_EN`` of the best, and of threshold writes
       at and just above the best
   * - ``claim_empty_word``
     - a claim that empties a word, followed at once by ``CLEAR_PEND``,
       ``CLEAR_EN``, a ``PENDING`` write or an ``ENABLE`` write of the next
       word. The next claim must return the identity in the word after
   * - ``save_restore``
     - eight saves with ``TAKE`` and restores with ``RESTORE`` of one file
       under doorbell traffic. Every doorbell answered OKAY must be pending at
       the end
   * - ``ecc_single``, ``ecc_double``
     - an error injected through ``INJECT`` into the pending or the enable
       word, found by each kind of operation: doorbell, ``CLEAR_PEND``,
       ``SET_EN``, ``CLEAR_EN``, ``PENDING`` and ``ENABLE`` writes and reads,
       ``RESTORE``, ``TAKE``, ``CLAIM``, ``TOP`` and a rescan. The row is first
       pushed out of the forwarding window by writes to five other rows of
       the bank. After a final read each error must be counted once with the
       right ``ERR_LOC`` and ``ERR_STATUS``, and ``o_err_irq`` must follow
   * - ``ecc_double_twice``
     - a double-bit error read twice and once more, counted once
   * - ``ecc_forward``
     - a single-bit error written into a row that the next two operations
       find in the pipeline or the window. It may be overwritten before it is
       read, and is counted at most once
   * - ``ecc_forward_stage``
     - a single-bit error left in a row of the SRAM, then two doorbells to
       that word whose address handshakes are 1, 2 or 3 cycles apart, with
       the bank otherwise idle, four times for each gap. The error must be
       counted exactly once with the right ``ERR_LOC``, both identities must
       be pending, and the row must read clean from the SRAM afterwards
   * - ``init_access``
     - a doorbell, a claim and a write shown from the first cycle after
       reset are accepted no later than the cycle after ``STATUS.INIT_DONE``
       reads 1, and no ready is seen before
   * - ``reset_traffic``
     - five resets of 2 to 11 cycles in the middle of doorbells, claims,
       completions, ``TAKE`` bursts and armed injections, each followed by the
       first-cycle accesses of ``init_access``
   * - ``reset_pulse_wake``
     - one-cycle resets while the host lines of five sleeping cores (one at
       reduced and proof size) hold wake handshakes open, their doorbells a
       cycle apart and the power controller acknowledging 6 cycles after each
       request.
       Three resets fall at each of three phases of the first core: the
       request just raised, the edges around its acknowledge, and the edges
       around the fall of the request. The controller acknowledges the
       withdrawn requests late, or holds its acknowledges through the reset.
       After each reset every register, slot register and pending and
       enable word of every slot must read its reset value, and every core
       must then be woken once and its identity claimed
   * - ``reset_pulse_random``
     - ten resets, six of one cycle and two each of two and three cycles, at
       random times under doorbells on both ports with errors and drops,
       claims and completions with ``rready`` at 25 %, swaps, moderation,
       injection and ``BANK_IDLE`` writes, armed rate limiters, 16 wired
       sources, sleeping cores and Q-Channel requests. A reset comes only
       while the clock runs and ``i_qreqn`` is high. Every third reset
       follows a quiet spell and a request, and when the request is accepted
       it lands as the quiescence ends, with ``o_qacceptn`` still low. After each reset every
       configuration register and the words of the 16 slots in use must read
       their reset values. The steered source needs three cores, so the
       reduced and proof sizes have none, and a size with fewer than two
       guest slots runs no swap
   * - ``reset_pulse_swap``
     - one swap of two guest slots for each offset, with two claims, two
       ``TOP`` reads and two array bursts accepted before the ``SWAP``
       transfer and ``rready`` at 15 %, then a one-cycle reset 0 to 15
       cycles after the transfer, or until the end of a swap that runs
       longer under the same load without reset (34 cycles at full size). Every
       configuration register and both slots must read their reset values.
       The test is skipped at a size with fewer than two guest slots
   * - ``random_1`` to ``random_3``
     - 30,000 cycles of every register operation, doorbells, dropped and
       illegal accesses, claims, completions, configuration reads and
       ``BANK_IDLE`` changes on 24 files with back-pressure
   * - ``random_ecc_1``, ``random_ecc_2``, ``random_long``, ``random_long_s2``
     - the same traffic with errors injected at random into the pending words
       of random banks, for 30,000 and 120,000 cycles. ``random_long_s2``
       runs with seed 2, which arms more than 64 injections
   * - ``random_init_1``, ``random_init_2``
     - the random test from random initial state
   * - ``power_traffic``
     - toggles of disabled wired sources, cores falling asleep and 40
       Q-Channel requests under doorbells and claims, with quiet stretches in
       which a request can be accepted and the clock stopped
   * - ``take_behind_set``
     - ``TAKE[0]`` whose address follows a doorbell's response by 1 to 7
       cycles must hold the set, and a doorbell racing ``TAKE[0]`` is either
       in the taken word or pending afterwards, never both and never lost
   * - ``read_behind_rescan``
     - a claim that empties a word, followed by a ``PENDING`` read, a
       ``PENDING`` burst or ``TOP`` of the rescanned word, some with a racing
       doorbell
   * - ``rescan_superseded``
     - ``CLEAR_PEND`` 70, a set of 200 and ``CLEAR_PEND`` 200 at gaps of 0 to
       8 cycles, the set sent both as ``SET_PEND`` and as a doorbell, each
       followed by a claim that must return 330
   * - ``claim_file_number``
     - the file number in bits 24:16 of the claim result on 20 slots, and
       ``COMPLETE`` answered OKAY with no effect
   * - ``err_irq_enable``
     - ``ERR_CTRL`` read after reset, and a double-bit error with
       ``ERR_CTRL.UE_IRQ`` clear and then set, which ``o_err_irq`` must follow
   * - ``err_loc_word``
     - single-bit errors injected into the enable word and the pending word of
       random rows, each read out of the SRAM, then ``ERR_STATUS``, ``ERR_LOC``
       and ``ERR_CE_COUNT`` read and cleared
   * - ``bank_idle_writes``
     - ``BANK_IDLE`` read back after its own write and after writes to other
       registers, then a doorbell, an idle time and ``BANK_STATUS``
   * - ``claim_pair_latency``
     - two claims to one file in consecutive cycles, each emptying the best
       word, must answer within 10 cycles
   * - ``mod_count``
     - count release with ``COUNT`` 1, 2, 5 and 15 in a quiet bank, and bursts
       of ``COUNT - 1`` and ``COUNT`` sets to one row behind a backlog in the
       same bank, so that the queue merges them. The line stays low for 300
       cycles one set short and rises within 16 cycles of the last set
   * - ``mod_timer``
     - timer release at seven ``PRESCALE`` and ``TIMER`` pairs, six rounds
       each at random tick phases. The line must rise after
       ``A + (T - 1) * (P + 1) + 1`` and by ``A + 16 + T * (P + 1) + 64``
   * - ``mod_openers``
     - a held file made deliverable with no doorbell, by ``SET_EN``, a
       ``THRESHOLD`` drop, a ``DELIVER`` write, ``RESTORE`` and a ``PENDING``
       write, released by its timer within the bound. ``RESTORE`` with
       ``COUNT`` 1 releases at once
   * - ``mod_limits``
     - a count-only file held for 3,000 cycles one set short, a file that
       returns to held and opens a new window, a timer-only file held through
       21 sets, and both limits with the count first and then the timer first
   * - ``mod_urgency``
     - an urgent identity asserts a held line, its claim drops the line again
       with a non-urgent identity left, ``URGENCY`` written above and below the
       held best, and 32 urgent doorbells measured against the 16-cycle bound
   * - ``mod_apb_write``
     - ``MODERATION`` written during an open window: a lower ``COUNT``, a
       lower ``TIMER`` after 400 ticks, both limits to 0, stricter limits on a
       released file, and ``MOD_PRESCALE`` changed from 1,000 to 0
   * - ``mod_long_window_1`` to ``mod_long_window_3``
     - a window opened with ``COUNT`` 15 and ``TIMER`` 0, held through 1 to
       10 sets for more than 4,096 ticks at ``PRESCALE`` 0, 1 and 3, then
       released by a ``TIMER`` write of 3,500 to 4,095 (below the ticks so
       far but above their count modulo 4,096) or by a ``COUNT`` write equal
       to the sets so far, after a ``COUNT`` one higher that must keep it
       held. At ``PRESCALE`` 0 two more windows stay open for 9,192 to
       11,191 and 17,384 to 19,383 ticks before a ``TIMER`` write of 4,095,
       past one and two wraps of a 13-bit count. A copy of the design that
       ignores the window's aged flag fails this test at reduced size. At ``PRESCALE`` 15 a ``TIMER`` above the ticks so far must
       release within the timer bound counted from the opening. The test
       runs at the mid and reduced sizes
   * - ``mod_random_1``, ``mod_random_2``
     - 24 files with random urgency, count and timer, rewritten every 300 to
       600 cycles, under doorbells and claims that follow the lines; at the
       end moderation is turned off and every line must settle
   * - ``mod_prescale_edge``
     - ``MOD_PRESCALE`` lowered from 1,000 to 0 with the transfer in each of
       the last three cycles of a period, and raised from its reset value to
       1. The period phase is taken from a write at ``PRESCALE`` 0, after
       which every cycle ends a period. A doorbell just after the write opens
       a window with ``TIMER`` 1 or 2, which must meet the timer bound with
       the new ``P``. A write in the first cycle of a period must run the old
       length once more. A design that takes every ``MOD_PRESCALE`` write one
       cycle late passes, because the phase is known only from earlier writes
   * - ``mod_bank_stream``
     - doorbells offered every cycle and ``SET_PEND`` writes kept four deep
       on the register port, to every other file of one bank, while one file
       of the bank is released 24 times, in turn by ``COUNT`` 2 to
       6, by ``TIMER`` 2 to 13 at ``PRESCALE`` 3 and by an urgent identity
       under ``COUNT`` 15. The line must stay low until the last counted set
       is accepted, or through the timer's lower bound, and must rise within
       the bound of Moderation counted from the response of the set that
       releases or opens the window, plus 26 cycles for 13 sets ahead in the
       queue. Claims close each window, and the stream first runs 1,600
       cycles so that the scoreboard's bounds of the ``ENABLE`` writes before
       it have passed
   * - ``mod_claim_stream``
     - the releases of ``mod_bank_stream`` while claims to every other file of
       the bank are started each cycle, up to two open per slot, and doorbells
       to those files at a fifth of the cycles refill them. Each of those
       files first gets one identity in every word, so that most claims empty
       a word. The line must rise within the bound of Moderation counted from
       the response of the set, plus 273 cycles for 13 claims ahead, each with
       2 cycles, 5 more as a read and two rescans of 7 cycles
   * - ``swap_errors``
     - every refusal of ``SWAP`` (host slot first or second, same slot, a
       swap in progress) with ``PSLVERR``, bits outside the slot fields
       ignored, ``STATUS.SWAP_BUSY`` and ``SWAP`` read during a swap held open
       by late write data, and no register port address accepted meanwhile
   * - ``swap_lines``
     - 34 swaps of two guest files in different banks with a doorbell raising
       one line at -4 to +12 cycles around the ``SWAP`` transfer. Both lines
       keep their levels during the swap and show their new files within 16
       cycles after it
   * - ``swap_queued``
     - 24 swaps with the doorbell port backed up into every bank and a
       ``SET_PEND`` and ``TOP`` of the two slots just ahead of each. Every set
       is claimed through the file's new slot at the end
   * - ``swap_queued_init``
     - an edge to a guest file in each bank fires during initialization, and
       two of these files swap slots while their sets wait in the queues. The
       lines and the claims through both slots, file numbers included, must
       show the moved files
   * - ``wired_moderated``
     - 18 rounds in which edges from one source, each alone in the gateway,
       release a held file by an urgent identity, by ``TIMER`` 2 to 13 at
       ``PRESCALE`` 3 and by ``COUNT`` 2 with two edges at least 80 cycles
       apart, while doorbells go to every other file of the bank in half the
       cycles. The line must stay low until the last edge is raised, or
       through the timer's lower bound counted from the edge, and must rise
       within the bound of Moderation counted from 14 cycles after the last
       edge, plus 26 cycles for 13 sets ahead
   * - ``wired_moderated_steered``
     - the rounds of ``wired_moderated`` with the source steered through a
       core set whose only member is the core of the held file's slot. The
       bound is counted from 18 cycles after the last edge, because the line
       bound of a steered message is 4 cycles longer
   * - ``wired_init_visible``
     - four rounds of reset with three edges to files of one bank and one to
       another bank raised early in initialization (all four in one bank at
       reduced size). A ``PENDING`` read of each file is accepted in the
       cycle after ``ROWS_PER_BANK + 32`` cycles from the release of reset,
       plus 2 for each other message to its bank and 2 for each of the two
       port operations that the bank router may take first, and must show
       its identity
   * - ``swap_claims``
     - six claims posted around each of 40 swaps, each result checked against
       the model replayed in address order, and each ``COMPLETE`` written with
       the claim result through the slot that holds the file afterwards
   * - ``swap_duration``
     - 64 swaps with register writes and reads in flight (no ``CLAIM`` or
       ``TOP``), no other traffic and no back-pressure, array bursts of 2 to
       16 beats in every other one. The last read of
       ``STATUS.SWAP_BUSY`` as 1 must come within 64 cycles of the ``SWAP``
       transfer, plus 3 cycles for each array beat accepted before it
   * - ``swap_reset``
     - six resets in the middle of a swap held open by late write data, then
       a ``TOP`` and a doorbell shown from the first cycle after reset,
       ``SLOT_FILE``, ``STATUS`` and ``SWAP`` read back, and a claim through
       the reset map
   * - ``swap_moderation``
     - 16 swaps of a file held at two of three sets and a file with a running
       timer. The timer releases on the new slot within its bound, or 16
       cycles after the swap ends, and the third set releases the other file
       on its new slot within 16 cycles. ``MODERATION`` reads back by file
   * - ``swap_random_1``, ``swap_random_2``
     - legal and illegal swaps among 26 slots every 150 to 450 cycles with
       random moderation, doorbells, claims and completions, then each host
       slot in range offered with a guest slot in both fields while no swap
       is in progress, which must be refused. Every value comes from the
       scoreboard
   * - ``swap_bound_load``
     - 16 swaps written right after the last data beat of eight 16-beat
       array writes, with eight reads released 0 to 12 beats earlier: 16-beat
       array reads and ``TAKE``, a ``TOP`` and seven claims of one file, or a
       mix, with both files in one bank in a quarter of the swaps. With no
       doorbells and no back-pressure the last read of ``STATUS.SWAP_BUSY``
       as 1 must come within 64 cycles of the transfer, plus 3 for each array
       beat and 10 for each ``CLAIM`` or ``TOP`` behind another operation of
       its file accepted by then. Claim results are checked against the model
       replayed in address order, then the map, both lines and claims through
       both slots
   * - ``swap_bound_stretch``
     - 8 swaps held by a master: ``rready`` low behind array reads or behind
       claims, ``bready`` low behind array writes, and write data withheld.
       The back-pressure is lifted 100 cycles after the swap's bound, and the
       last busy read must come within that bound counted from the lift.
       Doorbells reach the file that moves into the first slot during the
       swap, both lines must keep their levels until it ends, and the map,
       lines and claims through both slots are checked afterwards
   * - ``swap_line_backlog``
     - 16 swaps of two files in different banks while a doorbell to every
       other file of both banks runs through the end of the swap, in turn or
       one bank after the other, and eight ``THRESHOLD`` writes whose late
       data holds the swap open toggle eight more lines. Up to 15 accepted
       doorbells still have their lines low when the swap ends. Both lines
       keep their levels during the swap and must show their new files 16
       cycles after the first read of ``STATUS.SWAP_BUSY`` as 0, plus one
       cycle for each file of the bank that can be taken ahead (below)
   * - ``swap_line_queue``
     - 8 swaps of the file of one bank with the highest local index among
       guest files, with a file of another bank or a lower file of the same
       bank. The swap is held open by late write data until timer releases
       of 30 held files of that bank (``TIMER`` 150, ``PRESCALE`` 0) and
       doorbells to 31 more, all with lower local indices, raise their lines
       together. Each moved line must show its new file within 16 cycles of
       the first read of ``STATUS.SWAP_BUSY`` as 0 plus one for each file of
       its bank that can be taken ahead of it. Every file that the test
       changes changes level once in a round, so these are the partner when
       it sits in the same bank and each changed file of the bank whose line
       had not shown its new level by the last busy read. Each counts once
       however often the bank takes files, because the round robin takes it
       at most once ahead of the moved file
   * - ``line_fair_bank``
     - local file 63 of a bank made deliverable by a doorbell while lower
       files of the bank change level. In the first two rounds a swap of
       local files 0 and 1, held open by late write data, holds back the
       changes that doorbells give both files (only file 0 in the second
       round, where doorbells to local files 2 and 3 follow the one to file
       63). The line must rise within 16 cycles of the doorbell's handshake
       plus one for each of those files, and no line of another lower file
       may change until it rises. In the four others
       ``THRESHOLD`` writes of 1 and 0 flip local files 2 and 3 as well, the
       timer windows of local files 4 to 62 are opened so that they fall due
       in one comparison sweep, and the stream pauses until a read of every
       file shows that its operations have finished. The doorbell follows
       the first timer release seen. Doorbells and writes resume at once,
       reads once the doorbell is answered. The line must rise within 16
       cycles of the doorbell's handshake (or its response behind earlier
       doorbells), plus the queue wait that the stream may cause and
       ``FILES_PER_BANK - 1``, and at most ``FILES_PER_BANK - 1`` changes of
       other lines of the bank may be seen from 16 cycles after the
       handshake until it rises
   * - ``line_fair_swap``
     - eight swaps of the guest file with the highest local index of a bank
       with a file of another bank, while doorbells, claims and
       ``THRESHOLD`` writes keep local files 0 to 3 changing. Late write data
       holds each swap open until the first timer release of the files in
       between is seen. The moved line must show its new file within
       ``15 + FILES_PER_BANK`` cycles of the first read of
       ``STATUS.SWAP_BUSY`` as 0, with at most ``FILES_PER_BANK - 1``
       changes of lower files of its bank seen from two cycles after that
       read, and the partner's line must show within 16
   * - ``line_rescan_chain``
     - claims to the lowest 3, 7, 15 or 63 files of a bank (3 or 7 at mid
       size) start together, each emptying its file, so that their rescans
       and line changes follow one another. Each file holds one identity for
       its claim and, in two further forms, 1 or 3 identities in higher words,
       which ``CLEAR_PEND`` writes started with the claim remove, so that a
       rescan can find its word emptied. A doorbell to the idle, unmoderated
       file with the highest local index comes at every offset from the
       claims until the chain has settled, one cycle apart for 48 cycles and
       then 5 apart. Its line must rise within the bound below, and every
       claim result and line is checked against the model
   * - ``swap_claim_clear``
     - 16 swaps written right after eight ``CLAIM`` reads alternating with
       eight ``CLEAR_PEND`` writes on one slot, each claim emptying its word
       and each clear the word after it, so that every claim waits for a
       second rescan. The pattern runs on one slot with both files in two
       banks or in one, on both slots, and with the transfer landing before
       the last pair. With no other traffic and no back-pressure the last
       read of ``STATUS.SWAP_BUSY`` as 1 must come within 64 cycles of the
       transfer plus 10 for each claim behind another operation of its file.
       Each claim result is checked by the scoreboard, and a ledger checks
       that every identity was claimed at most once and is pending afterwards
       exactly when it was neither claimed nor cleared. It covers claims
       and clears of one file racing its rescans
   * - ``power_input_phase``
     - ``i_core_awake``, ``i_wake_ack`` and ``i_qreqn`` changed at a random
       eighth of the clock period: 24 wake handshakes, half of them with the
       line falling before the acknowledge and the acknowledge dropped in
       the cycle after the request falls, and 24 Q-Channel requests, 16 in a
       quiet system that must be accepted (8 stopping the clock, 4 of them
       with a core that has an asserted line falling asleep while it is
       stopped) and 8 behind a stream of doorbells that must be denied.
       ``o_qactive`` is checked right after each fall of ``i_core_awake``
       with a line asserted, and every response is counted in edges from the
       edge that first samples its input
   * - ``wired_route_map``
     - 600 random ``ROUTE`` writes, refused ones among them, 200 ``CORE_SET``
       writes, every entry read back, indices out of range and misaligned
       addresses of both windows, ``WIRED_DROP_COUNT`` cleared
   * - ``wired_edge_all``
     - all 256 edge sources rise in one cycle, each to its own file, and each
       identity is claimed exactly once with no line rising again afterwards.
       Then 16 single edges, half of them shorter than a cycle, measured
       against the 28-cycle bound
   * - ``wired_level_rearm``
     - a level source claimed and completed six times while its input stays
       high (half the completions written to another slot's page), three
       completions that match nothing, two sources with one identity ended by
       one ``COMPLETE``, a ``ROUTE`` write and a disable that end a message
   * - ``wired_disabled_inverted``
     - toggles and sub-cycle pulses on 32 disabled sources, an inverted edge
       source enabled with its input high, an inverted level source
   * - ``wired_route_traffic``
     - ``ROUTE`` of one source rewritten every 60 cycles on average among
       three files and a core set while the source and four others fire, with
       refused entries. The scoreboard checks every message as one whole
       entry, the new one for an edge after the write's cycle. The test also
       checks that no claim mixes two entries and that every edge with no
       write from 1 cycle before to 40 cycles after it is claimed from its
       own target
   * - ``wired_drop``
     - edge and level messages steered to an empty core set, counted in
       ``WIRED_DROP_COUNT``, and the dropped level source raised again only by
       its ``ROUTE`` write
   * - ``wired_swap_complete``
     - a level message claimed from a guest slot, the files swapped, and the
       completion written on the old slot's page with the claim result. The
       source, still high, raises its next message into the moved file
   * - ``wired_mixed_random``, ``wired_mixed_random_s1``, ``wired_mixed_random_s3``
     - 48 edge, level and steered sources with doorbells and claims on 24
       slots for 30,000 cycles with back-pressure, one steered source per
       core set. Besides the scoreboard, a ledger flags every set made after
       the last claim of its identity that is not pending at the end. With
       seeds 1 and 3 a file holds many unsettled messages of one identity
       across its claims
   * - ``steer_burst_wake``
     - eight steered edges in one cycle to a set of four sleeping cores. All
       reach one core and exactly one wake handshake runs
   * - ``steer_round_robin``
     - 19 messages of one steered source: round robin over four awake and
       over two awake members, the picked core kept with none awake, and two
       waking cores served in turn from the pointer
   * - ``steer_sleep_race``
     - the protocol models' case: every member falls asleep as the line of
       the first message stands, before its wake request, and the next
       message of the same source follows at once. It must go to the sleeping
       core with the line, and only that core is woken
   * - ``steer_membership_backlog``
     - six steered edges to an empty core set during initialization, behind
       48 fixed-file messages that fill one bank's queue while the banks take
       nothing from their queues, and the set's members written before
       initialization ends. Each message must be claimed once from a new
       member or dropped, and ``WIRED_DROP_COUNT`` must equal the drops
   * - ``wake_handshake``
     - four wake handshakes, one with the line falling and one with the core
       waking before the acknowledge, measured against the 2-cycle bounds.
       Then a reset with the acknowledge high, accesses in the first cycle
       after it, and no request until the old acknowledge falls, and a
       request withdrawn by a reset that the power controller acknowledges
       after it
   * - ``q_race_doorbell``
     - a quiescence request with a doorbell shown from 4 cycles before to 4
       cycles after the acceptance seen in a quiet system. The doorbell is
       accepted once and claimed, before or after the quiescence
   * - ``q_sleep_after_accept``
     - quiescence accepted with an asserted line on an awake core, which then
       falls asleep with the clock stopped. ``o_qactive`` restarts the clock,
       and the wake request follows the exit
   * - ``q_line_race``
     - the protocol models' case: a quiescence request sampled from 3 cycles
       before to 3 cycles after the line of a sleeping core rises. Every
       request must be denied, and the core is woken
   * - ``q_level_race``
     - an enabled level source rising in each cycle from 4 before to 4 after
       the acceptance, with a clock controller that samples ``o_qactive`` only
       after clock edges. The line must rise within 60 cycles of the input
   * - ``q_swap_race``
     - a quiescence request 0 to 7 cycles after a ``SWAP`` transfer. The
       request right after the transfer must be denied, and the lines must
       show the swap
   * - ``q_count_window``
     - quiescence accepted with a count-only window open and denied with a
       running timer, then the count release
   * - ``q_stopped_edge``
     - edge pulses of one cycle and of less than a cycle while the clock is
       stopped. Each raises ``o_qactive`` and is delivered after the restart
       within the 28-cycle bound
   * - ``q_stopped_gap``
     - ``o_qactive`` in every cycle from the input change or the first cycle
       of the transfer's valid until the line has the level that the model
       gives: edge and level sources while quiescent with the clock running,
       a doorbell, ``THRESHOLD`` and ``DELIVER`` writes that move the line,
       and the doorbell that brings a moderated file to its ``COUNT``
   * - ``wake_qactive_open``
     - 4 rounds in which the block is quiescent with the clock running and
       a core with an asserted line sleeps for 3 cycles. ``o_qactive`` must
       be high in every cycle of the wake request, also once the core is
       awake again, and the quiescence must hold. The clock is stopped in the
       first cycle with ``o_qactive`` low, which must come after the request
       has fallen, and ``o_qactive`` must stay low while it is stopped. Then
       back-to-back Q-Channel requests during a handshake of 70 cycles, each
       of them denied within the answer bound while the request is open,
       until one is accepted after the handshake
   * - ``wake_late_ack``
     - a request withdrawn by a reset and acknowledged after initialization,
       with the acknowledge sampled from 2 edges before to 2 edges after the
       edge at which a new request of the core rises, twice at each offset.
       At offset -2 the request must wait until the acknowledge has left the
       view, at -1 and 0 it must be high for 1 and 2 cycles, and at +1 and
       +2 it takes the acknowledge as its own. The late acknowledge does not
       wake the core, so it must be requested again and woken exactly once,
       and its identity must still be claimed. A late acknowledge of one
       cycle at offset -1 or 0 makes an assertion of ``bc_power`` fire,
       although the outputs are right, so the test is a known issue
   * - ``power_short_sleep``
     - 48 sleeps of a core with an asserted line, from a random eighth of the
       cycle and one eighth to 3 cycles long, 12 of them while quiescent with
       the clock stopped. ``o_qactive`` is checked right after each fall. A
       sleep that no clock edge samples must raise no request, one sampled
       by 3 edges or more must raise one, and every request must stay open
       with ``o_qactive`` high until the acknowledge, which comes at a random
       eighth
   * - ``idle_bank_min``
     - ``BANK_IDLE`` 1 with wired messages and claims that empty their words
       in a quiet system, so each rescan starts in a stopped bank
   * - ``idle_all_units``
     - traffic of every kind (doorbells, claims, edge, level and steered
       messages, a moderated file, a swap and sleeping cores), then the idle
       measurement and a quiescence request that must be accepted. Cores 40
       and 41, the members of the steered set, never sleep, because the
       test does not set the steering window (see Results)
   * - ``window_edges``
     - ``MODERATION`` and ``SLOT_FILE`` at the last file and at indices past
       it up to 1,023, which must answer ``PSLVERR``, read 0 and change no
       entry. ``SWAP`` writes naming slots past the last one (refused at the
       mid and reduced sizes, where the 9-bit fields can name them), the same
       slot twice or a host slot, then a swap of the last guest slot with slot
       1 with bits outside the slot fields set, checked by claims through both
       pages
   * - ``decode_edges``
     - legal doorbells, ``SET_PEND``, ``RESTORE``, ``CLAIM`` and ``TOP`` at
       page-aligned addresses at and above ``NUM_FILES * 0x1000``, with each
       address bit above the decoded pages set alone, must answer DECERR and
       set nothing. Identities at the edges of words (1, 2, 63, 64, 65, 127,
       128 and the last three words' edges) on the first and the last file
       are claimed in order, and identities from ``NUM_IDS`` up are dropped.
       ``THRESHOLD`` 1, 2 written with bits above the field, the last
       identity and ``0x400``, and the last word of every array as a FIXED
       beat and at the end of a 16-beat ``TAKE``
   * - ``swap_window_write``
     - 16 swaps held open by late write data, each with a file held one set
       short of ``COUNT`` and a file held by its timer. During the swap a
       second ``SWAP`` write must be refused, ``SWAP`` must read busy with the
       two slots, a doorbell reaches the first file and both ``MODERATION``
       registers are
       written: the count lowered and the second file's best made urgent, or
       in every other round its timer left to run out inside the swap, or in
       one round in four stricter limits. Both lines must keep their levels
       from the fourth cycle after the transfer until the last busy read, and
       show the moved files within ``15 + FILES_PER_BANK`` cycles of the first
       idle read (or by the timer bound), or stay low for 200 cycles. Each
       file's ``THRESHOLD`` must then read back through its new slot
   * - ``random_stall_1``, ``random_stall_2``
     - 30,000 cycles of doorbells, illegal accesses of both ports, every
       register operation, claims and completions on 24 files, with the B and
       R channels of both ports held off together for 20 to 420 cycles at a
       time (half of the stalls leave one channel open), and the error
       counters read and cleared meanwhile
   * - ``random_ecc_kinds_1``, ``random_ecc_kinds_2``
     - the traffic of ``random_stall`` with 40 injections of every kind:
       single and double errors in the pending word, its check bits, the
       enable word and its check bits, pairs across the two words and bit
       numbers that flip nothing, with ``ERR_STATUS``, ``ERR_CE_COUNT`` and
       ``ERR_UE_COUNT`` cleared at random. Once an injection has landed the
       traffic pauses and the hot files are read out
   * - ``err_loc_partial_clear``
     - single errors and a double error found in turn in one bank, with
       ``ERR_STATUS`` cleared one bit at a time. ``ERR_LOC`` must keep the
       first error while either status bit is set, read 0 once both are
       clear, and then record the next error. Twice, with the first error in
       the pending word and in the enable word, and the counts checked at the
       end
   * - ``mod_saturation``
     - a count-only window open for 4,116 and 4,296 ticks, then ``TIMER``
       4,000 written, and a timer-only window that has counted 17, 20 and 31
       sets, then ``COUNT`` 15 written. Each write must release the file
       within its bound, so the tick and set counts of a window must not
       wrap
   * - ``mod_count_openers``
     - windows with ``COUNT`` 1 opened by ``SET_EN``, a ``THRESHOLD`` drop, a
       ``DELIVER`` write, a ``PENDING`` write and an ``ENABLE`` write, which
       count no set, and a window with ``COUNT`` 2 closed by a threshold and
       reopened after one set. Each must stay held for 200 cycles and be
       released within ``16 + FILES_PER_BANK`` cycles of the masked doorbell
       that reaches ``COUNT``
   * - ``q_released_timer``
     - Q-Channel requests in a quiet system with a timer window released by
       its timer or by a ``COUNT`` write, which must be accepted, and with a
       held timer window, one of them with an urgent best identity, which
       must be denied
   * - ``q_open_transfers``
     - 30 Q-Channel requests lowered 0 to 9 cycles after the start of an
       APB ``MODERATION`` read, after the address of a register write whose
       data comes 40 cycles later, or after the address of a ``TOP`` whose
       R channel is held off. The last two must be denied. An accepted
       request must come after the APB transfer, and every transfer must
       complete once the request has ended
   * - ``q_apb_hold``
     - 42 Q-Channel requests, each met by a ``STATUS`` read whose setup phase
       starts from 3 cycles before to 10 cycles after the edge that first
       samples ``i_qreqn`` low. The APB master allows the read no wait state
       outside the hold of the request, so a read that meets the hold must be
       answered in the first cycle in which ``o_qdeny`` or, after an
       acceptance, ``o_qacceptn`` is high. Both kinds of hold must be met
   * - ``q_reset_request``
     - six resets with ``i_qreqn`` held low, with the block quiescent, the
       request still open or the request denied by a held doorbell response
       when reset begins. ``o_qacceptn`` must stay high,
       the request must be denied within 6 cycles of the end of reset and
       stay denied until ``i_qreqn`` rises, and the block must then
       initialize, take a doorbell and a claim, and accept a request when
       idle
   * - ``long_bursts``
     - erroneous doorbell and register port bursts of 17 to 256 beats, INCR,
       FIXED and WRAP, inside and above the decoded pages, among legal
       doorbells and ``SET_PEND`` writes. Every beat must be taken, every
       read must return ``arlen + 1`` beats of data 0 with the error, and
       each transaction must get its response
   * - ``wired_last_entries``
     - the last source routed to the last identity of the last file, then
       steered through the last core set to the last slot of the last core,
       as an edge and as a level source completed through slot 0's page.
       ``ROUTE`` and ``CORE_SET`` writes past the last index must not reach
       source 0 or set 0
   * - ``wired_swap_level``
     - 12 swaps of a guest file whose level source was just claimed, with
       the ``COMPLETE`` accepted on the old page before the ``SWAP``
       transfer and its data held until the swap has begun. The next message
       of a source still high must land in the moved file and be claimed
       through its new slot, and a source that fell raises none
   * - ``swap_wired_random_1``, ``swap_wired_random_2``
     - 30,000 cycles of swaps among the guest slots of four cores every 150
       to 450 cycles, random ``MODERATION`` writes with timers, ``TOP``
       reads, doorbells, 24 edge and level sources on the guest files and one
       steered source to host slots, with claims and completions. Moderation
       is then turned off, the claims and completions end before the level
       inputs fall, and a ledger flags every set made after the last claim of
       its identity that is not pending at the end
   * - ``reset_wired_state``
     - six resets with a claimed level message outstanding, an edge input
       held high and a held timer window, half of them during a swap held
       open by late write data. ``ROUTE``, ``MODERATION`` and ``SLOT_FILE``
       must read their reset values and no line may rise. Routed again, the
       level source still high must raise a new message, and the edge source
       enabled while high none until its next rising edge
   * - ``steer_rule_small``
     - one steered source to a set of up to four cores that includes the
       last core, at the size built: round robin over the awake members, two
       members asleep, none awake, and one member woken anyway by its
       asserted host line. The test works out each pick from the rule of the
       interface specification and compares it with the model's, and the
       scoreboard compares the model's with the design's
   * - ``swap_power_random_1``, ``swap_power_random_2``
     - 30,000 cycles of swaps among the guest slots of four cores, random
       ``MODERATION`` writes with timers, doorbells, claims and completions,
       with cores falling asleep at random and woken by the power controller,
       and a Q-Channel request every 100 to 500 cycles, some in quiet
       stretches. Every value comes from the scoreboard and the power checker
   * - ``mod_write_glitch``
     - a held file whose urgent best identity asserts its line, after 2 to 4
       counted sets. A ``MODERATION`` write then lowers ``URGENCY`` below
       that identity and sets ``COUNT`` to the sets already counted, which
       releases the file at once, so the line must not fall. The other rounds
       write ``COUNT`` alone, lower ``URGENCY`` on a file already released by
       its count, or lower ``URGENCY`` with both limits turned off, and the
       line must not fall either
   * - ``mod_released_rewrites``
     - a file released by ``COUNT`` 2, then one operation that leaves it
       deliverable: ``THRESHOLD`` 0, ``DELIVER`` 1, an ``ENABLE`` or
       ``PENDING`` word and ``MODERATION`` written with their own values,
       ``SET_EN`` of the enabled best, ``CLEAR_EN`` of a masked identity, or
       a claim that leaves an identity. No such operation opens a new window,
       so the line must stay high for 200 cycles
   * - ``sram_counts``
     - ``SRAM_READS`` and ``SRAM_WRITES`` after each of 17 steps of one to
       five operations on one bank, most of them on a file with no enabled
       identity, checked against the forwarding
       rule of the interface specification: a doorbell to a new row, a set
       that is already pending, ``SET_PEND`` and ``CLEAR_PEND`` in the window,
       a read of a row pushed out by four others, ``RESTORE`` of 0, ``TAKE``
       of an empty word, ``CLEAR_EN`` and ``ENABLE`` reads that leave their
       rows as they are, a single-bit error written back once and not found
       again, and claims with and without a rescan. The sequence runs with
       ``BANK_IDLE`` 255 and again with ``BANK_IDLE`` 1, so that the bank
       stops its clock between operations and the counts must not change
   * - ``init_settings``
     - ``MOD_PRESCALE``, ``MODERATION``, ``INJECT``, ``ERR_CTRL`` and a
       ``SWAP`` of two guest slots written while the banks initialize. The
       swap must end within 64 cycles of its transfer, ``INJECT`` must stay
       armed through initialization and land on the first write after it,
       which a read out of the SRAM must find as one corrected error, claims
       through the swapped slot must name the moved file, and the file with
       ``COUNT`` 2 must stay low after one set and rise after the second
   * - ``mod_set_kinds``
     - a window with ``COUNT`` 2 opened by one doorbell, then one more set that
       changes no row: ``RESTORE`` of 0, of bit 0 of word 0 or of the pending
       best, a doorbell or ``SET_PEND`` of the pending best, a doorbell of a
       masked identity or of one above the threshold, and a three-beat
       ``RESTORE`` of 0 with ``COUNT`` 4. Each must release the file within
       ``15 + FILES_PER_BANK`` cycles of its acceptance. Doorbells of identity
       0 and ``NUM_IDS`` and ``SET_PEND`` of identity 0 are not sets, so the
       line must stay low for 200 cycles
   * - ``mod_urgency_edges``
     - a held file with ``COUNT`` 15 whose best identity equals ``URGENCY``,
       lies one below it, or sits at 1 and at ``NUM_IDS - 1``, and
       ``URGENCY`` 0. The line must rise within 16 cycles exactly when the
       identity is below the mark, and stay low for 120 cycles otherwise
   * - ``outstanding_errors``
     - 40 erroneous doorbell writes of four kinds (offset, address, strobe and
       burst length) with B held off, of which exactly 32 must be accepted,
       and 12 erroneous reads and 12 erroneous writes on the register port
       with B and R held off, of which exactly 8 each must be accepted. Then
       ``DB_ERR_COUNT`` and ``REG_ERR_COUNT`` must count every transaction
   * - ``mod_released_rescans``
     - a file with identities 100 and 300 in two words, released by ``COUNT``
       2, released by ``TIMER`` 2, held with both identities urgent, or
       unmoderated. A ``CLAIM``, ``CLEAR_PEND``, ``CLEAR_EN``, ``PENDING`` or
       ``ENABLE`` write of 0, or ``TAKE`` then empties the word of 100, and the
       rescan finds 300. The line must not fall in the 200 cycles after it
   * - ``mod_line_steady``
     - the same four kinds of file with a masked pending identity 80, best 300
       and 310 next in its word, then one operation that changes the best but
       keeps the line asserted: a ``THRESHOLD`` above the best, ``SET_EN`` of
       80, ``CLEAR_EN`` of the best, doorbell, ``SET_PEND``, ``RESTORE`` and
       ``PENDING`` write of better identities, a ``CLAIM``, an ``ENABLE``
       write without the best, or ``MODERATION`` with ``URGENCY`` raised. The
       line must not fall in the 200 cycles after it
   * - ``reset_during_init``
     - six resets that land 1 to ``ROWS_PER_BANK + 3`` cycles after an earlier
       reset, with ``MODERATION`` and ``BANK_IDLE`` written in between. A
       doorbell and a ``TOP`` shown from the first cycle must be accepted in
       the cycle after ``STATUS.INIT_DONE`` reads 1, the settings must read
       their reset values, and every ``PENDING`` and ``ENABLE`` word must read
       0 but for the doorbell. ``reset_during_init_random`` starts from random
       flop and memory contents
   * - ``merge_order``
     - 45 rounds in which reads of one file hold a bank queue while a set of a
       second file's row is queued behind them, then a ``CLEAR_PEND`` or a
       ``PENDING`` write of that row is answered, and then a doorbell sets the
       cleared identity again, or ``SET_PEND``, ``CLEAR_PEND`` and ``SET_PEND``
       follow each other on the register port's write channel. The last set
       must not merge ahead of the clear, so the identity must be pending at
       the end. The test reports the rounds in which the last set was
       accepted before the last read was answered
   * - ``err_loc_both_words``
     - ``INJECT`` with two bits, one in each word of the row (data or check
       bits), a bit number past 143 as the first or second, two bits of the
       enable word, and one bit number named twice. One read out of the SRAM
       must count each word once, record the pending word in ``ERR_LOC`` when
       both words have errors, clear the enable word on a double-bit error
       and raise ``o_err_irq`` only then. A bit named twice flips once, as the
       reference model takes it
   * - ``inject_missing_bank``
     - at reduced size, ``INJECT`` naming each bank number from ``NUM_BANKS``
       to 7. A write to every file must leave it armed and count no error
   * - ``swap_ecc_random_1``, ``swap_ecc_random_2``
     - 30,000 cycles of swaps among the guest slots of four cores with a
       random ``MODERATION`` write at each swap, up to 56 single-bit errors
       injected at random into the banks of those files, ``BANK_IDLE``
       changed among 1, 2, 5 and 32, and quiet stretches in which the banks
       stop and timers run out, under doorbells, claims and completions.
       Every value comes from the scoreboard
   * - ``apb_strobes``
     - writes of ``ERR_CTRL``, ``BANK_IDLE``, ``MOD_PRESCALE``, ``INJECT``
       (not armed), ``MODERATION``, ``ROUTE`` and ``CORE_SET`` with ``PSTRB``
       0 or another value below ``0xF``, each read back whole, a counter
       cleared with ``PSTRB`` 0, and a ``SWAP`` written with ``PSTRB`` 1,
       which must exchange both slots
   * - ``swap_save_random_1``, ``swap_save_random_2``
     - 30,000 cycles in which a guest slot is saved with ``ENABLE`` and
       ``TAKE`` bursts and restored with ``ENABLE``, ``THRESHOLD``,
       ``DELIVER`` and ``RESTORE`` bursts, to the same slot or to the other
       slot of a swap that half of the saves start with, among random
       ``MODERATION`` writes, doorbells, claims and completions on four cores.
       Every value comes from the scoreboard
   * - ``q_race_claim``
     - a Q-Channel request in a quiet system with one transfer shown 4 cycles
       before to 4 cycles after its answer: a ``CLAIM``, a ``SET_PEND``, a
       4-beat ``TAKE``, an APB ``MODERATION`` read, or a doorbell and a
       ``CLAIM`` of its identity in the same cycle. The power checker rules
       on every answer, and each identity must be claimed once, before or
       after the quiescence
   * - ``everything_random_1``, ``everything_random_2``
     - 30,000 cycles of the traffic of ``swap_wired_random`` (16 edge and
       level sources, one of them steered at the mid and full sizes) with
       cores falling asleep and woken by the power controller, a Q-Channel
       request every 200 to 700 cycles, up to 50 single-bit errors injected
       into the banks of the files, and ``BANK_IDLE`` changed among 1, 3 and
       32. The scoreboard, the power checker and a ledger of every
       doorbell and fixed-file message check the run. The cores of the
       steered set sleep and wake like the others, so the test sets the
       steering window of the scoreboard (below) to 48 cycles, and reports
       how many picks it added. Every other request is made under load,
       where it is nearly always denied. The others follow a quiet spell
       of 200 cycles without doorbells, edges, level raises, sleeping cores
       or configuration writes, in which the cores keep claiming and lower
       every level they service, and then up to 100 cycles without claims
       while the ports drain. Running timers, wake handshakes and open
       transactions have ended by then, so most of these requests are
       accepted
   * - ``steer_wake_race``
     - a steered edge to a set of cores 2 and 10, with ``i_core_awake`` of
       one member changed 4 cycles before to 18 cycles after the edge that
       samples the trigger: core 10 woken with both asleep, core 2 put to
       sleep with both awake, and core 2 woken with core 10 awake. A message
       with one member awake first sets the pointer where the old and the
       new inputs give different picks. The message must land in exactly one
       member, the pick of the new inputs for a change 3 or more cycles
       before the edge and the pick of the old inputs for a change 16 or more
       cycles after it. The design takes the new inputs up to 4 cycles after
       the edge. The test runs at the mid and full sizes, which have both
       cores
   * - ``bank_idle_edges``
     - ``BANK_IDLE`` 255, 128, 2 and 1, each with one doorbell to a quiet
       bank and ``BANK_STATUS`` polled after it. The bank must not stop
       before ``BANK_IDLE`` cycles after the doorbell's response, must stop
       within 40 more, and must stay stopped. Then ``BANK_IDLE`` 0 must leave
       the stopped bank stopped, the next doorbell must restart it, and it
       must keep running for 800 cycles
   * - ``complete_extra_bits``
     - a level source still high, claimed and completed four times with bits
       31:25 and 15:10 of the ``COMPLETE`` data set. Those bits are ignored on
       write, so each completion must raise the next message, and a
       completion after the input fell must raise none
   * - ``stopped_bank_bounds``
     - ``BANK_IDLE`` 1 and 24 rounds in which a doorbell and then a
       ``CLAIM`` each find the bank of their file stopped. The line must rise
       within 16 cycles of the doorbell's handshakes and the claim must
       answer within 10 cycles of its address, restart included
   * - ``remote_same_row``
     - doorbells from both doorbell ports to one word in the same cycle and
       back to back, then with claims and back-pressure. ``TAKE`` must hold
       every set, and a remote set that races a claim of its identity is
       claimed exactly once, in either order
   * - ``remote_held_data``
     - a ``REMOTE_EN`` write that completes while a remote doorbell's data
       or address is held back decides the doorbell: SLVERR with nothing set
       and one count after a close, the set after an open
   * - ``remote_close_take``
     - 24 closes of a file under remote traffic to it. After ``REMOTE_BUSY``
       reads 0, a ``TAKE`` must hold every set answered OKAY, the file must
       be empty afterwards and ``REMOTE_ERR_COUNT`` must equal the refusals
   * - ``remote_busy_other_files``
     - the same beside a full-rate remote stream to another file, with
       ``REMOTE_BUSY`` read as 0 within 449 ``STATUS`` reads
   * - ``remote_bank_rate``
     - both doorbell ports on one row and on two files of one bank share one
       operation a cycle, at least 0.45 each, and on two banks each port
       takes at least 0.9 a cycle
   * - ``remote_wired_load``
     - a fixed-file or steered wired message meets one operation from each of
       the three other sources at its bank router, shown from 4 cycles before
       the edge to 19 after it. The line must rise within the wired bound plus
       3 cycles
   * - ``remote_errors``
     - every error of the remote port, a closed file and dropped identities.
       They must count in the remote counters only, errors and drops of the
       doorbell port must leave those alone, and each port must hold 32
       writes with B held off
   * - ``remote_swap``
     - 24 swaps among guest files of every bank while both doorbell ports ring
       them. A closed file keeps its ``REMOTE_EN`` bit and is refused, and
       every answered set is claimed from the file's new slot
   * - ``remote_q_race``
     - a Q-Channel request raced by a remote doorbell from 4 cycles before to
       4 after its answer. No remote ready is high and no transfer accepted
       from edge Q + 2, and the acceptance never falls in a transfer's cycle
   * - ``remote_reset``
     - five resets under traffic on both doorbell ports. ``REMOTE_EN`` reads
       0 after each, and accesses shown during initialization are accepted
       by the cycle after ``STATUS.INIT_DONE`` reads 1, with no ready before
   * - ``remote_held_save``
     - a remote doorbell whose address was accepted while its file was open
       and whose data is held across the close. The ``TAKE`` after
       ``REMOTE_BUSY`` reads 0 must miss it, and it must be refused
   * - ``remote_save_race``
     - a remote doorbell at 24 offsets around the closing write, with the
       file's bank busy. An OKAY set must be in the ``TAKE`` that follows
       ``REMOTE_BUSY`` 0 and a refused one nowhere, and both must occur
   * - ``remote_refusal_order``
     - in 32 rounds, a refusal for a closed file must be answered after an
       older remote doorbell that waits for its busy bank
   * - ``limit_back_to_back``
     - on each doorbell port, 64 doorbells of one device at one a cycle into
       one limiter of rate 1 and burst 4, a tick every 16 cycles, with
       ``LIMIT_TOKENS`` read meanwhile. Some must pass and some be throttled
   * - ``limit_devices``
     - on each doorbell port, 400 doorbells of four devices on four limiters
       of different rates and bursts and of one unlisted device, with random
       gaps and back-pressure and the limiter registers read between them
   * - ``limit_first_match``
     - a device listed by limiters 2 and 5 is limited by limiter 2, 2 of 6
       passing and only ``THROTTLED`` bit 2 set, and by limiter 5 once
       limiter 2 is disabled
   * - ``limit_range_mask``
     - sixteen devices of one masked range share a bucket of 8, so 8 pass,
       and devices outside the range are not limited
   * - ``limit_shared_last``
     - limiter 31 with mask 0 and burst 3 is the shared bucket of every
       device that limiters 0 and 1 do not list. 3 of 10 unlisted doorbells
       pass, the listed ones all pass, and only ``THROTTLED`` bit 31 is set
   * - ``limit_burst_zero``
     - burst 0 throttles all 20 doorbells of its device while another
       device and dropped identities pass. ``o_err_irq`` follows
       ``THROTTLED`` with ``THROTTLE_IRQ``, the bit clears by its own bit
       only, and on the remote port a file closed under throttled traffic
       reads ``REMOTE_BUSY``
   * - ``limit_rate_zero``
     - rate 0 and burst 5 with a tick every cycle: 5 of 30 doorbells pass
       over 200 cycles, ``LIMIT_TOKENS`` reads 0, and a ``LIMIT_CFG`` write
       refills the bucket to its new burst
   * - ``limit_no_match``
     - with 32 enabled limiters of burst 0 for other devices and a disabled
       one of mask 0, 60 doorbells of unlisted devices all pass
   * - ``limit_reset``
     - a reset under traffic on both ports with enabled limiters. Every
       limiter register and ``RATE_PRESCALE`` read 0 after it, and no
       doorbell is throttled
   * - ``limit_refusal_order``
     - six rounds of 40 writes, three on each doorbell port, with 32 held
       open by B and then released. Throttled, passed, dropped, SLVERR and
       DECERR writes and closed-file refusals are mixed, and every response
       must come in address order with the code that the limiter's tokens
       give in that order, which the model must also allow. The counters,
       ``THROTTLED``, ``LIMIT_TOKENS`` and a ``TAKE`` of every file follow
   * - ``limit_remote_closed``
     - eight rounds of 48 remote doorbells from limited devices to open and
       closed files, half with B held. A closed-file refusal must count in
       ``REMOTE_ERR_COUNT`` and take no token, a throttle in
       ``THROTTLE_COUNT`` only. A disabled limiter that matches is passed
       over, a later enabled one is shadowed, and two devices share a masked
       limiter's bucket
   * - ``limit_remote_busy``
     - eight throttled remote doorbells to two files held open by B across
       a ``REMOTE_EN`` write that closes one of them or a third file, with
       ``REMOTE_BUSY`` read as 0. Then a closing write swept from 6 cycles
       before a doorbell of an empty bucket to 10 after, and an opening
       write swept around a doorbell of a bucket with one token. Each doorbell must be refused as closed or decided by its
       limiter as its handshakes and the write's cycle require, with exactly
       one count, and a closed-file refusal must leave the token to the next
       doorbell
   * - ``limit_clear_race``
     - a write that clears ``THROTTLED`` or ``THROTTLE_COUNT`` swept from 4
       cycles before a stream of 10 throttles, one a cycle, to 12 after it,
       on each port. A throttle paired in the write's cycle or later must
       survive the clear, and one shown more than 4 cycles before it must
       not
   * - ``limit_err_irq``
     - ``o_err_irq`` under every setting of ``ERR_CTRL``: low with
       ``THROTTLED`` set while ``THROTTLE_IRQ`` is 0, high while a bit of
       either port is set, low once both are cleared, and beside an injected
       double-bit error with each enable. Every level must be reached within
       8 cycles and kept for 40
   * - ``limit_reset_traffic``
     - four resets in mid-traffic on both ports with limiters armed, a long
       prescale and ``THROTTLE_IRQ`` set. Every limiter register, the
       prescale and ``ERR_CTRL`` must read 0 from the first cycle after
       reset, doorbells of a device that had an empty bucket, held through
       initialization, must pass, and a bucket of one token must refill
       every cycle under the reset ``PRESCALE`` of 0
   * - ``limit_random``
     - both doorbell ports ring from eight devices with errors, drops and
       reads while cores claim, and ``LIMIT_MATCH``, ``LIMIT_CFG``,
       ``RATE_PRESCALE``, ``REMOTE_EN``, ``THROTTLED``, ``THROTTLE_COUNT``
       and ``ERR_CTRL`` are written at random times, for 20,000 cycles
       (12,000 at reduced size). Both ports must throttle and pass
       doorbells. Run with three seeds
   * - ``perf_throughput_dual``
     - ``perf_throughput`` with both doorbell ports ringing every cycle. Each
       must accept at least 0.9 doorbells a cycle
   * - ``perf_remote_latency``
     - 64 remote doorbells on idle files, some into a stopped bank, each line
       asserted within 16 cycles
   * - ``perf_storm_dual``
     - the storm of ``perf_storm`` from both doorbell ports, at most 0.6 SRAM
       reads per doorbell
   * - ``perf_idle_remote``
     - ``perf_idle`` after remote traffic: no SRAM access, running bank or
       ``o_qactive`` in 500 cycles that follow 128 idle ones
   * - ``limit_write_race``
     - writes of a limiter's enable, match, mask and burst that complete from
       4 cycles before to 4 cycles after the later handshake of a doorbell of
       its device, with address and data together, address first and data
       first, on both doorbell ports. A doorbell whose handshakes follow the
       write must be decided under the new fields, one answered within two
       cycles of it under the old ones, and each must leave the token count
       of its side. ``THROTTLE_COUNT`` and ``THROTTLED`` must match
   * - ``limit_quiesce_fill``
     - buckets drained on both ports, a quiescence with the clock stopped, and
       the next full burst must pass, also for a limiter of rate 0. A device
       then floods each port while ten quiescence requests are made. Each must
       be denied, and the device must pass its burst and one token a tick, at
       most and at least that less 2
   * - ``limit_stopped_release``
     - count and timer releases of a moderated file whose doorbell, matched by
       a limiter, finds its bank stopped, on both ports. The line must stay
       low and rise within the bounds of the Moderation section, computed in
       the test and printed with the cycle seen. Two timer settings are also
       rung at every phase of the timer scanner, in ``FILES_PER_BANK``
       consecutive cycles counted from a fixed cycle
   * - ``limit_tick_phase``
     - ``RATE_PRESCALE`` written at a known cycle. Doorbells one at a time and
       back to back away from ticks must pass and be throttled exactly,
       ``LIMIT_TOKENS`` read in tick cycles and two cycles later must show
       each refill, doorbells at -4 to +4 cycles from a tick into an empty
       bucket must pass exactly when their outcome is fixed, and rewrites of
       ``RATE_PRESCALE`` in mid period and in a tick cycle must move the ticks
       as specified
   * - ``perf_limit_isolation``, ``perf_limit_isolation_remote``
     - the isolation target on each doorbell port (see Measurements)
   * - ``perf_limit_throughput``, ``perf_limit_throughput_dual``
     - ``perf_throughput`` and ``perf_throughput_dual`` with every device
       behind a limiter that never runs dry. No doorbell may be throttled
   * - ``perf_limit_latency``
     - ``perf_line_latency`` on both doorbell ports with every doorbell matched
       by a limiter
   * - ``perf_limit_storm``
     - ``perf_storm_dual`` with every device behind a limiter that never runs
       dry
   * - ``perf_limit_idle``
     - ``perf_idle_remote`` after throttled traffic on both ports, with
       ``RATE_PRESCALE`` 3. The drained buckets must be full after the idle
       time, and a quiescence request must then be accepted
   * - ``wired_model_selftest``
     - the wired model and the power checker on their own: route decoding and
       refusals at both sizes, edge and level sources, completion, every step
       of the pick, drops, and scripted port sequences the checker must pass
       or flag
   * - ``model_selftest``
     - the reference model and the scoreboard on their own, without the
       design: decoding, claims, memory errors, moderation windows, the slot
       map and the swap, and scripted handshake
       sequences that the scoreboard must accept or flag, among them reads
       racing the beats of a write burst and writes answered between the
       address and data of another write. For the rate limiters, the
       register decoding, the bucket rule of the sequential model, the
       prescaler, exact and either outcomes of the rate model around ticks,
       configuration writes and the take of the last token, the quiescence
       fill, and throttles and their registers that the scoreboard must
       accept or flag
   * - ``unit_bank``
     - the bitmap bank's own testbench, run by ``make -C dv/unit/bank run``

Cover points
------------

The corner cases of the test plan are written as labeled ``cover property``
statements, and every label starts with ``cp_``. Points that read more than
one unit are kept in the checker ``bc_cover_points`` in ``dv/bind/``, which is
bound to ``bc_top`` and reads the units' nets by hierarchical name. A point
that reads one unit only may also be placed at the end of that unit. Both
kinds sit in ```ifndef SYNTHESIS`` sections, like the assertions, and every
file of ``dv/bind/`` is built into the harness by both simulators.

``make coverage`` counts the points. Verilator's ``--coverage-user`` records
each ``cover property`` as a user point that carries its label and the
hierarchy of its instance, bound checkers included. The check takes every
``cp_`` label from the files of ``rtl/`` and ``dv/bind/``, so a new point is
counted without a list being edited, and sums the hits of each label over its
instances in the merged data. A point fails the check when it has no hit or
is missing from the data, unless ``dv/cover_exclusions.tsv`` names it with a
reason. A row of that file that names no point of the sources or gives no
reason also fails the check. The table printed by the target gives each
point's hits, the number of tests that hit it and the first three of them,
read from the data file of each run.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - point
     - event
     - hit by
   * - ``cp_claim_meets_doorbell``
     - A doorbell and a claim of one file wait at the bank router in the same
       cycle, and the claim returns the doorbell's identity
     - ``same_cycle``, ``claim_pipeline``
   * - ``cp_remote_meets_doorbell``
     - The doorbell port and the remote port offer a set to one bank at the
       bank router in the same cycle
     - ``remote_same_row``, ``remote_bank_rate``
   * - ``cp_remote_closed_refusal``
     - A legal remote doorbell is answered SLVERR, so its file was closed.
       The form of each write is kept from the port's address and data
       handshakes and matched to its response in address order
     - ``remote_errors``, ``remote_held_data``, ``remote_refusal_order``
   * - ``cp_remote_busy``
     - ``remote_set_busy``, the net behind ``STATUS.REMOTE_BUSY``, is high
     - ``remote_close_take``, ``remote_busy_other_files``
   * - ``cp_remote_held_waiting``
     - The power unit holds the ports for a Q-Channel request while a remote
       address or data valid waits with its ready low
     - ``remote_q_race``
   * - ``cp_queue_full``
     - A bank queue holds 8 entries and holds off the router
     - ``bank_full``
   * - ``cp_queue_merge``
     - A set merges into a queued set entry of its word
     - ``same_word``, ``bank_full``
   * - ``cp_queue_sets_max``
     - The head of a bank queue is a set entry whose count is 15, its largest
       value
     - ``queue_merge_limit``
   * - ``cp_swap_sets_every_bank``
     - A swap is in progress while each of the eight bank queues holds a set
     - ``swap_queued_init``
   * - ``cp_qreq_doorbell_deny``
     - A doorbell address or data valid is shown between the sampled Q-Channel
       request and its decision, and the request is denied
     - ``q_race_doorbell``
   * - ``cp_qreq_doorbell_accept``
     - A doorbell address or data valid is shown after the request was
       accepted, while the block is quiescent
     - ``q_race_doorbell``
   * - ``cp_db_write_slverr``
     - A doorbell port write response with SLVERR
     - ``db_errors``
   * - ``cp_db_write_decerr``
     - A doorbell port write response with DECERR
     - ``db_errors``
   * - ``cp_db_read_slverr``
     - A doorbell port read beat with SLVERR
     - ``db_errors``
   * - ``cp_db_read_decerr``
     - A doorbell port read beat with DECERR
     - ``db_errors``
   * - ``cp_reg_write_slverr``
     - A register port write response with SLVERR
     - ``reg_errors``
   * - ``cp_reg_write_decerr``
     - A register port write response with DECERR
     - ``reg_errors``
   * - ``cp_reg_read_slverr``
     - A register port read beat with SLVERR
     - ``reg_errors``
   * - ``cp_reg_read_decerr``
     - A register port read beat with DECERR
     - ``reg_errors``
   * - ``cp_apb_write_error``
     - An APB write answered with ``PSLVERR``
     - ``apb_map``
   * - ``cp_apb_read_error``
     - An APB read answered with ``PSLVERR``
     - ``apb_map``
   * - ``cp_release_count``
     - A moderation window is released because ``COUNT`` sets have arrived
     - ``mod_count``
   * - ``cp_release_timer``
     - A moderation window is released by its timer
     - ``mod_timer``
   * - ``cp_release_urgency``
     - The line of a held file rises because its best identity is below
       ``URGENCY``
     - ``mod_urgency``
   * - ``cp_release_no_limit``
     - A window opens on a file with ``COUNT`` and ``TIMER`` both 0 and is
       released at once
     - ``smoke``
   * - ``cp_window_closed_held``
     - An open window closes, because its file is no longer deliverable, before
       it is released
     - ``mod_urgency``
   * - ``cp_steer_awake_member``
     - A steered message finds an awake member in its core set
     - ``steer_round_robin``
   * - ``cp_steer_waking_member``
     - A steered message finds no awake member but one that is being woken or
       has an asserted line
     - ``steer_round_robin``
   * - ``cp_steer_woken_core``
     - A steered message finds neither, so a sleeping member is picked and
       woken
     - ``steer_burst_wake``
   * - ``cp_steer_empty_set``
     - A steered message finds its core set empty and is dropped
     - ``wired_drop``
   * - ``cp_level_complete_match``
     - A ``COMPLETE`` write matches the outstanding message of a level source
     - ``wired_level_rearm``
   * - ``cp_ecc_forward_read``
     - A single-bit error is corrected in a row read from the SRAM, and the
       next operation on that row takes the corrected row while the first is
       in its read stage
     - ``ecc_forward_stage``
   * - ``cp_ecc_forward_modify``
     - As ``cp_ecc_forward_read``, with the first operation in its modify
       stage
     - ``ecc_forward_stage``
   * - ``cp_ecc_forward_write``
     - As ``cp_ecc_forward_read``, with the first operation in its write
       stage
     - ``ecc_forward_stage``
   * - ``cp_limit_throttle_doorbell``
     - The limiter of the doorbell port refuses a doorbell in its check
       stage
     - ``limit_back_to_back``, ``limit_burst_zero``, ``limit_clear_race``
   * - ``cp_limit_throttle_remote``
     - As ``cp_limit_throttle_doorbell``, on the remote doorbell port
     - ``limit_back_to_back``, ``limit_remote_closed``, ``limit_remote_busy``
   * - ``cp_limit_tick_meets_take``
     - A doorbell takes a token in a tick cycle of its limiter, whose rate is
       not 0, with no fill in that cycle
     - ``limit_devices``, ``limit_stopped_release``, ``limit_random``
   * - ``cp_limit_quiesce_fill``
     - The fill at the end of a quiescence meets an enabled limiter that
       holds fewer tokens than its burst
     - ``limit_quiesce_fill``
   * - ``cp_limit_check_in_cfg_fill``
     - A doorbell paired in the cycle ``W`` of a ``LIMIT_CFG`` write to its
       hit limiter is checked in ``W + 1``, while the write's fill is made
     - ``limit_write_race``, ``limit_random``
   * - ``cp_limit_take_lost_in_fill``
     - As ``cp_limit_check_in_cfg_fill``, and the doorbell takes a token,
       which the fill loses
     - ``limit_write_race``, ``limit_random``
   * - ``cp_limit_enable_at_pairing``
     - A ``LIMIT_CFG`` write completes in the pairing cycle of a doorbell
       that would set and changes the enable of the limiter that is, or
       with the new enable would be, its hit limiter
     - ``limit_write_race``, ``limit_random``
   * - ``cp_limit_match_at_pairing``
     - A ``LIMIT_MATCH`` write completes in the pairing cycle of a doorbell
       that would set and changes whether the doorbell's device matches an
       enabled limiter below which no enabled limiter matches it
     - ``limit_write_race``, ``limit_random``
   * - ``cp_limit_burst_at_pairing``
     - A ``LIMIT_CFG`` write completes in the pairing cycle of a doorbell
       that would set, keeps its hit limiter enabled and changes the burst
     - ``limit_write_race``, ``limit_random``
   * - ``cp_limit_throttled_clear_meets_refusal``
     - A write that clears a ``THROTTLED`` bit completes in the cycle in
       which that limiter refuses a doorbell
     - ``limit_clear_race``, ``limit_random``
   * - ``cp_limit_count_clear_meets_throttle``
     - A write to ``THROTTLE_COUNT`` completes in the cycle in which the
       counter takes a throttle of its port
     - ``limit_clear_race``, ``limit_random``

``dv/cover_exclusions.tsv`` holds no row. Every point is hit in the
``make coverage`` runs of the list (see Coverage).

The eleven points of the rate limiters read the nets of both doorbell ports'
limiters, the pairing cycle of each port and the throttle counters of the
configuration port. The two points of a throttle are kept apart for each
port, and the others are hit on either port. A doorbell *would set* here
when its write is legal and its identity in range, because the remote
port's ``REMOTE_EN`` check comes only in the check stage. In the
``make coverage`` run with the rate limiters (see Coverage), all 53 points
were hit, and each of the new ones by the tests named in the table.
``limit_write_race`` hit each of the five points of a configuration
write 18 to 30 times, ``limit_clear_race`` each clear point 20 times, and
``limit_quiesce_fill`` the quiescence fill 3 times. Together, the three
``limit_random`` runs hit every rate limiter point but the quiescence fill.

The four points of the remote port read only the nets of ``bc_top`` and its
ports, not the inside of ``bc_doorbell_port``. In the ``make coverage`` run of
the list with the remote port (see Coverage), all 42 points were hit, with
``dv/cover_exclusions.tsv`` still empty. ``cp_remote_closed_refusal`` was hit
8 times by ``remote_errors``, 24 times by ``remote_held_data`` and 32 times by
``remote_refusal_order``, once for each refusal that these tests expect. The
random tests, whose remote traffic closes and reopens files, also hit
``cp_remote_closed_refusal``, ``cp_remote_busy`` and
``cp_remote_meets_doorbell``.

Measurements
------------

Each measurement is printed with its target and fails its test when the
target is missed. Latencies are taken with ``rready`` high and no other
operation in the bank. The SRAM counts are the design's own ``SRAM_READS``,
``SRAM_WRITES`` and ``BANK_STATUS``, read through the configuration port.

.. list-table::
   :header-rows: 1
   :widths: 20 52 14 14

   * - test
     - measurement
     - target
     - result
   * - ``perf_throughput``
     - doorbells accepted per cycle over 20,000 cycles after initialization,
       identities uniform over all files with every identity enabled, one
       claim started for every ten doorbells accepted (1,973 claims)
     - at least 0.9
     - 0.987
   * - ``perf_throughput``
     - claims accepted per doorbell accepted over the same 20,000 cycles
     - 0.09 to 0.11
     - 0.0999
   * - ``perf_line_latency``
     - worst cycles from the cycle in which a doorbell's address and data have
       both been accepted to an asserted line, on 64 idle files, 16 of them in
       a stopped bank
     - at most 16
     - 11
   * - ``perf_claim_latency``
     - worst cycles from a claim's address handshake to its response, 32
       single claims
     - at most 10
     - 6
   * - ``perf_claim_latency``
     - the same for 32 pairs of claims to one file accepted in consecutive
       cycles
     - at most 10
     - 9
   * - ``perf_storm``
     - SRAM reads per doorbell over 20,000 cycles of doorbells to identities 1
       to 8 of the host files of cores 8 to 15 (files 32 to 60, one per bank),
       with identity 901 pending and masked in each file, cores claiming at
       their lines
     - at most 0.6
     - 0.0004 (8 reads for 18,858 doorbells)
   * - ``perf_idle``
     - SRAM reads and writes in 500 idle cycles that follow 128 idle cycles
     - 0
     - 0
   * - ``perf_idle``
     - banks running after 128 idle cycles (``BANK_IDLE`` 32)
     - 0
     - 0
   * - ``perf_idle``
     - cycles from a claim's address to its response when its bank had
       stopped
     - at most 10
     - 6
   * - ``perf_throughput_dual``
     - doorbells accepted per cycle on each doorbell port over 20,000 cycles,
       both ports ringing uniform random files, one claim started for every
       ten doorbells accepted on the two ports
     - at least 0.9 each
     - 0.919 and 0.919
   * - ``perf_throughput_dual``
     - claims accepted per doorbell accepted on both ports over the same
       20,000 cycles
     - 0.09 to 0.11
     - 0.1000
   * - ``perf_remote_latency``
     - worst cycles from a remote doorbell's address and data handshakes to
       an asserted line, 64 idle files, some in a stopped bank
     - at most 16
     - 12
   * - ``perf_storm_dual``
     - SRAM reads per doorbell in the storm of ``perf_storm`` driven from
       both doorbell ports
     - at most 0.6
     - 0.0002 (8 reads for 35,268 doorbells)
   * - ``perf_idle_remote``
     - SRAM reads and writes in 500 idle cycles after remote traffic and 128
       idle cycles, and banks running
     - 0
     - 0 and 0
   * - ``perf_limit_isolation``
     - doorbells accepted per cycle on the doorbell port over 20,000 cycles,
       refused ones included. Devices A and B each offer every other
       doorbell to uniform random files, claims run at a tenth of the
       doorbell rate, A is limited to 1 token per 64 cycles with a burst of
       16, and B's limiter adds 40 tokens a tick against B's 32
     - at least 0.9
     - 0.999
   * - ``perf_limit_isolation``
     - doorbells of B not answered OKAY, and sets of A against 16 plus the
       ticks from the fill of A's bucket to its last check
     - 0, and from 14 to 16 plus the ticks
     - 0, and 328 with 312 ticks
   * - ``perf_limit_isolation_remote``
     - the same on the remote doorbell port
     - at least 0.9, 0, and from 14 to 16 plus the ticks
     - 1.000, 0, and 328 with 312 ticks
   * - ``perf_limit_throughput``
     - ``perf_throughput`` with 8 devices, each behind a limiter that never
       runs dry
     - at least 0.9
     - 0.988, none throttled
   * - ``perf_limit_throughput_dual``
     - ``perf_throughput_dual`` with the same 8 devices on each doorbell port
     - at least 0.9 each
     - 0.916 and 0.916, none throttled
   * - ``perf_limit_latency``
     - worst cycles from a doorbell's handshakes to an asserted line, 64 idle
       files on each doorbell port, 16 of them in a stopped bank, every
       doorbell matched by a limiter
     - at most 16
     - 12 and 12
   * - ``limit_stopped_release``
     - latest timer and count release into a stopped bank past the bound of
       the Moderation section, on each doorbell port, with the timer
       doorbells of two settings placed at every phase of the scanner
     - at most 0
     - -2 and -3 on each port (``TIMER`` 1, ``PRESCALE`` 0: the line up to
       79 cycles after the doorbell against 81)
   * - ``perf_limit_storm``
     - SRAM reads per doorbell in the storm of ``perf_storm_dual``, every
       device behind a limiter that never runs dry
     - at most 0.6
     - 0.0002 (8 reads for 35,084 doorbells)
   * - ``perf_limit_idle``
     - cycles with ``o_qactive`` high, SRAM reads and writes in 500 idle
       cycles after 128 idle ones, and banks running, with ``RATE_PRESCALE``
       3 and the buckets drained by throttled traffic refilling
     - 0
     - 0, 0 and 0
   * - ``wired_edge_all``
     - worst cycles from the clock edge that samples a wired edge to the line
       of its idle, unmoderated file, 16 edges, 8 of them shorter than a
       cycle
     - at most 28
     - 19
   * - ``wired_level_rearm``
     - worst cycles from the response of a ``COMPLETE`` to the line of the
       re-armed level source, 6 completions
     - at most 28
     - 17
   * - ``q_stopped_edge``
     - worst cycles from the clock restart to the line, for 4 edges caught
       with the clock stopped
     - at most 28
     - 20
   * - ``wake_handshake``
     - cycles from an asserted line on a sleeping core to ``o_wake_req``, and
       edges from the edge that samples ``i_wake_ack`` high to the edge at
       which ``o_wake_req`` falls
     - at most 2 and at most 4
     - 1 and 2
   * - ``power_input_phase``
     - edges from the edge that samples a change of ``i_core_awake``,
       ``i_wake_ack`` or ``i_qreqn``, placed at random within the cycle, to
       the edge at which the output answers: ``o_wake_req`` rising and
       falling, the Q-Channel answer, ``o_qacceptn`` rising at the exit and
       ``o_qdeny`` falling
     - at most 4, 4, 6, 4 and 4, none below 2
     - 2, 2 to 3, 4, 2 and 2
   * - ``idle_all_units``
     - after traffic through every unit and 128 idle cycles: SRAM reads and
       writes in 500 cycles, banks running, cycles with ``o_qactive`` high
       and cycles with a wake request
     - 0
     - 0, 0, 0 and 0
   * - ``mod_urgency``
     - worst cycles from an urgent doorbell to the line of a held file, 32
       files with ``URGENCY`` 1,023
     - at most 16
     - 10
   * - ``mod_timer``
     - 42 timer releases, closest margin to the earliest and to the latest
       allowed cycle of the specification's bound
     - inside the bound
     - 12 and 4 cycles
   * - ``swap_duration``
     - latest read of ``STATUS.SWAP_BUSY`` as 1 after the ``SWAP`` transfer,
       32 swaps behind single-beat register accesses
     - at most 64
     - 12
   * - ``swap_duration``
     - the same for 32 swaps behind array bursts, against 64 plus 3 cycles a
       beat
     - inside the bound
     - longest 60
   * - ``swap_bound_load``
     - latest read of ``STATUS.SWAP_BUSY`` as 1 after the ``SWAP``
       transfer, behind up to 176 array beats and 7 claims
     - inside the bound
     - longest 60, bound 592
   * - ``swap_bound_stretch``
     - latest read of ``STATUS.SWAP_BUSY`` as 1 after the back-pressure was
       lifted, for the swaps that it held past their bound (``rready`` low
       behind array reads, write data withheld)
     - inside the bound
     - 14 and 36
   * - ``swap_claim_clear``
     - latest read of ``STATUS.SWAP_BUSY`` as 1 after the ``SWAP`` transfer,
       behind eight claims alternating with eight ``CLEAR_PEND`` writes
     - inside the bound
     - longest 68, bound 134
   * - ``swap_line_backlog``
     - latest change of a swapped slot's line after the first read of
       ``STATUS.SWAP_BUSY`` as 0, past 16 cycles plus one for each file of
       its bank that can be taken ahead of it, with doorbells to 118 other
       files of the two banks in flight
     - at most 0
     - -16, with up to 17 files that can be taken ahead
   * - ``swap_line_queue``
     - the same behind timer releases and doorbells of 61 lower files of one
       bank
     - at most 0
     - -15, with up to 50 files that can be taken ahead and the line up to
       7 cycles after the swap
   * - ``mod_bank_stream``
     - latest count, timer and urgent release past its bound behind
       doorbells and ``SET_PEND`` writes to every other file of the bank, from
       ``make -C dv run T=mod_bank_stream``
     - at most 0
     - -81, -86 and -82, the line up to 40, 148 and 39 cycles after the set
   * - ``wired_moderated``
     - latest urgent, timer and count release by edges past its bound, from
       ``make -C dv run T=wired_moderated``
     - at most 0
     - -86, -112 and -86, the line up to 33, 123 and 33 cycles after the
       last edge
   * - ``mod_claim_stream``
     - latest count, timer and urgent release past its bound behind claims to
       every other file of the bank, from ``make -C dv run T=mod_claim_stream``
     - at most 0
     - -322, -344 and -324, the line up to 48, 119 and 45 cycles after the set
   * - ``wired_moderated_steered``
     - latest urgent, timer and count release by steered edges past its
       bound, from ``make -C dv run T=wired_moderated_steered``
     - at most 0
     - -90, -96 and -90, the line up to 33, 123 and 33 cycles after the last
       edge

The rows of ``perf_remote_latency``, ``perf_storm_dual`` and
``perf_idle_remote`` were read from their runs in the ``make coverage`` run
with the remote port (see Coverage), on the full-size Verilator build. The
rows of ``perf_throughput`` and ``perf_throughput_dual`` come from
``make -C dv run T=<name>`` on the full-size harness of the team simulator,
after the claim agent took its rate from the doorbells accepted.

The throughput target states its claim load as a tenth of the doorbell rate,
and both throughput tests check it. The claim agent starts one claim for
every ten doorbells accepted and holds one back only while no line is
asserted, so over the 1,800 or more claims of a run the ratio moves only by
the few claims still open at either end of the window. The band of 0.09 to
0.11 allows a tenth of the load either way, far more than those claims, and
fails a claim load that is further off.

``line_rescan_chain`` bounds each line by the sum that Interrupt lines and
Bank queues of the interface specification give for a doorbell that waits
behind nothing in its own port: 16 cycles, the queue wait of the operations
ahead of it with the rescans that they cause, and one cycle for each other
file of the bank with a line change that can be taken ahead. The test counts
as ahead every operation of the chain that its port accepted by the
doorbell's response and that had not finished when the doorbell was
accepted. A claim has finished once it is answered, and every operation of a
file once the file's line has fallen, because the line falls only when the
file is empty. Each counts 2 cycles, a claim 4 more when a clear of its file
may have entered the bank first, and 2 cycles for each rescan that it can
cause: one for a claim and one more for each clear of its file, and for the
clears of a file in rising word order 3, 2 and 1 of three, or 1 of one. Only
the 14 costliest count. A file of the chain counts as taken ahead while its
line is still high when the doorbell is accepted, because a line that has
fallen has sent the file's only change. The rescans of claims answered
before the doorbell are not counted, although the specification's queue wait
counts rescans still waiting in the bank, so the test's bound is the
stricter one. The worst cases of this sum for the chains of the
test are below, with the trial that came latest.

.. list-table::
   :header-rows: 1

   * - chain
     - size
     - worst case of the bound, cycles
     - latest line, cycles
     - its bound, cycles
   * - one claim to each of 63 files
     - full
     - 16 + 8 x 4 + 63 = 111
     - 21
     - 107
   * - a claim and a clear to each of 63 files
     - full
     - 16 + 8 x 10 + 6 x 4 + 63 = 183
     - 28
     - 182
   * - a claim and 3 clears to each of 15 files
     - full
     - 16 + 8 x 14 + 6 x 8 + 15 = 191
     - 35
     - 187
   * - one claim to each of 7 files
     - mid
     - 16 + 7 x 4 + 7 = 51
     - 17
     - 43
   * - a claim and a clear to each of 7 files
     - mid
     - 16 + 7 x 10 + 7 x 4 + 7 = 121
     - 28
     - 106
   * - a claim and 3 clears to each of 7 files
     - mid
     - 16 + 7 x 14 + 7 x 8 + 7 = 177
     - 33
     - 157

The register port keeps at most 8 claims open, so no more than 8 claims are
ahead, and at mid size the chain has only 7 files. A doorbell with nothing
counted ahead keeps the bound of 16 cycles, and those lines rose 10 cycles
after their doorbells at both sizes.

The rows of the rate limiter tests were read from ``make -C dv run`` of each
test at full size, with the harness built by the simulator. ``perf_idle`` and
``perf_idle_remote`` were run again on the same build and gave the figures
above unchanged.

Coverage
--------

Line and branch coverage is measured by ``make coverage``. The target
builds the harness with Verilator's line and branch points (``COVERAGE=1``)
at two sizes, full and mid, and runs every test of the list that uses the
harness, up to ``COVERAGE_JOBS`` at a time. A test runs at mid size when
``dv/tests/tests.list`` names mid among its sizes, and at full size
otherwise. ``model_selftest`` and ``unit_bank`` do not run the harness and
are left out. With the list as it is, 188 tests run at mid size and 22 at
full size. The two builds start together, with half of ``JOBS`` compiler
jobs each (``COVERAGE_BUILD_JOBS``) to bound their memory beside the other
CI steps, and the tests of a size start as soon as its build ends, longest
first (see Sizes).

Line and branch points belong to source lines, and the mid size keeps every
unit and all eight banks, so both builds have the same points in the RTL.
Each run writes its data file in a folder of its own, and the files of both
sizes are merged with ``verilator_coverage`` into one report. Verilator
names the page of a point after the module and its parameter values (for
example ``bc_apb_cfg__pi2``), which differ between the sizes, so the target
cuts the parameter part off before the merge. Only the SRAM macro models,
whose instances differ between the sizes, then keep points of their own at
each size, and their file is waived. A point is covered when any test
reaches it. Points are counted as Verilator reports them, so the instances
of one generate loop share their points, while instances with different
parameters (the eight banks) have their own.

Before the figures are taken, the points listed in
``dv/coverage_waivers.tsv`` are dropped. A row names a file pattern, a text
and the reason. Every point that starts on a line containing the text is
dropped, and a line that opens an ```ifdef`` or ```ifndef`` section takes the
whole section with it. The text ``*`` drops the whole file. The target fails
when a row matches no line or gives no reason. Note that a row drops both
arms of a branch on its line.

Every test, each of the two figures and the cover point check (see Cover
points) is one check. The figures pass at 90 % or more of the RTL's lines and
of its branches (``COVERAGE_MIN``), after the waivers. The waivers also drop
the checker files of ``dv/bind/``, whose lines are not RTL. The target prints
the table below, the five slowest runs and the cover point table, and closes
with ``N passed, N failed``. The tables are kept in
``$(BUILD)/coverage/files.txt`` and ``$(BUILD)/coverage/covers.txt``, and the
sources with every uncovered point marked are written to
``$(BUILD)/coverage/annotated``.

The table below was measured by ``make coverage JOBS=3`` with the doorbell
rate limiters and their tests, with 188 tests at mid size and 22 at full
size, outside CI. It printed ``213 passed, 0 failed``. Files without a
branch point have a dash.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``bc_apb_cfg.sv``
     - 51 of 51
     - 95 of 96
   * - ``bc_bank_issue.sv``
     - 168 of 168
     - 192 of 192
   * - ``bc_bank_rmw.sv``
     - 23 of 23
     - 28 of 28
   * - ``bc_bank_router.sv``
     - 14 of 14
     - 14 of 14
   * - ``bc_bank_sram.sv``
     - 12 of 12
     - 14 of 14
   * - ``bc_bank_window.sv``
     - 12 of 12
     - 14 of 14
   * - ``bc_coalescer.sv``
     - 19 of 19
     - 34 of 34
   * - ``bc_deliver.sv``
     - 64 of 64
     - 144 of 144
   * - ``bc_doorbell_port.sv``
     - 68 of 68
     - 128 of 128
   * - ``bc_ecc_dec.sv``
     - 6 of 6
     - \-
   * - ``bc_ecc_enc.sv``
     - 3 of 3
     - \-
   * - ``bc_gateway.sv``
     - 15 of 15
     - 21 of 22
   * - ``bc_gateway_route.sv``
     - 8 of 8
     - 14 of 14
   * - ``bc_line_router.sv``
     - 6 of 6
     - 4 of 4
   * - ``bc_moderation.sv``
     - 128 of 128
     - 240 of 240
   * - ``bc_pkg.sv``
     - 6 of 6
     - \-
   * - ``bc_power.sv``
     - 8 of 8
     - 12 of 12
   * - ``bc_rate_limit.sv``
     - 17 of 17
     - 6 of 6
   * - ``bc_reg_fifo.sv``
     - 35 of 35
     - 70 of 70
   * - ``bc_reg_port.sv``
     - 45 of 45
     - 54 of 54
   * - ``bc_reg_read_buffer.sv``
     - 12 of 12
     - 18 of 18
   * - ``bc_remap.sv``
     - 36 of 36
     - 40 of 40
   * - ``bc_select.sv``
     - 22 of 22
     - 40 of 40
   * - ``bc_sram_1rw.sv``
     - 5 of 5
     - 2 of 2
   * - ``bc_steering.sv``
     - 28 of 28
     - 42 of 42
   * - ``bc_sync.sv``
     - 8 of 8
     - 8 of 8
   * - ``bc_top.sv``
     - 4 of 4
     - \-
   * - ``bc_wired_arbiter.sv``
     - 9 of 9
     - 8 of 8
   * - ``bc_word_scan.sv``
     - 5 of 5
     - 8 of 8
   * - total
     - 837 of 837 (100 %)
     - 1,250 of 1,252 (99.8 %)

The figures before the remote doorbell port, in the last CI run in which every
test ran at full size, were 748 of 748 lines, 1,122 of 1,124 branches and all
38 cover points hit. Running tests at mid size lost no line, branch or cover
point. The mid-size tests alone hit all 748 lines, 1,121 branches and 36 cover
points. The saturation of the set count in ``bc_coalescer`` and
``cp_queue_sets_max`` are hit only by ``queue_merge_limit``, and
``cp_swap_sets_every_bank`` only by ``swap_queued_init``, both of which are
listed at full size only, as they were hit only by these tests in the last CI
run as well.

The waivers dropped 410 points: the assertion sections, the macro models,
the default arms of the Q-Channel and swap state decodes, three branches of
the file placement functions that are taken only at reduced sizes, and one
test of the ECC report that is always true at the top level. Of these, 14
points of the SRAM macro models exist at one size only. The two ``cover
property`` statements of ``bc_remap`` were hit 77 and 10,604 times.

Two branches are not reached:

* ``saturate_add`` in ``bc_apb_cfg`` never saturates, because the 32-bit
  error counters would need 2\ :sup:`32` events. A testbench of the
  configuration port at a small ``COUNT_W`` would reach it.
* ``bc_gateway`` never discards a level message at its route stage. This
  needs an APB write that disables a level source's route entry in the cycle
  after the arbiter grants that source.

The target was run three times, first from an empty build folder and then
twice with both builds in place, on 8 cores shared with other work at load
averages of 16 to 83. The measured CPU time is the user and system time of ``make
coverage`` and everything it started.

.. list-table::
   :header-rows: 1

   * - run
     - wall time
     - CPU time
     - load average
   * - both builds and 134 tests
     - 2,168 s
     - 2,718 s
     - 16 to 83
   * - 134 tests, builds in place
     - 970 s
     - 1,023 s
     - 25 to 53
   * - 134 tests, builds in place
     - 824 s
     - 1,218 s
     - 17 to 34

On that machine the full-size build took 1,523 s and the mid-size build
343 s. From the coverage builds, one run of ``random_1`` took 130 s of CPU
time at full size and 10 s at mid size, and one of ``mod_random_1`` 108 s
and 6 s. In the last CI run, with every test
at full size, the target took 947 s, of which 314 s were the build, and
the tests summed 4,619 s, ``random_long`` the longest at 410 s. At mid
size ``random_long`` took 197 s at the loads above.

In the CI run of the design as it is now, with the port queues' head
register, the new tests and 150 tests at mid size, coverage passed all 163
checks in 597 s beside the tests and the proofs, of which 231 s were the mid
build and 558 s the full build. It gave 763 of 763 lines and 1,132 of 1,134
branches, the same two branches missed, and all 38 cover points hit. Only
``bc_reg_fifo.sv`` changed, from 20 lines and 60 branches to 35 and 70. The
waivers dropped 577 points, more than before because the checker files of
``dv/bind/`` grew.

With the remote doorbell port and its tests, ``make coverage JOBS=4`` ran
164 tests at mid size and 15 at full size on 8 cores shared with other work,
with both builds made from scratch, and passed all 182 checks in about 390 s.
The mid build took 89 s and the full build 214 s. It gave 798 of 798 lines
and 1,194 of 1,196 branches, with the same two branches missed, and all 42
cover points hit. ``bc_doorbell_port.sv`` went from 23 lines and 44 branches
to 56 and 100, because its remote instance keeps points of its own for the
check stage and the busy marks (33 lines and 56 branches, all reached).
``bc_apb_cfg.sv`` went from 39 lines and 68 branches to 41 and 74, and every
new point of its remote registers was reached. The waivers dropped 587
points.

With the doorbell rate limiters and their tests, ``make coverage JOBS=3``
ran 188 tests at mid size and 22 at full size on 8 cores shared with other
work, and passed all 213 checks in 485 s (1,320 s of CPU time). The mid
build was in place from an earlier run of the limit tests, and the
full-size build took 283 s. It gave 837 of 837 lines and 1,250 of 1,252
branches, the same two branches missed, and all 53 cover points hit.
Before that change the figures were 802 of 802 lines and 1,206 of 1,208
branches. ``bc_rate_limit.sv`` is new, with 17 lines and 6 branches, all
reached. ``bc_doorbell_port.sv`` went from 60
lines and 112 branches to 68 and 128, and ``bc_apb_cfg.sv`` from 41 and 74
to 51 and 96, and every new point of the two was reached, so no waiver or
exclusion was added. The waivers dropped 735 points. The remote enable
select then moved into the pairing cycle, and in the CI run on that design
``make coverage`` gave 839 of 839 lines, 1,252 of 1,254 branches (the same
two missed) and all 53 cover points.

Gate level
----------

Two targets check the netlists outside the per-landing CI. ``make equiv``
proves every routed netlist of the layout run equal to the RTL, and
``make gate`` runs the full-size netlist of ``make synth`` in the simulator.
Each closes with ``N passed, N failed`` and fails on any miss.

The equivalence checker reads the RTL elaborated at the parameters of the
layout run and the routed netlist as the router wrote it, with its buffers,
resized cells and clock tree. The SRAM macros are compared at their pins. The
claim is made from a reset: every power-up of the netlist behaves at the
outputs as some power-up of the RTL. This form is needed because synthesis
may fix the power-up value of a register without reset that can only ever
load one value. The request register of the doorbell port is such a case.
Its bit behind ``o_req[1]`` is a constant in the netlist, so under a claim
from reset alone the check reports a difference there. In the top each wired
source clocks its own edge capture cell, so the check of the top counts
every wired input as a clock, and glitches on clocks and resets are left to
the timing checks. Only a proof passes. A difference, a run that ends
without an answer and a reference that cannot be written each fail.

The gate-level smoke test builds the top-level harness around the netlist
(``make -C dv build GATE=1``) with the ASAP7 cell models and the macro
models. The checkers that ``dv/bind`` binds into the RTL have nothing to
bind to and are left out. The harness, scoreboard and model are unchanged,
so ``smoke`` checks the netlist exactly as it checks the RTL.

The reset check (``dv/gate/bc_reset_x_tb.sv``) runs the netlist in the
four-state simulator with every flip-flop, clock gate latch and SRAM word
unknown. It holds ``i_rst_n`` low for one clock edge, which is all that the
interface specification asks for, with every input idle, and then runs
through initialization (``ROWS_PER_BANK`` plus 16 cycles) and 32 more
cycles. At every falling clock edge from the first reset edge on, an
assertion checks each control output for X or Z. The outputs checked are
the ready, valid and response outputs of both AXI ports (``bresp``,
``rresp`` and ``rlast``), ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``,
``o_wake_req``, the three Q-Channel outputs and ``o_err_irq``.

Layout runs
-----------

``make pnr`` synthesizes each run with the layout constraints
(``syn/layout.sdc``) and places and routes it with the stock
OpenROAD-flow-scripts flow on ASAP7 under one configuration
(``syn/config.mk``), at 2,222 ps and at both corners. The full design has
about 605,000 cells, far past the specification's limit of 40,000 cells for
a layout in one piece, so the top is laid out at a reduced size, and every
unit whose paths shorten at that size is laid out alone at full size as
well.

The reduced top has one core with its four files of 1,024 identities, one
bank, four wired sources and two core sets (``NUM_CORES=1 FILES_PER_CORE=4
NUM_IDS=1024 NUM_BANKS=1 NUM_WIRED=4 NUM_CORE_SETS=2``). It keeps every unit.
Each file keeps its 16 words of 64 identities, so the selection tree and the
bank pipeline have their full depth, and the bank's 64 rows of 144 bits
still map to two SRAM macros (``fakeram_256x128`` and ``fakeram7_256x32``)
through the RAM wrapper. Both doorbell ports keep their 32 rate limiters at
every size. The units at full size are the selection slice with
its 64-file pick, the slot map with its 512 slots, the route table with its
256-way select, steering over 128 cores, the wired arbiter over 256 sources,
moderation and delivery over the 64 files of a bank, the line router over
512 lines, the power unit over 128 cores, the configuration port, the
doorbell and register ports with their file decode over 512 files, and the
bank router over eight banks. The bank itself has no size parameter and is
laid out whole within the reduced top.

.. list-table::
   :header-rows: 1

   * - run
     - top
     - size
     - cells
     - area (um2)
     - setup slack, ``WC`` / ``BC`` (ps)
     - hold slack, ``WC`` / ``BC`` (ps)
   * - ``top``
     - ``bc_top``
     - reduced
     - 81,314
     - 12,045
     - 253 / 794
     - 60.5 / 1.5
   * - ``select``
     - ``bc_select``
     - full
     - 19,720
     - 2,479
     - 864 / 1,332
     - 26.1 / 10.3
   * - ``remap``
     - ``bc_remap``
     - full
     - 33,745
     - 4,513
     - 456 / 884
     - 69.2 / 8.9
   * - ``route``
     - ``bc_gateway_route``
     - full
     - 42,976
     - 5,240
     - 617 / 1,152
     - 75.4 / 8.7
   * - ``steering``
     - ``bc_steering``
     - full
     - 15,909
     - 1,997
     - 1,051 / 1,192
     - 31.0 / 8.2
   * - ``arbiter``
     - ``bc_wired_arbiter``
     - full
     - 2,487
     - 227
     - 226 / 779
     - 82.3 / 11.6
   * - ``moderation``
     - ``bc_moderation``
     - full
     - 18,805
     - 2,372
     - 850 / 1,073
     - 24.4 / 9.6
   * - ``deliver``
     - ``bc_deliver``
     - full
     - 29,572
     - 3,713
     - 188 / 861
     - 33.2 / 8.9
   * - ``lines``
     - ``bc_line_router``
     - full
     - 10,638
     - 1,169
     - 960 / 1,363
     - 72.7 / 41.1
   * - ``power``
     - ``bc_power``
     - full
     - 3,571
     - 430
     - 925 / 1,110
     - 39.5 / 10.1
   * - ``config``
     - ``bc_apb_cfg``
     - full
     - 6,040
     - 656
     - 544 / 927
     - 32.5 / 8.4
   * - ``doorbell``
     - ``bc_doorbell_port``
     - full
     - 17,819
     - 2,215
     - 768 / 1,027
     - 27.8 / 9.1
   * - ``remote``
     - ``bc_doorbell_port``
     - full, ``REMOTE=1``
     - 21,207
     - 2,629
     - 748 / 1,019
     - 27.9 / 9.1
   * - ``register``
     - ``bc_reg_port``
     - full
     - 27,343
     - 3,554
     - 894 / 1,199
     - 25.3 / 9.8
   * - ``router``
     - ``bc_bank_router``
     - full
     - 2,979
     - 306
     - 587 / 941
     - 71.7 / 10.1

Cells exclude fill, decap and tap cells. Setup slack is worst at the slow
corner and hold slack at the fast one in every run. The figures are printed
by ``syn/layout_figures.py``, which fails on a missing report or section, a
line it cannot read, a negative slack, an unrouted net or a DRC violation.
``make pnr-RUN`` lays out one run alone. Each run leaves its routed
netlist, its constraints and its parameters in ``build/pnr/RUN``
(``TOP.v``, ``TOP.sdc`` and ``params.txt``), and the whole flow's folders
below it. Every run was laid out with the current layout constraints. All
15 rows come from one run of ``make pnr`` on the design with the
configuration port's decodes qualified by their windows. The RTL has changed
since only inside its assertion sections, which synthesis does not read, and
``make equiv`` proved the 15 routed netlists equal to the current RTL.

Run history
-----------

CI
~~

In the two CI runs on fresh clones of one commit (see Results), which
passed in 1,647 s and 1,443 s on 8 cores, the full-size harness build took
37 s and 44 s, the tests at the three sizes 394 s and 338 s, coverage 624 s
and 482 s from its start beside the tests, the proofs 1,397 s and 1,181 s
from their start, and the mutants 207 s and 210 s.

With the remote doorbell port, the bank proofs by induction and the new
tests, one run of ``.ci/run`` on a fresh clone of commit ``2ce263c`` on 8
cores took 1,192 s. The full-size harness build took 27 s (a build step of
26.9 s of CPU time), the 487 test runs 286 s, coverage 364 s from its start
beside the tests, the proofs 1,004 s from their start, and the mutants 156 s.
Every test run, every lint and elaboration check, coverage (183 checks) and
all 56 mutant rows passed. 36 of the 37 proofs passed, and
``bc_bank.row_source_bank1`` stopped at its 600 s of CPU time in PDR after
signal correspondence, so the run failed with 530 passed and 1 failed. The
two ``row_source`` tasks were then given plain PDR beside it (see Formal
proofs) and passed alone in 51 s and 55 s. ``.ci/run`` was not run again.

With per-device rate limiting and its tests, one run of ``.ci/run`` on a
fresh clone of commit ``ab8916a`` on 8 cores passed all 611 checks in
1,000 s: lint and elaboration (5), the 562 test runs, coverage (213 checks),
the 42 proofs and the 64 mutant rows. The full-size harness build took 30 s
(a build step of 30.4 s of CPU time), the tests 410 s, coverage 493 s from
its start beside the tests, ``make formal`` 727 s from its start, and the
mutants 237 s after the proofs. The longest proofs, the three of the
register port and the bank invariants by induction, took 573 s to 727 s of
wall time beside the other steps, each within its 600 s of CPU time. The
five proofs of the rate limiter took 1 s to 26 s.

With the limiter register decodes qualified by their windows, the first-cycle
exclusion of the assertions, the one-cycle reset tests and the proof size of
the testbench, one run of ``.ci/run`` on a fresh clone of commit ``c0748eb``
on 8 cores passed all 641 checks in 1,111 s: lint and elaboration (5), the
592 test runs at four sizes, coverage (217 checks), the 42 proofs and the 66
mutant rows. The full-size harness build took 32 s (a build step of 32.2 s
of CPU time) and the proof-size build step 2.4 s, the tests 591 s, coverage
593 s from its start beside the tests, ``make formal`` 852 s from its start,
and the mutants 222 s after the proofs. The three proofs of the register
port were the last to end, after 840 s to 852 s of wall time beside the
other steps, each within its 600 s of CPU time. The commits after it change
the documents, the comments of the assertion sections and the line of M45 in
the mutant table, and let the one-cycle reset tests take the bench's list of
outputs at their reset values. After them ``make lint``, ``make elab``, the
row M45 and these runs passed again: ``reset_pulse_wake`` at full, reduced
and proof size, ``reset_pulse_swap`` at reduced size, ``reset_pulse_random``
at proof size, ``reset_traffic`` and ``smoke`` at mid and reduced size, and
``reset_during_init``, ``q_reset_request`` and ``limit_reset`` at reduced
size. ``make equiv`` proved the 15 routed netlists equal to the RTL again.

Synthesis
~~~~~~~~~

The worst path of the ideal-clock view runs from a bank's forwarding window
to the rescan flags of its selection slice. The path from the register
port's write data queue through the bank router to a coalescer missed the
clock by 124 ps until every queue of ``bc_reg_fifo`` kept its oldest entry
in a head register, so that the consumer reads a flop instead of a mux on
the read pointer. Depth, order and every latency of the queues are
unchanged. The layout estimate's latest path runs from ``mark_r`` of
``bc_deliver`` to the combinational ``o_qactive``. The ideal-clock view has
moved by up to about 200 ps between runs after small changes far from its
worst path.

With the remote doorbell port the first design missed the clock by 301 ps,
from the remote port's push register through the file's enable select and
the bank router into the bank queue counters, so the check got a stage of
its own (+104 ps). Letting the remote port pair a doorbell in the cycle in
which its skid entry moves up, which the throughput target needed, brought
the router's ready into the pairing logic and the slack to -86 ps on the
path from the register port's write queue through the router to a
coalescer. A spare entry behind the skid entry lets the pairing wait on
flops alone. The design then meets the clock with 24.6 ps with ideal clocks
(worst path within the configuration port's corrected error counter) and
9 ps by the layout estimate (slot map to ``o_qactive``).

With per-device rate limiting, ``make synth`` gives 605,138 cells, 110,537 of
them registers, and an area of 136,866 um2, in 70 s on 4 threads. The design
meets the clock with 48.5 ps with ideal clocks, on a path within the
register port (``rd_txn_r`` to ``wr_txn_r``), and with 8 ps by the layout
estimate, from the slot map (``second_file_r`` of ``bc_remap``) to
``o_qactive``. A report of the same synthesis limited to the new registers
of the doorbell ports, which the target does not write, gave these worst
slacks with ideal clocks:

.. list-table::
   :header-rows: 1

   * - path
     - doorbell port (ps)
     - remote doorbell port (ps)
   * - device match in the pairing cycle, from the address queue count to
       ``check_hit_r``
     - 377.7
     - 428.7
   * - enable select in the pairing cycle, from the APB address through the
       ``REMOTE_EN`` write to ``open_r``
     - none
     - 209.3
   * - check stage, from ``check_valid_r`` through the limiter's take to its
       token counts
     - 737.0
     - 746.1

Every other path from the check stage (``check_r``, ``check_hit_r`` and
``open_r``) has more slack than the one from ``check_valid_r``. The enable
select is the tightest of these paths, because the write decode and the
512-way select of the enables share its cycle.

Once the limiter register decodes of the configuration port were qualified
by their windows, ``make synth`` gave 604,811 cells, 110,537 of them
registers, and an area of 136,881 um2. The design meets the clock with
12.3 ps with ideal clocks, on a path from the register port's write
transaction register (``wr_txn_r``) to the head of bank 0's coalescer, and
with 4 ps by the layout estimate, from the line event marks of a delivery
slice (``mark_r`` of ``bc_deliver``) to ``o_qactive``. Neither path passes
through the configuration port. The same target on the commit before the
change gave the figures above again (605,138 cells, 48.5 ps and 8 ps), so
the loss of margin comes from the way synthesis restructured the design
around the changed decodes, not from a longer path in them. The
configuration port alone, synthesized with the layout constraints, has
336.7 ps of slack after the change against 354.7 ps before, and the reduced
top 175.2 ps, with 55,750 cells.

Layout
~~~~~~

The runs were made one at a time, in calls of ``make pnr-RUN``, and
``syn/layout_figures.py`` then read all 14 of them. The runs took from under
a minute to 5 minutes each, about 30 minutes in all, on 4 cores of a shared
machine, and ``make equiv`` then proved the 14 routed netlists in one run of
280 s.

All 14 runs were made again after the write compare of ``bc_moderation``
changed and the hold margin was set, in three lanes of ``make pnr-RUN`` side
by side on 3 cores each, and took 12 minutes in all. ``make equiv`` then
proved the 14 new routed netlists equal to the RTL in 153 s. After the head
register of ``bc_reg_fifo`` and a rewrite of the settings enable of
``bc_moderation`` (the same logic), the runs ``top``, ``register``,
``moderation`` and ``deliver`` were laid out again, and ``make equiv``
proved those four equal to the RTL in 225 s. The other ten runs hold
neither unit, and their RTL has not changed.
``moderation`` came out identical. The latest path of
``deliver`` (``mark_r`` through the line event choice to ``o_unsent``)
does not pass through moderation, and it came out 72 ps longer than before
the change from a different gate structure of the same logic.

With the remote doorbell port, the runs ``doorbell``, ``router``,
``config`` and ``top`` were laid out again and the new run ``remote`` (the
doorbell port with its remote check) was added, one at a time on 2 cores,
after the last change to those units. ``make equiv`` proved the five routed
netlists equal to the RTL. The other ten runs hold units whose RTL has not
changed. The ``doorbell`` run grew from 3,593 to 4,069 cells, because the
unused remote enable outputs of the local instance are tied off in it.

With per-device rate limiting, the runs ``doorbell``, ``remote``,
``config``, ``power`` and ``top`` were laid out again, one at a time in
calls of ``make pnr-RUN`` on 4 cores, and so was ``register``, because a
local parameter of the register port was renamed. From synthesis to GDS they
took 57 s, 52 s, 37 s, 39 s, 112 s and 74 s. ``register`` came out with the
same figures as before. ``make equiv`` then proved the six routed netlists
equal to the RTL in one run of 49 s, of which the reduced top took 38 s. The
other nine runs hold units whose RTL has not changed since they were last
laid out, because the package only gained new constants and types.

The limiters of each port took ``doorbell`` from 4,069 to 17,819 cells and
``remote`` from 7,515 to 21,207. The reduced top grew from 52,906 to 80,746
cells, 20,589 of them hold buffers. In ``doorbell``, ``remote``, ``power``
and ``top`` the hold repair after the clock tree stopped at the flow's limit
on added buffers, and the repair after global routing added the rest. The
worst hold slack of the reduced top at the fast corner is 3.0 ps, on a path
from a coalescer's head register to the bank's read-modify-write stage,
which is below the 10 ps that the repair aims at. Its worst setup path
(249 ps at the slow corner) runs from the APB address, through six hold
buffers at the input and the configuration port's read select, to
``o_apb_prdata``.

After the limiter register decodes of the configuration port were qualified
by their windows, all 15 runs were laid out again in one call of ``make pnr``
on 4 cores of a machine shared with other work, which took 16 minutes, from
30 s (``router``) to 119 s (``remap``) a run. Only ``config`` and ``top``
hold the changed unit, and the other 13 runs came out with the figures they
had before. ``config`` went from 6,115 to 6,040 cells, with 544 ps of setup
slack at the slow corner against 555 ps before. The reduced top went from
80,746 to 81,314 cells, 22,327 of them hold buffers (12,585 after the clock
tree, where the repair again stopped at the flow's limit, and 9,742 after
global routing). Its worst setup path is the same APB read path, now with
253 ps, and its worst hold slack at the fast corner is 1.5 ps, on the same
kind of path from a coalescer's head register to the read-modify-write
stage. ``make equiv`` then proved the 15 routed netlists equal to the RTL in
one run, the reduced top in 38 s and each unit in at most 29 s.

Formal proofs
-------------

The invariants are proved on the part of the block that holds the state.
``make formal`` drives the bank queues of the bank slices (``bc_bank_slice``)
directly, at the proof size of Parameters (2 files of 64 identities over 2
banks), with every unit of a slice as it is: coalescer, bitmap bank with its
pipeline, window, SRAM wrapper and clock gate, selection, delivery and
moderation. The line router turns the slices' line events into lines. The
ports are proved apart to feed the bank queues as this specification says
(``dv/formal`` holds their harnesses). The bank proofs take every operation
at its entry into its bank queue, and the port proofs show that every
accepted doorbell write and claim read enters that queue as exactly one
operation whose reply comes back in order, so together they give the four
invariants at the ports. Wired messages reach the queues through the
gateway, which is proved on its own (see Wired gateway proof).

The harness is ``dv/formal/bc_formal_bank.sv``, and its tasks are those of
``dv/formal/bc_bank.sby``. Yosys reads the RTL with its SystemVerilog front
end with ``FORMAL`` and ``SYNTHESIS`` defined, so the units' concurrent
assertions are left out and only the checkers of ``dv/bind`` are asserted.
Each bank has one SRAM row of 144 bits at the proof size, below the flop
limit of ``bc_sram_1rw``, so the wrapper's own flop array is proved. The
coalescer depth (``QUEUE_DEPTH``) is 2 at the proof size, the smallest that
the coalescer allows.

The four invariants and ``row_source`` run once for each bank, as the
tasks ``<proof>_bank0`` and ``<proof>_bank1``. A run of one bank builds the
slice of that bank only (harness parameter ``WATCH_BANK``), and the watched
file is taken from it. The other bank's queue, injection, slot writes,
freezes and moderation requests are tied to idle, and its line events are
left out of the line router. The slices share no state, and the inputs that
they share (the idle limit, the moderation tick and the moderation request)
stay free, so the watched file meets every case that it meets beside a busy
second bank, and the two runs together cover both banks. The split leaves
out one case, a line event of the other bank that names the watched file's
slot. A bank sends events only for the slots of its own files until a swap,
which ends the line check, and the scoreboard checks every line in every
test. ``sram_access`` runs on both banks together.

The clock gate is read as its cell model, a latch and an AND gate. Yosys's
``formalff -declockgate`` turns that pattern into a clock enable of every
flop on the gated clock, so one solver step is one clock cycle and every
depth below counts cycles. The gated flops still hold while the gate is
closed. The idle limit of the banks is a free input that may change in any
cycle, so a bank may close its gate after a single idle cycle and open it
again for the next operation, well within every depth.

Checker
~~~~~~~

The tracking logic and the four invariants are one module,
``bc_proof_checker`` in ``dv/bind/``. In simulation it is bound into
``bc_top`` and every property is a concurrent assertion. In a proof the
harness instantiates the same module on the same signals of the slices, and
every property is an immediate assertion of one expression.

The checker follows one watched file and one watched identity. It keeps a
shadow of the file's pending and enable words, its threshold and its
delivery enable, updated by every operation of that file in the order in
which the operations enter the file's bank queue. This entry is taken as the
operation's ordering point. The bank queue is the file's order because the
queue merges a set only into an entry that no other operation of the same
file has passed. A claim's expected result is computed from the shadow when
the claim enters the queue, and the shadow then clears the identity that it
returns. One operation with a reply (``PENDING`` read, ``TAKE``, ``CLAIM`` or
``TOP``) is watched at a time, and its reply is matched by its tag.

.. list-table::
   :header-rows: 1

   * - choice
     - in a proof
     - in a test
   * - watched file
     - free and constant (``i_free_file``)
     - ``+proof_file=N``, or else the file of the first operation queued
       after reset
   * - watched identity
     - free and constant, 1 to ``NUM_IDS - 1`` (``i_free_id``)
     - ``+proof_id=N``, or else the lowest identity of the first set queued
       for the watched file
   * - watched reply
     - any operation with a reply of the watched file, chosen freely
       (``i_free_pick``)
     - every such operation that is queued while no reply is watched

The file of the first queued operation is the file that a test works on
first, and its first set is usually the test's first doorbell, so every test
that sets and claims exercises the checker.

The single-owner rules of a bank are a second module, ``bc_bank_rules``,
bound into every ``bc_bitmap_bank`` in the tests and in the proofs alike.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - proof
     - property
     - checked at
   * - ``nothing_lost``
     - A ``PENDING`` read or ``TAKE`` of the watched word returns the watched
       identity as pending whenever the shadow holds it pending, that is,
       whenever a set of it (doorbell, ``SET_PEND``, ``RESTORE`` or wired
       message) was queued after the last operation that cleared it.
     - the reply of the watched read
   * - ``no_duplicate``
     - A claim returns the watched identity only if it is pending in the
       shadow at the claim's place. The shadow clears it at every claim that
       returns it, and only a set makes it pending again, so no two claims
       return it without a set between them. This includes two claims queued
       in consecutive cycles and a claim queued in the cycle of a set.
     - the reply of the watched claim
   * - ``correct_choice``
     - A ``CLAIM`` or ``TOP`` returns the best pending and enabled identity of
       the shadow below the threshold with delivery enabled, with the file in
       bits 24:16, or 0 when there is none.
     - the reply of the watched claim or top
   * - ``line_bound``
     - Once the watched file's bank queue has been empty and has taken no
       operation for ``15 + FILES_PER_BANK`` cycles (16 at the proof size),
       the line of the watched file equals the shadow's deliverable state,
       so it is asserted within the bound when the file is deliverable and
       never asserted when it is not.
     - every cycle
   * - ``sram_access``
     - Each bank makes at most one SRAM access a cycle: no read while the
       write stage writes, no read before initialization ends, and no access
       while the SRAM sleeps or in the cycle after it wakes.
     - every cycle, both banks
   * - ``row_source``
     - The row in a bank's read stage has exactly one source, the SRAM or a
       forwarded copy. A row read from the SRAM has no copy in the modify or
       write stage or in the window, a copy forwarded from the modify or
       write stage is held there, and the window holds each row at most once.
     - every cycle, in the bank of the run

The checks stop for good once a double-bit injection is armed in the
watched bank, because its repair may rightly set every pending bit or clear
every enable bit of a word. The line check also stops once the watched
file's moderation setting is written with a ``COUNT`` or ``TIMER`` other
than 0, or once any file is frozen or given a new slot for a swap, because
the line then belongs to another rule or another slot.

The line check counts its cycles from the later of the last operation
queued in the bank and the cycle in which the queue became empty. This is
the specification's bound of 16 cycles, with one more for each of the
``FILES_PER_BANK - 1`` other files that may be taken ahead and the time in
the queue added, as Interrupt lines allows, but it starts at
the queue rather than at the port's handshakes. The port's share of the 16
cycles is measured by ``perf_line_latency``.

Auxiliary invariants
~~~~~~~~~~~~~~~~~~~~

The four properties are not inductive on their own, because a state that
no run reaches (a stale copy of the watched row in the window, say) breaks
them in one step. The checker therefore keeps a second shadow of the
watched file, ``issued_r``, updated by the operations of the file as they
leave the bank queue, and asserts the invariants below, which tie both
shadows to every copy of the watched row and file that the bank holds.
Each is one expression, asserted in the same task as the property, and in
every test as one concurrent assertion over the vector ``copy_rule``, whose
failing bits name the invariants by their position in ``copy_rule_e``. The
line invariants are asserted in the ``line_bound`` tasks only, and in every
test. The rules hold while no injection has been armed in the watched bank,
so a test checks them up to its first injection there.

Five line invariants count cycles of rescans (``COPY_LINE_KNOWN``,
``COPY_LINE_RESCAN``, ``COPY_LINE_SETTLED``, ``COPY_LINE_LEVEL`` and
``COPY_LINE_SENT``). They apply only where a bank holds one file of one
word, as at the proof size, where only a claim starts a rescan. At the test
sizes a rescan may start another and the rescans of several files wait on
one request register, so their counts do not hold there (a run of
``random_3`` at reduced size broke ``COPY_LINE_KNOWN`` and
``COPY_LINE_RESCAN`` before they were limited), and these five are vacuous
in the tests. Every other invariant is checked in every test.

The watched row is the row of the watched file and word. A stage holds it
when it is valid, has a row and names that row. The youngest copy is the
value after the read stage's operation when the read stage holds the row,
else the modify stage's result, else the write stage's value, else the
decoded SRAM row. The value that the selection slice has seen is the
decoded SRAM row, or the result of a claim of the file that is still in a
stage. A proof reads the SRAM row from the wrapper's flop array and a test
from the arrays of the macro models. The checker takes the state of each
bank once and selects the watched bank, so the invariants add one
assertion to the harness at every size. With them the full-size harness
built in the simulator's fast form, its build step taking 41 s of CPU
time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - invariant
     - ties together
   * - ``COPY_QUEUE_COUNT``
     - the queue count, the head valid flag, the full flag, the store valid
       bits (a run from the read pointer) and the write pointer
   * - ``COPY_QUEUE_ENTRY``
     - each queue entry and the queue rules: a kind of ``op_kind_e``, a file
       and word of the bank, and the merge flag only on a ``SET``
   * - ``COPY_QUEUE_FENCE``
     - a mergeable entry and every younger entry of its file, which is a
       ``SET`` of another word
   * - ``COPY_QUEUE_ORDER``
     - the shadow of the queue entry and ``issued_r`` with the queued
       operations of the file applied in queue order (merged sets as one)
   * - ``COPY_ISSUED_ID0``
     - identity 0 of ``issued_r``, never pending or enabled
   * - ``COPY_STAGE_ROWS``
     - the operation of each stage: a file of the bank, a row that matches
       its file and word, a rescan or register write in its own form, and
       an SRAM write only with a row
   * - ``COPY_READ_SOURCE``
     - the source data of the read stage, when it holds the watched row,
       and the modify stage's result or the older copies behind it
   * - ``COPY_MODIFY_SOURCE``
     - the input data of the modify stage, when it holds the watched row,
       and the write stage's value or the SRAM row
   * - ``COPY_WRITE_UNCHANGED``
     - the value of a write stage that holds the watched row and does not
       write, and the SRAM row
   * - ``COPY_WRITE_CODE``
     - the check bits of the write stage and its data
   * - ``COPY_WRITE_SCAN``
     - the non-zero, multiple and best-bit flags of the write stage and its
       data, which form the row update
   * - ``COPY_SRAM_CODE``
     - the check bits of the watched SRAM row and its data, after
       initialization
   * - ``COPY_SRAM_READ``
     - the macro output of a read in the read stage and the SRAM row
   * - ``COPY_WINDOW_ROW``
     - every window entry of the watched row and the SRAM row
   * - ``COPY_WINDOW_ONCE``
     - the window entries, which hold distinct rows
   * - ``COPY_YOUNGEST``
     - the youngest copy of the watched row and the word of ``issued_r``
   * - ``COPY_FILE_REGS``
     - threshold and delivery enable of ``issued_r`` and the youngest of a
       register write in the stages and the delivery slice's registers
   * - ``COPY_INIT``
     - before the end of initialization: empty stages and window, no
       sleep, ``issued_r`` at zero, selection state at reset
   * - ``COPY_SLEEP``
     - the wrapper's sleep exit flag, never set, and empty stages and reply
       register while the SRAM sleeps
   * - ``COPY_CLAIM_OLDEST``
     - a claim of the watched file in a stage and that stage's operation (a
       one-bit clear of the file) and the later stages, which hold no
       operation of the file
   * - ``COPY_SUMMARY``
     - the summary bit of the watched word and the value that the
       selection slice has seen
   * - ``COPY_CACHED``
     - the cached bit and multiple flag of the watched word and the value
       that the selection slice has seen
   * - ``COPY_CACHED_LOWEST``
     - the cached word and the summary bits, none set below it
   * - ``COPY_KNOWN``
     - the known flag, the cached valid flag, the summary bits and the best
       identity
   * - ``COPY_RESCAN``
     - the outstanding flag and the rescan request and rescan operations of
       the file in the stages, at most one in all
   * - ``COPY_NEED``
     - the registered rescan need and the known and outstanding flags
   * - ``COPY_RESCAN_WAIT``
     - the cycles that the bank's rescan request has waited, counted up to
       three, and the SRAM sleep, the wake flag and the stages, which drain
       behind it because no operation leaves the queue meanwhile
   * - ``COPY_BEST_IDLE``
     - a known best of a file with no operation in a stage and the best of
       ``issued_r``, which a claim takes
   * - ``COPY_REPLY_TAGS``
     - the tags of the operations with a reply in the queue, the read stage
       and the reply register, distinct and open in the queue rules
   * - ``COPY_OPEN_TAG``
     - the watched reply and its tag, open in the queue rules
   * - ``COPY_OPEN_ONCE``
     - the watched reply and the one place that holds it: a queue entry,
       the read stage or the reply register
   * - ``COPY_OPEN_QUEUE``
     - the expected result of a queued watched reply and ``issued_r`` with
       the older queued operations applied
   * - ``COPY_OPEN_READ``
     - the expected result of a watched read in the read stage and its
       source data
   * - ``COPY_OPEN_REPLY``
     - the expected result of the watched reply and the reply register
   * - ``COPY_OPEN_EXPECT``
     - the expected result and the expected pending bit of the watched
       reply
   * - ``COPY_LINE_LIMITS``
     - the watched file's moderation limits, 0 while the line is checked,
       and a limit write in flight
   * - ``COPY_LINE_SLOT``
     - the slot of the watched file, its own file number until a swap
   * - ``COPY_LINE_EVENT``
     - the line level of the file and the level on its way to ``o_irq``
       (choice, event register or line), when no change is marked
   * - ``COPY_LINE_QUEUE``
     - the quiet count, at most the bound, and an empty queue
   * - ``COPY_LINE_DRAIN``
     - the quiet count and the stages, which hold only rescans from one,
       two and three quiet cycles on
   * - ``COPY_LINE_KNOWN``
     - the quiet count and a best that is known or has a rescan outstanding
       from four quiet cycles on
   * - ``COPY_LINE_RESCAN``
     - the quiet count and the rescan request (no new one after five quiet
       cycles) and the rescans in the stages
   * - ``COPY_LINE_SETTLED``
     - the quiet count and empty stages, no rescan and a known best from
       ``LINE_WAIT - FILES_PER_BANK - 3`` quiet cycles on
   * - ``COPY_LINE_FOLLOW``
     - the level of the file and the deliverable state of the cycle before,
       while the file is unmoderated and keeps its slot
   * - ``COPY_LINE_LEVEL``
     - the level of the file and its deliverable state, once settled
   * - ``COPY_LINE_SENT``
     - the quiet count and the change mark, the choice and the event
       register, cleared in turn within ``FILES_PER_BANK`` cycles more

Assumptions
~~~~~~~~~~~

The free inputs of the harness are the push and operation of each bank
queue, the injection request and pattern, the idle limit, the slot writes,
the freezes, the moderation tick and the moderation requests with their
address and data. Operation data, the tags of operations without a reply,
the register flag of an operation (``from_reg``) and every configuration
value are unconstrained, and a push may change or be withdrawn while the
queue is full. Only the rules below are assumed. Each rule of the bank queue and of the moderation
requests is also a concurrent assertion of ``bc_bank_contract``, bound into
``bc_top`` in every test on the signals between the producers and the
slices, so nothing is assumed that the ports and the configuration unit do
not guarantee.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - assumption
     - reason
     - assertion in every test
   * - a pushed operation has a kind of ``op_kind_e``, a file and a word of
       its bank, and a set counts one
     - the producers (doorbell port, register port and gateway) build every
       operation from a decoded address of the bank
     - ``bc_bank_contract``, ``push_contract``
   * - a pushed operation with a reply carries a tag that has no reply
       outstanding in its bank
     - the register port's read buffer frees a tag only after its reply
       has arrived
     - ``bc_bank_contract``, ``push_contract``
   * - a moderation request names a file below ``NUM_FILES`` that lives in
       the bank it is sent to
     - the configuration unit decodes the file from the address and checks
       its range before it starts a request
     - ``bc_bank_contract``, ``cfg_contract``
   * - reset is asserted in the first cycle only
     - the reset sequence of Reset and initialization. A reset in
       mid-traffic is not part of the proofs, and the tests cover it
     - none needed
   * - the watched file and identity are constant, the file below
       ``NUM_FILES`` and the identity from 1 to ``NUM_IDS - 1``
     - choice of the checker, not a limit of the design
     - none needed

Cuts
~~~~

The tasks of the four invariants cut the inputs below, each because no
auxiliary invariant needs it. Everything else stays free, and the tasks keep
forwarding, set merging, the claim interlock, rescans, light sleep and
initialization.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - cut
     - reason
     - covered by
   * - no injection is armed (``inject_valid`` held at 0), in all four
     - the repair of an injected error may rightly change a row, and a
       single-bit error leaves an SRAM row whose check bits do not match its
       data. The properties already stopped at a double-bit injection. With
       no error there is no scrub write either, so the scrub path is cut with
       the injection
     - ``ecc_single``, ``ecc_double``, ``ecc_double_twice``,
       ``ecc_forward``, ``ecc_forward_stage``, ``random_ecc_1`` and
       ``random_ecc_2``, in which the four properties run and the auxiliary
       invariants stop at the first injection in the watched bank
   * - no moderation request (``mod_cfg_valid`` held at 0), so every
       moderation setting stays 0, in ``nothing_lost``, ``no_duplicate`` and
       ``correct_choice``
     - moderation only delays a line. Neither a reply nor a row depends on
       it
     - the ``line_bound`` tasks, which keep the requests, and the ``mod_``
       tests

Engines and depths
~~~~~~~~~~~~~~~~~~

``sram_access`` is proved by PDR (``abc pdr``) for every depth, and
``row_source`` by two engines side by side, plain PDR (``abc pdr``) and PDR
after ABC's signal correspondence and rewriting (``abc scorr; dc2; pdr``),
of which the first to finish gives the verdict. The run time of either
engine on this harness moves far with small changes of the netlist. On both
banks plain PDR took 472 s for ``row_source`` in an earlier ``make formal``
and ran past 600 s in two later runs, one of them on the harness before the
split. On one bank plain PDR took from 113 s to 502 s, and PDR after signal
correspondence from 46 s to 113 s in four runs. After the remote doorbell
port added one constant to the shared package, PDR after signal
correspondence ran past its 600 s of CPU time on bank 1 in a CI run, while
plain PDR proved bank 0 in 70 s and bank 1 in 68 s alone.

The four invariants are proved by k-induction with Bitwuzla (``smtbmc
bitwuzla``) at an induction length of 6, with every auxiliary invariant
asserted beside the property, so that each is assumed in the steps before
the one it is checked in. The base case covers the first 6 steps, reset
included. ``abc pdr`` runs beside the induction in the same task, and the
first engine with a verdict ends the task. For the design as it is, the
induction gives the verdict. A deliberate test bug that shows within the
first 6 steps (F1) is caught by the base case, and the deeper ones (F2 to
F5, 10 steps and more) by PDR, because a base case deep enough to reach
them took far longer than PDR did.

Bitwuzla and the length were chosen on ``nothing_lost_bank0`` and
``line_bound_bank0``. At a length of 1 both proved in 84 to 100 s of process
time, and at lengths of 3, 4 and 6 in 60 to 71 s, because the longer
induction step is found unsatisfiable sooner. At lengths of 10 and 12 the
base case alone took about 45 s for each step past the seventh, and more
for each further step, so it was stopped. With Yices the step at a length
of 1 was still waiting on its solver after about 7 minutes and was stopped,
and at a length of 4 it reached no verdict within 600 s. Without
``COPY_LINE_KNOWN`` and ``COPY_LINE_RESCAN`` the line induction failed at
every length tried (1 to 5), with a rescan request left waiting in an
unreachable state. PDR alone reached frame 6 of the line task in 6 minutes
and was stopped. The quiet-count invariants of the line (``COPY_LINE_DRAIN``
to ``COPY_LINE_SENT``) carry the line bound from one step to the next, so
the line task needs no induction longer than the others.

Before the auxiliary invariants, the four invariants ran as bounded checks
(``abc bmc3``) and stopped at steps 10 to 23 within 600 s, short of the 36
cycles that the line bound, a claim, its rescan and a line cycle need. PDR
then stopped at frames 4 to 7, and k-induction with Yices failed its
induction step at 12 cycles, because no assertion related the shadow to the
copies of the watched row.

Runs
~~~~

``make formal`` runs every task of every harness in ``dv/formal`` side by
side (``FORMAL_JOBS``, one per core by default), each in
``$(BUILD)/formal/<harness>.<task>``, and closes with ``N passed, N
failed``. The limit, ``FORMAL_TIMEOUT`` (600 s), is CPU time and applies to
each process of a task, so other jobs on the machine slow a proof down but
do not change its verdict. A wall-clock limit of three times as much stops a
task that waits on anything else. A task passes only when SymbiYosys ends
with PASS. A failure, a limit reached or an ending without a verdict fails
it. A failure names its counterexample trace, and a bounded check that
reaches its limit names the deepest step it finished. The limit is set as
a soft limit, with a hard limit 5 s higher for an engine that ignores the
soft one. An engine stopped by SIGXCPU, or by SIGKILL once the task's
processes have used more CPU time than the limit, counts as having reached
the limit. Any other kill, such
as one for lack of memory, is reported with its signal and the CPU time
used. ``make formal-list``
prints the tasks, and CI counts each one as a check of its own, so a proof
listed as a known issue cannot hide the failure of another. Each
harness names its sources in its own ``[files]`` section, relative to
``dv/formal``, so a copy of the tree proves the copy.

The rows of the bank tasks come from one ``make formal FORMAL_JOBS=3`` on
a clean build, on 8 cores that other jobs shared (among them
``make formal-bugs`` with three rows at a time) at load averages of 10 to
15. It passed all 33 tasks in 645 s, the tasks of the other harnesses in 0
to 180 s, and their rows give the figures of the runs described after the
table. A bank task's time is its wall-clock time, and the process time that
SymbiYosys reports for it was 67 to 79 s for each of the eight induction
tasks, 75 s and 153 s for ``row_source`` and 10 s for ``sram_access``. In an
induction task PDR is started beside the induction as the make job server
gives it a slot, and is stopped at the verdict. The eight induction tasks
together take far less CPU time than the six bounded checks that they
replace, which used 600 s each. An earlier ``make formal FORMAL_JOBS=3`` at
an induction length of 1 also passed all 33 tasks, in 1,101 s at the same
load, with the induction tasks at 87 to 159 s.

.. list-table::
   :header-rows: 1

   * - proof
     - harness
     - assumptions
     - engine
     - depth
     - result
     - run time
   * - ``bc_bank.row_source_bank0``
     - ``bc_formal_bank``
     - all of Assumptions
     - ``abc pdr``, and ``abc pdr`` after ``scorr`` and ``dc2`` beside it
     - unbounded
     - proved
     - 51 s
   * - ``bc_bank.row_source_bank1``
     - ``bc_formal_bank``
     - all of Assumptions
     - ``abc pdr``, and ``abc pdr`` after ``scorr`` and ``dc2`` beside it
     - unbounded
     - proved
     - 55 s
   * - ``bc_bank.sram_access``
     - ``bc_formal_bank``
     - all of Assumptions
     - ``abc pdr``
     - unbounded
     - proved
     - 10 s
   * - ``bc_bank.nothing_lost_bank0``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - smtbmc (Bitwuzla) k-induction with the auxiliary invariants, ``abc
       pdr`` beside it
     - k = 6, unbounded
     - proved
     - 70 s
   * - ``bc_bank.nothing_lost_bank1``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - as ``bc_bank.nothing_lost_bank0``
     - k = 6, unbounded
     - proved
     - 59 s
   * - ``bc_bank.no_duplicate_bank0``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - as ``bc_bank.nothing_lost_bank0``
     - k = 6, unbounded
     - proved
     - 100 s
   * - ``bc_bank.no_duplicate_bank1``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - as ``bc_bank.nothing_lost_bank0``
     - k = 6, unbounded
     - proved
     - 101 s
   * - ``bc_bank.correct_choice_bank0``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - as ``bc_bank.nothing_lost_bank0``
     - k = 6, unbounded
     - proved
     - 77 s
   * - ``bc_bank.correct_choice_bank1``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - as ``bc_bank.nothing_lost_bank0``
     - k = 6, unbounded
     - proved
     - 94 s
   * - ``bc_bank.line_bound_bank0``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - as ``bc_bank.nothing_lost_bank0``, with the line invariants
     - k = 6, unbounded
     - proved
     - 112 s
   * - ``bc_bank.line_bound_bank1``
     - ``bc_formal_bank``
     - all of Assumptions and Cuts
     - as ``bc_bank.line_bound_bank0``
     - k = 6, unbounded
     - proved
     - 115 s
   * - ``doorbell.set``
     - ``bc_formal_doorbell``
     - doorbell port rules
     - smtbmc (Boolector) k-induction with lemmas, ``abc pdr`` beside it
     - k = 3, unbounded
     - proved
     - 104 s with Yices
   * - ``doorbell.response``
     - ``bc_formal_doorbell``
     - doorbell port rules
     - as ``doorbell.set``
     - k = 3, unbounded
     - proved
     - 103 s
   * - ``doorbell.after_set``
     - ``bc_formal_doorbell``
     - doorbell port rules
     - as ``doorbell.set``
     - k = 3, unbounded
     - proved
     - 98 s
   * - ``doorbell.read``
     - ``bc_formal_doorbell``
     - doorbell port rules
     - as ``doorbell.set``
     - k = 3, unbounded
     - proved
     - 4 s
   * - ``register.operation``
     - ``bc_formal_register``
     - register port rules
     - smtbmc (Bitwuzla) k-induction with lemmas, ``abc pdr`` beside it
     - k = 2, unbounded
     - proved
     - 328 s
   * - ``register.reply``
     - ``bc_formal_register``
     - register port rules
     - as ``register.operation``
     - k = 2, unbounded
     - proved
     - 326 s
   * - ``register.order``
     - ``bc_formal_register``
     - register port rules
     - as ``register.operation``
     - k = 2, unbounded
     - proved
     - 197 s
   * - ``power.accept``
     - ``bc_formal_power``
     - Q-Channel rule
     - ``abc pdr``
     - unbounded
     - proved
     - 1 s
   * - ``power.answer``
     - ``bc_formal_power``
     - Q-Channel rule
     - ``abc pdr``
     - unbounded
     - proved
     - 1 s
   * - ``power.hold``
     - ``bc_formal_power``
     - Q-Channel rule
     - ``abc pdr``
     - unbounded
     - proved
     - 2 s
   * - ``deliver.choice_bound``
     - ``bc_formal_deliver``
     - slot write rule
     - ``abc pdr``
     - unbounded
     - proved
     - 5 s
   * - ``deliver.one_event``
     - ``bc_formal_deliver``
     - slot write rule
     - ``abc pdr``
     - unbounded
     - proved
     - 4 s
   * - ``deliver.frozen_quiet``
     - ``bc_formal_deliver``
     - slot write rule
     - ``abc pdr``
     - unbounded
     - proved
     - 3 s
   * - ``deliver.choice_order``
     - ``bc_formal_deliver``
     - slot write rule
     - ``abc pdr``
     - unbounded
     - proved
     - 4 s
   * - ``rate_limit.bucket_bound``
     - ``bc_formal_rate_limit``
     - hit vector rule
     - ``abc pdr``
     - unbounded
     - proved
     - 17 s
   * - ``rate_limit.token_pass``
     - ``bc_formal_rate_limit``
     - hit vector rule
     - ``abc pdr``
     - unbounded
     - proved
     - 14 s
   * - ``rate_limit.first_match``
     - ``bc_formal_rate_limit``
     - hit vector rule
     - ``abc pdr``
     - unbounded
     - proved
     - 1 s
   * - ``rate_limit.config_write``
     - ``bc_formal_rate_limit``
     - hit vector rule
     - ``abc pdr``
     - unbounded
     - proved
     - 4 s
   * - ``rate_limit.bucket_model``
     - ``bc_formal_rate_limit``
     - hit vector rule
     - ``abc pdr``
     - unbounded
     - proved
     - 2 s

``bc_formal_rate_limit`` proves the rate limiter (``bc_rate_limit``) alone
at 5 limiters, 4-bit device IDs, 2-bit rates and 4-bit bursts, so that three
of the write and read indices name no limiter. Every input is free and reset
may come in any cycle. The one assumption, the hit vector rule, is that the
hit vector of the check stage is one-hot or 0, which the unit asserts. The
properties are held in ``bc_rate_limit_checker`` in ``dv/bind``, which keeps
its own copy of the table and of every bucket from the writes, ticks and
fills at the unit's ports, and which is bound into every ``bc_rate_limit``
with each property as a concurrent assertion. Both doorbell ports
instantiate the unit, so every test of the list runs the checker on both.

* ``bucket_bound``: over any run of cycles without a ``LIMIT_CFG`` write to
  the limiter or a fill of it, the doorbells that it passes number at most
  its tokens at the start plus its rate times the ticks of the run. In a
  proof a run may start in any cycle, and in a test a run starts in every
  cycle.
* ``token_pass``: a doorbell whose limiter holds a token is never refused.
* ``first_match``: the hit is the lowest enabled limiter that matches the
  device in the copy of the table.
* ``config_write``: a doorbell checked in the cycle after a ``LIMIT_CFG``
  write is decided on the old tokens, the bucket holds the new burst one
  cycle later, and the hit follows the old table in the write's cycle and
  the new one after it.
* ``bucket_model``: the tokens, the refusals, the ``THROTTLED`` bits and the
  read-back values equal those of the copy.

The rows of ``rate_limit`` come from ``make formal FORMAL_JOBS=2
FORMAL_PROOFS="rate_limit.bucket_bound rate_limit.token_pass
rate_limit.first_match rate_limit.config_write rate_limit.bucket_model"``
at a load average near 8, which took 19 s and ended with 5 passed, 0 failed.
The process times that SymbiYosys reported were 0 to 15 s.

The seven tasks of ``doorbell`` and ``register`` were run again with
``dv/formal/run.sh`` once their AXI rule had moved into
``bc_formal_axi_hold``, side by side with other jobs at load averages
between 20 and 35 and with ``FORMAL_TIMEOUT`` at 2,400 s. All seven passed,
the doorbell tasks in 5 to 231 s and the register tasks in 2,031 to 2,120 s.
At that load the register tasks need far more than the 600 s of
``make formal``, and a run of the earlier harnesses under the same load timed
out at 600 s as well.

The doorbell proofs run k-induction with Boolector, which took less CPU time
than Yices. The figures below are the process time that SymbiYosys reports,
the CPU time of the solver that gives the verdict and of the front end. PDR
runs beside it for the same wall-clock time and is stopped, so its time is
not counted. The Yices figures come from ``make formal`` of the doorbell and
register tasks at load averages of 8 to 40, and the Boolector figures from
``make formal FORMAL_PROOFS="doorbell.set doorbell.response
doorbell.after_set doorbell.read"`` at load averages of 35 to 75. Rows F20 to
F23 were caught again with Boolector.

.. list-table::
   :header-rows: 1

   * - proof
     - Yices
     - Boolector
   * - ``doorbell.set``
     - not measured
     - 34 s
   * - ``doorbell.response``
     - 51 s
     - 36 s
   * - ``doorbell.after_set``
     - 42 s
     - 33 s
   * - ``doorbell.read``
     - not measured
     - 1 s

``register.operation`` took 435 s of CPU time with Bitwuzla in one run of
``dv/formal/run.sh`` at load averages of 40 to 75. Its induction step was
still open after 218 s of Yices and after about 330 s of Boolector, and both
runs were stopped, so the register tasks keep Bitwuzla. At k = 1 it passed in
355 s of CPU time, but its base case of one cycle then missed F24, F25 and
F26, which PDR had not found after about 200 s, while the base case of two
cycles catches them, so the register tasks keep k = 2. ``row_source_bank1``
took 83 s of CPU time with its engine in one run of ``dv/formal/run.sh``.
With one more round of ABC rewriting before signal correspondence
(``dc2; scorr; dc2; pdr``), and with signal correspondence and rewriting done
twice (``scorr; dc2; scorr; dc2; pdr``), it was still open after 127 s and
129 s, and both runs were stopped. No cheaper engine or abstraction was found
for the register tasks or for ``row_source``.

Port proofs
~~~~~~~~~~~

Each port is proved alone at the proof size, with its bank side free: the
bank queues' ready, the replies and the hold of a swap or a Q-Channel
request are inputs that may do anything their own contract allows. The
doorbell proofs show that every accepted legal write yields exactly one set
of its decoded file and identity, that ``BRESP`` carries the right id and
code in order and only after the bank queue took the set, that an illegal
write gets its error response and yields no set, and that a read gets
``arlen + 1`` error beats with data 0. The register proofs show that each
accepted read beat queues exactly one bank operation of the right kind, file
and word in address order, and that its read beat carries that operation's
reply with the right ``rid``, ``rresp`` and ``rlast``, which covers every
claim. The power proofs show that a Q-Channel request is accepted only
after two quiet, held cycles, that the ports are held from the second edge
after the request, and that every request is answered within 6 cycles and
every exit or end of a denial within 4.

The assumptions of the port proofs are few, and each is asserted in every
test by ``bc_port_contract`` in ``dv/bind``:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - assumption
     - reason
     - assertion in every test
   * - doorbell port rules: an AXI master holds a valid request and its
       payload until it is taken
     - the AXI4 handshake rule
     - ``a_db_aw_held``, ``a_db_w_held``, ``a_db_ar_held``
   * - register port rules: the same AXI rule, the slot table changes only
       while the port is held and drained, and a bank reply names an open
       read tag of the port, from the bank it was sent to, in a later cycle
     - the AXI4 handshake rule, Guest file swap, and the bank queue's reply
       order
     - ``a_rg_*_held``, ``a_slot_file_still``, ``a_reply_open``
   * - Q-Channel rule: the clock controller moves ``i_qreqn`` only on an
       answer, and may do so in the cycle that shows it
     - Q-Channel
     - ``a_qreqn_fall``, ``a_qreqn_rise``
   * - reset only in the first cycle
     - proof set-up; reset in mid-traffic is left to the tests
     - none needed

The doorbell harness holds the port's rate limiter at 2 limiters
(``NUM_LIMITERS`` of the port), with its table writes, ticks and fills and
the device IDs free inputs, so limiters refuse doorbells in the proofs. The
harness takes each refusal from the limiter as it comes and checks that it
falls only on a doorbell that would set, that the doorbell is answered
SLVERR in its place with no set, and that it retires with ``o_throttle`` and
without ``o_error``. The power proofs also show that the limiters' fill
comes in exactly the cycles whose ending edge raises ``o_qacceptn``.

The harnesses of both ports (``bc_formal_doorbell`` and
``bc_formal_register``) take the AXI rule from one module,
``bc_formal_axi_hold``, with one instance on each of the AW, W and AR
channels. It assumes that a valid that was not taken in one cycle is still
asserted in the next, with the same payload. ``BREADY`` and ``RREADY`` are
free in both harnesses.

The bank proofs take every operation at its entry into its bank queue, and
the port proofs show that every accepted doorbell and claim enters its bank
queue exactly once, before its response, and that each claim returns its
own bank reply in AXI order, so the invariants that hold in bank-queue order
hold at the ports. The port properties are written only as proof
properties, not also as concurrent assertions in the tests.

Delivery slice proof
~~~~~~~~~~~~~~~~~~~~

At the proof size each bank holds one file, so the bank proofs cannot reach
the line event choice among the files of a bank. ``bc_formal_deliver``
proves one delivery slice alone with 4 files a bank, every input free but
the slot write rule. It proves that a waiting change of a file that is not
frozen is sent within ``FILES_PER_BANK - 1`` cycles of others, that at most
one file is sent a cycle and its event carries that file's slot and level,
that a frozen file sends nothing and keeps its change, and that the file
sent is exactly the round-robin choice of Interrupt lines. Its one
assumption, that a slot write goes only to a file frozen in that cycle and
the one before, is asserted in every test by ``bc_deliver_contract`` in
``dv/bind``. The proof covers 4 files a bank. That the same search behaves
alike at 64 files is argued from its structure, not proved.

Wired gateway proof
~~~~~~~~~~~~~~~~~~~

``bc_formal_gateway`` proves the gateway (``bc_gateway`` with its route
table, capture cells, synchronizers, arbiter and queues) and steering
(``bc_steering``), connected as in ``bc_top``, at 4 wired sources, 2 cores
of 2 slots, 2 banks and 2 core sets. Every input of the two units is free:
the wired inputs, the configuration requests with any address and data, the
awake and waking views, the looked-up file, the bank queue's ready and the
completions. Reset may come in any cycle. ``bc_formal_arbiter`` proves the
arbiter alone at 12 sources in 3 groups of 4, because at 4 sources the
gateway's arbiter has a single group.

The capture cell is read as its macro model, two latches with an
asynchronous clear. SymbiYosys makes each latch transparent within its step,
so one step is one clock cycle, and a pulse shorter than a cycle is seen as
a pulse of one cycle, which the cell catches the same way. The gateway
script maps the harness to gates and makes every undefined constant bit a
free input before the proof, because the shift that writes one word of a
core set leaves undefined bits that the proof flow does not accept.

The properties are held in ``bc_gateway_checker`` and ``bc_arbiter_wait``
in ``dv/bind``, bound into ``bc_gateway`` and ``bc_wired_arbiter``, where
each property is a concurrent assertion. Both checkers are bound in every
test. In a proof the harness
instantiates the gateway checker on the same signals and the arbiter
checker stays bound. The gateway checker follows one watched source: in a
proof a free constant source, in a test the source of the first grant after
reset.

The gateway checker decodes each ``ROUTE`` write by the field table and the
rules of Route table in the interface specification, not by the route
table's own decode. A test keeps the entries of all sources from reset, so
the watched entry starts from the accepted writes, and every read of the
window and every message that leaves the route stage is compared with them.
A proof keeps the watched entry alone.

The gateway checker was left out of the full-size harness of the team
simulator for a time, because it then took 6 s to 10 s of the CPU-time limit
of that build's step (see the tool notes, section Build margin). It now
keeps its state in two clocked processes. Full-size builds of the harness
(``make -C dv build``), made with no other full-size build beside them,
gave these CPU times of the build step, each in the simulator's fast form.

.. list-table::
   :header-rows: 1

   * - builds
     - load average
     - without the checker
     - with the checker
   * - one after the other, without first
     - 18 to 27
     - 87.2 s
     - 84.0 s
   * - one after the other, with first
     - 27 to 32
     - 95.9 s
     - 91.0 s
   * - far apart
     - 12 to 52
     - 75.8 s, 95.7 s
     - 91.1 s

The checker adds no cost that stands out from the spread caused by the
load, so the full-size harness includes it again.
With the rewritten checker bound, every run of ``make -C dv list`` at full
size passed with ``make -C dv run`` (134 runs, ``unit_bank`` and
``model_selftest`` aside), as did the 33 wired, steering and random runs at
mid size and the 10 wired runs at reduced size. Three wired runs at reduced
size also passed with ``SIM=verilator``. Coverage was not run again.

The latency and path properties are held in ``bc_wired_path``, which is
bound into ``bc_top`` at every size, as the gateway checker is, and watches
the same source. It follows one message at a time through the message queue and
steering, in a proof a freely picked one and in a test each in turn. With it
bound, ``wired_route_map``, ``wired_mixed_random``, ``wired_last_entries``,
``wired_swap_level``, ``reset_wired_state``, ``wired_init_visible``,
``wired_moderated``, ``swap_wired_random_1`` and ``swap_wired_random_2``
passed at reduced size with ``make -C dv run T=<name>@reduced``. The other
sizes, the other tests and coverage were not run again. On a copy of the
design with F61, the latency assertion fired in ``wired_mixed_random`` and
``swap_wired_random_1`` at reduced size. On a copy with F63,
``wired_mixed_random``, ``wired_route_map`` and ``swap_wired_random_1``
passed, so the path assertion is shown to work by the proof alone.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - proof
     - property
   * - ``arbiter.wait_bound``, ``gateway.wait_bound``
     - A source that requests the arbiter is granted before more than
       ``W - 1`` grants of other sources, with ``W`` the source count
       rounded up to whole groups (12 in the arbiter proof, 4 in the gateway
       proof). A trace at 10 sources in groups of 4 showed a wait behind 10
       grants, which led to the specification's rounded bound. With that bound
       the proof passes at 10 sources as well (run on a copy of the harness
       with its size changed). The count starts again
       when the source stops requesting, as a level source does when its
       trigger falls.
   * - ``gateway.edge_kept``
     - Each rise of the watched source's capture cell is one caught edge.
       The edges caught and not yet granted always equal the edge held in
       the cell plus the one in the request flop, so no edge is dropped or
       taken twice, and every grant of an edge source takes a caught edge.
       In the 4 cycles after a ``ROUTE`` write of the source the count is
       taken from the source again, because the write may drop an edge.
   * - ``gateway.edge_caught``
     - A rise of the trigger of an enabled edge source is held in the cell
       in the cycle it comes, when the rise before it came at least 8 cycles
       earlier and found the source holding nothing, no other source
       requested the arbiter in the 8 cycles before, and the source's
       ``ROUTE`` register was not written in the 4 cycles before.
   * - ``gateway.level_once``
     - A level source is granted only while its synchronized trigger is high
       and it has no message alive. A message is alive from its grant until
       a completion names the file it was set in and its identity, or until
       a ``ROUTE`` write of the source. A dropped message stays alive.
   * - ``gateway.route_whole``
     - The route entry of the watched source is the last write that the
       rules of Route table accept. Each message that leaves the route stage
       for the source carries that entry's ``STEER``, ``IDENTITY`` and
       ``FILE`` or ``CORE_SET`` and ``SLOT``, and only while it is enabled.
       Each bank request is one set of its message's identity in the bank
       and local file of the fixed or looked-up file. In the same task
       (``route_answer``), a window answer carries an error for a write that
       the rules refuse and for no other access, and a read of the watched
       source returns the entry of the accepted writes.
   * - ``gateway.latency``
     - A rise of the trigger of an enabled fixed-file edge source enters the
       bank queue within 12 cycles of the clock edge that samples it, as one
       set of the entry's identity in the entry's file. The gateway and
       steering must be empty (``o_idle`` of both units) in the cycle of the
       rise and the one before, the source must hold no edge and its
       ``ROUTE`` register must have been unwritten for 4 cycles. The count is
       dropped when another source requests the arbiter, when the bank queue
       holds a request back or when the source's ``ROUTE`` register is
       written.
   * - ``gateway.path``
     - Every message leaves steering in the order in which it left the route
       stage, with the source, kind, ``STEER``, ``IDENTITY`` and ``FILE`` or
       ``CORE_SET`` and ``SLOT`` that it took there. A steered message that
       is not dropped looks up slot ``core * FILES_PER_CORE + SLOT`` of the
       core that steering picked. With ``route_whole`` this carries the route
       entry through the message queue and steering to the bank request.

``level_once`` and ``edge_caught`` are proved together with lemmas that the
harness asserts in the same run. ``edge_caught`` takes the count of
``edge_kept``. ``level_once`` takes that the message queue agrees with its
credits and that its head register holds the entry at its read pointer,
that the checker's view of the trigger is the gateway's
synchronizer, that the watched source's level messages in the route stage,
the message queue and steering number exactly its on-the-way flag, and that
an alive message belongs to an enabled level source with no edge request
waiting and is on its way or outstanding with the file and identity that
the gateway will match. PDR gave no verdict for ``level_once`` in several
minutes, so it runs k-induction with Boolector, and PDR runs beside it to
give the trace of a real fault. With Yices, and with Bitwuzla, a failed
induction step ended in a solver error while its trace was written, and the
error ended the run before PDR had its trace, which is how F55 and F56 were
missed.

``gateway.path`` is proved by k-induction at k = 2 with one lemma. The path
checker's count equals the messages in the queue and the three steering
stages, and the followed message sits at its place in that order, with the
fields it took at the route stage. ``gateway.latency`` is proved by PDR with
two lemmas, that the message queue agrees with its credits and that the
watched route entry keeps to the rules of Route table. k-induction at
k = 15 failed its induction step even with them.

The quiet cycle before the rise in ``gateway.latency`` is needed by the
proof's model of the capture cell. A cell that is armed again in the cycle of
a rise has its clear and its clock edge in one step, and the model then
misses the edge. Whether the cell catches an edge that close to the end of
its clear depends on timing that the proof does not model, so such a rise is
not covered by the latency proof.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - assumption
     - reason
     - assertion in every test
   * - the route table gets no request in the cycle after one
     - the configuration unit waits for each answer
     - ``bc_gateway_route``, route access while another is open
   * - a steered message's looked-up file is below ``NUM_FILES``
     - the slot table holds file numbers
     - ``bc_gateway_checker``, ``lookup_contract``
   * - the watched source is constant
     - choice of the checker
     - none needed

A ``ROUTE`` write that keeps a source enabled and changes its ``LEVEL``
breaks a rule of Route table. It is not assumed away, because the register
tests write random entries. The level check of the watched source stops for
good after such a write, as an edge then waiting can be granted as a level
message. The edge checks restart after it like after any write.

Every task is unbounded. ``level_once`` and ``path`` run k-induction with
Boolector and PDR beside it, and the others run ``abc pdr`` alone. The figures below are those
of ``make formal FORMAL_PROOFS="arbiter.wait_bound gateway.wait_bound
gateway.edge_kept gateway.edge_caught gateway.level_once
gateway.route_whole"`` on 8 cores that other jobs shared, at a load average
near 21, while tests ran beside it. The whole target took 55 s and ended
with 6 passed, 0 failed. The rows marked second run come from
``make formal FORMAL_PROOFS="gateway.latency gateway.path
gateway.level_once"`` at load averages of 35 to 75, after the level proof
moved to Boolector and the two new tasks were added. It took 111 s and ended
with 3 passed, 0 failed. The process times that SymbiYosys reported were
50 s for ``latency``, 5 s for ``path`` and 6 s for ``level_once``. The
other four gateway tasks passed again on the same harness with
``make formal FORMAL_PROOFS="gateway.wait_bound gateway.edge_kept
gateway.edge_caught gateway.route_whole"``, in 11 to 14 s each.

.. list-table::
   :header-rows: 1

   * - proof
     - harness
     - assumptions
     - engine
     - depth
     - result
     - run time
   * - ``arbiter.wait_bound``
     - ``bc_formal_arbiter``
     - none
     - ``abc pdr``
     - unbounded
     - proved
     - 18 s
   * - ``gateway.wait_bound``
     - ``bc_formal_gateway``
     - all of the table above
     - ``abc pdr``
     - unbounded
     - proved
     - 25 s
   * - ``gateway.edge_kept``
     - ``bc_formal_gateway``
     - all of the table above
     - ``abc pdr``
     - unbounded
     - proved
     - 26 s
   * - ``gateway.edge_caught``
     - ``bc_formal_gateway``
     - all of the table above
     - ``abc pdr``, with ``edge_kept`` as a lemma
     - unbounded
     - proved
     - 54 s
   * - ``gateway.level_once``
     - ``bc_formal_gateway``
     - all of the table above
     - smtbmc (Boolector) k-induction with lemmas, ``abc pdr`` beside it
     - base case 6 cycles, induction at k = 6 (the lemmas hold at k = 1), unbounded
     - proved
     - 46 s, in the second run
   * - ``gateway.route_whole``
     - ``bc_formal_gateway``
     - all of the table above
     - ``abc pdr``
     - unbounded
     - proved
     - 31 s
   * - ``gateway.path``
     - ``bc_formal_gateway``
     - all of the table above
     - smtbmc (Boolector) k-induction with a lemma, ``abc pdr`` beside it
     - k = 2, unbounded
     - proved
     - 40 s, in the second run
   * - ``gateway.latency``
     - ``bc_formal_gateway``
     - all of the table above
     - ``abc pdr``, with two lemmas
     - unbounded
     - proved
     - 111 s, in the second run

After the gateway checker took its decode of ``ROUTE`` writes from the
interface specification and gained the window answer check, the five
gateway proofs were run again with ``make formal FORMAL_PROOFS="gateway.wait_bound
gateway.edge_kept gateway.edge_caught gateway.level_once gateway.route_whole"``
at a load average near 50. All five passed, in 111 s to 218 s each. The
deliberate test bugs F57, F58 and F59 of ``gateway.route_whole`` were caught
with counterexample traces by ``make formal-bugs FORMAL_BUGS="F57 F58 F59"``
in 41 s to 74 s each. ``arbiter.wait_bound`` and the other deliberate test
bugs were not run again.

The proof leaves these out:

* That a message whose trigger changes after a write uses the new entry is
  not checked.
* The latency bound is proved for fixed-file edge messages alone. The
  bounds of level and steered messages and of the lines, ``o_idle`` and
  ``o_active``, and the core that steering picks are not proved.
  ``bc_steering`` asserts its pick rules in every test.
* ``edge_caught`` needs the source to hold nothing at the first of the two
  edges. With a message of its own waiting behind back-pressure, the take
  that follows its grant clears the cell for 3 cycles, and an edge in those
  cycles merges with the edge taken.
* The arbiter bound holds when ``NUM_WIRED`` is at most 16 or a multiple
  of 16, as at every size that the project builds. With 10 sources in
  groups of 4 the proof fails: a source of a full group waits behind up to
  ``NUM_GROUPS * GROUP_SIZE - 1`` grants, 11 there.
* A test checks the edge, level and route properties of one source only.

Not proved
~~~~~~~~~~

At the proof size each bank holds one file of one word, so every operation
of a bank names the same row. Forwarding between different rows, window
replacement and an SRAM read that waits for another row's write are not
reached by any proof, and the tests cover them. The single-owner rules of
the ports (an answer to every accepted doorbell within a bound once its
bank queue has room, and a Q-Channel acceptance only when the block is
quiet) belong to the port proofs.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each proof has at least one deliberate test bug that it must catch. The rows
F20 to F29 (ports) and F40 to F45 (delivery slice) were run on their own,
eight side by side, with ``dv/formal/bug.sh``, the script that
``make formal-bugs`` runs for each row. Where a proof runs k-induction with
PDR beside it, every row was caught by a real trace, from the base case of
the k-induction or from PDR, not by an induction step alone.
``make formal-bugs`` applies each row of ``dv/formal/bugs.tsv`` to a copy
of the sources in ``$(BUILD)/formal-bugs``, runs the row's proof there, and
counts a row only when the proof fails with a counterexample trace. The
target is not part of CI. These are test bugs for the proofs and never a
setting of the design.

Rows F1 to F7 were run again once the bank proofs had their auxiliary
invariants, with ``make formal-bugs FORMAL_BUGS="F1 F2 F3 F4 F5 F6 F7"``
three side by side, beside the ``make formal`` above. Every row was caught
with a counterexample trace. F1 fails in the base case at step 3, where the
queue no longer holds the merged set (``COPY_QUEUE_ORDER``). For F2 to F5
the induction step fails and PDR, which runs beside it, gives the trace. F6
and F7 are caught by the PDR of their own proofs. A bug in a unit is
present in both slices, so the run of one bank catches it. The base case
of F1 ended after 6 s, but SymbiYosys then waited on the make job server,
which had given PDR no slot yet, until another row ended, so its time is
that of the whole wait. After the port harnesses took their AXI rule
from ``bc_formal_axi_hold``, rows F20 to F26 were run again with
``dv/formal/bug.sh`` beside other jobs, and every one was caught with a
counterexample trace, in 3 to 540 s. Rows F50 to F59 were run with
``make formal-bugs FORMAL_BUGS="F50 F51 F52 F53 F54 F55 F56 F57 F58 F59"``,
five side by side at a load average near 30. Once the level proof ran its
induction with Boolector, F55, F56, F60, F62 and F63 were run with
``make formal-bugs FORMAL_BUGS="F55 F56 F60 F62 F63"``, and F61 alone with
``make formal-bugs FORMAL_BUGS="F61"``, at load averages of 35 to 75, and
their results are those of these runs. Run alone on an earlier version of
the harness, whose level proof ran PDR only, F55 was caught in 52 s and F56
in 174 s. Rows F20 to F23 were run again with
``make formal-bugs FORMAL_BUGS="F20 F21 F22 F23"`` once the doorbell proofs
ran Boolector, and every one was caught with a counterexample trace, in 399 to
422 s at the same load. Once the gateway harness held the path checker, rows
F51 to F54 and F57 to F59 were run again with
``make formal-bugs FORMAL_BUGS="F51 F52 F53 F54 F57 F58 F59"`` at a load
average near 25, and every one was caught with a counterexample trace, in 15
to 50 s. Rows F70 to F74 were run one after the other with
``dv/formal/bug.sh`` at a load average near 8, and again with
``make formal-bugs FORMAL_BUGS="F70 F71 F72 F73 F74" FORMAL_JOBS=2``, and
every one was caught with a counterexample trace both times. Once the
doorbell ports held their rate limiters, rows F20 to F23, F30 to F33 and
F64 to F68 were run with ``make formal-bugs FORMAL_JOBS=3`` and every one
was caught with a counterexample trace, in 1 to 135 s.

.. list-table::
   :header-rows: 1

   * - row
     - proof
     - deliberate test bug
     - result
   * - F1
     - ``bc_bank.nothing_lost_bank0``
     - ``bc_coalescer``: a set merged into a queued set is dropped
     - caught, with a counterexample trace from the base case, in 619 s
   * - F2
     - ``bc_bank.no_duplicate_bank0``
     - ``bc_bank_issue``: a claim leaves its identity pending
     - caught, with a counterexample trace from PDR, in 319 s
   * - F3
     - ``bc_bank.correct_choice_bank0``
     - ``bc_select``: the cached best stays valid after a claim
     - caught, with a counterexample trace from PDR, in 227 s. The
       invariant ``COPY_KNOWN`` fails in the cycle after the claim, before
       any second claim
   * - F4
     - ``bc_bank.line_bound_bank1``
     - ``bc_deliver``: the line ignores the delivery enable
     - caught, with a counterexample trace from PDR, in 392 s
   * - F5
     - ``bc_bank.line_bound_bank0``
     - ``bc_deliver``: the line ignores the threshold
     - caught, with a counterexample trace from PDR, in 363 s
   * - F6
     - ``bc_bank.sram_access``
     - ``bc_bank_sram``: the bank issues in the cycle after light sleep, when
       the macro takes no access
     - caught, with a counterexample trace, in 17 s
   * - F7
     - ``bc_bank.row_source_bank1``
     - ``bc_bank_issue``: a row found in the window is taken from no source
     - caught, with a counterexample trace, in 33 s
   * - F20
     - ``doorbell.set``
     - ``bc_doorbell_port``: an erroneous doorbell with a legal identity still sets it
     - caught, with a counterexample trace, in 3 s
   * - F21
     - ``doorbell.response``
     - ``bc_doorbell_port``: every doorbell write is answered OKAY
     - caught, with a counterexample trace, in 12 s
   * - F22
     - ``doorbell.after_set``
     - ``bc_doorbell_port``: a doorbell is answered before its bank queue takes the set
     - caught, with a counterexample trace, in 10 s
   * - F23
     - ``doorbell.read``
     - ``bc_doorbell_port``: every beat of a doorbell port read is marked last
     - caught, with a counterexample trace, in 1 s
   * - F24
     - ``register.operation``
     - ``bc_reg_port``: an erroneous read still queues a bank operation
     - caught, with a counterexample trace, in 19 s
   * - F25
     - ``register.reply``
     - ``bc_reg_read_buffer``: a read beat carries the reply of the next slot
     - caught, with a counterexample trace, in 23 s
   * - F26
     - ``register.order``
     - ``bc_reg_read_buffer``: every read beat is marked last
     - caught, with a counterexample trace, in 106 s
   * - F27
     - ``power.accept``
     - ``bc_power``: a quiescence request is accepted on the second held cycle alone
     - caught, with a counterexample trace, in 1 s
   * - F28
     - ``power.answer``
     - ``bc_power``: a request that is not quiet waits instead of being denied
     - caught, with a counterexample trace, in 1 s
   * - F29
     - ``power.hold``
     - ``bc_power``: the ports are held one cycle late
     - caught, with a counterexample trace, in 1 s
   * - F40
     - ``deliver.choice_bound``
     - ``bc_deliver``: the choice always starts from file 0, so a high file waits behind busy low ones
     - caught, with a counterexample trace, in 2 s
   * - F41
     - ``deliver.one_event``
     - ``bc_deliver``: an event carries the level of any file of the bank
     - caught, with a counterexample trace, in 2 s
   * - F42
     - ``deliver.one_event``
     - ``bc_deliver``: an event carries the slot of the file sent a cycle earlier
     - caught, with a counterexample trace, in 2 s
   * - F43
     - ``deliver.frozen_quiet``
     - ``bc_deliver``: a frozen file that is taken sends its change
     - caught, with a counterexample trace, in 3 s
   * - F44
     - ``deliver.frozen_quiet``
     - ``bc_deliver``: a frozen file drops its change
     - caught, with a counterexample trace, in 2 s
   * - F45
     - ``deliver.choice_order``
     - ``bc_deliver``: a cycle without a waiting change sends the search back to file 0
     - caught, with a counterexample trace, in 3 s
   * - F50
     - ``arbiter.wait_bound``
     - ``bc_wired_arbiter``: the search skips the request right after the last grant once, a moderately unfair order
     - caught, with a counterexample trace, in 41 s
   * - F51
     - ``gateway.wait_bound``
     - ``bc_wired_arbiter``: the member search always starts after source 0 of the group
     - caught, with a counterexample trace, in 115 s
   * - F52
     - ``gateway.edge_kept``
     - ``bc_gateway``: a held edge is taken while a message of the source still waits, and is lost
     - caught, with a counterexample trace, in 436 s
   * - F53
     - ``gateway.edge_kept``
     - ``bc_gateway``: the capture cell is not cleared after a take, so one edge is taken twice
     - caught, with a counterexample trace, in 70 s
   * - F54
     - ``gateway.edge_caught``
     - ``bc_gateway``: the capture cell is never armed again after a take
     - caught, with a counterexample trace, in 104 s
   * - F55
     - ``gateway.level_once``
     - ``bc_gateway``: a level source raises a message while one is outstanding
     - caught, with a counterexample trace from PDR, in 243 s. With Yices it was missed in 13 s: the failed induction step ended the run before PDR found the trace of about 24 cycles
   * - F56
     - ``gateway.level_once``
     - ``bc_gateway``: a completion of another file ends the outstanding message
     - caught, with a counterexample trace from PDR, in 290 s. With Yices it was missed in 13 s, for the same reason
   * - F57
     - ``gateway.route_whole``
     - ``bc_gateway``: a message takes the route entry of the source granted in its route cycle
     - caught, with a counterexample trace, in 11 s
   * - F58
     - ``gateway.route_whole``
     - ``bc_gateway_route``: a ``ROUTE`` write with a file out of range is accepted
     - caught, with a counterexample trace, in 8 s
   * - F59
     - ``gateway.route_whole``
     - ``bc_gateway``: a steered message goes to the bank of the entry's ``FILE`` field instead of the looked-up file
     - caught, with a counterexample trace, in 10 s
   * - F60
     - ``gateway.level_once``
     - ``bc_gateway``: a level source raises a message while its trigger is low
     - caught, with a counterexample trace of the base case, in 220 s
   * - F61
     - ``gateway.latency``
     - ``bc_gateway``: a caught edge is taken only once its trigger has fallen again
     - caught, with a counterexample trace, in 72 s
   * - F62
     - ``gateway.path``
     - ``bc_steering``: the entry stage takes a new message while it is stalled
     - caught, with a counterexample trace, in 288 s
   * - F63
     - ``gateway.path``
     - ``bc_steering``: the output stage takes a new message while it is stalled
     - caught, with a counterexample trace, in 219 s
   * - F64
     - ``doorbell.set``
     - ``bc_doorbell_port``: a doorbell refused by its limiter still pushes its set and is answered OKAY
     - caught, with a counterexample trace, in 20 s
   * - F65
     - ``doorbell.response``
     - ``bc_doorbell_port``: a throttled doorbell is counted as an error, not as throttled
     - caught, with a counterexample trace, in 31 s
   * - F66
     - ``doorbell.response``
     - ``bc_doorbell_port``: the limiter can refuse a dropped or erroneous doorbell
     - caught, with a counterexample trace, in 24 s
   * - F67
     - ``doorbell.remote_set``
     - ``bc_doorbell_port``: a remote doorbell refused by its limiter still pushes its set
     - caught, with a counterexample trace, in 16 s
   * - F68
     - ``power.answer``
     - ``bc_power``: the rate limiters are filled in every stopped cycle
     - caught, with a counterexample trace, in 1 s
   * - F70
     - ``rate_limit.bucket_bound``
     - ``bc_rate_limit``: a take in a tick cycle is not subtracted
     - caught, with a counterexample trace, in 2 s
   * - F71
     - ``rate_limit.token_pass``
     - ``bc_rate_limit``: the last token of a bucket is never taken
     - caught, with a counterexample trace, in 1 s
   * - F72
     - ``rate_limit.first_match``
     - ``bc_rate_limit``: a disabled limiter still matches
     - caught, with a counterexample trace, in 1 s
   * - F73
     - ``rate_limit.config_write``
     - ``bc_rate_limit``: a ``LIMIT_CFG`` write fills its bucket in its own cycle, to the old burst
     - caught, with a counterexample trace, in 1 s
   * - F74
     - ``rate_limit.bucket_model``
     - ``bc_rate_limit``: a ``THROTTLED`` clearing write also clears a refusal of its own cycle
     - caught, with a counterexample trace, in 1 s

Results
-------

The waits before and in the bank queues were checked on two copies of the
RTL with deliberate test bugs, each run with ``make -C dv run T=<name>@mid``.
In the first the bank router keeps its pointer at the doorbell port, so the
doorbell port wins every cycle in which it offers an operation. With the new
router assertion removed from that copy, ``router_register_wait`` and
``router_wired_wait`` failed on their cycle watchdogs (a claim not answered
and a line not risen within 5,000 cycles), and with the assertion kept it
fired first. In the second a bank starts to take from its queue 63 cycles
after initialization ends. ``init_queue_wait`` failed with its first claim
answered after 79 cycles (bound 28) and its reads held past their bound, and
the assertion on the end of initialization fired as well. On the design as
it is, ``make test`` passed the three tests at full and mid size, with a
worst claim answer of 18 cycles (bound 36), a worst wired line of 36 cycles at
full size and 37 at mid size (bound 54), and a first claim after
initialization of 17 cycles (bound 28).

``line_fair_bank`` and ``line_fair_swap`` were run with
``make -C dv run T=<name>`` on the RTL with the lowest-first line event
choice and on the RTL with the round-robin choice. With lowest first, local
file 63 rose 105 cycles after its doorbell in each of the four rounds with
timer releases, behind 89 changes of other lines of its bank (bound 87), and
a moved line showed its new file up to 96 cycles after the swap ended,
behind up to 94 changes (bound 80). The two rounds with doorbells and claims
alone passed, with the line 45 cycles after the doorbell. With the
round-robin choice both tests passed: the line rose at most 59 cycles after
its doorbell behind 43 changes, and a moved line showed at most 50 cycles
after the swap ended behind 48 changes.

``line_rescan_chain`` passed with ``make -C dv run T=line_rescan_chain`` and
``make -C dv run T=line_rescan_chain@mid``, with 561 doorbells at full size
and 214 at mid size, 507 and 184 of them behind operations and line changes
of the chain. The latest line rose 35 cycles after its doorbell at full size
(bound 187) and 33 at mid size (bound 157), and a doorbell with nothing
counted ahead rose in 10 cycles (bound 16). A copy of the test that left the
queue wait out of its bound, a deliberate test bug, failed at mid size with
lines up to 10 cycles past that bound, so the lines behind the chain do wait
for it. The full-size run took 50 s.

A copy of the scoreboard in which every moderation release was due 40
cycles before its bound, a deliberate test bug, was run with
``make -C dv run T=mod_bank_stream@mid``. It flagged all 24 releases of the
test. The scoreboard as it is timed the same 24 releases, and each line rose
26 to 38 cycles before its bound. With the queue wait summed over every
operation that may be ahead, as before the limit of 13, the scoreboard timed
16 of the releases, with bounds from 14,918 to 24,839 cycles after the line
rose that grew through the run, and the copy moved 40 cycles earlier
flagged none of them. The copy with every release due 50 cycles before its
bound, run with ``make -C dv run T=wired_moderated@mid``, flagged all 10
releases that the scoreboard times in that test (the 6 count releases and 4
of the 6 timer releases), whose lines rose 33 to 46 cycles before their
bounds. Without the bound of a message alone in the gateway it timed none.

The gateway checker was run on two copies of the RTL, each with a
deliberate test bug in the write path of the route table, with
``make -C dv run T=<name>@mid``. In the first, a ``ROUTE`` write never sets
``INVERT``. ``wired_route_map`` failed, and the window answer check fired on
the read of ``ROUTE[30]`` at the clock edge of cycle 286, one cycle before
the testbench flagged the same read. ``wired_mixed_random`` passed on that
copy, because it enables no inverted source. In the second, a steered write
never sets ``SLOT``. In ``wired_mixed_random`` the message check fired in
cycle 780 on a message of source 7, while the scoreboard first reported a
claim result in the wrong file in cycle 1,107.

The tighter rescan allowance, the steered message bound and the Q-Channel
hold of the APB master were each shown to fire on a copy of the testbench
with a deliberate test bug, all at mid size with the listed seeds:

.. list-table::
   :header-rows: 1

   * - check
     - test
     - deliberate test bug
     - result
   * - queue wait behind claims
     - ``mod_claim_stream``
     - every moderation release due 240 cycles before its bound
     - all 17 timed releases flagged. Their lines rose 190 to 237 cycles
       before their bounds. With a chain of ``WORDS_PER_FILE`` rescans for
       each claim ahead the bounds lay 1,540 to 1,549 cycles after the lines
       rose, and the same copy flagged none
   * - steered message alone in the gateway
     - ``wired_moderated_steered``
     - every moderation release due 55 cycles before its bound
     - all 10 timed releases flagged, of 18. Their lines rose 43 to 54 cycles
       before their bounds. Without the bound of a steered message the
       scoreboard timed none
   * - APB wait states near a Q-Channel request
     - ``q_apb_hold``
     - the hold taken to start in the fourth cycle after the edge that first
       samples ``i_qreqn`` low
     - 3 reads flagged with one wait state on ``STATUS`` (cycles 399, 1,189
       and 1,979). A copy that counted the first cycle with ``o_qacceptn``
       high again as a wait state passed, so the design ends the hold exactly
       where the specification puts it

After these changes every harness test of the list was run at each of its
sizes with its listed seed and with seeds 1, 2 and 3, by starting the harness
as ``make -C dv run`` does. A test was run again on the final testbench only
where a later change touched what it exercises (the Q-Channel, power, wired
and error injection tests and the new tests). All runs passed except
``wired_mixed_random`` with seeds 1 and 3 at full size and seed 3 at mid size
and ``random_long`` with seed 2 at mid size, where the scoreboard ran out of
its allowed states of a file or of its 64 injections since reset. The two at
mid size fail in the same way on the testbench before these changes, and the
listed seeds pass. A window of each queued operation's own late bound for
``INJECT`` was tried and dropped, because it took ``random_ecc_kinds_2`` at
full size past the 4,096 allowed states of a file with its listed seed.

These four runs were then added to the list as ``wired_mixed_random_s1``,
``wired_mixed_random_s3`` and ``random_long_s2``. In
``wired_mixed_random_s3`` at mid size, file 21 held 13 unsettled wired sets
of identities 266 and 326 at its claim of cycle 13,202, and its 5,922
allowed states then had the same contents and differed only in which of
those sets had executed. ``random_long_s2`` arms more than 64 injections. With the merge of
wired sets of one identity and the unlimited list of repaired injections
(see Scoreboard), all four passed, and so did ``random_ecc_kinds_2`` at full
size with the injection window taken from the late bounds. On the final
testbench every harness run of ``make -C dv list`` passed with
``make -C dv run`` (162 at full size, 155 at mid size and 122 at reduced
size), as did ``model_selftest``. ``unit_bank``, coverage, the proofs and
the mutants were not run. The four runs took these times, each run alone
beside other work at a load average near 19 on 8 cores. Before the change
each ran to its end with the states cut at the limit and failed.

.. list-table::
   :header-rows: 1

   * - run
     - before
     - after
   * - ``wired_mixed_random_s1``
     - 19.9 s, 17.8 s
     - 16.0 s, 14.5 s
   * - ``wired_mixed_random_s3``
     - 24.3 s, 18.7 s
     - 12.8 s, 14.2 s
   * - ``wired_mixed_random_s3@mid``
     - 7.3 s, 7.5 s
     - 3.1 s, 4.0 s
   * - ``random_long_s2@mid``
     - 11.8 s, 13.4 s
     - 12.3 s, 13.7 s

``random_long`` took 51.4 s before and 45.6 s after, and
``wired_mixed_random`` 20.0 s and 17.8 s, both at full size.

The merged states and the injection window were shown to keep their checks
on copies of the testbench with deliberate test bugs, each run with
``make -C dv run``:

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - run
     - result
   * - the model leaves the pending word unchanged on a set of an identity
       that is 5 modulo 16
     - ``wired_mixed_random_s3@mid``, ``random_long_s2@mid``
     - 240 and 1,780 read mismatches. The first was a claim of file 20 at
       cycle 904 that returned 213, a wired identity, where 1,014 was
       allowed
   * - a claim of the model leaves its identity pending when the identity
       is 7 modulo 32
     - ``wired_mixed_random_s3@mid``, ``random_long_s2@mid``
     - 243 and 7,876 read mismatches. The first was a claim of file 4 at
       cycle 905 in ``random_long_s2`` that returned nothing where 71 was
       allowed
   * - the scoreboard is not told of a wired set while one of the same
       identity to the same file is unsettled
     - ``wired_mixed_random_s3@mid``
     - 75 read mismatches, the first a claim of file 22 at cycle 1,508 that
       returned 439 where 1,004 was allowed

The nine runs of the rate limiter race tests (``limit_refusal_order`` to
``limit_random_3`` in the list) passed with ``make -C dv run`` at full, mid and reduced
size, and each of the seven tests also passed with seeds 1 to 5 at each size.
Each test was shown to fail on a copy of the testbench with a deliberate test
bug, run at reduced size:

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - run
     - result
   * - the expected responses give each limiter one token fewer
     - ``limit_refusal_order``
     - write 21 of round 0 answered OKAY where a throttle was expected, also
       outside what the model allows, and ``THROTTLE_COUNT`` 5 where 6 was
       expected
   * - a closed-file refusal takes a token in the expected responses
     - ``limit_remote_closed``
     - write 6 of round 0 answered OKAY where a throttle was expected, also
       outside what the model allows
   * - the opening sweep expects the second doorbell to be throttled also
       after a closed-file refusal
     - ``limit_remote_busy``
     - every offset at which the first doorbell was refused as closed
       failed
   * - a throttle paired up to 4 cycles before a clear is taken to survive it
     - ``limit_clear_race``
     - ``THROTTLED`` read 0 and ``THROTTLE_COUNT`` below the bound wherever
       the clear fell inside the stream
   * - the scoreboard restarts ``THROTTLE_COUNT`` 6 cycles after its clear
     - ``limit_clear_race``
     - the scoreboard flagged the reads, the first 10 where 6 to 9 were
       allowed
   * - the scoreboard leaves the remote port's ``THROTTLED`` out of
       ``o_err_irq``
     - ``limit_err_irq``
     - the scoreboard flagged ``o_err_irq`` high from cycle 229 with the
       remote bit still set
   * - the rate model is not reset with the design
     - ``limit_reset_traffic``
     - the scoreboard flagged ``LIMIT_CFG[0]`` read as 0 after the first
       reset, where the old value was expected
   * - the rate model refills one token more at each tick
     - ``limit_random_1``
     - the scoreboard flagged a throttle of device ``0x0012`` at cycle 1,503
       as a doorbell that had to pass
   * - the scoreboard ignores the clears of ``THROTTLE_COUNT``
     - ``limit_random_2``
     - the scoreboard flagged the first read after a clear, 100 where 209 to
       213 were allowed

With the scoreboard and the swap line bounds as they are now, every line of
``make -C dv list`` except ``unit_bank`` passed with ``make -C dv run``: 108
runs at full size, 74 at mid size and 56 at reduced size.
``swap_line_backlog``, ``swap_line_queue``, ``mod_bank_stream``,
``wired_moderated`` and ``wired_init_visible`` also passed with seeds 1, 2
and 3 at each of their sizes. ``unit_bank``, coverage, the proofs and the
mutants were not run again.

Two runs of ``.ci/run`` on fresh clones of one commit of the design before
the remote doorbell port, in the machine's environment, passed in 1,647 s
and 1,443 s on 8 cores. In both, lint and elaboration passed, all 437 test runs passed with
every harness in the simulator's fast form, coverage passed all 163 checks
with 763 of 763 lines and 1,132 of 1,134 branches, 25 of the 31 proofs
passed while the six bounded bank tasks stopped at their CPU limit as
listed, and all 46 mutant rows passed. A run on the commit before, which
started the proofs in list order eight at a time, passed in 1,667 s. The
bank proofs have since been given their auxiliary invariants and pass (see
Formal proofs), and ``.ci/run`` has not been run again since.
Earlier runs of ``.ci/run`` with every coverage test at full size took
2,165 s and 2,046 s, with 315 test runs.

With the limiter register decodes of the configuration port qualified by
their windows, ``make synth`` at full size gave 604,811 cells, 110,537 of
them registers, with 12.3 ps of setup slack with ideal clocks and 4 ps by
the layout estimate (see Synthesis under Run history). All 15 runs of
``make pnr`` routed every net with no DRC violation and no negative setup or
hold slack at either corner, as ``syn/layout_figures.py`` read them (see
Layout runs). ``make equiv`` proved the 15 routed netlists equal to the RTL
with its assertion sections as they are now, and ``make gate`` on the new
full-size netlist passed ``smoke`` (1,091 cycles, 3,225 scoreboard checks)
and found all 32 control outputs known from reset. The harness build around
the netlist took 85 s and the four-state run 2 s.

.. list-table::
   :header-rows: 1

   * - run
     - top
     - cells
     - time of the check
     - result
   * - ``top``
     - ``bc_top``, reduced
     - 81,314
     - 38 s
     - proved
   * - ``select``
     - ``bc_select``
     - 19,720
     - 10 s
     - proved
   * - ``remap``
     - ``bc_remap``
     - 33,745
     - 21 s
     - proved
   * - ``route``
     - ``bc_gateway_route``
     - 42,976
     - 29 s
     - proved
   * - ``steering``
     - ``bc_steering``
     - 15,909
     - 2 s
     - proved
   * - ``arbiter``
     - ``bc_wired_arbiter``
     - 2,487
     - 1 s
     - proved
   * - ``moderation``
     - ``bc_moderation``
     - 18,805
     - 3 s
     - proved
   * - ``deliver``
     - ``bc_deliver``
     - 29,572
     - 5 s
     - proved
   * - ``lines``
     - ``bc_line_router``
     - 10,638
     - 2 s
     - proved
   * - ``power``
     - ``bc_power``
     - 3,571
     - 1 s
     - proved
   * - ``config``
     - ``bc_apb_cfg``
     - 6,040
     - 3 s
     - proved
   * - ``doorbell``
     - ``bc_doorbell_port``
     - 17,819
     - 3 s
     - proved
   * - ``remote``
     - ``bc_doorbell_port``, ``REMOTE=1``
     - 21,207
     - 3 s
     - proved
   * - ``register``
     - ``bc_reg_port``
     - 27,343
     - 2 s
     - proved
   * - ``router``
     - ``bc_bank_router``
     - 2,979
     - 1 s
     - proved

On the design with per-device rate limiting, ``make synth`` at full size
gave 605,138 cells, 110,537 of them registers, with 48.5 ps of setup slack
with ideal clocks and 8 ps by the layout estimate (see Synthesis under Run
history). ``make pnr-doorbell``, ``pnr-remote``, ``pnr-config``,
``pnr-power``, ``pnr-register`` and ``pnr-top`` routed every net with no DRC
violation and no negative setup or hold slack at either corner, as
``syn/layout_figures.py`` read them (see Layout runs). ``make equiv`` proved
the six routed netlists equal to the RTL, and ``make gate`` on the new
full-size netlist passed ``smoke`` (1,091 cycles, 3,225 scoreboard checks)
and found all 32 control outputs known from reset. The harness build around
the netlist took 93 s and the four-state run 2 s.

.. list-table::
   :header-rows: 1

   * - run
     - top
     - cells
     - time of the check
     - result
   * - ``top``
     - ``bc_top``, reduced
     - 80,746
     - 38 s
     - proved
   * - ``doorbell``
     - ``bc_doorbell_port``
     - 17,819
     - 2 s
     - proved
   * - ``remote``
     - ``bc_doorbell_port``, ``REMOTE=1``
     - 21,207
     - 2 s
     - proved
   * - ``config``
     - ``bc_apb_cfg``
     - 6,115
     - 2 s
     - proved
   * - ``power``
     - ``bc_power``
     - 3,571
     - 1 s
     - proved
   * - ``register``
     - ``bc_reg_port``
     - 27,343
     - 4 s
     - proved

On the design with the remote doorbell port, ``make synth`` at full size gave
584,801 cells, 106,147 of them registers, with 24.6 ps of setup slack with
ideal clocks and 9 ps by the layout estimate (see Synthesis under Run
history). ``make pnr-doorbell``, ``pnr-remote``, ``pnr-router``,
``pnr-config`` and ``pnr-top`` routed every net with no DRC violation and no
negative slack at either corner (see Layout runs), ``make equiv`` proved the
five routed netlists equal to the RTL, and ``make gate`` on the new
full-size netlist passed ``smoke`` (1,091 cycles, 3,223 scoreboard checks)
and found all 32 control outputs known from reset.

The sign-off runs below were made on the design before the remote doorbell
port. ``make synth`` at full size gave 578,565 cells, 104,755 of them registers, with 45.8 ps of
setup slack with ideal clocks and 31 ps by the layout estimate. The worst
path with ideal clocks runs from the forwarding window of a bank to the
rescan flags of its selection slice. Before the port queues had their head
register, the same target gave 576,515 cells with -124 ps and 23 ps, and the
worst path ran from the register port's write data queue through the bank
router to a coalescer. That path now has 351 ps of slack, in a report of
the same synthesis limited to paths from the register port to the
coalescers, which the target does not write. The runs ``top``,
``register``, ``moderation`` and ``deliver`` were laid out and proved equal
again after that change, and the other runs hold no ``bc_reg_fifo``. The
14 runs of ``make pnr`` all routed every net with no DRC violation and no
negative setup or hold slack at either corner, with the hold repair aiming
at 10 ps.
Their figures are listed under Layout runs. ``make equiv`` proved
all 14 routed netlists equal to the RTL in one run of 153 s, and the four
runs repeated since in one run of 225 s. ``make gate`` on the netlist with
the head registers passed ``smoke`` (1,091 cycles, 3,223 scoreboard checks)
and found all 24 control outputs known from reset. In an earlier round a
copy of the routed ``bc_select`` netlist with one AND cell changed to an OR
cell was reported as not equivalent.

.. list-table::
   :header-rows: 1

   * - run
     - top
     - parameters
     - cells
     - result
   * - ``top``
     - ``bc_top``
     - 1 core of 4 files, 1 bank, 4 wired sources, 2 core sets
     - 42,602
     - proved
   * - ``select``
     - ``bc_select``
     - full size
     - 19,596
     - proved
   * - ``remap``
     - ``bc_remap``
     - full size
     - 31,229
     - proved
   * - ``route``
     - ``bc_gateway_route``
     - full size
     - 37,057
     - proved
   * - ``steering``
     - ``bc_steering``
     - full size
     - 15,810
     - proved
   * - ``arbiter``
     - ``bc_wired_arbiter``
     - full size
     - 2,482
     - proved
   * - ``moderation``
     - ``bc_moderation``
     - full size
     - 18,310
     - proved
   * - ``deliver``
     - ``bc_deliver``
     - full size
     - 29,165
     - proved
   * - ``lines``
     - ``bc_line_router``
     - full size
     - 10,638
     - proved
   * - ``power``
     - ``bc_power``
     - full size
     - 3,517
     - proved
   * - ``config``
     - ``bc_apb_cfg``
     - full size
     - 3,433
     - proved
   * - ``doorbell``
     - ``bc_doorbell_port``
     - full size
     - 3,423
     - proved
   * - ``register``
     - ``bc_reg_port``
     - full size
     - 26,315
     - proved
   * - ``router``
     - ``bc_bank_router``
     - full size
     - 2,014
     - proved

The cell counts are those of the layout report, without fill, decap and tap
cells.

The full-size top is not routed. An earlier netlist of ``make synth``
(573,947 cells, 64 SRAM macros, before the write compare of
``bc_moderation`` changed) was given to the same check by hand, with every wired
input as a clock and with the stages of a second synthesis run of the same
design, whose netlist was the same byte for byte. It was proved equal to the
RTL in 971 s of a budget of 2,400 s. No make target repeats that check. In an
earlier round the check of an older full-size netlist without stages gave no
answer within 1,500 s. The check was not repeated on the current netlist.

``make gate`` ran on the full-size netlist of ``make synth`` and passed all
25 of its checks. ``smoke`` passed with 3,223 scoreboard checks in 1,091
cycles. The four-state reset check found every one of its 24 control outputs
known from the first reset edge to the end of the run. In an earlier round a
copy of the netlist with the inverter that drives ``o_irq[37]`` changed to a
buffer failed ``smoke`` at the first cycle of reset, and the reset check found
the six response outputs of the two AXI ports unknown, because they came from
registers without reset. They are now held at 0 while their valid is low.

After the power checker gained the open wake request, the clock stop and the
late acknowledge checks, every harness test of the list ran once from the
harness of ``make -C dv build``, up to four side by side. All passed except
``wake_late_ack``, in which the wake check of ``bc_power`` fired on an
acknowledge that was high for one cycle only. That check compared the fall
of a request with the acknowledge view of the edge of the fall, not of the
edge before it that ended the request. With the check corrected,
``wake_late_ack`` and the other power tests pass.

``mod_write_glitch`` and ``swap_power_random_1`` failed on the design before
the write compare of ``bc_moderation`` changed, on the one-cycle drop of a
line that the design review lists. After the change, ``make test`` passed
all 315 runs of the list at their sizes, both tests among them, with every
harness in the simulator's fast form. ``make lint`` and ``make elab`` passed
as well. The four delivery slice proofs, ``bc_bank.sram_access`` and
``bc_bank.row_source`` passed with ``make formal``, and the three mutant rows
of ``bc_moderation`` were killed by ``make mutants`` with ``MUTANT_UNITS``
set to that unit. The other proofs and mutant rows were not run again. The
new assertion of ``bc_moderation``, that every window released
by its own limits is released, was also added to a copy of the design
before the change, where it fired in ``mod_write_glitch`` at reduced size.

The rate limiter checks were run on copies of the rate model and the
scoreboard, each with one deliberate test bug, with
``make -C dv run T=<name>@reduced`` and ``model_selftest``.

.. list-table::
   :header-rows: 1

   * - bug in the copy
     - flagged by
   * - a take outside a tick leaves the count
     - ``limit_back_to_back`` (a ``LIMIT_TOKENS`` read), ``limit_range_mask``
       (a throttle), ``model_selftest``. ``limit_rate_zero`` passed, because
       with a tick in every cycle the take is applied in the tick's update
   * - the highest-numbered match limits
     - ``limit_first_match`` (a throttle of the listed device).
       ``model_selftest`` passed, so a check of the priority was added to it
   * - a tick adds no token
     - ``limit_back_to_back``, ``limit_devices``, ``model_selftest``
   * - a throttle never counts in ``THROTTLE_COUNT``
     - ``limit_burst_zero``, ``limit_first_match``, ``model_selftest``
   * - ``o_err_irq`` ignores ``THROTTLE_IRQ``
     - ``limit_burst_zero``, ``model_selftest``
   * - a throttle sets the ``THROTTLED`` bit of the next limiter
     - ``limit_shared_last``, ``limit_first_match``, ``limit_burst_zero``,
       ``model_selftest``
   * - the set of a throttled doorbell lands
     - ``limit_rate_zero`` (a ``PENDING`` read), ``model_selftest``

On the design with the rate limiters, the nine limit tests, ``apb_map`` and
the register, doorbell and remote doorbell tests of the list passed at full,
mid and reduced size, 35 runs a size with ``make -C dv run``, and
``model_selftest`` passed with 374 checks. The rate model folded no states
in any of these runs. At mid size the ECC, error interrupt, random, power,
Q-Channel, idle, wired mixed, swap and moderation random tests of the list
(46 runs) passed as well. The rest of the list, the proofs, the mutant rows
and coverage were not run again.

``idle_all_units`` with seed 79 failed at full size once the local doorbell
port had its check stage, with the line of slot 165 low from cycle 7,985 to
the end while the scoreboard held identity 511 pending in file 165. The
block was right and the test was wrong. The test let the members of the
steered set (cores 40 and 41) fall asleep, but did not set the steering
window of the scoreboard, so the wired model took every pick from the inputs
at the trigger's edge alone. The message of source 11 raised at cycle 6,167
found both cores awake, and the model picked core 40 after the pointer at
core 41. Core 40 fell asleep at cycle 6,169. The block picked about 7 cycles
after the edge, saw core 40 asleep and picked core 41, which the interface
specification allows (section Steering). From then on the set's pointer in
the block and in the model differed, and the last message (cycle 7,218)
went to file 161, where core 40 claimed it, while the model expected it in
file 165. The extra cycle of the local port only moved the random run onto
this case. On the design before the change the test failed the same way
with seeds 4 and 8 of seeds 1 to 10, and on the changed design with seeds 4,
12, 30, 47, 50, 54 and 79 of seeds 1 to 60. With the steering window of 52
cycles set instead, seeds 4, 12, 30, 47, 54 and 79 passed, but seeds 11,
36, 50 and 52 took the scoreboard past its 65,536 orders to search in file
161 or 165, because every later message of the set then had two targets. The members of the steered set now stay awake instead, and
``steer_wake_race`` and ``everything_random`` keep covering a member that
sleeps or wakes around the edge. The test then passed seeds 1 to 60 and 79
at full size and seeds 1 to 10 and 79 at mid size, run with the harness
alone, and seeds 1 to 10 at full size on the design before the change. At
mid size the steered set is empty, because its cores are above the 16 cores
of that size, so every steered message is dropped there.

Known issues
------------

Every item here is listed in ``dv/known_issues.txt``. CI counts each as a
check of its own and reports it as a known issue without failing.

No item is listed at present.

Limitations
-----------

The limits below are not failures. Each narrows what a proof, a test or a
run shows.

Proofs
~~~~~~

* Five auxiliary invariants of the line bound proof (``COPY_LINE_KNOWN``,
  ``COPY_LINE_RESCAN``, ``COPY_LINE_SETTLED``, ``COPY_LINE_LEVEL`` and
  ``COPY_LINE_SENT``) hold only for one file of one word per bank, the proof
  size. They are bound into every test but check nothing at the test sizes
  (see Formal proofs).
* The port properties are proof properties only. Their assumptions are also
  concurrent assertions in every test, but the properties themselves are
  not. The bank proofs reach one row per bank, so forwarding between rows
  and window replacement are left to the tests. The delivery slice proof
  runs at 4 files a bank.
* The wired gateway proof runs at 4 sources and the arbiter proof at 12.
  The latency bound is proved only for a fixed-file edge message that
  finds the gateway and steering empty, and the proof's capture cell model
  misses an edge in the cycle the cell is armed again. The latency of level
  and steered messages, the core that steering picks and the rule that a
  message after a ``ROUTE`` write uses the new entry are not proved, and the
  edge property needs the source idle at the first of two edges. The edge
  and level checks of a test follow one source. The arbiter's wait bound
  counts a short last group of sources as a full group of 16, and it is
  proved only at sizes with full groups.
* The protocol models run at reduced sizes, listed in ``doc/models.rst``.

Build, synthesis and layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The test step names the form of each harness and its build time in the
  CI log, but does not fail on a slow form (``tools/README.rst``, section
  Build margin).
* The full-size design meets the clock by 12.3 ps with ideal
  clocks before repair and by 4 ps in the layout estimate. Both are small
  against the moves of about 200 ps seen between runs, and no layout covers
  the full-size paths between units.
* The whole design is laid out only at the reduced size, with one
  bank. The SRAM macros have one Liberty view, which times them alike at
  both corners. The hold repair aims at 10 ps above zero, because a repair
  to zero left the reduced top 0.26 ps short at the fast corner on a path
  of one gate in the bank's read-modify-write stage. With the margin its
  worst hold slack is 1.5 ps, below that margin. The repair after the clock
  tree stops there at the flow's limit on added buffers, and the repair after
  global routing adds the rest. The reduced top keeps the 32 rate limiters of
  each doorbell port, so it has 55,750 cells at synthesis and 81,314 with
  its hold buffers, past the 40,000 cells of a layout in one piece.
  ``route`` has 42,976 cells with its hold buffers, and fewer at synthesis.

Mutant table
~~~~~~~~~~~~

* Rows M31 to M43 were run before the table holding them was
  committed. M37 and M45 are proved equivalent only at the full size.
  ``steer_round_robin`` and ``steer_mixed_sets``, written against M40 and
  M43, run at full size only, so both rows are now killed by
  ``wired_mixed_random`` at a smaller size.
  ``wired_wait_bound`` (M38) catches a starving arbiter but not a moderately
  unfair one, which only the arbiter proof catches, and the prescaler row of the configuration port's review
  (a write in the last cycle of a period) can only be checked by its
  assertion, because no port test can tell it from a write taken a cycle
  late.
* Mutant M45 lies in the assertion section of ``bc_power``, so its proof of
  equivalence says nothing about the design. It was drawn before the draw
  skipped that section.
* The candidate stage of ``bc_steering`` keeps its short ``cand_`` names,
  because two mutant rows sit on those lines.
* The fixed counts of ``swap_line_queue`` and ``swap_line_backlog`` are
  large at full size (up to 50 and 17 files that can be taken ahead), as the
  rule gives for their stimulus, and at mid size few lines of
  ``swap_line_queue`` change after its swap ends, so its count there is 0
  or 1. ``line_fair_bank`` kills M49 at mid size through the scoreboard's
  settled-line check, not through its own count. The random mix of ``steer_mixed_sets`` sends
  the second message of a core set at least 13 cycles after the first,
  because the model has no gateway order.

Testbench bounds
~~~~~~~~~~~~~~~~

* The specification's allowance for a guest file swap behind array beats counts
  every beat accepted before the transfer, so the bound it gives is loose.
* Steering decides on ``i_core_awake`` up to 6 cycles before the bank queue
  (through its synchronizer) only with no back-pressure behind steering.
* The scoreboard bounds moderation releases by the specification's figures
  plus the queue wait of at most 13 operations ahead in the bank, each with
  the most that it can add. A claim ahead counts 2 cycles, 5 more for a
  read and two rescans of 7 cycles, so behind claims the late check allows
  up to 273 cycles of queue wait (``mod_claim_stream``). A bank on which an
  enable-word double-bit injection was armed keeps a chain of rescans
  through every word of a file (up to 1,547 cycles at full size) until
  reset. Under steady doorbells to one bank it allows 26
  (``mod_bank_stream``).
* A window opened by a wired message is checked late only when the message
  was alone in the gateway, because only then does the specification bound
  its way into the bank queue, and only when the release comes after the
  testbench has taken the message as ordered. Urgent releases by edges are
  therefore checked by ``wired_moderated`` and, for steered messages whose
  core the model knows, ``wired_moderated_steered``. Messages raised during
  initialization are bounded only when no bank gets more than 8 of them and
  all can have been sent before it ends, because otherwise the gateway may
  still hold some of them.
* ``line_rescan_chain`` places doorbells behind up to 12 rescans of
  answered claims and checks its lines against a bound without them, which
  is stricter than the specification's. No test drives that case to its
  worst.
* The testbench runs 212 tests at full size, 192 at the mid size and 158 at
  the reduced size. Twenty-four run at full size only (see Sizes).
* The scoreboard keeps at most 4,096 allowed states of a file. It merges
  states that differ only in which of several wired sets of one identity
  have executed, which holds while such sets settle in the order in which
  they were accepted, and it fails a run in which they do not.
* ``INJECT`` reading 0 is checked against an operation of the bank accepted
  up to 128 cycles before the arming, not against the late bounds that
  decide where the injection may land.
* ``everything_random`` makes half of its Q-Channel requests after a quiet
  spell of 200 cycles, and those are accepted about half the time. The other
  half, made under load, are all denied.
* The steering window of the wired model (52 cycles in
  ``everything_random`` and 48 in ``steer_wake_race``) is an estimate from
  the specification's queue wait figures, so it may be looser than the
  design's limit. Without a window the model takes each steered pick from the
  inputs at the trigger's edge, so a test without one must keep the members
  of a steered set awake. With one, every later message of a set whose pick
  was uncertain has two targets, which took ``idle_all_units`` past the
  scoreboard's search limit on four seeds. ``idle_all_units`` therefore keeps
  cores 40 and 41 awake and checks no sleep around a steered pick.
* ``make coverage`` stops a test at 600 s of wall time. At load averages of
  17 to 53 ``perf_throughput`` and ``perf_storm`` ran past it in coverage
  runs outside CI.
