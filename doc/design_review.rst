Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan step by step: operations
that meet on one file or row, full queues, memory errors, resets and mode
changes in mid-operation, and the cycle and access budgets. Only faults that
could be shown with a failing case were kept. A second review of the revised
plan added five findings on the units that are built last.

Each finding below gives the failing case, its severity, the fix as the
interface specification now states it, and the test that covers it. Test
names are those of the test plan in Verification. Findings whose unit is not
yet present say which tests are still to come.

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
     - ``claim_pipeline``, ``claim_races``, ``perf_claim_latency``
   * - A claim empties word 2 and the rescan finds word 5, but a clear of word
       5 just behind the claim (or a double-bit error in its enable word)
       leaves it empty. The best was then taken as none while word 9 still held
       deliverable identities, and an empty update could leave the rescan
       unfinished for good.
     - serious
     - An empty rescan result clears its summary bit and the rescan runs again.
       Only a non-empty update of a lower word cancels a rescan.
     - ``claim_empty_word``, ``ecc_double`` (rescan case)
   * - A set of a masked identity followed by SET_EN, a threshold change, a
       delivery enable or a restore makes the file deliverable without a new
       set, so no moderation window opens and the line stays low.
     - serious
     - A window opens whenever a held file has a deliverable identity and none
       is open. An unknown best during a rescan changes nothing.
     - still to come with moderation
   * - Two guest slots swap files that sit in different banks. In the swap
       cycle the two banks send line events with old and new slot fields, and
       the last one wins, so a slot can stay high or low.
     - serious
     - The swap freezes the line events of both files, waits until none is in
       flight, swaps the slot fields and then releases them.
     - still to come with the remap swap
   * - A hypervisor reads pending word 4 as zero, a doorbell for identity 260
       is ordered after the read, and restoring another image overwrites the
       word, so 260 is lost.
     - serious
     - ``TAKE[w]`` returns a pending word and clears it in one operation, and
       ``RESTORE[w]`` ORs the saved word back in.
     - ``save_restore``
   * - A quiescence request is accepted while a line is asserted on an awake
       core, the clock stops, and the core then falls asleep. No wake request
       can be raised. An open wake handshake froze the same way.
     - serious
     - A Q-Channel request is accepted only while ``o_qactive`` is low. The
       present release denies every request.
     - ``unbuilt_ports`` for the denial; the rest still to come with wake and
       the Q-Channel
   * - With a small ``BANK_IDLE`` a claim drains the bank pipeline, the bank
       stops its clock, and the rescan started a cycle later waits without a
       clock until unrelated traffic reaches the bank.
     - serious
     - A waiting rescan counts as bank activity. A bank stops only after it has
       had no operation, queued or in flight, and no rescan waiting, for
       ``BANK_IDLE`` cycles.
     - ``perf_idle`` (``BANK_IDLE`` 1 with claims that empty their words)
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
     - still to come with moderation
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
     - still to come with moderation and the Q-Channel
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
     - ``claim_empty_word``, ``random_1`` to ``random_3``, ``random_long``
   * - A level source is claimed from a guest file that is then moved to
       another slot. The completion written to the new slot names a file that
       no longer matches the slot, and the source stays outstanding.
     - serious
     - The claim result carries the file number in bits 24:16, and a level
       source stays outstanding until a ``COMPLETE`` write carries the file and
       identity of its message, wherever the file now sits.
     - still to come with wired sources and the remap swap
   * - An edge pulse on a wired source arrives while the Q-Channel has stopped
       the clock and is never seen.
     - serious
     - An edge that arrives while the clock is stopped is held until the
       running controller takes it, and ``o_qactive`` is asserted while it is
       held.
     - still to come with wired sources and the Q-Channel
   * - Quiescence is accepted while a guest file swap is in progress, and the
       line change of the moved file is never sent.
     - serious
     - Quiescence is denied while a swap is in progress or a line change is
       not yet sent, and ``o_qactive`` is asserted during that time.
     - still to come with the remap swap and the Q-Channel
   * - A burst of wired interrupts steered to a sleeping core set wakes a
       different core for each message.
     - minor
     - Steering that has to wake a core of a set picks one core and keeps
       picking it until a core of the set is awake, so a burst wakes one core.
       With no awake core it picks first a core that will be woken anyway,
       then the core it picked before.
     - still to come with steering and wake

Checked and held
----------------

The reviewers also worked through these cases and found no fault: back-pressure
chains with 32 outstanding doorbells, full bank queues and held B and R
channels, a doorbell meeting a quiescence request in one cycle, a remap
draining the register port with claims in flight, single-bit errors under
forwarding, the doorbell-to-line and claim budgets without a bank conflict,
and the storm on eight aligned host files. Their timing figures were gate-level
estimates, not synthesis results.
