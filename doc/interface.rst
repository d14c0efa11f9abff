Interface specification
=======================

The bushchat MSI controller collects message-signaled interrupts for a die of
128 cores. It holds 512 interrupt files of 1,024 identities each. Every file
has a pending bit and an enable bit for each identity, a threshold and a
delivery enable. Devices set pending bits by writing doorbells on the mesh
port. Each core reaches the files placed on it through the register port,
where a claim returns the best deliverable identity of a file and clears its
pending bit in one read. A file with a deliverable identity asserts the
interrupt line of the slot that holds it.

This document specifies what is seen at the ports and in the registers. It is
complete enough to write a reference model from. Where two requests can meet
on one address or resource, it gives the outcome or states that the order is
free.

Files, slots and identities
---------------------------

A file is storage. A slot is a place on a core. Slot ``s`` of core ``c`` is
slot number ``c * FILES_PER_CORE + s``. Slot 0 of a core is its host slot and
slots 1 to 3 are guest slots. After reset file ``f`` sits in slot ``f``.
Doorbells name a file. Register pages and interrupt lines name a slot.

Identities of a file run from 1 to ``NUM_IDS - 1``. Lower numbers are higher
priority. Identity 0 is reserved. Its pending and enable bits always read as
0, and an identity value of 0 in a claim result means that nothing is
deliverable.

The *best* identity of a file is the lowest identity whose pending and enable
bits are both 1, or none. The best identity is *deliverable* when the file's
delivery enable is 1 and the file's threshold is 0 or the identity is below
the threshold.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - full size
     - proof size
     - meaning
   * - ``NUM_CORES``
     - 128
     - 1
     - cores served
   * - ``FILES_PER_CORE``
     - 4
     - 2
     - slots per core
   * - ``NUM_FILES``
     - 512
     - 2
     - ``NUM_CORES * FILES_PER_CORE``, also the number of slots
   * - ``NUM_IDS``
     - 1,024
     - 64
     - identities per file, a multiple of 64
   * - ``WORDS_PER_FILE``
     - 16
     - 1
     - ``NUM_IDS / 64``
   * - ``NUM_BANKS``
     - 8
     - 2
     - SRAM banks
   * - ``NUM_WIRED``
     - 256
     - 2
     - wired sources
   * - ``NUM_CORE_SETS``
     - 16
     - 1
     - steering core sets

Word ``w`` of a file holds identities ``64 * w`` to ``64 * w + 63``, with
identity ``64 * w + b`` in bit ``b``.

Ports
-----

There is one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. Every input is sampled and every output changes on the rising
edge of ``i_clk``.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - function
   * - ``i_clk``
     - 1
     - in
     - clock, 450 MHz
   * - ``i_rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``i_db_aw*``, ``i_db_w*``, ``o_db_b*``, ``i_db_ar*``, ``o_db_r*`` and their ready and valid signals
     - see below
     - slave
     - doorbell port, AXI4
   * - ``i_rg_aw*``, ``i_rg_w*``, ``o_rg_b*``, ``i_rg_ar*``, ``o_rg_r*`` and their ready and valid signals
     - see below
     - slave
     - register port, AXI4
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``, ``i_apb_paddr[15:0]``, ``i_apb_pwdata[31:0]``, ``i_apb_pstrb[3:0]``, ``i_apb_pprot[2:0]``, ``o_apb_prdata[31:0]``, ``o_apb_pready``, ``o_apb_pslverr``
     -
     - slave
     - configuration port, APB4
   * - ``i_wired``
     - ``NUM_WIRED``
     - in
     - wired interrupt sources
   * - ``o_irq``
     - ``NUM_FILES``
     - out
     - interrupt line of each slot, level
   * - ``o_wake_req``
     - ``NUM_CORES``
     - out
     - wake request to the power controller
   * - ``i_wake_ack``
     - ``NUM_CORES``
     - in
     - wake acknowledge
   * - ``i_core_awake``
     - ``NUM_CORES``
     - in
     - core is running
   * - ``i_qreqn``, ``o_qacceptn``, ``o_qdeny``, ``o_qactive``
     - 1 each
     - in, out
     - Q-Channel of the whole block
   * - ``o_err_irq``
     - 1
     - out
     - uncorrectable memory error interrupt

