Microarchitecture
=================

The controller is one synchronous block on ``i_clk`` with one synchronous
active-low reset. Its state is split into ``NUM_BANKS`` independent bank
slices. A file lives wholly in one bank, with its pending and enable words in
the bank's SRAM and its summary bits, cached best identity, threshold,
delivery enable and line state in the selection and delivery slices beside
the bank. Every operation on a file, from any port, passes through the queue
of the file's bank, and that queue order is the file's order.

.. code-block:: text

      doorbell port ──┐                                   ┌── line router ── o_irq
        remote port ──┤
      register port ──┼── bank router ──┬── coalescer 0 ── bitmap bank 0 ── select 0 ── deliver 0
      (wired)      ───┘                 ├── ...
                                        └── coalescer 7 ── bitmap bank 7 ── select 7 ── deliver 7
      remap maps ── register port        configuration (APB) ── every bank, counters, o_err_irq

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``bc_doorbell_port``
     - AXI4 slave on the mesh, decodes doorbell pages into set operations, answers errors, checks each doorbell against its device's rate limiter, returns each response once its set has entered its bank queue; its second instance, with ``REMOTE`` set, is the remote doorbell port and adds the remote enables and the access check
   * - ``bc_rate_limit``
     - the limiter table of one doorbell port: match of a device ID, token buckets, refill and ``THROTTLED`` bits
   * - ``bc_reg_port``
     - AXI4 slave for the slot pages, decodes every register into bank operations, reserves read-response space before it pushes a read, returns responses in order
   * - ``bc_remap``
     - slot map, ``SLOT_FILE`` and ``SWAP`` registers, and the guest file swap sequence
   * - ``bc_bank_router``
     - at most one push per bank per cycle, round robin among the four sources that target the bank
   * - ``bc_bank_slice``
     - one bank slice: the coalescer, bitmap bank, selection and delivery of one bank, instantiated once per bank by ``bc_top``
   * - ``bc_coalescer``
     - per-bank ordered operation queue that merges sets to one row
   * - ``bc_bitmap_bank``
     - one bank: the read-modify-write pipeline on the bank's SRAM with forwarding, SECDED and scrub, built from the four units below
   * - ``bc_bank_issue``
     - issue stage of a bank: rescan or head pick, claim interlock, forwarding lookup and the answers to queries
   * - ``bc_bank_window``
     - window of the last four rows of a bank, for forwarding
   * - ``bc_bank_rmw``
     - read, modify and write stages of a bank and its response register
   * - ``bc_bank_sram``
     - SRAM port of a bank with its clock gate, light sleep, initialization and error injection
   * - ``bc_ecc_enc``, ``bc_ecc_dec``
     - (72,64) SECDED encoder and decoder
   * - ``bc_select``
     - summary bits, cached best identity and rescans of the bank's files
   * - ``bc_deliver``
     - thresholds, delivery enables and line state of the bank's files, line events
   * - ``bc_line_router``
     - one flop per slot, driven by line events
   * - ``bc_apb_cfg``
     - configuration registers, error status, injection, counters, the rate prescaler and the decode of the limiter windows
   * - ``bc_steering``
     - core sets, ``CORE_SET`` registers and the round-robin pick of a core for steered wired messages
   * - ``bc_power``
     - synchronizers of the power inputs, per-core wake handshake, Q-Channel and the hold of the ready outputs
   * - ``bc_sram_1rw``, ``bc_clock_gate``, ``bc_sync``
     - wrappers of the SRAM macros, the clock gate cell and the synchronizer

Placement
---------

The bank of file ``f`` is the XOR of its number folded into
``log2(NUM_BANKS)`` bits, and its local index in the bank is
``f >> log2(NUM_BANKS)``. The host files of eight cores aligned on a
multiple of eight fall in eight different banks. Row ``local *
WORDS_PER_FILE + word`` of a bank holds one word of a file: 64 pending bits
and 64 enable bits, each with its own check byte, 144 bits in all. Each bank
of 1,024 rows is built from four groups of 256-row macros.

Operations
----------

.. list-table::
   :header-rows: 1

   * - operation
     - source
     - effect at execution
   * - ``SET``
     - doorbell, register port
     - pending OR a mask (restore uses it too)
   * - ``CLEAR``
     - register port
     - pending AND NOT a mask
   * - ``SET_EN``, ``CLEAR_EN``
     - register port
     - enable OR or AND NOT a mask
   * - ``WRITE_PEND``, ``WRITE_EN``
     - register port
     - replace a word
   * - ``READ_PEND``, ``READ_EN``
     - register port
     - return a word
   * - ``TAKE_PEND``
     - register port
     - return a pending word and clear it
   * - ``CLAIM``, ``TOP``
     - register port
     - return the deliverable identity, ``CLAIM`` also clears it
   * - ``REG_WRITE``, ``REG_READ``
     - register port
     - write or read the threshold or the delivery enable

A set joins the youngest queued entry of its row when that entry is a set,
no operation of another kind for the same file has entered the queue after
it, and the entry is not leaving the queue in that cycle. The entry then
carries the OR of the masks and a saturating count of its sets. A merged set
executes with the entry it joined. A write, a doorbell included, is answered
on its port once it has entered the queue, so every later operation on the
file executes after it.

The queue of a bank holds eight entries: a head register, from which the bank
issues, and a circular store of seven entries behind it. A pop loads the head
from the oldest stored entry, or from the arriving operation when the store
is empty, and no other entry moves. An arriving operation is compared with
every entry in flops and is written into the free slot at the write pointer
in every cycle. That slot becomes valid only when the operation neither
merges nor goes straight to the head. The bank decides the pop late in its
cycle, and the pop therefore reaches only the head's input select, the valid
bits and the pointers.

