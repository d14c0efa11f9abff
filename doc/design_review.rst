Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan step by step: operations
that meet on one file or row, full queues, memory errors, resets and mode
changes in mid-operation, and the cycle and access budgets. Only faults that
could be shown with a failing case were kept. A second review of the revised
plan added five findings on the units that are built last. A third review
took the detailed plan of those units (moderation, the guest file swap, wired
sources, steering, the wake handshake and the Q-Channel) and added nine. A
review of the RTL of those units, once built, found three faults and two gaps
in the specification. A review of the change from the lowest-first line event
choice to a round-robin choice found five, and a review of the two-stage
synchronizers on the power inputs found one fault and two gaps. A failure of
the testbench at reduced size was traced to the test. A random test found a
fault in moderation, which a directed test then isolated. These two rows are
given last, before the review of the remote doorbell port and a review of
release 1.0.

Each finding below gives the failing case, its severity, the fix as the
interface specification now states it, and the test that covers it. Test
names are those of the test plan in Verification. Findings whose unit is not
yet present say which tests are still to come. A property is one of the
four invariants of the proof checker, which runs as a concurrent assertion in
every test and is proved by induction on the bank slices, for each bank
``n`` the proofs ``bc_bank.nothing_lost_bank<n>``,
``bc_bank.no_duplicate_bank<n>``, ``bc_bank.correct_choice_bank<n>`` and
``bc_bank.line_bound_bank<n>`` (see Formal proofs in Verification). The single-owner
rules are the proofs ``bc_bank.sram_access`` and
``bc_bank.row_source_bank<n>``, the port rules the proofs ``doorbell.*``,
``register.*`` and ``power.*``, and the line event choice of the round-robin
review the proofs ``deliver.*``.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - Two claims queued back to back on one file both return identity 200,
       because the first claim's clear reaches the selection tree after the
       second claim reads the cached best. The same gap lets a claim miss a
       better set answered just before it, return an identity masked by a
       CLEAR_EN just ahead of it, or use an old threshold.
     - serious
     - An operation counts as in flight until its row update or register
       write has reached the selection and delivery state, and a file's best is
       unknown from a claim's issue until the claim's own update lands. The
       ordering contract of the specification follows from this.
     - ``claim_pipeline``, ``claim_races``, ``perf_claim_latency``, properties
       ``no_duplicate`` and ``correct_choice``
   * - A claim empties word 2 and the rescan finds word 5, but a clear of word
       5 just behind the claim (or a double-bit error in its enable word)
       leaves it empty. The best was then taken as none while word 9 still held
       deliverable identities, and an empty update could leave the rescan
       unfinished for good.
     - serious
     - An empty rescan result clears its summary bit and the rescan runs again.
       Only a non-empty update of a lower word cancels a rescan.
     - ``claim_empty_word``, ``ecc_double`` (rescan case), property
       ``correct_choice``
   * - A set of a masked identity followed by SET_EN, a threshold change, a
       delivery enable or a restore makes the file deliverable without a new
       set, so no moderation window opens and the line stays low.
     - serious
     - A window opens whenever a held file has a deliverable identity and none
       is open. An unknown best during a rescan changes nothing.
     - ``mod_openers``, ``mod_limits``
   * - Two guest slots swap files that sit in different banks. In the swap
       cycle the two banks send line events with old and new slot fields, and
       the last one wins, so a slot can stay high or low.
     - serious
     - The swap freezes the line events of both files, waits until none is in
       flight, swaps the slot fields and then releases them.
     - ``swap_lines``, ``swap_queued``
   * - A hypervisor reads pending word 4 as zero, a doorbell for identity 260
       is ordered after the read, and restoring another image overwrites the
       word, so 260 is lost.
     - serious
     - ``TAKE[w]`` returns a pending word and clears it in one operation, and
       ``RESTORE[w]`` ORs the saved word back in.
     - ``save_restore``, property ``nothing_lost``
   * - A quiescence request is accepted while a line is asserted on an awake
       core, the clock stops, and the core then falls asleep. No wake request
       can be raised. An open wake handshake froze the same way.
     - serious
     - A Q-Channel request is accepted only while ``o_qactive`` is low, which
       is high while a core with an asserted line sleeps, so the clock runs
       again and the core is woken after the exit.
     - ``q_sleep_after_accept``, ``wake_handshake``, ``power_traffic``
   * - With a small ``BANK_IDLE`` a claim drains the bank pipeline, the bank
       stops its clock, and the rescan started a cycle later waits without a
       clock until unrelated traffic reaches the bank.
     - serious
     - A waiting rescan counts as bank activity. A bank stops only after it has
       had no operation, queued or in flight, and no rescan waiting, for
       ``BANK_IDLE`` cycles.
     - ``perf_idle`` (``BANK_IDLE`` 1 with claims that empty their words),
       ``idle_bank_min`` (the same with wired messages)
   * - A TOP, an array read or a rescan of a row with a double-bit error
       repairs nothing, so every later read logs the error again.
     - minor
     - The repaired row is written back, so each error is detected and counted
       once. A claim whose own row holds a double-bit error returns the
       identity chosen before the repair and clears it in the repaired word.
     - ``ecc_double_twice``
   * - Merged sets counted once would make the moderation count depend on
       queue occupancy, which the model cannot predict.
     - minor
     - Each queue entry carries a saturating count of its merged sets.
     - ``mod_count``
   * - Claim 1 empties its word and claim 2, accepted one cycle later, waits for
       the rescan and answers 15 cycles after its address.
     - minor
     - A claim that takes the only bit of its word starts the rescan at once.
       Two claims to one file accepted in consecutive cycles each answer within
       10 cycles.
     - ``perf_claim_latency``, ``claim_pipeline``
   * - In a storm on identity 1 with a masked identity in word 14, every claim
       rescans row 14, which is read but never written, so every claim costs an
       SRAM read.
     - minor
     - Every row that passes the write stage enters the bank's window of the
       last four distinct rows, and a row found there is not read from the
       SRAM.
     - ``perf_storm``
   * - A timer-less moderation window stays open indefinitely and denies every
       quiescence request.
     - minor
     - Only windows with a running timer deny quiescence.
     - ``mod_limits`` for the count-only window, ``q_count_window`` for the
       quiescence request
   * - The plan claimed that host files of neighbouring cores fall in different
       banks, but cores 31 and 32 share bank 2.
     - minor
     - The bank is the XOR fold of the file number, and the host files of eight
       cores aligned on a multiple of eight fall in eight different banks.
     - ``perf_storm`` (files 32 to 60)