Each AXI4 port has these signals, named with the port's prefix (for example
``i_db_awaddr``). Signals not listed (lock, cache, protection, quality of
service, region, user) are not present, and a master must not rely on
exclusive access.

.. list-table::
   :header-rows: 1

   * - channel
     - signals
   * - write address
     - ``awid[7:0]``, ``awaddr[31:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awvalid``, ``awready``
   * - write data
     - ``wdata[63:0]``, ``wstrb[7:0]``, ``wlast``, ``wvalid``, ``wready``
   * - write response
     - ``bid[7:0]``, ``bresp[1:0]``, ``bvalid``, ``bready``
   * - read address
     - ``arid[7:0]``, ``araddr[31:0]``, ``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]``, ``arvalid``, ``arready``
   * - read data
     - ``rid[7:0]``, ``rdata[63:0]``, ``rresp[1:0]``, ``rlast``, ``rvalid``, ``rready``

Both AXI ports follow the AXI4 handshake rules. A write's data may arrive
before, with or after its address. Write responses are returned in the order
in which the write addresses were accepted, and read data in the order in
which the read addresses were accepted, whatever the IDs. The ports take the
beat count from ``awlen`` and ``arlen``. A ``wlast`` that does not match is a
protocol error of the master and is not checked.

Reset and initialization
------------------------

From the first clock edge that samples ``i_rst_n`` low, and for as long as
it stays low, every ready and valid output is low, ``o_irq``,
``o_wake_req``, ``o_err_irq``, ``o_qdeny`` and ``o_qactive`` are low,
``o_qacceptn`` is high and ``o_apb_pready`` is low. Reset clears every pending
bit, enable bit, threshold, delivery enable, counter and error record, and
abandons every transaction in progress: no response is given after reset for
a transaction accepted before it.

After ``i_rst_n`` rises the controller writes every SRAM row to zero. This
takes ``ROWS_PER_BANK`` cycles (1,024 at full size) plus at most 16. The
configuration port works during initialization, and ``STATUS.INIT_DONE``
reads 0 until it ends. Neither AXI port asserts a ready or accepts any
transfer until initialization has ended. From the cycle after
``STATUS.INIT_DONE`` reads 1 both AXI ports accept transfers.

Doorbell port
-------------

The doorbell port decodes a page of 4 KiB for each file. The page of file
``f`` starts at ``f * 0x1000``. It holds one register.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - function
   * - ``0x000``
     - ``SET``
     - write, 32 bits
     - write the identity in ``wdata[31:0]`` to set its pending bit

A legal doorbell is a single-beat write (``awlen`` 0, ``awburst`` FIXED or
INCR) of 4 bytes (``awsize`` 2) to offset 0 of a page, with ``wstrb`` equal to
``0x0F``. It is answered OKAY. If the identity is between 1 and
``NUM_IDS - 1`` the pending bit of that identity in file ``f`` is set,
otherwise the doorbell is dropped and ``DB_DROP_COUNT`` counts it.

Any other access is answered with an error and sets nothing:

.. list-table::
   :header-rows: 1

   * - access
     - response
   * - write to an address at or above ``NUM_FILES * 0x1000``
     - DECERR
   * - write to another offset of a page, of another size, with another strobe, as a burst (``awlen`` above 0) or with ``awburst`` WRAP
     - SLVERR
   * - read below ``NUM_FILES * 0x1000``
     - SLVERR on each of ``arlen + 1`` beats, data 0
   * - read at or above ``NUM_FILES * 0x1000``
     - DECERR on each of ``arlen + 1`` beats, data 0

Every beat of an erroneous write burst is accepted before its single
response. Each error response (one per transaction) counts in
``DB_ERR_COUNT``.

The port accepts up to 32 writes whose responses are not yet accepted by the
master, and one doorbell each cycle while the master accepts responses and
the target bank has room. A doorbell's OKAY response is given only once its
set has entered the queue of the file's bank, so every operation on that file
that is ordered after the response sees the set. Responses of dropped and
erroneous writes keep their place in the response order.

Register port
-------------