The register port pushes its operations into the bank router from the same
cycle in which it takes them from its write data queue, so that path runs on
through the router's select and the coalescer compare. The small queues of
the ports (``bc_reg_fifo``) therefore keep their oldest entry again in a head
register, which is what the consumer reads. A push into an empty queue, or
into one whose only entry leaves in that cycle, loads the head directly, and
any other pop loads it from the next stored entry. The head is thus a flop
output, not a mux on the read pointer, and each queue keeps its depth and
its one cycle from acceptance to the head.

Remote doorbell port
--------------------

The remote doorbell port (``u_remote_port``) is a second instance of
``bc_doorbell_port`` with the parameter ``REMOTE`` set. It shares the decode,
holding queues, check stage, push register, skid and spare entries, rate
limiter and response queue of the doorbell port, and adds the remote enables
and the access check. The check stage lies between the pairing of address
and data and the push register, and the spare entry behind the skid entry.

The 512 ``REMOTE_EN`` bits are flops in the remote instance. The
configuration port decodes a write of ``REMOTE_EN[j]`` in the access phase
and passes the index and the data to the port, so the bits change at the
edge that completes the transfer. Reads of ``REMOTE_EN`` take the bits back
from the port.

A doorbell that is paired in one cycle sits in the check stage in the next,
whatever the state of the push register. The enable of its file is selected
in the pairing cycle from a copy of the bits ordered by local index and bank,
the fields that the address entry carries, and is registered with the
doorbell. The select reads the bits as they will stand after the edge that
ends the pairing cycle, with a ``REMOTE_EN`` write of that cycle applied, so
the registered bit is the enable of the check stage's own cycle. A legal
doorbell to a closed file leaves the stage as an error entry with SLVERR, no
set and no drop, and from then on it is handled like any other error of the
port, in order with the other responses. The outcome is fixed in the entry,
so a set that waits for its bank keeps the enable it was checked against.

The check has a stage of its own because the select, placed in the push
register's cycle, lengthened the path through the bank router into the bank
queues past the clock period by about 0.3 ns in synthesis. Placed in the
check stage itself, it lay in front of the limiter's token update and missed
the clock by 79 ps, so it was moved into the pairing cycle, where it ends at
a flop.

The check stage holds an entry for one cycle only. The push register, the
skid entry and the spare entry form a queue of three, which the router
empties from the push register and which the stage fills behind its
youngest entry. A pairing waits while the skid entry is full and the spare
entry or the stage holds an entry, so the stage always finds a place,
whatever the router does in that cycle. The rule reads flops alone, so the
ready of the router stops at the three entries, the response queue and the
busy marks, and reaches no further back than on the doorbell port. An earlier form without the spare
entry paired against the router's ready, and the extra load on the grant
cost about 0.19 ns on the path from the register port through the router
into the coalescers.

While the router takes a set every cycle the queue holds one entry and the
stage one, so a doorbell is paired every cycle. Each cycle that a set waits
at the router costs one pairing, as on the doorbell port. After a long wait
the queue is full and the stage empty, and pairing starts again in the
cycle after the router takes the oldest set.

.. list-table::
   :header-rows: 1

   * - cycle
     - remote doorbell
   * - 0
     - later of the address and data handshakes, pairing when the holding queues are empty
   * - 1
     - check stage, against ``REMOTE_EN`` as it stands after the edge that ends cycle 0, and against the rate limiter
   * - 2
     - push register, set offered to the bank router
   * - last cycle before the router takes the set
     - the set enters the bank queue at the end of this cycle

The push register, the skid entry and the spare entry each carry a busy
mark, and ``REMOTE_BUSY`` is the OR of the three marks. A ``REMOTE_EN``
write marks, at the edge that completes it, every set that has passed the
check by then: the sets held in the three entries, and the set leaving the
check stage in that cycle, whose mark goes with it into the entry that
takes it. A mark moves with its set and is gone once the router takes the
set. Sets checked after the write arrive unmarked, so remote traffic to open
files leaves the bit alone, and a refused or dropped doorbell is never
marked because it holds no set. Sets leave in the order of their checks, so
the marked sets are always the oldest sets held, and a marked entry has
only marked sets or error entries ahead of it. The marks are flops, and ``STATUS``
reads their OR combinationally in the access phase.

The remote port has its own drop and error outputs, counted in
``REMOTE_DROP_COUNT`` and ``REMOTE_ERR_COUNT`` with the rules of the doorbell
port's counters. Its valid inputs are in ``o_qactive``, its ``o_busy`` is in
``i_idle``, and its ready outputs take the same enable as those of the
doorbell port.

Rate limiting
-------------

Each doorbell port holds a rate limiter (``u_limit``, a ``bc_rate_limit``)
with a table of its own of ``NUM_LIMITERS`` (32) limiters, so the two ports
never share a bucket. A limiter keeps its match value and mask, enable, rate,
burst, token count and ``THROTTLED`` bit in flops, 62 bits in all, about
2,000 flops for each port. The device ID (``awuser``) is taken with the
address into the address holding queue and leaves it when the doorbell is
paired.

.. list-table::
   :header-rows: 1

   * - cycle
     - doorbell
   * - pairing
     - the device ID of the address entry being paired is compared with every
       enabled limiter under its mask, and a find-first gives a one-hot hit
       vector, or 0 when no limiter matches, which is registered with the
       doorbell
   * - check stage
     - the hit vector selects the hit limiter's token count; a doorbell that
       would set takes a token when the count is not 0 and is throttled
       otherwise
   * - push register
     - a set is offered to the bank router, a throttled doorbell retires

The match reads the table as it stands in the pairing cycle, so a write that
completes in that cycle applies to later doorbells only. The decision reads
the hit vector, the token counts and the doorbell's outcome from flops. Only
a doorbell that would set, one with ``OKAY``, an identity in range and, on
the remote port, an open file, is passed to the limiter. A throttled doorbell
leaves the stage as an entry with SLVERR, no set, no drop and a throttle
mark, and keeps its place among the port's responses. When it leaves the
push register the port pulses ``o_throttle`` instead of ``o_error``, and the
configuration port counts it in the port's ``THROTTLE_COUNT``, registered
once like the other counters. The refusal also sets the limiter's
``THROTTLED`` bit, which a clearing write in the same cycle leaves set.