Findings of the second review
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - A rescan is superseded by a set to a lower word, and an empty update of
       that word then arrives. Taken as a result, it could leave an identity
       that a claim has just cleared as the file's best, so a later claim
       returns it twice.
     - serious
     - An empty update never supplies a best. It clears its summary bit and
       the rescan runs again, so a claim returns the best deliverable identity
       at its point in the file's order.
     - ``claim_empty_word``, ``random_1`` to ``random_3``, ``random_long``,
       properties ``no_duplicate`` and ``correct_choice``
   * - A level source is claimed from a guest file that is then moved to
       another slot. The completion written to the new slot names a file that
       no longer matches the slot, and the source stays outstanding.
     - serious
     - The claim result carries the file number in bits 24:16, and a level
       source stays outstanding until a ``COMPLETE`` write carries the file and
       identity of its message, wherever the file now sits.
     - ``swap_claims`` for the file number and the completion through the new
       slot, ``wired_swap_complete`` for the level source
   * - An edge pulse on a wired source arrives while the Q-Channel has stopped
       the clock and is never seen.
     - serious
     - An edge that arrives while the clock is stopped is held until the
       running controller takes it, and ``o_qactive`` is asserted while it is
       held.
     - ``q_stopped_edge``
   * - Quiescence is accepted while a guest file swap is in progress, and the
       line change of the moved file is never sent.
     - serious
     - Quiescence is denied while a swap is in progress or a line change is
       not yet sent, and ``o_qactive`` is asserted during that time.
     - ``swap_errors`` and ``swap_reset`` for ``STATUS.SWAP_BUSY``,
       ``q_swap_race`` for the quiescence request
   * - A burst of wired interrupts steered to a sleeping core set wakes a
       different core for each message.
     - minor
     - Steering that has to wake a core of a set picks one core and keeps
       picking it until a core of the set is awake, so a burst wakes one core.
       With no awake core it picks first a core that will be woken anyway,
       then the core it picked before.
     - ``steer_burst_wake``, ``steer_round_robin``

Findings of the third review
----------------------------