The register port decodes a page of 4 KiB for each slot. The page of slot
``s`` starts at ``s * 0x1000``. Every access to the page reaches the file
that sits in the slot when the access is decoded.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - function
   * - ``0x000``
     - ``CLAIM``
     - read, 32 bits
     - return the deliverable identity and clear its pending bit
   * - ``0x008``
     - ``TOP``
     - read, 32 bits
     - return the deliverable identity
   * - ``0x010``
     - ``THRESHOLD``
     - read and write, 32 bits
     - bits 9:0, identities at or above a non-zero threshold are not deliverable; reset 0
   * - ``0x018``
     - ``DELIVER``
     - read and write, 32 bits
     - bit 0, delivery enable; reset 0
   * - ``0x020``
     - ``SET_PEND``
     - write, 32 bits
     - set the pending bit of the identity in ``wdata[31:0]``
   * - ``0x028``
     - ``CLEAR_PEND``
     - write, 32 bits
     - clear the pending bit of the identity
   * - ``0x030``
     - ``SET_EN``
     - write, 32 bits
     - set the enable bit of the identity
   * - ``0x038``
     - ``CLEAR_EN``
     - write, 32 bits
     - clear the enable bit of the identity
   * - ``0x040``
     - ``COMPLETE``
     - write, 32 bits
     - end of service of a level source, ``{file, identity}`` in the claim result format
   * - ``0x100 + 8 * w``
     - ``PENDING[w]``
     - read and write, 64 bits
     - pending word ``w``; a write replaces it
   * - ``0x180 + 8 * w``
     - ``ENABLE[w]``
     - read and write, 64 bits
     - enable word ``w``; a write replaces it
   * - ``0x200 + 8 * w``
     - ``TAKE[w]``
     - read, 64 bits
     - return pending word ``w`` and clear it in the same operation
   * - ``0x280 + 8 * w``
     - ``RESTORE[w]``
     - write, 64 bits
     - OR the data into pending word ``w``

Each array has ``WORDS_PER_FILE`` words. Unused bits of the 32-bit registers
read as 0 and are ignored on write. Identity values of 0 or from ``NUM_IDS``
up in ``SET_PEND``, ``CLEAR_PEND``, ``SET_EN`` and ``CLEAR_EN`` are ignored and
answered OKAY. Bit 0 of word 0 is ignored on write and reads 0.

The claim result has the identity in bits 9:0 and the number of the file
that holds the slot in bits 24:16. All other bits are 0. When nothing is
deliverable the result is 0. ``CLAIM`` and ``TOP`` do not depend on the
interrupt line or on moderation. The file number lets the completion of a
level source name the file that delivered the identity even if the file has
since moved to another slot.

Access rules
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - registers
     - size
     - length
     - burst
     - write strobe
   * - ``CLAIM`` to ``COMPLETE``
     - 4 bytes
     - 1 beat
     - FIXED or INCR
     - ``0x0F``
   * - the four arrays
     - 8 bytes
     - 1 to 16 beats, within one array
     - INCR, or FIXED for 1 beat
     - ``0xFF``

Every other access is answered with an error. An address at or above
``NUM_FILES * 0x1000`` gives DECERR. An unmapped offset, a wrong size,
length or burst type, a burst that leaves its array, a read of a write-only
register and a write of a read-only register give SLVERR. An erroneous write
has no effect, every beat is accepted, and it gets one error response. An
erroneous read returns ``arlen + 1`` beats of data 0 with the error. A legal
write burst with a beat whose strobe is not ``0xFF`` executes every other
beat and is answered SLVERR. Each error response (one per transaction) counts
in ``REG_ERR_COUNT``.

Each beat of a legal array burst is one operation on one word, in address
order. The port keeps up to 8 reads and 8 writes outstanding. A write is
answered once all its operations have entered the bank queue of the file.

Ordering
--------

Every operation on a file, from either AXI port, executes in one order, the
file's order. The controller guarantees this contract:

* A read (``CLAIM``, ``TOP``, a register read, an array read or ``TAKE``)
  sees every set and write to the same file whose response handshake
  completed before the read's address handshake.
* A read sees no set and no beat of a write whose address handshake or data
  handshake came after the read's data handshake. Each beat of a read burst
  is a read of its own for this rule, and each beat of a write burst is a
  write of its own, ordered once its own data handshake has completed.
* A set or write between these two points may be ordered either way.

The same holds between writes. A write whose response handshake completed
before the address handshake of another operation on the same file is ordered
before that operation. Other writes to one file, from one port or both, may be
ordered either way, except that one AXI channel keeps its own order (below).