The check stage holds one doorbell at a time, and doorbells enter it in
address order, so two doorbells of one device in consecutive cycles are
decided one after the other and the second sees the take of the first. The
stage and the spare entry behind the skid entry are described under Remote
doorbell port, and both ports have them. A doorbell reaches its line 12
cycles after its handshakes on either port (see Budgets). The stage and the
spare entry hold writes whose responses are still owed, which the port's
``o_busy`` covers, so the Q-Channel needs no new term.

Refill
~~~~~~

The rate prescaler in ``bc_apb_cfg`` counts cycles from reset and restarts
at a tick and at a ``RATE_PRESCALE`` write. The tick is a flop loaded from
the next count and period, so it is high in exactly the cycles whose count
equals the ``PRESCALE`` in force, and it reaches both limiters. In a tick
each bucket becomes ``min(BURST, tokens - take + RATE)``, from the count
before the take. A ``LIMIT_CFG`` write fills its bucket to the new burst one
cycle after the write, in the limiter itself. ``bc_power`` gives a fill pulse
in the cycle in the stopped state whose request view is high, which is the
cycle at whose end ``o_qacceptn`` rises, and every enabled bucket of both
ports is then filled to its burst. Neither the ticks nor the fills count as
activity, so they raise no ``o_qactive`` and start no bank clock.

The configuration port decodes the two limiter windows in the access phase,
with no wait state. Writes reach the limiter in the cycle in which the
transfer completes, and reads take the table entry of the address's index
combinationally from the limiter. ``THROTTLE_COUNT`` and the
``THROTTLE_IRQ`` enable are held in ``bc_apb_cfg``, and ``o_err_irq`` ORs
their term with the memory error term.

Bank router
-----------

The router takes four sources, numbered in their round-robin order: the
doorbell port 0, the remote doorbell port 1, the register port 2 and the
wired gateway 3. Each bank has its own pointer, which is reset to the
doorbell port and moves to the source after the one it took. A bank takes at
most one push a cycle, so a source waits behind at most three pushes of other
sources to its bank, one from each.

Bank pipeline
-------------

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
   * - S0 issue
     - ``bc_bank_issue``
     - pick a rescan read or the queue head (rescan first), claim interlock, forwarding lookup, SRAM read if the row is not forwarded
   * - S1 read
     - ``bc_bank_rmw``
     - macro data out, syndrome and correction of both words, keep and set masks of the operation
   * - S2 modify
     - ``bc_bank_rmw``
     - apply the keep and set masks, 64-bit priority encode of pending AND enable, nonzero and multi flags, check bits
   * - S3 write
     - ``bc_bank_rmw``
     - SRAM write if the row changed, forwarding window update, row update to the slices

The SRAM port (``bc_bank_sram``) drives the macro with an initialization
write, the S3 write or the S0 read, in that order of precedence. It also
holds the bank's clock gate, the idle counter and the light sleep control.
Their state runs on the ungated clock, while S1 to S3, the response
register and the window run on the gated clock.

The SRAM has one port. The write in S3 has it first, and an operation that
needs a read waits in S0 while S3 writes. An operation takes the youngest
copy of its row: from an operation ahead of it in the pipeline, or from the
window of the last four distinct rows that reached S3, read or written,
replaced least recently used. A forwarded operation makes no SRAM read. A row
that did not change is not written.

An operation is in flight while it is in S1, S2 or S3. The row update and the
file register write leave S3 from registers and are applied by the selection
and delivery slices at the end of that cycle. ``CLAIM``, ``TOP`` and
``REG_READ`` issue only when no operation of their file is in flight and the
selection slice reports the file's best as known. They read the best identity
and the threshold and delivery enable in the issue cycle. A ``CLAIM`` that
finds a deliverable identity continues down the pipeline as a one-bit clear,
so the read and the clear are one operation and no lock is taken.

The forwarding lookup starts from registers. The rows of the queue head and
of the waiting rescan are each compared with the pipeline stages and the
window on their own, and the issue picks one of the results. A ``CLAIM`` is
compared with the window alone, because no row of its file is in flight when
it issues. Its word is that of the file's best identity, which is selected
late in the issue cycle, so each window row is compared at the best word of
its own file instead.

The bank has one response output. ``CLAIM``, ``TOP`` and ``REG_READ`` answer
from a register the cycle after issue, and word reads the cycle after S1. A
``CLAIM``, ``TOP`` or ``REG_READ`` does not issue while S1 holds a word read,
so that the two never answer in the same cycle.

Memory errors
~~~~~~~~~~~~~

A single-bit error is corrected in the data that moves on. A double-bit
error in the pending word sets all 64 pending bits, and one in the enable
word clears all 64 enable bits. The repaired row is written back, by the
operation itself or by a scrub write when the operation would not write, so
each error is reported once. The bit of identity 0 is forced to 0 in S2 of
every operation.

Initialization
~~~~~~~~~~~~~~

After reset every bank writes its rows to zero with valid check bits, one row
a cycle, all banks together. The AXI ports accept nothing until every bank
has finished.

Selection
---------

Every operation, a rescan read included, sends one row update from S3 with
the row's state at that point in the bank order: the file, the word, whether
the word has a pending and enabled bit (nonzero), whether it has more than
one (multi), and its lowest such bit. Because a rescan result passes S3 in
the same order as every other update, it is never stale, and the selection
slice applies it like any other update.

For each file the slice holds the summary bits (one per word), a cached word
with its best bit and multi flag, and a flag for an outstanding rescan.