Where the fix column reads "to be decided", the designers must still answer,
and the text after it is the proposed fix.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - The block has accepted a quiescence request and the clock still runs.
       An enabled level source rises just before a clock edge, which loads the
       first synchronizer stage, so ``o_qactive`` is high for less than a
       cycle and the clock controller can miss it. The clock stops with the
       change inside the synchronizer or the message inside the gateway, and
       ``o_qactive`` covers neither, so the interrupt waits until the clock
       runs again for another reason. A rise just before the edge that ends
       hold passes both the registered idle term and the decide check the same
       way, and that register takes the asynchronous pin compare without a
       synchronizer.
     - serious
     - ``o_qactive`` is also high while the block is not idle by its own
       flop-based state, and its wired term compares each enabled input with
       the synchronized value, so a change keeps it high until the message
       has reached its line, also while the clock is stopped. The hold and
       decide registers take only synchronized terms. A wired change in the
       last cycles before the answer may therefore be accepted, and it is
       then seen through ``o_qactive`` after the acceptance. The
       specification says so.
     - ``q_level_race``: a level rise in each cycle from 4 before to 4 after
       the acceptance, with a controller that samples ``o_qactive`` only at
       clock edges. The Wake and Q-Channel model has a level source with
       both synchronizer stages and a controller that can miss a short
       ``o_qactive`` pulse.
   * - Eight ``CLAIM`` reads and eight ``CLEAR_PEND`` writes on one slot are
       accepted, alternating, just before a ``SWAP`` transfer, with no
       back-pressure. Each claim empties its word, and the clear behind it
       empties the next word while its rescan is out, so the next claim waits
       for a second rescan, about 10 cycles a pair. The swap ends about 75
       cycles after the transfer, against 64. Doorbells to the same bank add
       their queue wait. The 16 cycles for the lines after the swap also fail
       when the slice has a backlog of marked files, because timer releases
       and row updates can mark two files a cycle while one is sent.
     - minor
     - The duration bound holds for banks with no other traffic, and the
       specification adds 3 cycles for each array beat and 10 for each
       ``CLAIM`` or ``TOP`` that follows another operation of its file, and
       the queue time of a backlog. The line event choice is round-robin,
       and the specification bounds the lines after the swap by
       ``15 + FILES_PER_BANK`` cycles, of which up to ``FILES_PER_BANK - 1``
       are line changes that the bank sends ahead of the moved file.
     - ``swap_duration`` checks the bound with no other traffic,
       ``swap_bound_load`` behind array beats, a ``TOP`` and claims accepted
       just before the transfer, and ``swap_bound_stretch`` under held
       responses and withheld write data. ``swap_line_backlog`` checks the
       lines after a swap with line changes of 118 other files in flight, and
       ``swap_line_queue`` checks them at 16 cycles plus the changes sent
       ahead. ``swap_claim_clear`` runs the exact pattern above, claims
       alternating with ``CLEAR_PEND`` writes on one slot, against the
       duration bound.
   * - Identities 5 and 6 share word 0 of a held file, only 5 is enabled and
       ``COUNT`` is 3. Doorbells of 6, 6 and 5 are answered one after the
       other. In an idle bank the sets of 6 execute while the window is
       closed, 5 opens it with a count of 1 and the line stays low. In a
       backed-up bank the three sets merge into one entry, which opens the
       window with a count of 3 and releases it at once, ahead of the count
       row's lower bound. The outcome depends on queue occupancy.
     - minor
     - The sets merged into the entry that opens a window all count, and the
       specification says so.
     - ``mod_count`` checks exact releases in a quiet bank and after merged
       bursts in a backed-up one. ``mod_masked_merge`` runs this case in a
       quiet bank, where the window opens with a count of 1, and behind a
       backlog, where any count from 1 to 3 is allowed at the opening and
       the release is checked at the quiet sets that follow.
   * - A held file with ``COUNT`` 3 has counted 2 sets. Identity 5, alone in
       word 0, is deliverable and 900 is pending above the threshold. A
       ``CLAIM`` takes 5 and a doorbell of 7 follows. If 7 executes before the
       rescan of word 14 returns, nothing has changed while the best was
       unknown, so the count reaches 3 and the line rises. If the rescan
       returns first, the window closes and 7 opens a new one with a count
       of 1. Rescans of other files of the bank decide which, so the model
       cannot.
     - minor
     - A set that executes after a ``CLAIM`` which leaves nothing
       deliverable may count in the old window or open a new one. The
       specification allows both, and so does the scoreboard.
     - ``mod_random_1``, ``mod_random_2`` with claims that empty words of
       moderated files
   * - ``MOD_PRESCALE`` is 1 and a window with ``TIMER`` 1 has just opened.
       ``MOD_PRESCALE`` is written to 1000 while the prescale count is 0.
       The new period should start with the next tick, which is due in one
       cycle, but the prescaler compares its count with the live value, so
       the next tick comes 1,001 cycles later and the line about 1,000 cycles
       after its bound.
     - minor
     - The prescaler loads ``MOD_PRESCALE`` at each tick and compares its
       count with that copy. A change in either direction then applies from
       the next tick, and a lowered value never stalls the count.
     - ``mod_apb_write`` and ``mod_timer`` change ``MOD_PRESCALE`` between
       windows. ``mod_prescale_raise`` raises it to 1000 from 1 and from 99
       while a window with ``TIMER`` 1 waits for its first tick, and checks
       the timer bound of the old period once the window has surely opened.
   * - ``o_wake_req[c]`` is high and the power controller, which takes some
       cycles to wake the core, has not acknowledged when the block is reset.
       The request falls in reset and the controller then raises
       ``i_wake_ack[c]`` with the request low, which the specification
       forbids, so the controller-side assertion fails in a reset under
       traffic. The block itself recovers, because it waits for that
       acknowledge to fall.
     - minor
     - After a reset of the block the power controller may still acknowledge
       a request that the reset withdrew. The specification says so, and the
       controller-side assertion is off from the reset until that
       acknowledge has fallen.
     - ``wake_handshake`` ends with a reset while a request is open and the
       late acknowledge
   * - The block is quiescent with ``i_qreqn`` and ``o_qacceptn`` low. With the
       clock stopped, a pulse on ``i_rst_n`` is never sampled, and
       ``o_qactive``, masked by the reset, does not ask for the clock, so the
       block later resumes with its old state. With the clock running, reset
       raises ``o_qacceptn`` while ``i_qreqn`` is low, a transition the
       Q-Channel does not have.
     - minor
     - The block is reset on its own only with ``i_clk`` running and
       ``i_qreqn`` high, and otherwise together with the clock controller.
       The specification states this under Reset and initialization.
     - none, because it is a rule of use
   * - Interrupt lines says that every line equals its file's deliverable
       state once no operation has been accepted for 64 cycles. A held file
       keeps a deliverable identity with its line low until its count or
       timer is reached, and a timer release can raise a line long after the
       last operation. A model written from that sentence flags both.
     - minor
     - The rule compares each line with its moderated level (deliverable, and
       urgent or released), and it applies 64 cycles after the later of the
       last accepted operation and the latest cycle an open timer window may
       be released.
     - ``mod_random_1``, ``mod_random_2``
   * - The specification lets only an edge caught in the 4 cycles before a
       disabling ``ROUTE`` write go missing. A message that reads its route
       entry after the write is discarded, and with other sources waiting the
       arbiter can hold a request for up to 255 grants, so an edge caught long
       before the write is lost as well.
     - minor
     - The rule also covers an edge or level message that is still waiting
       for its grant when the write completes, as the 8-cycle edge rule
       already does for sources with messages waiting.
     - ``wired_route_traffic`` with other sources active

