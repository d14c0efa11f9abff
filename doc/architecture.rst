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
     - AXI4 slave on the mesh, decodes doorbell pages into set operations, answers errors, returns each response once its set has entered its bank queue
   * - ``bc_reg_port``
     - AXI4 slave for the slot pages, decodes every register into bank operations, reserves read-response space before it pushes a read, returns responses in order
   * - ``bc_remap``
     - slot-to-file and file-to-slot maps
   * - ``bc_bank_router``
     - at most one push per bank per cycle, round robin among the sources that target the bank
   * - ``bc_coalescer``
     - per-bank ordered operation queue that merges sets to one row
   * - ``bc_bitmap_bank``
     - read-modify-write pipeline on the bank's SRAM with forwarding, SECDED, scrub, initialization, clock gate and light sleep
   * - ``bc_ecc_enc``, ``bc_ecc_dec``
     - (72,64) SECDED encoder and decoder
   * - ``bc_select``
     - summary bits, cached best identity and rescans of the bank's files
   * - ``bc_deliver``
     - thresholds, delivery enables and line state of the bank's files, line events
   * - ``bc_line_router``
     - one flop per slot, driven by line events
   * - ``bc_apb_cfg``
     - configuration registers, error status, injection and counters
   * - ``bc_power``
     - Q-Channel and wake outputs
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

Bank pipeline
-------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S0 issue
     - pick a rescan read or the queue head (rescan first), claim interlock, forwarding lookup, SRAM read if the row is not forwarded
   * - S1 read
     - macro data out, syndrome and correction of both words
   * - S2 modify
     - apply the operation, 64-bit priority encode of pending AND enable, nonzero and multi flags, check bits
   * - S3 write
     - SRAM write if the row changed, forwarding window update, row update to the slices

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
  rescan of its lowest set summary word. A priority encoder over the files
  sends one request at a time to the bank, where it goes ahead of the queue
  head.
* When a claim takes the best identity the cache is invalidated at once. If
  the word held only that bit, its summary bit is cleared too and a rescan of
  the next word is requested in the next cycle, without waiting for the
  claim's own update. Two claims to one file then stay within the claim
  budget.

Delivery
--------

The delivery slice holds each file's threshold, delivery enable, line level
and slot. A file's best identity is deliverable when it is known and not
none, the delivery enable is set, and the threshold is 0 or above the
identity. While the best is unknown the line keeps its level. A file whose
level changes is marked. One marked file per cycle is chosen, and in the
next cycle its line event (slot, level) leaves for the line router. The
choice and the slot select are split over two stages for timing.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - path
     - cycles
   * - doorbell to line on an idle file
     - handshakes 0, decode 1, router and queue 2, issue 3, read and correct 4, modify 5, write and update 6, selection 7, delivery 8, event choice 9, line event 10, ``o_irq`` 11
   * - claim to response
     - address 0, decode and slot map 1, queue 2, issue 3, bank response 4, ``RVALID`` 5
   * - second claim to one file
     - waits for the first claim's update or early rescan, about 9
   * - bank restart after its clock was stopped
     - at most 2 more

Power
-----

A bank whose queue and pipeline have been empty, with no rescan waiting, for
``BANK_IDLE`` cycles stops its pipeline clock and puts its SRAM into light
sleep. A push to its queue or a waiting rescan opens the gate, and the
light-sleep exit takes one cycle.