In particular, a doorbell and a claim for the same identity in the same cycle
may execute in either order. If the set executes first, the claim may return
the identity and the identity is no longer pending afterwards. If the claim
executes first, the identity is pending afterwards. A claim never returns an
identity that a claim already returned unless a set of that identity was
ordered between the two claims.

Operations of one AXI channel of the register port to one file execute in
the order in which their address handshakes completed, and the beats of a
burst in address order. A ``CLAIM`` returns the best deliverable identity at
its point in the file's order and clears exactly that pending bit there.
``TAKE[w]`` returns the word at its point in the order and clears it there,
so every set is either in the returned word or pending afterwards.

Interrupt lines
---------------

``o_irq[s]`` is asserted when the file that sits in slot ``s`` has a
deliverable identity, and deasserted when it has none. The line follows the
file's order. A change in the file's state that is undone by a later
operation within a few cycles can appear on the line briefly or not at all.

With no other operation in the file's bank, the line is asserted at most 16
cycles after the cycle in which the doorbell's address and data handshakes
have both completed, when that doorbell makes an idle file deliverable. A
line is deasserted at most 16 cycles after the address handshake of a read,
or the last data handshake of a write, that leaves the file with nothing
deliverable. When the bank has a backlog these bounds grow by the time spent
in the queue, or in the port behind earlier transactions of the same port.
Every line equals its file's deliverable state once no
operation has been accepted for 64 cycles.

A claim, with no other operation of its file in the bank, answers at most 10
cycles after its address handshake when ``rready`` is high. This holds also
for two claims to one file accepted in consecutive cycles.

Memory errors
-------------

Every SRAM row holds one pending word and one enable word, each with its own
(72,64) SECDED code. A row is read from the SRAM by every operation and
rescan that finds it neither in the bank pipeline nor among the last four
distinct rows of the bank that passed the write stage. Only such a read can
detect an error. A rescan reads the lowest word of a file whose best
identity has to be found again, for example after a claim empties a word.

A single-bit error is corrected. A double-bit error in a pending word sets
every pending bit of that word (except the bit of identity 0), and one in an
enable word clears every enable bit of that word, so that no interrupt is lost
and no storm starts. A claim whose own row holds a double-bit error returns
the identity chosen before the repair and clears that identity in the
repaired word. In both cases the repaired row is written back, so each
error is detected and counted once. Each word with an error counts once in
``ERR_CE_COUNT`` or ``ERR_UE_COUNT`` and sets ``ERR_STATUS.CE`` or
``ERR_STATUS.UE``. ``ERR_LOC`` records the first error found while
``ERR_STATUS`` was clear. When several are found in one cycle, the lowest
bank, and within a row the pending word, is recorded. ``o_err_irq`` is
asserted while ``ERR_STATUS.UE`` and ``ERR_CTRL.UE_IRQ`` are both 1.

``INJECT`` flips one or two bits of the next SRAM write of the chosen bank
after it is armed. An operation writes its row only when it changes the row,
or to repair an error it found, and initialization writes are never
injected. Row bits 63:0 are the pending word, 71:64 its check bits,
135:72 the enable word and 143:136 its check bits. A bit number above 143
flips nothing.

Configuration port
------------------