Findings of the RTL review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - A wired edge brings a file's best up in cycle W. The delivery slice
       marks the file at the end of W + 1, and in W + 1 every idle term is
       true, so ``o_qactive`` is low with a line change unsent. The same
       cycle follows a ``THRESHOLD`` or ``DELIVER`` write, the opening of a
       window with ``TIMER``, and a count release, which moderation counts
       one cycle after the row update. A clock controller that stops the
       clock in that cycle leaves the line low and the core asleep with no
       bound.
     - serious
     - The delivery slice reports a line change as unsent from the cycle in
       which the level is seen to change and while moderation counts a row
       update, and moderation reports a running timer from the cycle its
       window opens.
     - ``q_stopped_gap`` checks ``o_qactive`` in every cycle from a wired
       edge, a level rise, a doorbell, a ``THRESHOLD`` or ``DELIVER`` write
       and a count release until the line has its new level
   * - A level source's message waits in the gateway under back-pressure. The
       source is disabled and enabled again as an edge source, and its next
       edge is granted. The grant clears the mark that ended the old message,
       which then makes the source outstanding in edge mode, and the
       gateway's assertion fails.
     - minor
     - The mark is cleared only by a new level grant, which cannot happen
       while the old message is still on its way.
     - ``wired_level_to_edge``, which fails on the old gateway
   * - ``MOD_PRESCALE`` is written in the last cycle of a tick period. The
       reload at the end of that cycle takes the old value, so the next
       period still has the old length.
     - minor
     - The written value is passed straight to the reload, and an assertion
       of the configuration port checks it. At the ports the old design
       behaves as one that takes every write a cycle later, which the
       specification does not fix, so no port test can tell them apart.
     - ``mod_prescale_edge`` (timer bounds after writes in the last cycles
       of a period), with the assertion
   * - A level source whose trigger stays high re-arms from the ``COMPLETE``'s
       data beat, before its response handshake, which the specification
       named as the moment of re-arming.
     - spec gap
     - The specification allows any cycle from the last data handshake to
       the response handshake, and the model and scoreboard follow it.
     - ``wired_level_complete_bready``
   * - A steered message waits in the gateway under back-pressure (during
       initialization, or behind a full bank queue) while its set's
       membership is written. Steering reads the membership when the message
       reaches it, so the message can go to a core that was not a member when
       its trigger rose, or escape being dropped.
     - spec gap
     - The specification says that a membership write after the trigger may
       or may not apply to the message.
     - ``steer_membership_backlog``: steered edges to an empty set during
       initialization and behind a full bank queue, then the set written

Findings of the line event review
---------------------------------