* An update of word ``w`` sets summary bit ``w`` to its nonzero flag. A
  nonzero update at or below the lowest set summary bit becomes the cached
  word. An empty update of the cached word invalidates the cache.
* The best is known when the summary is zero (the best is none) or the cache
  is valid and holds the lowest set summary word.
* A file whose best is unknown and that has no rescan outstanding asks for a
  rescan of its lowest set summary word. One request at a time is sent to
  the bank, where it goes ahead of the queue head. The lowest-numbered asking
  file is chosen, passing over a file whose row update lands in that cycle.
* When a claim takes the best identity the cache is invalidated at once. If
  the word held only that bit, its summary bit is cleared too and a rescan of
  the next word is requested in the next cycle, without waiting for the
  claim's own update. Two claims to one file then stay within the claim
  budget.

The asking flags are held in a register, and the two lowest asking files and
their words are found from registers alone. The row update from S3 enters
the choice only through one compare of its file number with the first of the
two, which takes the second instead when they match. An update names one
file, which makes the result equal to a search that leaves the updated file
out. The write stage then reaches no 64-file search in its cycle.

Delivery
--------

The delivery slice holds each file's threshold, delivery enable, moderation
settings, moderation state, line level and slot. A file's best identity is
deliverable when it is known and not none, the delivery enable is set, and
the threshold is 0 or above the identity. The file's level is high when the
best is deliverable and either below the file's ``URGENCY`` or the file is
released. While the best is unknown the line keeps its level. A file whose
level changes is marked. One marked file is chosen each cycle in
round-robin order, and in the next cycle its line event (slot, level) leaves
for the line router, which sets ``o_irq`` at the end of that cycle. The
choice and the slot select are split over two stages for timing.

The round-robin pointer is a register of the files above the last one chosen.
It is loaded from the choice itself, not from the slot select stage, so every
choice starts after the one made in the cycle before. Reset clears it, and the
first search after reset is the wrap, which starts at local file 0. Two
lowest-first searches run side by side, one over the marked files above the
pointer and one over all marked files, each a log-depth prefix OR. The first
search wins when it finds a file, and the second serves the wrap. The prefix
OR of the winning search is also the new pointer, because the files with a
marked file below them are exactly the files above the chosen one. While a
file stays marked, each choice falls between the pointer and that file in
circular order and moves the pointer past the chosen file, so a marked file is
chosen within ``FILES_PER_BANK`` cycles, whatever the other files do.

The searches use the marks alone, and the freeze of a guest file swap masks
only their result, because the freeze arrives late in the cycle. A frozen
file that is chosen sends no event and keeps its mark, and the pointer moves
past it as past any other. Its wait starts again when the freeze ends.

Moderation
~~~~~~~~~~

Each file is in one of three states.

.. list-table::
   :header-rows: 1

   * - state
     - window
     - line
   * - idle
     - closed, the best is not deliverable
     - low
   * - open
     - open, the file is held
     - high only for an urgent best
   * - released
     - open
     - follows the best

The state changes in the cycle the selection slice presents a new best,
which is the cycle after the row update that produced it. The row update is
delayed by one register so that its set count meets that best. An idle file
whose best becomes deliverable opens a window, and the sets of the update
that opened it are the first ones counted. The count saturates at 15. The
file goes straight to released when its ``COUNT`` and ``TIMER`` are both 0
or when the opening sets already reach ``COUNT``. An open file is released
when its count reaches ``COUNT``, when the timer scan finds ``TIMER`` ticks
since the opening, or when a write sets both limits to 0. A released file
stays released until its best is known and not deliverable, which returns
it to idle and clears its count. A file with ``COUNT`` and ``TIMER`` both 0
counts as released in every state, so the reset state gives unmoderated
delivery with the latency of the budget table.

The release is registered before the line rule sees it, so a count release
reaches ``o_irq`` one cycle later than an unmoderated line (13 cycles after
the doorbell on an idle bank). An urgent best takes the unmoderated path.

``MODERATION`` accesses reach only the slice of the file's bank. The
request is registered, a write is applied in the next cycle, and the done
pulse follows one cycle later with the read data. The count limit is
compared in every cycle, so a lower ``COUNT`` releases an open window at
once. ``URGENCY`` is compared with the best in every cycle.

In the cycle in which a write is applied, the written file's count is
compared with the new limits as well as the old ones, and either can
release it. The release by the new limits is then registered at the same
edge as the new settings, so a write that lowers ``URGENCY`` and releases the
file reaches the line in one step. Were the new limits compared only from
the next cycle, the line of an urgent best would fall for one cycle between
the two.

Timer scan
~~~~~~~~~~

Each slice counts moderation ticks in a 13-bit counter. A window stores the
counter value after its opening cycle as its stamp, so a tick in the opening
cycle is not counted. The scanner steps through the files of the slice one
a cycle, so every file is visited once in ``FILES_PER_BANK`` cycles. In the
visit cycle the file's stamp, ``TIMER``, aged flag and state are selected
and the elapsed tick count (counter minus stamp) is formed. In the next cycle
an open window is released when ``TIMER`` is not 0 and the elapsed count has
reached it or the aged flag is set. A window that closed in between is idle
when the result arrives and ignores it, and a window that reopened has a new
stamp. Only the visited file is compared, so the slice has one subtractor
and one comparator for all its timers.

The counter wraps at 8,192. Bit 12 of the elapsed count sets the aged flag,
which then stands for any ``TIMER`` until the window closes. The counter
gains at most one tick a cycle, so between two visits of a window its
elapsed count grows by at most ``FILES_PER_BANK`` (64). The visit that
first sees 4,096 or more therefore reads below 4,160 and sets the flag long
before a wrap could make the count look small. A count-only window that
stays open for any time keeps its elapsed count exact or aged, and a later
``TIMER`` write is compared with it correctly. The argument holds for
``FILES_PER_BANK`` up to 4,096.

