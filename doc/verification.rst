Verification
============

The top-level testbench is a C++ harness around ``bc_top`` at full size. It
is built with Verilator, or with the team simulator's Verilator front end, and
steps the clock one cycle at a time. In every cycle the bus-functional models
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
     - print the test names, one a line
   * - ``make -C dv run T=<name>``
     - build the harness into ``build/dv/`` if needed and run one test
   * - ``make -C dv test``
     - run every test and close with ``N passed, N failed``
   * - ``make -C dv run T=<name> SIM=team``
     - the same run with the team simulator, whose command is taken from the
       tool settings

The harness is built once and every test runs from that build. Most of the
build time goes to the C++ compiler, which compiles the generated model and
the harness at ``-O1`` and the model's run-once code at ``-O0``, with
Verilator's ``--output-split`` at 10,000 and one compiler job per core.
``--assert`` stays on. On an 8-core machine this build took 537 s at a load
average near 37 (176 s in Verilator and 346 s in the compiler, 371 s of CPU
time), and 278 s at a load average near 20. The same build with all of the
C++ at ``-O2`` and the default split had produced 39 object files, with 65
generated C++ files to compile, after 38 minutes at a load average between
40 and 65, and was stopped there. With
eight tests at a time, the whole list ran in about four minutes at a load
average near 37 and in 40 s at one near 5.