The change replaces the lowest-first choice of marked files in a delivery
slice with a round-robin choice, and keeps the choice and the slot select in
two stages. The first row is the case that called for it. The fixes of the
other rows are in the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - Doorbells and claims aimed at local files 0 and 1 of one bank keep
       the bank busy every cycle, so one of the two changes its level and is
       marked again in every cycle. A doorbell then makes local file 63 of
       the same bank deliverable, and its line never rises, because the
       delivery slice sends the lowest marked file first. The line of a file
       moved by a swap waits in the same way.
     - serious
     - The slice takes marked files in round-robin order, starting after the
       file taken last, so at most ``FILES_PER_BANK - 1`` other files are
       taken ahead of a file that is not frozen. The searches run on the
       marks alone, and a frozen file that is taken sends nothing and keeps
       its mark. The specification gives the line bounds with waiting
       changes, under a backlog and after a swap as fixed figures.
     - ``line_fair_bank``, ``line_fair_swap``, and the wait assertion of the
       delivery slice in every test
   * - The pointer is loaded from the line event that leaves, so the choice
       in a cycle starts after the file chosen two cycles before. A file
       whose level changes again in the cycle its change is chosen is chosen
       again in the next cycle. With local files 0 to 63 of a bank marked,
       and each of 0 to 62 changing again in its choice cycle (one every
       other cycle), local file 63 waits for 126 changes instead of the
       stated ``FILES_PER_BANK``.
     - minor
     - The pointer is a register of the files above the last file taken,
       loaded from the choice in the same cycle, so every choice starts after
       the one made in the cycle before. Reset clears it, and the first
       search starts at local file 0. A marked file that is not frozen has at
       most ``FILES_PER_BANK - 1`` other files taken ahead of it.
     - ``line_fair_bank`` with every file of one bank changing level once
       or twice a cycle, and the wait assertion of the delivery slice
   * - The 16-cycle bounds of Interrupt lines and Moderation assume only that
       no other operation is in the file's bank. Timer releases,
       ``MODERATION`` and ``URGENCY`` writes and the slot writes of a swap
       mark other files of the slice without one. Local files 0 to 62 of
       bank 0 have timer windows that fall due together, so the scan
       releases them one a cycle in ascending order. A doorbell to idle,
       unmoderated local file 63 is marked together with the release of
       local 10. Lowest first and round robin with the pointer on local 9
       both send 10 to 62 first, and the line rises 64 cycles after the
       doorbell.
     - minor
     - Each other file of the bank that is taken ahead of the file's own
       change adds one cycle to the 16-cycle figures and the timer bound, at
       most ``FILES_PER_BANK - 1``. The 16-cycle figures become 79 cycles at
       full size, and a timer release comes by
       ``A + 15 + T * (P + 1) + 2 * FILES_PER_BANK``. A bank queue backlog
       adds its queue time.
     - ``line_fair_bank`` with the release stream and the doorbell marked
       at every offset of it
   * - The ``n`` of the bound after a swap counts only changes of files with
       a lower local index, and ``swap_line_backlog`` and
       ``swap_line_queue`` allow one cycle for each. A moved file at local
       20, with the pointer on local 30 and a change waiting on every other
       file of the bank, waits for 53 changes, 33 of them of higher files.
       ``swap_line_backlog`` marks files on both sides of the moved ones,
       so it can fail a correct design by those 33 cycles.
     - minor
     - The bound after a swap is ``15 + FILES_PER_BANK`` cycles (79 at full
       size), because at most ``FILES_PER_BANK - 1`` other files, the other
       moved file included, are taken ahead of a moved file after the swap
       ends. The rule that the higher moved file counts the other is
       dropped.
     - ``line_fair_swap`` with the moved file above and below the pointer
       and both moved files in one bank. ``swap_line_backlog`` and
       ``swap_line_queue`` allow a cycle for each file of the round-robin
       pass that ends at the moved file, higher files included.
   * - The wait of a set in its bank queue has no fixed figure per
       operation ahead, because a ``CLAIM``, ``TOP`` or ``REG_READ`` ahead
       waits for the rescans of its file. Identity 5 is alone in word 0 of
       a file, word 1 has a double-bit error in its enable word and word 2
       is deliverable. Two claims are accepted in cycles 0 and 1. The early
       rescan reads word 1 in cycle 5 and empties it, the rescan of word 2
       issues no earlier than 10, and claim 2 issues no earlier than 14
       instead of in 9. It answers at least 15 cycles after its address
       against 10, and a set behind it waits 5 cycles more. Each further
       word with such an error adds 5.
     - minor
     - The specification gives the wait per item ahead. Each operation or
       rescan takes 2 cycles. A ``CLAIM``, ``TOP`` or register read adds 4
       behind an operation of its file, 5 behind a word read, and 5 for each
       rescan that it waits for, which is one after a claim that empties its
       word and one more for each word that a rescan finds empty. The
       rescans of a file end after ``WORDS_PER_FILE``, so no stall is
       without a bound. A bank restart adds 2 only to an empty bank. The
       claim figures of Interrupt lines and Guest file swap allow 5 more
       cycles for each word emptied by a double-bit error.
     - Still to come: a pair of claims to one file with one and with two
       such words on the rescan path and a set of a held file behind them,
       checked against the stated waits and the count release
   * - At the proof size each bank holds one file, so the ``line_bound``
       proof passes with lowest first, with round robin or with a broken
       pointer. In simulation the checker and the scoreboard's late side
       expect the line 16 cycles after a quiet bank queue or after the
       handshakes, so the release stream case above fails a correct design.
     - minor
     - An assertion in the delivery slice checks in every test that a
       marked file that is not frozen is sent within ``FILES_PER_BANK``
       cycles. The checker and the scoreboard are to allow
       ``FILES_PER_BANK - 1`` more cycles while another file of the bank has
       a line change waiting, and Verification is to say that the block
       proof cannot reach the choice. Neither is done yet.
     - ``line_fair_bank`` with the checker watching local file 63

Findings of the power input review
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - The block is quiescent and ``i_clk`` still runs. Core 3 has an
       asserted line and sleeps for three cycles, so its view falls and
       ``o_wake_req[3]`` rises. ``o_qactive`` is high only until the view is
       high again, about five cycles, and the clock controller need not see
       it. The controller stops the clock, and the power controller raises
       ``i_wake_ack[3]``, which is never sampled. The request stays high with
       its acknowledge given, and ``o_qactive`` has no term for it, so the
       handshake stays open until unrelated traffic restarts the clock. A
       core that falls asleep just before the decision opens a handshake
       after the acceptance in the same way.
     - minor
     - ``o_qactive`` is also high while any ``o_wake_req`` is high. The
       request is a flop, so the term adds no glitch, and the clock runs
       until the acknowledge has been taken. A Q-Channel request that meets
       an open handshake is still denied within the answer bound. Both are
       in the Q-Channel and Wake handshake sections of the specification.
     - Assertions in ``bc_power``: an open request keeps ``o_qactive``
       high, no request is open at an acceptance, and a decide with an open
       handshake denies. Still to come: a ``power_input_phase`` case with
       that short sleep while quiescent, the clock stopped once
       ``o_qactive`` falls and the acknowledge raised while it is stopped,
       and an open request counted as work that needs the clock in the Wake
       and Q-Channel model.
   * - The clock controller restarts the clock to end a quiescence for a
       reason of its own, raises ``i_qreqn`` and stops the clock after one
       more edge, which the specification allows while ``o_qacceptn`` is
       low. The rise is held in the first synchronizer stage, the view stays
       low and ``o_qacceptn`` never rises. The block is idle, so ``o_qactive`` is low and the
       controller waits for the exit with the clock stopped. The exit used to
       take one edge and now takes three.
     - spec gap
     - The clock may be stopped only while ``i_qreqn`` and ``o_qacceptn`` are
       both low. From the rise of ``i_qreqn`` it runs until ``o_qacceptn``
       has risen. The Q-Channel section states this, and the RTL is
       unchanged.
     - None, because it is a rule of use. Still to come: the power checker
       flags a clock stop between the rise of ``i_qreqn`` and the rise of
       ``o_qacceptn``.
   * - A reset withdraws ``o_wake_req[c]`` before the power controller has
       answered, and its wake takes longer than initialization. By the late
       acknowledge a new line of core ``c`` can have raised a new request,
       which takes that acknowledge as its own and falls. An acknowledge that
       rises in the two cycles before the new request is not yet in the view,
       so the request rises against an acknowledge that is already high and
       falls one or two cycles later, possibly unseen by the power
       controller. The core is requested again once the view is low, so no
       wake is lost, but the specification has the late acknowledge arrive
       with ``o_wake_req[c]`` low.
     - spec gap
     - The Wake handshake section says that a late acknowledge can meet a
       new request of the core, which takes it as its own, and that the
       request can then rise while the acknowledge is already high and fall
       1 or 2 cycles later. A late acknowledge that rose with the request
       low may fall at any time. The controller-side assertion allows both,
       and the RTL is unchanged.
     - ``wake_handshake`` for the late acknowledge after reset. Still to
       come: the late acknowledge placed in each cycle from 2 before to 2
       after a new request of the core.