From the cycle in which the ``TIMER``-th tick after the opening is counted,
the scan reaches the file within ``FILES_PER_BANK`` cycles, and ``o_irq``
follows 6 cycles after that visit. On an idle bank the window opens 8 cycles
after the doorbell on either doorbell port, so ``o_irq`` rises at most
``14 + TIMER * (PRESCALE + 1) + FILES_PER_BANK`` cycles after the doorbell,
and at least ``16 + (TIMER - 1) * (PRESCALE + 1)`` cycles after it.

``o_timer_open`` is high while any file of the slice is open with ``TIMER``
not 0, and also in the cycle in which such a window opens, so the block never
looks idle between the row update and the open state. It keeps the block
from quiescing. A count-only window does not set it. In the opening cycle it
is also set for a window that is released at once, which keeps the limit
compare off its path. Such a window opens on a row update or during a
``MODERATION`` write, and either keeps the block busy in that cycle anyway.

Freeze for the guest file swap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A file whose ``i_freeze`` bit is set is left out of the choice of marked
files. Its marks stay, so level changes made while it is frozen are sent
after the freeze lifts. ``o_freeze_quiet`` is high when neither stage after
the choice holds an event of a frozen file. A slot write marks the file, so
both files of a swap send their level to their new slots even when the level
did not change. ``o_unsent`` is high while any file is marked, is about to be
marked because its level changes in this cycle, or has an event in either
stage, frozen files included. The second term covers the cycle between a row
update, a file register write or a release and the mark that it causes.

The per-file state of a slice is listed below.

.. list-table::
   :header-rows: 1

   * - field
     - bits
   * - ``URGENCY``, ``COUNT``, ``TIMER``
     - 26
   * - moderation state
     - 2
   * - set count
     - 4
   * - tick stamp and aged flag
     - 14
   * - threshold, delivery enable, level, mark
     - 13
   * - slot
     - 9

Synthesized alone at the slow corner, a delivery slice has about 21,400
cells, 4,790 of them registers, against 6,700 cells before moderation. Its
longest path is the timer scan read (scan index to the elapsed count), and
the synthesis estimate meets the 2.22 ns period with about 0.6 ns to spare.

Wired sources
-------------

The gateway (``bc_gateway``) turns the ``NUM_WIRED`` wired inputs into set
operations. Each source has a route entry, an edge capture cell, two
synchronizers and a few flops of request state. A two-level round-robin
arbiter picks at most one waiting source a cycle. The message then reads its
route entry, passes steering in order with every other message, and becomes a
one-bit ``SET`` request to the bank router.

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``bc_gateway``
     - source state, completion matching, message and request stages
   * - ``bc_gateway_route``
     - the ``ROUTE`` table and its configuration window
   * - ``bc_wired_arbiter``
     - round robin within 16 groups of 16 sources, then among the groups
   * - ``bc_edge_catch``
     - wrapper of the capture cells (``DFFASRHQNx1_ASAP7_75t_R``)

Sources
~~~~~~~

Every input passes a two-flop ``bc_sync``. The trigger is the input XOR
``INVERT``, and a level source reads it from the synchronized input.

An edge source catches its edges in a capture cell. The trigger drives the
clock pin of the cell and its data pin is tied high, so a rising edge sets it
whatever the width of the pulse and whether ``i_clk`` runs. A cell set by the
level of the trigger would miss a short low gap inside a long high pulse. The
cell output passes a two-flop ``bc_sync``. When it shows a held edge and the
source's request flop is free, the edge is taken into that flop and the cell
is cleared through its asynchronous reset, which comes straight from a flop
(``arm_r``). The cell stays cleared until its synchronizer shows it empty, so
one edge is never taken twice. An edge that arrives while the cell is
cleared is lost, and one that arrives while the cell still holds an edge
merges with it. The cell is armed again 6 cycles after the edge it held, or 7
when the first synchronizer stage resolves late, so two edges at least 8
cycles apart are both counted. A source holds at most one request and one
caught edge, and further edges merge until its request is granted. A disabled
source keeps its cell cleared.

A level source requests while its synchronized trigger is high and it has no
message on its way (``in_flight_r``) and none outstanding
(``outstanding_r``). When the message is sent to the bank router, the source
records the message's file and becomes outstanding. The identity is not stored because any accepted
``ROUTE`` write ends the outstanding message, so the entry's identity is the
message's. A message dropped by steering leaves the source outstanding with
matching off, so only a ``ROUTE`` write ends it. A ``ROUTE`` write while the
message is on its way marks it ended (``ended_r``), and it then does not
become outstanding when it is sent.

Each ``COMPLETE`` is compared with all 256 sources in the cycle in which the
register port reports it, and the result is registered. The matching sources
drop their outstanding state at the end of the next cycle, and a source that
is still high requests again in the cycle after that.

Arbiter, route stage and message queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The arbiter picks a source within each group of 16 by round robin from the
group's last grant, and a group by round robin from the last group granted.
Only the granted group moves its pointer, so a waiting source is served
before more than ``W - 1`` other messages go, where ``W`` counts a short last
group as a full one. The arbiter and its
requests form one cycle, and the grant clears the source's request flop.

The granted index is registered, and in the next cycle it selects the route
entry (a 256-way multiplexer, one stage by itself). A message whose entry is
now disabled is discarded there, and otherwise it enters a four-entry message
queue that feeds steering. Grants are limited by credits. A count of
messages in the route stage and the queue must be below 4 for a grant, so the
queue never overflows and no ready signal reaches back into the arbiter.

Bank request stage
~~~~~~~~~~~~~~~~~~