The test names, their seeds and extra arguments are listed in
``dv/tests/tests.list``. The runs ``random_init_1`` and ``random_init_2`` start
the design from random flop and memory contents
(``+verilator+rand+reset+2`` with the run's seed). Tests that fail on the
current design are listed with their reason in ``dv/known_issues.txt``.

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
* A double-bit error injected through ``INJECT`` may land on any row that an
  operation of the chosen bank changes after it is armed, and the states
  before and after the repair are both kept until a read tells them apart.

A line may rise only within 64 cycles of an allowed state in which its file
was deliverable, and fall likewise. Each line must equal its file's state 64
cycles after the last accepted operation. The 16-cycle bounds are checked on
single-beat operations that meet no other operation of their bank within 64
cycles and no earlier open transaction of their port. Counters and status bits are checked against a window of 4 cycles
around the events that they count.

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
       claim result
   * - save and restore
     - saves a file with ``ENABLE`` and ``TAKE`` bursts of random lengths and
       restores it with ``ENABLE``, ``THRESHOLD``, ``DELIVER`` and
       ``RESTORE``
   * - APB master
     - setup and access phases with random gaps, checks that no wait state is
       inserted
   * - wired devices
     - level and edge toggles on ``i_wired``
   * - power controller
     - answers ``o_wake_req`` with ``i_wake_ack`` after a wake latency, lets
       cores fall asleep, and runs four-phase Q-Channel requests

Reset checks run in the harness for every test. From the second cycle of a
reset every ready and valid output, ``o_irq``, ``o_wake_req``, ``o_err_irq``,
``o_qdeny``, ``o_qactive`` and ``o_apb_pready`` must be low and ``o_qacceptn``
high. After every reset ``STATUS`` is polled, no AXI ready may be seen while
it reads ``INIT_DONE`` as 0, and initialization must end within 1,044 cycles
of the reset (the specification's bound plus the polling interval).

Tests
-----

Unless a test says otherwise, handshakes have random valid gaps, and the B and
R channels of both ports are held off at random.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - test
     - what it covers
     - cover points
   * - ``smoke``
     - two doorbells claimed in priority order, line rises and falls
     - claim results checked directly
   * - ``reg_map``
     - every register of the slot page on six slots, identities 0 and above
       ``NUM_IDS - 1``, ``COMPLETE``, bit 0 of word 0, save and restore
     - every offset read and written legally
   * - ``reg_errors``
     - every error rule of the register port: address space, unmapped
       offsets, size, length, burst type, bursts that leave their array, reads
       of write-only and writes of read-only registers, a bad strobe within a
       legal burst, ``REG_ERR_COUNT``
     - DECERR and SLVERR, zero data on every beat
   * - ``db_errors``
     - 300 illegal doorbell port accesses of every kind, dropped identities,
       legal doorbells, ``DB_ERR_COUNT`` and ``DB_DROP_COUNT``
     - every kind of illegal access
   * - ``apb_map``
     - reset values, writes and clears of every configuration register,
       unmapped addresses with ``PSLVERR``
     - every mapped and ten unmapped addresses
   * - ``array_bursts``
     - 200 bursts of 1 to 16 beats on the four arrays of four slots, INCR and
       single-beat FIXED, with doorbells in between
     - every array, every length
   * - ``outstanding``
     - 40 doorbells with B held off: exactly 32 are accepted. The register
       port with B and R held off holds 8 reads and 8 writes
     - 32 writes unanswered
   * - ``bank_full``
     - doorbells at one a cycle to eight files of one bank with claims
     - address held off by a full bank queue
   * - ``same_cycle``
     - a doorbell and a claim of the same identity, offset by -3 to +3 cycles
     - both handshakes in one cycle
   * - ``same_word``
     - 200 back-to-back doorbells to one word, then 400 more with claims.
       ``TAKE`` must return every identity set
     - repeated identity, every bit of the word
   * - ``claim_pipeline``
     - claim pairs on one file in consecutive cycles, then claims under
       back-pressure. No pair returns one identity twice
     - two claims accepted in consecutive cycles
   * - ``claim_races``
     - a claim whose address follows at once the response of a set of a
       better identity, of a ``CLEAR_EN`` of the best, and of threshold writes
       at and just above the best
     - each of the four cases on twelve files
   * - ``claim_empty_word``
     - a claim that empties a word, followed at once by ``CLEAR_PEND``,
       ``CLEAR_EN``, a ``PENDING`` write or an ``ENABLE`` write of the next
       word. The next claim must return the identity in the word after
     - each kind of clear, in the same and in the next cycle
   * - ``save_restore``
     - eight saves with ``TAKE`` and restores with ``RESTORE`` of one file
       under doorbell traffic. Every doorbell answered OKAY must be pending at
       the end
     - bursts of every length split at random points
   * - ``ecc_single``, ``ecc_double``
     - an error injected through ``INJECT`` into the pending or the enable
       word, found by each kind of operation: doorbell, ``CLEAR_PEND``,
       ``SET_EN``, ``CLEAR_EN``, ``PENDING`` and ``ENABLE`` writes and reads,
       ``RESTORE``, ``TAKE``, ``CLAIM``, ``TOP`` and a rescan. The row is first
       pushed out of the forwarding window by writes to five other rows of
       the bank. After a final read each error must be counted once with the
       right ``ERR_LOC`` and ``ERR_STATUS``, and ``o_err_irq`` must follow
     - 13 kinds, 2 words, data and check bits
   * - ``ecc_double_twice``
     - a double-bit error read twice and once more, counted once
     - through ``TOP`` and through array reads
   * - ``ecc_forward``
     - a single-bit error written into a row that the next two operations
       find in the pipeline or the window. It may be overwritten before it is
       read, and is counted at most once
     - pending and enable word
   * - ``init_access``
     - a doorbell, a claim and a write shown from the first cycle after
       reset are accepted no later than the cycle after ``STATUS.INIT_DONE``
       reads 1, and no ready is seen before
     - address handshake in the first cycle
   * - ``reset_traffic``
     - five resets of 2 to 11 cycles in the middle of doorbells, claims,
       completions, ``TAKE`` bursts and armed injections, each followed by the
       first-cycle accesses of ``init_access``
     - reset with every channel busy
   * - ``random_1`` to ``random_3``
     - 30,000 cycles of every register operation, doorbells, dropped and
       illegal accesses, claims, completions, configuration reads and
       ``BANK_IDLE`` changes on 24 files with back-pressure
     - seeds 101 to 103
   * - ``random_ecc_1``, ``random_ecc_2``, ``random_long``
     - the same traffic with errors injected at random into the pending words
       of random banks, for 30,000 and 120,000 cycles
     - seeds 111, 112 and 104
   * - ``random_init_1``, ``random_init_2``
     - the random test from random initial state
     - seeds 201 and 202
   * - ``unbuilt_ports``
     - wired toggles, cores falling asleep and Q-Channel requests under
       traffic. Every request is denied, ``o_wake_req`` stays low, and the
       scoreboard checks ``o_qactive`` and ``o_qdeny`` each cycle
     - 40 requests
   * - ``take_behind_set``
     - ``TAKE[0]`` whose address follows a doorbell's response by 1 to 7
       cycles must hold the set, and a doorbell racing ``TAKE[0]`` is either
       in the taken word or pending afterwards, never both and never lost
     - every distance from B to AR
   * - ``read_behind_rescan``
     - a claim that empties a word, followed by a ``PENDING`` read, a
       ``PENDING`` burst or ``TOP`` of the rescanned word, some with a racing
       doorbell
     - claim to read distances of 1 to 7 cycles
   * - ``rescan_superseded``
     - ``CLEAR_PEND`` 70, a set of 200 and ``CLEAR_PEND`` 200 at gaps of 0 to
       8 cycles, the set sent both as ``SET_PEND`` and as a doorbell, each
       followed by a claim that must return 330
     - every write spacing
   * - ``claim_file_number``
     - the file number in bits 24:16 of the claim result on 20 slots, and
       ``COMPLETE`` answered OKAY with no effect
     - host and guest slots at both ends of the slot range
   * - ``model_selftest``
     - the reference model and the scoreboard on their own, without the
       design: decoding, claims, memory errors, and scripted handshake
       sequences that the scoreboard must accept or flag, among them reads
       racing the beats of a write burst and writes answered between the
       address and data of another write
     - every ordering rule with one allowed and one forbidden value
   * - ``unit_bank``
     - the bitmap bank's own testbench, run by ``make -C dv/unit/bank run``
     -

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
       identities uniform over all files with every identity enabled, claims
       at a tenth of the doorbell rate (1,999 claims)
     - at least 0.9
     - 0.987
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

Results
-------

The figures above and the table below come from one Verilator build of the
design as it stood when this plan was last run, with assertions on, and every
test of the list run from that build. The same list, built once with the
team simulator (``SIM=team``) and run by hand, passed as well. CI runs the
Verilator build only.

.. list-table::
   :header-rows: 1

   * - result
     - tests
   * - passed
     - every test of the list but ``unit_bank``: ``smoke``, ``reg_map``,
       ``reg_errors``, ``db_errors``, ``apb_map``, ``array_bursts``,
       ``outstanding``, ``bank_full``, ``same_cycle``, ``same_word``,
       ``claim_pipeline``, ``claim_races``, ``claim_empty_word``,
       ``save_restore``, ``ecc_single``, ``ecc_double``,
       ``ecc_double_twice``, ``ecc_forward``, ``init_access``,
       ``reset_traffic``, ``random_1`` to ``random_3``, ``random_ecc_1``,
       ``random_ecc_2``, ``random_long``, ``random_init_1``,
       ``random_init_2``, ``unbuilt_ports``, the five ``perf_`` tests,
       ``model_selftest``, ``take_behind_set``, ``read_behind_rescan``,
       ``rescan_superseded`` and ``claim_file_number``
   * - failed
     - none, and ``dv/known_issues.txt`` is empty
   * - not run here
     - ``unit_bank``, which belongs to the bank's own testbench

Tests to come
-------------

The units below are not yet present, and their tests will be added with them.

.. list-table::
   :header-rows: 1

   * - part
     - tests
   * - wired sources
     - level and edge sources through the route table, a level source held
       until ``COMPLETE`` names its file and identity, an edge while the clock
       is stopped
   * - steering
     - round robin within a core set, awake cores preferred, a burst to a
       sleeping set wakes one core, and the protocol models' case of a core
       that falls asleep after its line rose while a second message of the
       same source arrives before its wake request
   * - moderation
     - count and timer release, urgent identities bypassing, a window opened
       by ``SET_EN``, a threshold drop, a delivery enable and a restore with
       no doorbell, merged sets counted one by one
   * - remap swap
     - a swap with sets queued in every bank and a doorbell raising a line in
       the swap cycle, a completion written after the swap
   * - wake
     - wake request and acknowledge, a core that falls asleep with its line
       asserted and is woken after the Q-Channel exits
   * - Q-Channel
     - acceptance when idle, denial during a swap, an open wake handshake or a
       running moderation timer, a request racing an arriving doorbell, and
       the protocol models' case of a request in the cycle in which a
       sleeping core's line rises