Findings of the reduced-size runs
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - One bank holds four files. ``MOD_PRESCALE`` is 1, and a doorbell
       accepted in cycle ``A`` opens a window of file 3 with ``TIMER`` 1 in
       a quiet bank. ``MOD_PRESCALE`` is then written to 1000, and the write
       completes in ``A + 23``. The test reports the line asserted in
       ``A + 24``, past the timer bound of ``A + 22``.
     - minor
     - None in the RTL or the specification. The line rises in ``A + 16``.
       The test started to watch the line only when its write had completed,
       which at mid and full size still falls inside the bound. It now
       records the rise from the doorbell on. An assertion in
       ``bc_moderation`` now holds the release to ``FILES_PER_BANK + 1``
       cycles after the tick count reaches ``TIMER``, the fixed latency that
       the timer bound counts on.
     - ``mod_prescale_raise`` at every size, and ``mod_timer`` and
       ``mod_prescale_edge`` at every size for the assertion

Findings of the tests
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - A held file has counted 2 sets, and its urgent best identity 424
       asserts its line under ``URGENCY`` 543. A ``MODERATION`` write sets
       ``URGENCY`` 303 and ``COUNT`` 2. The new ``URGENCY`` reaches the line
       in the cycle after the write is applied, but the count is compared
       with the new ``COUNT`` only in that cycle, so the release is
       registered a cycle later. The line is low for one cycle, 3 cycles
       after the transfer, although it is asserted under both the old and
       the new settings. No identity is lost or duplicated.
     - minor
     - In the cycle in which a write is applied, moderation compares the
       written file's count with the new limits as well as the old ones, so
       the release and the new ``URGENCY`` reach the line in the same cycle.
       An assertion of ``bc_moderation`` requires every window that its own
       limits release to be released, also in the first cycle after a write.
       A release by the timer still waits for its scan visit, as the
       specification allows.
     - ``mod_write_glitch`` at every size, which fails on the old design,
       and ``swap_power_random_1`` at mid size, where the drop was first seen

Findings of the remote doorbell port review
-------------------------------------------

The remote doorbell port was reviewed as a change to the architecture, in the
same way, before its RTL. The reviewer recomputed the budgets (about 0.92
doorbells a cycle on each port by a cycle model of the router, banks and
SRAM, 12 cycles from a remote doorbell to its line, each SRAM about half busy)
and found three faults. The protocol model of the messages, extended with the
remote port before the RTL, and the first top-level tests found two more.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - The remote master's address for file 37 is checked and accepted, the
       configuration port clears ``REMOTE_EN[37]``, software saves and
       reloads file 37 for another guest, and then the held data arrives and
       sets identity 77 in the new guest's file. An interrupt is lost to one
       guest and given to another.
     - serious
     - The check is made in the stage after address and data are paired. A
       ``REMOTE_EN`` write applies to every doorbell paired after it, and
       ``STATUS.REMOTE_BUSY`` reads 1 while a set checked before the write
       has not entered its bank queue.
     - ``remote_held_data``, ``remote_close_take``, ``remote_save_race``, the
       proofs ``doorbell.remote_*``
   * - Both ports ring one word of bank 0 every cycle. The bank takes one
       push a cycle, so each port gets every second cycle although the queue
       never fills, and a test of the old rule of one doorbell a cycle fails.
     - minor
     - The port takes one doorbell in each cycle in which the bank router
       takes its set, and a bank takes one push a cycle from all sources.
     - ``remote_bank_rate``, ``remote_same_row``
   * - A steered message waits at the router behind the doorbell port, the
       remote port and the register port, so its ``i_core_awake`` view is 8
       cycles old against the stated 6.
     - minor
     - Each operation of another source taken ahead at the router adds one
       cycle to the view age and to the wired latency bounds, at most three.
       The queue wait counts 14 operations ahead, 3 of them taken by the
       router.
     - ``remote_wired_load``, ``router_wired_wait``, ``mod_bank_stream``
   * - A doorbell is checked and waits at the router for a busy bank while
       ``REMOTE_EN`` is cleared. A ``STATUS`` read that shows the busy bit
       through the lag that the other status bits may have returns 0, and the
       ``TAKE`` of the save enters the queue ahead of the set.
     - serious
     - ``REMOTE_BUSY`` has no read lag, and it stays 1 until the set has
       entered its bank queue, also while the set waits at the router.
     - ``remote_save_race``
   * - A steady stream of remote doorbells to open file B keeps a busy bit
       that covers every held set at 1, so software that has closed file A
       never reads 0 and cannot finish its save.
     - serious
     - ``REMOTE_BUSY`` counts only the sets checked no later than the cycle
       of the last ``REMOTE_EN`` write.
     - ``remote_busy_other_files``, ``remote_close_take``