A message returning from steering is turned into a bank request in one
cycle. For a steered message the slot ``core * FILES_PER_CORE + SLOT`` is
looked up in the remap unit, whose combinational map read is fed from the
steering output register. The file gives bank and local index by the same
fold as a doorbell, and the identity gives word and one-hot mask. The
request, with ``sets`` 1 and ``from_reg`` 0, enters a two-entry queue that
drives ``o_req_valid``. The ready signal towards steering is that queue's
registered not-full flag. A steered message whose set has no member is
dropped there and ``o_drop`` pulses in the next cycle.

Route table
~~~~~~~~~~~

A window access is registered, and in the next cycle the entry is read,
checked and answered with ``o_cfg_done``. An accepted write updates the table
at the end of that cycle and ends the source's outstanding message at the
same time. The transfer completes in the cycle after. An edge that reaches
the pin in the 4 cycles before the transfer of a disabling write can reach
the route stage after the table has changed, and its message is then
discarded.

Status
~~~~~~

``o_idle`` takes only synchronized flops. It is high when no source
requests, no synchronized cell output is high, no enabled edge source is
waiting for its cell to clear, no level message is on its way, the route
stage, the message queue and the request queue are empty and no completion
match is pending.

``o_active`` is high while ``o_idle`` is low, while a pin of an enabled source
differs from its synchronized value, or while a capture cell holds an edge.
It is combinational, so it works while the clock is stopped. A level change
at a pin therefore keeps ``o_active`` high until its message has left the
gateway, with no gap when the change leaves the synchronizer and raises its
request in the same cycle, and also when the clock stops while the change is
still in the synchronizer. Only ``o_active`` sees the pins and the cells, and
the quiescence decision takes the gateway through ``o_idle``.

Wired latency
~~~~~~~~~~~~~

With no other wired traffic, an edge source's message moves as follows.
Cycle 0 is the cycle in which the rising edge reaches the pin.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 0
     - capture cell set
   * - 1
     - first synchronizer stage
   * - 2
     - second synchronizer stage, edge taken
   * - 3
     - request flop, grant
   * - 4
     - route read
   * - 5
     - message queue head to steering
   * - 6
     - steering input stage
   * - 7
     - steering candidate stage
   * - 8
     - steering output, remap lookup, bank fold, request queue write
   * - 9
     - ``o_req_valid``, pushed into the bank queue at the end of the cycle

A level source requests in cycle 2, one cycle earlier. The message enters
the bank queue 9 cycles after the first clock edge that samples the edge,
against the limit of 12. A steered message leaves the steering output for
the request queue in one cycle, so that the pick and the push into the bank
queue stay within the 4 cycles that the pick rules allow.

Steering
--------

Every wired message passes ``bc_steering`` in order, one a cycle, through
three registers: entry, candidate and output. A message without ``STEER``
leaves unchanged three cycles after it entered. A steered message leaves with
``core`` set, or with ``no_member`` set when its core set is empty, and the
gateway then drops it.

The unit holds the membership of the ``NUM_CORE_SETS`` sets (one
``NUM_CORES``-bit row each) and a pointer per set, the core it picked last,
which resets to ``NUM_CORES - 1``. A ``CORE_SET`` access is answered with
``o_cfg_done`` one cycle after ``i_cfg_valid``. A write updates the row at
the end of the ``i_cfg_valid`` cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - entry
     - register the message and the membership row of its set
   * - candidate
     - AND the row with the awake view and with the waking vector, keep the first non-empty of awake members, waking members and all members, and register it with its lowest core, a flag for the last case and the set's pointer
   * - pick
     - pick the lowest candidate above the registered pointer, or the lowest candidate when none is above it, and write the pick back to the set's pointer as the message moves to the output register
   * - output
     - message to the gateway

In the last case (no member awake or waking) the pointer's own core is kept
when it is a member. Steering therefore sends a burst to a sleeping set to
one core during the cycles before that core's line rises and it starts to
count as waking. The waking vector is ``o_wake_req | core_line``, where
``core_line`` comes from the line router's flops. A line event of the same
cycle is left out, because the slot decode of every bank's event in front of
the 128-bit candidate select does not fit in one cycle. The line counts one
cycle later, well within the 4 cycles that the pick rules allow.

The candidate stage registers the set's pointer as the message moves in.
When the message ahead of it belongs to the same set and leaves the pick
stage in that cycle, the candidate stage takes that message's pick instead,
which is the value the pointer is written with at the same edge. Back-to-back
messages of one set therefore see each other's picks. The longest path of
the unit runs from the registered pointer through the mask of cores above
it, a 128-bit two-level priority encoder and the pick to the pointer write
and the bypass. The 16-way pointer read was moved out of that path after it
gave -89 ps of slack with ideal clocks in ``make synth`` at full size. Reading
the row at entry and splitting the candidate classes into their own stage
keeps the membership multiplexer and the awake reduction out of it.
A dropped message moves no pointer.

The awake and waking state is read in the cycle the message moves into the
candidate register. The awake vector is the synchronized view from
``bc_power``, two edges behind ``i_core_awake``, and the waking vector is
current. With no back-pressure behind steering, the message enters its bank
queue three cycles later, so the pick rests on ``i_core_awake`` as it stood
five cycles before the push. Under back-pressure it waits with the decision
already made.

Guest file remap
----------------

The remap unit (``bc_remap``) holds the slot map, one file number per slot,
in flops that reset to file ``s`` in slot ``s``. The register port reads it
in its decode stage and the gateway reads it for steered messages. Each read
is an AND-OR selection over the decoded slot, with no state between slot and
file. The other direction of the map is the slot field of each file in its
delivery slice, so the unit keeps no second copy. Synthesized at the slow
corner, a read takes about 0.45 ns from slot to file with ideal wires, and
the register port's decode stage with the read in it meets the 2.22 ns
period.

A third read of the map serves ``SLOT_FILE`` reads and the two file lookups
of a swap. The configuration request is registered before the map is read,
and every window access is answered two cycles after its ``i_cfg_valid``
pulse.

Swap sequence
~~~~~~~~~~~~~