The configuration port is an APB4 slave with 32-bit data. It has no wait
states. ``PSTRB`` and ``PPROT`` are ignored, so every write replaces the whole
register. A write to a read-only register is ignored. An access to an
unmapped address is answered with ``PSLVERR`` and reads 0.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - ``0x000``
     - ``ID``
     - read
     - ``0x42430100``
     - block identification
   * - ``0x004``
     - ``STATUS``
     - read
     - 0
     - bit 0 ``INIT_DONE``
   * - ``0x010``
     - ``ERR_CTRL``
     - read and write
     - 0
     - bit 0 ``UE_IRQ``, enable of ``o_err_irq``
   * - ``0x014``
     - ``ERR_STATUS``
     - read, write 1 to clear
     - 0
     - bit 0 ``CE``, bit 1 ``UE``
   * - ``0x018``
     - ``ERR_LOC``
     - read
     - 0
     - bits 9:0 row, bits 12:10 bank, bit 13 word (0 pending, 1 enable), bit 14 kind (0 single, 1 double), bit 31 valid; cleared when ``ERR_STATUS`` becomes 0
   * - ``0x01C``
     - ``ERR_CE_COUNT``
     - read, write clears
     - 0
     - corrected errors, saturating
   * - ``0x020``
     - ``ERR_UE_COUNT``
     - read, write clears
     - 0
     - uncorrectable errors, saturating
   * - ``0x024``
     - ``INJECT``
     - read and write
     - 0
     - bits 7:0 first bit, bits 15:8 second bit, bits 18:16 bank, bit 24 flip two bits, bit 31 armed (reads 0 once the injection is done)
   * - ``0x030``
     - ``DB_DROP_COUNT``
     - read, write clears
     - 0
     - dropped doorbells, saturating
   * - ``0x034``
     - ``DB_ERR_COUNT``
     - read, write clears
     - 0
     - error responses of the doorbell port, saturating
   * - ``0x038``
     - ``REG_ERR_COUNT``
     - read, write clears
     - 0
     - error responses of the register port, saturating
   * - ``0x040``
     - ``BANK_IDLE``
     - read and write
     - 32
     - bits 7:0, idle cycles before a bank stops its clock; 0 never stops it
   * - ``0x044``
     - ``BANK_STATUS``
     - read
     - 0
     - bit ``b`` is 1 while bank ``b`` has its clock stopped and its SRAM in light sleep
   * - ``0x048``
     - ``SRAM_READS``
     - read, write clears
     - 0
     - SRAM row reads of all banks, wrapping
   * - ``0x04C``
     - ``SRAM_WRITES``
     - read, write clears
     - 0
     - SRAM row writes of all banks after initialization, wrapping

A counter or status bit shows an event at most 4 cycles after the response
handshake of the transfer that caused it, or after the SRAM read that found a
memory error. When a write that clears a counter meets an event in the same
cycle, the counter restarts at the count of that cycle, so no event is lost.
When the write that clears ``ERR_STATUS`` meets a new error, that error is
recorded in ``ERR_LOC`` as the first one after the clear.

Row numbers in ``ERR_LOC`` are ``local * WORDS_PER_FILE + word``, where the
bank of file ``f`` is the XOR of its number folded into ``log2(NUM_BANKS)``
bits (for 8 banks, ``f[2:0] ^ f[5:3] ^ f[8:6]``) and ``local`` is
``f >> log2(NUM_BANKS)``.

A bank stops its clock and puts its SRAM into light sleep after it has had
no operation, queued or in flight, and no rescan waiting, for ``BANK_IDLE``
cycles. Writing 0 does not restart a bank that has already stopped. The
next operation restarts it within two cycles, and the
doorbell-to-line and claim bounds above include that restart.

Sources and power not yet present
---------------------------------

Wired sources, steering, moderation, the guest file swap, the wake handshake
and the quiescence of the Q-Channel are not present in this release. Their
ports keep these values:

.. list-table::
   :header-rows: 1

   * - port
     - behavior
   * - ``i_wired``
     - ignored
   * - ``o_wake_req``
     - 0
   * - ``i_wake_ack``, ``i_core_awake``
     - ignored
   * - ``o_qacceptn``, ``o_qdeny``
     - every request is denied: ``o_qdeny`` rises the cycle after ``i_qreqn`` falls while ``o_qacceptn`` stays high, and falls the cycle after ``i_qreqn`` rises
   * - ``o_qactive``
     - 1 in the cycle after any AXI or APB valid or select input is high, 0 otherwise
   * - ``COMPLETE``
     - accepted and answered OKAY with no effect

These rules are fixed for the units that will drive these ports:

* A level source stays outstanding until a ``COMPLETE`` write carries the file
  and identity of its message, taken from the claim result.
* Quiescence is denied while a guest file swap is in progress or a line change
  is not yet sent, and ``o_qactive`` is asserted during that time.
* An edge that arrives on a wired source while the clock is stopped is held
  until the running controller takes it, and ``o_qactive`` is asserted while
  it is held.
* Steering that has to wake a core of a set picks one core and keeps picking
  it for that set until a core of the set is awake, so a burst wakes one core.
  With no awake core it picks first a core that will be woken anyway (its wake
  is requested, or one of its lines is asserted or rising), then the core it
  picked before.
* A Q-Channel request is accepted only while ``o_qactive`` is low.
* An identity that a level source is routed to must not also be a doorbell
  target, so that every completion of it matches the outstanding message.