The reviewer also worked through these cases and found no fault: the load and
utilization of the banks, the merge of two ports' sets to one row, claims
racing remote doorbells under the ordering contract, 32 outstanding writes on
both ports with held write responses, error responses keeping their place, a
Q-Channel request racing a remote address, reset and initialization gating,
and the swap, in which the enable bit stays with the file.

Findings of the rate limiting review
------------------------------------

Per-device doorbell rate limiting was reviewed as a change to the
architecture before its RTL. The reviewer worked configuration writes that
meet doorbells in the check, ticks that meet takes, a stopped clock, the
moderated-file bounds with the new stage and the isolation target through the
plan, and found four faults. The plan was changed for each.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - A doorbell of device A matches limiter 0 (burst 16, 16 tokens) in the
       cycle in which a write sets limiter 0 to enable 0 and burst 0. The
       fill empties the bucket before the decision, and the doorbell is
       throttled, although it had tokens under the old configuration and is
       not limited under the new one. A set is lost.
     - serious
     - Match, mask and enable apply to doorbells paired after the write's
       cycle, and the fill with the new rate and burst comes one cycle later,
       so a doorbell paired in the write's cycle or earlier is decided on the
       old tokens and its take is lost in the fill.
     - ``limit_write_race``, the proof ``rate_limit.config_write``
   * - Device A at 1 token per 64 cycles with a burst of 16 sends 16
       doorbells, the block quiesces for 450,000 cycles, and A's next
       doorbell is throttled although A is far below its rate.
     - serious
     - Every enabled bucket is filled to its burst when a quiescence ends. A
       device that floods keeps the block from quiescing, so it never earns
       the fill.
     - ``limit_quiesce_fill``
   * - With a decision stage of its own after the check stage, a doorbell
       into a stopped bank for a file with a timer limit raises the line one
       cycle past the timer release bound on both ports.
     - serious
     - The device is matched in the pairing cycle and decided in the one
       check stage, so the doorbell port gains one cycle and the remote
       doorbell port none.
     - ``limit_stopped_release``, ``perf_limit_latency``
   * - The prescaler's phase is not given, and a doorbell's check cycle moves
       with router waits that the ports do not show, so the isolation count
       cannot be derived.
     - moderate
     - The prescaler runs from reset and restarts on its write. A checker
       allows either outcome for a doorbell whose possible check cycles hold
       a tick, a fill or its bucket's last take, and the isolation target is
       a range of two.
     - ``perf_limit_isolation``, ``perf_limit_isolation_remote``,
       ``limit_tick_phase``

The review also named back-to-back doorbells of one device, both ports,
refusals meeting the response order, ``REMOTE_EN`` and ``REMOTE_BUSY`` with
the new stage, reset in mid-traffic, full entries behind the push register,
the throughput target and the area budget. It reported faults only, so these
cases are not recorded as worked through. Tests of them are
``limit_back_to_back``, ``limit_refusal_order``, ``limit_remote_busy``,
``limit_reset_traffic`` and ``perf_limit_throughput_dual``.

Findings of the release review
------------------------------

A review of release 1.0 from an integrator's side found four weaknesses of
the testbench and the documents, none of them in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - test
   * - A wrong offset or field in the register header would ship unnoticed,
       because no test compiles it and the tests write literal offsets.
     - minor
     - The testbench and every test take register offsets, fields and page
       macros from the header.
     - ``reg_map``, ``apb_map``, ``db_errors``, and every test through the
       header
   * - ``wired_mixed_random`` with seeds 1 and 3 and ``random_long`` with seed
       2 fail on the scoreboard's limits of 4,096 states of a file and 64
       injections, and were left out of the test list.
     - minor
     - The runs are in the list. The scoreboard merges allowed states that
       differ only in which wired sets of one identity have executed, keeps
       any number of injections, and takes the injection window from the
       specification's next-write rule.
     - ``wired_mixed_random_s1``, ``wired_mixed_random_s3``,
       ``random_long_s2``
   * - ``swap_line_backlog`` and ``swap_line_queue`` count only line changes
       of lower files, the bound of the old lowest-first choice, and
       ``line_fair_bank`` has no count in its first two rounds, so mutant M51
       survives it at mid size.
     - minor
     - The tests check the fixed wait of the round-robin choice, and the
       first rounds of ``line_fair_bank`` hold line changes back in a swap.
     - ``swap_line_backlog``, ``swap_line_queue``, ``line_fair_bank``
       (mutants M49 and M51 at mid size)
   * - The README is over 500 lines, with the layout table, the run history
       and the detail of each known issue.
     - minor
     - The README keeps the diagram, the features, the use, the results and
       one line per known issue. The rest is in Verification.
     - none

Checked and held
----------------