The table counts cycles from the ``i_cfg_valid`` pulse of an accepted
``SWAP`` write (cycle 0).

.. list-table::
   :header-rows: 1

   * - cycle
     - state
     - action
   * - 1
     - idle
     - the write is checked, both slots are stored and the first file is read
   * - 2
     - lookup
     - ``o_cfg_done`` (with ``o_cfg_error`` for a refused write), the second
       file is read
   * - 3
     - freeze
     - the freeze bits of both files are loaded (``PREADY`` is high)
   * - 4 and on
     - drain
     - ``o_busy``, ``o_reg_hold`` and both freeze bits are high, and the unit
       waits for the drain
   * - D
     - write first
     - both map entries are exchanged and the first file's slot field is
       written
   * - D + 1
     - write second
     - the second file's slot field is written, and busy, hold and freeze
       fall at the end of the cycle

The drain is complete when ``i_reg_drained`` is high and every slice reports
``o_freeze_quiet``. Both are sampled from the second drain cycle on and
registered once, so D is at least 7 and a swap with nothing to drain keeps
the busy flag for 5 cycles. Once both are true they stay true, because the
register port takes no new address and frozen files send no event. The slot
fields are written one per cycle, because two swapped files can share a
bank and a slice takes one slot write per cycle.

``i_reg_drained`` is the register port's ``o_drained`` with no bank queue
entry marked ``from_reg``. The port reports ``o_drained`` when its address
queues are empty and neither engine holds a transaction that still has an
operation to push. Accepted addresses that have not been decoded count as
well, because they must still be looked up in the old map. A transaction
that pushes nothing (an error response or a ``COMPLETE``) does not delay the
swap. A merge in the coalescer keeps the mark of either entry. An operation
that has left its queue needs no wait, because it already names its bank
and local file.

Each slot write marks its file, so the first file is marked from D + 1 and
the second from D + 2, the first cycle after the swap, in which both are
also out of the freeze. With nothing else marked in their slices both are
chosen in D + 2, and each line shows its new file from D + 5. A moved file
waits one more cycle for each event that its slice chooses ahead of it,
or for each frozen file that it passes over, which the round-robin choice
limits to ``FILES_PER_BANK - 1`` together. When both files sit in one slice,
one of them waits for the other. The specification's
bound of ``15 + FILES_PER_BANK`` cycles holds with 13 cycles to spare.

A reset in mid-swap returns the map, the slot fields, the hold and the
freeze to their reset values in the same cycle, so no swap state survives
it.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - path
     - cycles
   * - doorbell to line on an idle file, either doorbell port
     - handshakes 0, check 1, decode 2, router and queue 3, issue 4, read and correct 5, modify 6, write and update 7, selection 8, delivery 9, event choice 10, line event 11, ``o_irq`` 12
   * - claim to response
     - address 0, decode and slot map 1, queue 2, issue 3, bank response 4, ``RVALID`` 5
   * - second claim to one file
     - waits for the first claim's update or early rescan, about 9
   * - bank restart after its clock was stopped
     - at most 2 more
   * - queue wait for each item ahead
     - an operation or rescan 2 (its issue and the S3 write that takes the port from a read), a ``CLAIM``, ``TOP`` or ``REG_READ`` behind an operation of its file 4 more (3 in flight and the issue, 1 more behind a word read in S1), each rescan that such a read waits for 5 more

Power
-----

A bank whose queue and pipeline have been empty, with no rescan waiting, for
``BANK_IDLE`` cycles stops its pipeline clock and puts its SRAM into light
sleep. A push to its queue or a waiting rescan opens the gate, and the
light-sleep exit takes one cycle.

Synchronizers
~~~~~~~~~~~~~

``i_qreqn``, ``i_wake_ack`` and ``i_core_awake`` come from the clock
controller, the power controller and the cores, which all run on clocks of
their own. Each passes a two-flop ``bc_sync`` inside ``bc_power``, and only
the synchronized views (``qreqn_view``, ``wake_ack_view`` and
``core_awake_view``) reach flops. The views reset to no request, acknowledge
high and core asleep, so the first two cycles after reset start nothing.
Steering takes ``core_awake_view`` from ``bc_power``. The timing constraints
cut the paths from these ports, as they do for the wired sources, because
the two flops are the only capture.

.. list-table::
   :header-rows: 1

   * - input
     - view reset
     - used by
   * - ``i_qreqn``
     - 1
     - Q-Channel state machine
   * - ``i_wake_ack``
     - all 1
     - wake request flops, quiet check
   * - ``i_core_awake``
     - all 0
     - wake request flops, quiet check, steering candidates, and ``o_qactive``
       together with the pin

Wake handshake
~~~~~~~~~~~~~~

``bc_power`` holds one request flop per core, loaded with
``~wake_ack_view & (o_wake_req | core_line & ~core_awake_view)``. The
request rises in the cycle after a line of a sleeping core is first seen
with the acknowledge view low, stays high until the acknowledge view is
high, and falls in the cycle after. Counted from the pins, a core that falls
asleep with a line asserted is requested in the third cycle after the edge
that samples the fall, and the request falls in the third cycle after the
edge that samples the acknowledge. Because the acknowledge view masks the
whole term, a new request waits until the view of the last acknowledge has
fallen, also after reset. The view stays high for two cycles after the pin
falls, so the handshake never looks closed while the acknowledge is still
in the synchronizer.

Assertions check each phase on the views, each view against its pin two
edges earlier, and the power controller's side on the pins. After a reset
the controller may still acknowledge a request that the reset withdrew, so
that check allows one acknowledge to rise without a request until the core's
next request. An acknowledge that rose so may fall at any time, because a
new request can rise against it before it reaches the view and then takes
it as its own.

Q-Channel
~~~~~~~~~

The Q-Channel runs a five-state machine. Its outputs come from flops loaded
from the next state, so they do not glitch towards the clock controller.

.. list-table::
   :header-rows: 1

   * - state
     - ``o_hold``
     - ``o_qacceptn``
     - ``o_qdeny``
     - next
   * - run
     - 0
     - 1
     - 0
     - hold when the view of ``i_qreqn`` is low
   * - hold
     - 1
     - 1
     - 0
     - decide
   * - decide
     - 1
     - 1
     - 0
     - stopped when accepted, denied otherwise
   * - stopped
     - 1
     - 0
     - 0
     - run when the view of ``i_qreqn`` is high
   * - denied
     - 0
     - 1
     - 1
     - run when the view of ``i_qreqn`` is high

``o_hold`` disables both AXI ports and holds ``o_apb_pready`` low, so no
transfer is accepted in hold, decide or stopped. A transfer accepted at the
edge that moves the machine to hold is already counted as busy in hold. In
hold the quiet state is registered, and in decide the request is accepted
when that register is set and the block is still quiet. Quiet means the idle
term, no AXI valid input or ``i_apb_psel``, no asserted line on a core whose
awake view is low, and no wake request or acknowledge view. All of these
come from flops, the synchronizer views included. The wired pins, the
capture cells and the power pins are asynchronous, so they reach only
``o_qactive`` and never a flop of the state machine. A wired change that
arrives during hold or decide is seen through its synchronizer after the
decision, and ``o_qactive`` then asks for the exit. The answer appears in
the third cycle after the view of the request falls, and the exit takes one
cycle after the view rises.

The state machine runs on ``qreqn_view``, so every step above comes two
cycles after the edge that samples the pin. The ports stay open for those
two cycles, the hold starts in the cycle after the view falls, and the
answer appears in the fifth cycle after the edge that samples the request,
against the 6 cycles of the specification. The exit and the end of a denial
take three cycles from the edge that samples ``i_qreqn`` high. A transfer
accepted while the request is still in the synchronizer makes its port busy,
which the first held cycle sees, so a request that meets a doorbell is
denied. An acknowledge that the view still holds keeps the handshake open,
so a request that meets the end of a wake handshake is denied as well.
Assertions time the hold, the answer, the exit and the end of a denial from
the pin, and check that the clock controller keeps the pin low until the
answer. Others check that an open wake request keeps ``o_qactive`` high,
that no request is open at an acceptance, and that a decide with an open
handshake denies.

Quiescence
~~~~~~~~~~

The top level gathers the acceptance conditions into two terms.
``i_idle`` is the AND of every unit's quiet status, all of it held in flops.
``i_active`` is combinational and feeds only ``o_qactive``.

.. list-table::
   :header-rows: 1

   * - condition
     - signals
   * - bank queues and pipelines empty, no rescan waiting, initialization ended
     - coalescer ``o_empty``, bank ``o_busy``, selection ``o_busy``
   * - no AXI transaction open
     - ``o_busy`` of the doorbell, remote doorbell and register ports
   * - no APB transfer open
     - ``i_apb_psel``
   * - no running moderation timer
     - delivery ``o_timer_open``
   * - no wired message waiting, no edge held, gateway and steering empty
     - gateway ``o_idle`` (its ``o_active`` goes to ``i_active``), steering ``o_idle``
   * - no guest file swap, no line change unsent
     - remap ``o_busy``, delivery ``o_unsent`` (both also in ``i_active``)
   * - no wake request or acknowledge
     - ``o_wake_req`` and ``wake_ack_view`` inside ``bc_power``

``o_qactive`` is the OR of the AXI valid inputs and ``i_apb_psel``,
``i_active``, any core whose line is asserted while its ``i_core_awake`` or
its view is low, any wake request, and the inverse of ``i_idle``. It is combinational, so it
works while the clock is stopped, and ``i_rst_n`` masks it directly, so it
is low from the start of a reset and follows its terms again in the first
cycle after.

The pin term of a sleeping core lets a core that falls asleep while the
clock is stopped ask for the clock, because its view does not move without
one. The view term covers a core that has woken again before its view has
caught up, whose line the quiet check still counts as sleeping. A core that
falls asleep in the two cycles before the decision is missed by the quiet
check and seen through ``o_qactive`` after the acceptance, like a late wired
change.

The wake request term keeps the clock running for a handshake that opens
after the acceptance. A core whose awake view falls after the decision, or
that sleeps briefly while the block is quiescent with the clock still
running, raises its request in the stopped state. Without the term
``o_qactive`` would fall as soon as the core is awake again, and a clock
controller that stops the clock then would leave the acknowledge unsampled
and the request open. The request is a flop, so the term adds no glitch, and
it shares one 128-bit reduction with the sleeping-line terms. The
acknowledge view is left out of ``o_qactive``. Once the request has fallen,
a view that is still high only delays the next request of the core, and
that request needs an asserted line of a sleeping core, which raises
``o_qactive`` through the pin term. The acceptance itself needs no open
handshake, so a request that meets one is denied in decide and never waits
for it.

The ``i_idle`` term keeps ``o_qactive`` high for as long as any work is inside
the block. While quiescent with the clock still running, the gateway can take
a held edge or a level change, and its message is then covered by the idle
term until it has reached its line, also if the clock controller stops the
clock meanwhile. The gateway's terms cover a wired change from the pin
through both synchronizer stages, so a change keeps ``o_qactive`` high until
the idle term takes over. The clock controller therefore needs only two
rules. It restarts the clock and ends the quiescence when ``o_qactive`` is
high, and it keeps the clock running from the rise of ``i_qreqn`` until
``o_qacceptn`` has risen. The exit needs three edges after the pin rises, and
a clock stopped before them leaves the rise in the synchronizer, where
nothing raises ``o_qactive``. The wake model checks that no work is hidden
from ``o_qactive`` while the clock is stopped (see Protocol models, Wake and
Q-Channel). It does not yet count an open wake request as such work.