The reviewers also worked through these cases and found no fault: back-pressure
chains with 32 outstanding doorbells, full bank queues and held B and R
channels, a doorbell meeting a quiescence request in one cycle, a remap
draining the register port with claims in flight, single-bit errors under
forwarding, the doorbell-to-line and claim budgets without a bank conflict,
and the storm on eight aligned host files. Their timing figures were gate-level
estimates, not synthesis results.

The third review found no fault in these cases:

* A timer release on an idle bank comes no earlier than ``A + 15 + (T - 1) *
  (P + 1)`` and no later than ``A + 15 + T * (P + 1) + 64`` with a bank restart.
* A count release reaches the line 12 cycles after its set and an urgent
  identity 11, or 14 and 13 with a bank restart, against 16.
* A count-only window stays open past 8,192 ticks and then gets a ``TIMER``
  write, and the aged flag keeps the elapsed count right.
* A timer scan result arrives for a window that has closed, or closed and
  reopened, since the visit.
* A frozen file is released by its count or timer during a swap, and the
  line goes to its new slot after the freeze.
* Two swapped files sit in one bank or in two, with line events in flight at
  the freeze and both slot fields naming one slot for a cycle while frozen.
* A register-port operation enters its bank queue in the cycle the drain is
  sampled, and it still reaches the file it was decoded for.
* A reset in mid-swap, and a swap with nothing to drain (busy for 5 cycles).
* A steered message looks its slot up as a swap exchanges it, and a level
  source is completed from the old core after the swap.
* An edge message enters its bank queue 9 cycles after the sampling edge and
  asserts the line of an idle file within 20, against 12 and 28 (32 steered).
* The two-level arbiter serves a waiting source within 255 other grants.
* A capture cell is armed again 6 or 7 cycles after its edge, and quiescence
  cannot be accepted while a cell is held cleared.
* An edge taken by the gateway while quiescent with the clock running keeps
  ``o_qactive`` high for at least two cycles first.
* A level source is completed and raises again, has its ``ROUTE`` written
  while its message is on its way, is dropped by an empty core set, or falls
  8 cycles before its ``COMPLETE``.
* A burst reaches a sleeping set, an awake member falls asleep before its
  line rises, a member wakes between two messages, or the pointer's core
  leaves the set, and each burst wakes at most one core.
* A wake request rises and falls one cycle after its condition on the
  synchronized views, also with an acknowledge still high after reset or a
  reset of the power controller alone.
* A quiescence request is answered in the third cycle after its view falls,
  and it is denied for a transfer, a ``SWAP``, ``ROUTE`` or ``MODERATION``
  write completed at that edge, and for a line change that appears in decide.
* A count-only window allows quiescence, a running timer denies it, and exit
  and denial each end in one cycle after the view rises.
* The configuration windows answer within 8 cycles, also with a Q-Channel
  hold during the access.

The line event review found no fault in these cases, with the pointer taken
from the choice:

* A change that arrives for the file just chosen, which stands at the
  pointer, goes behind every other marked file.
* A frozen file that the pointer passes during a swap has at most
  ``FILES_PER_BANK - 1`` changes ahead of it once the freeze lifts.
* A timer release, a count release or an ``URGENCY`` write changes the
  level of the file in the slot select stage. The file is marked again and
  its new level goes out in a later event.
* A reset in mid-traffic clears the marks together with the pointer.
* Round robin adds no stage, so a line on an idle bank still rises 11
  cycles after its doorbell (13 with a bank restart), and 12 cycles after
  the set that releases a count window.

The review of the power input synchronizers found no fault in these cases:

* The answer comes at edge ``Q + 4`` against 6, where ``Q`` is the first
  edge that samples ``i_qreqn`` low. The exit and the end of a denial come
  two edges after the edge that samples ``i_qreqn`` high, and a wake request
  rises and falls two edges after the edge that samples its input, all
  against 4. Steering takes ``i_core_awake`` 5 cycles before the push
  against 6.
* A doorbell accepted at edge ``Q + 1`` or ``Q + 2`` leaves its port busy in
  hold, and a valid input raised in hold or decide is part of the quiet
  check, so the request is denied in each case.
* A core with an asserted line whose fall is first sampled at ``Q + 2`` or
  earlier denies the request through its view. One first sampled at
  ``Q + 3`` is accepted with ``o_qactive`` already high from the pin, within
  the 4 cycles that the acceptance rule allows.
* Raising ``i_qreqn`` before the answer breaks the Q-Channel, and an
  assertion flags it. Toggling it while the clock is stopped after an
  acceptance breaks the rule that the clock runs before ``i_qreqn`` rises,
  and the block, which does not see it, stays quiescent.
* During reset and in the two edges after it the views start nothing,
  because no line can be asserted before initialization ends. An
  acknowledge that rises and falls within the reset needs no answer, one
  still high after it holds off the next request until its view is low, and
  an ``i_qreqn`` low at the end of reset is denied because initialization
  has not ended.
* Steering can pick a core that fell asleep up to 5 cycles before the push,
  or pass over a core that has just woken and wake another member, as the
  pick rules allow. A burst to a sleeping set still wakes one core, because
  the pointer's core is kept.
* Each bit is synchronized alone, so in hardware a handover in which one
  core wakes just before another sleeps can show no awake member for one
  cycle, and a message picked then is steered as if the set slept. The pick is specified on the views and tests hold these inputs
  steady. No other rule combines the bits of different cores, and for one
  core a late awake view only delays a request or repeats one, which the
  Wake handshake section allows.
