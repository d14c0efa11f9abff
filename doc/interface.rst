Interface specification
=======================

The bushchat MSI controller collects message-signaled interrupts for a die of
128 cores. It holds 512 interrupt files of 1,024 identities each. Every file
has a pending bit and an enable bit for each identity, a threshold and a
delivery enable. Devices set pending bits by writing doorbells on the mesh
port, and devices of the other socket by writing them on the remote doorbell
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
edge of ``i_clk``, with three exceptions. ``o_qactive`` follows its inputs
combinationally, a wired source catches an edge without the clock (see
Wired sources and Q-Channel), and the wired sources and the power inputs are
asynchronous to ``i_clk`` (see Asynchronous inputs). A bound of ``n`` cycles
after a handshake is met when the first edge that samples the output's new
value comes at most ``n`` edges after the edge that completes the handshake.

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
   * - ``i_rd_aw*``, ``i_rd_w*``, ``o_rd_b*``, ``i_rd_ar*``, ``o_rd_r*`` and their ready and valid signals
     - see below
     - slave
     - remote doorbell port, AXI4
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
     - error interrupt, for uncorrectable memory errors and throttled doorbells

Each AXI4 port has these signals, named with the port's prefix (for example
``i_db_awaddr``). The two doorbell ports also have ``awuser[15:0]``, the
requester's device ID (see Doorbell rate limiting). Signals not listed (lock,
cache, protection, quality of service, region, and user on the register port)
are not present, and a master must not rely on exclusive access.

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

The three AXI ports follow the AXI4 handshake rules. A write's data may arrive
before, with or after its address. Write responses are returned in the order
in which the write addresses were accepted, and read data in the order in
which the read addresses were accepted, whatever the IDs. The ports take the
beat count from ``awlen`` and ``arlen``. A ``wlast`` that does not match is a
protocol error of the master and is not checked.

Asynchronous inputs
~~~~~~~~~~~~~~~~~~~

``i_qreqn``, ``i_wake_ack`` and ``i_core_awake`` may be driven from other
clock domains, and by controllers that keep running while ``i_clk`` is
stopped. Each bit passes a two-stage synchronizer, and the block acts on its
*view*, which at a clock edge is the value that the input had at the clock
edge two edges earlier. A change that is first sampled at edge ``E`` reaches
the view at edge ``E + 2``, and outputs that depend on it change at that
edge at the earliest. In hardware a change close to edge ``E`` can also be
taken at ``E + 1``. The bounds of this document count from the first edge
that samples the new value, which in simulation is exact.

While ``i_rst_n`` is low the view of ``i_qreqn`` is high, the view of
``i_wake_ack`` is high and the view of ``i_core_awake`` is low. The first
edge that samples ``i_rst_n`` high also samples these inputs, so the views
follow them from the second edge after it. The wired sources have
synchronizers of their own (see Wired sources).

Reset and initialization
------------------------

From the first clock edge that samples ``i_rst_n`` low, and for as long as
it stays low, every ready and valid output is low, ``o_irq``,
``o_wake_req``, ``o_err_irq``, ``o_qdeny`` and ``o_qactive`` are low,
``o_qacceptn`` is high and ``o_apb_pready`` is low. The ``bresp``,
``rresp`` and ``rlast`` outputs of every AXI port are 0 whenever their valid
is low, in reset and after it. Reset clears every pending
bit, enable bit, threshold, delivery enable, counter and error record, and
abandons every transaction in progress: no response is given after reset for
a transaction accepted before it. Reset also clears the route table, the core
sets and every outstanding wired message, but not the device inputs. It
disables every rate limiter, clears its registers, empties its bucket and
restarts the rate prescaler.

The block may be reset on its own only while ``i_clk`` runs and ``i_qreqn``
is high. A reset during quiescence must reset the clock controller with it,
because a reset pulse is not sampled while the clock is stopped and the
Q-Channel has no transition from quiescent back to running without a request
falling.

After ``i_rst_n`` rises the controller writes every SRAM row to zero. This
takes ``ROWS_PER_BANK`` cycles (1,024 at full size) plus at most 16. The
configuration port works during initialization, and ``STATUS.INIT_DONE``
reads 0 until it ends. No AXI port asserts a ready or accepts any
transfer until initialization has ended. From the cycle after
``STATUS.INIT_DONE`` reads 1 every AXI port accepts transfers.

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
``DB_ERR_COUNT``, except the SLVERR of a throttled doorbell (see Doorbell rate
limiting).

The port accepts up to 32 writes whose responses are not yet accepted by the
master. It accepts one doorbell in each cycle in which the bank router takes
its set, which it does every cycle while the master accepts responses and the
target bank has room and takes no other source's operation in that cycle (see
Bank queues). A bank takes one operation a cycle from all sources together. A doorbell's OKAY response is given only once its
set has entered the queue of the file's bank, so every operation on that file
that is ordered after the response sees the set. Responses of dropped and
erroneous writes keep their place in the response order.

Remote doorbell port
--------------------

The remote doorbell port carries doorbells from the other socket. It decodes
the same page per file as the doorbell port, with the same ``SET`` register,
the same legal form, the same error responses, the same limit of 32 writes
and the same response rule. Its responses are returned in its own address
order, and nothing orders its doorbells against those of the doorbell port.
Its dropped doorbells count in ``REMOTE_DROP_COUNT`` and its error responses
in ``REMOTE_ERR_COUNT``, not in the counters of the doorbell port.

A file accepts remote doorbells only while its bit in ``REMOTE_EN`` is 1.
After reset every bit is 0. A legal remote doorbell to a file whose bit is 0
is answered SLVERR, sets nothing and counts in ``REMOTE_ERR_COUNT``, whatever
its identity. An address at or above ``NUM_FILES * 0x1000`` is answered
DECERR and a write of another form SLVERR, as on the doorbell port, and each
counts once.

The check is made after the doorbell's address and data have both arrived. A
doorbell is *paired* in the cycle in which the port joins its address and its
data, which is no earlier than the later of its address handshake and its data
handshake, and no later than the cycle before its set is offered to the bank
router. The port checks the doorbell against ``REMOTE_EN`` as it stands in the
cycle after the doorbell is paired, so a doorbell paired in the cycle in which
a ``REMOTE_EN`` transfer completes, or later, sees the new value. A
``REMOTE_EN`` write whose transfer has completed therefore applies to every
remote doorbell whose address and data handshakes both complete after that
transfer, also to one whose address was accepted before it and whose data is
held back. A doorbell whose OKAY response handshake completed before the
write's setup phase was checked against the old value. Others may see either
value.

``STATUS.REMOTE_BUSY`` reads 1 while the remote port holds a doorbell that
passed the check no later than the cycle in which the last ``REMOTE_EN`` write
completed, and whose set has not yet entered its bank queue. Doorbells checked
after that cycle do not count, so remote traffic to other files cannot hold
the bit at 1. A refused doorbell and a dropped one hold no set and never
count. A ``STATUS`` read returns ``REMOTE_BUSY`` as it stands in the read's
access phase, without the lag that the configuration port allows its other
status bits. A ``STATUS`` read whose setup phase begins after a ``REMOTE_EN``
write has completed, and that returns ``REMOTE_BUSY`` 0, therefore shows that
every remote set of a file that the write closed has entered its bank queue,
and that every later remote doorbell to it is refused. A ``TAKE`` of the file
whose address handshake follows that read sees every remote set of the file.
``REMOTE_EN`` belongs to the file, so the bit stays with a guest file that a
swap moves to another slot.

Doorbell rate limiting
----------------------

Each doorbell port polices its doorbells by device with token buckets. A
device that rings faster than its limit is refused at the port, so it takes
no bank queue entry, SRAM cycle, line or wake from other devices. The write
address channel of both doorbell ports carries the requester's device ID in
``awuser[15:0]``, which the port keeps with the address until the doorbell
is paired. Register port operations and wired messages are never limited.

Limiters
~~~~~~~~

Each doorbell port has 32 limiters of its own, numbered 0 to 31, so a device
that rings on both ports has a bucket on each. A limiter has an enable, a
match value and mask (``LIMIT_MATCH``), a rate and a burst (``LIMIT_CFG``) and
a token count (``LIMIT_TOKENS``). A device ``d`` matches limiter ``l`` when
``(d ^ VALUE) & MASK`` is 0. A doorbell is limited by its *hit limiter*, the
lowest-numbered enabled limiter that its device matches. A doorbell whose
device matches no enabled limiter is not limited. A mask of 0 matches every
device, so an enabled limiter with mask 0 in place 31 gives one shared
bucket to every device that no other limiter lists.

A doorbell *would set* when it is legal, its identity lies between 1 and
``NUM_IDS - 1`` and, on the remote doorbell port, its file is open in
``REMOTE_EN``. Only such a doorbell is limited. It is checked in the cycle
after it is paired (see Remote doorbell port, whose pairing rule holds for
both ports). If its hit limiter holds a token in that cycle, the doorbell
takes one and is served as usual. Otherwise the doorbell is *throttled*:

* it is answered SLVERR and sets nothing,
* its response keeps its place in the port's response order,
* it counts in the port's ``THROTTLE_COUNT``, not in its error counter,
* it sets the hit limiter's bit in the port's ``THROTTLED``.

Erroneous, dropped and closed-file doorbells take no token and are counted
as before. A limiter with a burst of 0 therefore throttles every doorbell
that it limits. On the remote doorbell port the ``REMOTE_EN`` check keeps
its cycle. A throttled doorbell holds no set, so it never counts in
``STATUS.REMOTE_BUSY``.

The doorbells of one port are checked at most one a cycle, in the order of
their address handshakes, each in a later cycle than the one before it. A
doorbell is checked no earlier than the cycle after the later of its
address and data handshakes, and no later than the cycle before its
response is given. Two doorbells of one limiter in consecutive cycles are
therefore decided one after the other, and the second sees the take of the
first.

Refill
~~~~~~

One prescaler refills every limiter of both ports. Its count is 0 in the
cycle that ends with the first clock edge that samples ``i_rst_n`` high. At
every later clock edge the count becomes 0 when it equals ``PRESCALE`` of
``RATE_PRESCALE`` or when a write to ``RATE_PRESCALE`` completes at that
edge, and grows by one otherwise. A cycle in which the count equals
``PRESCALE`` is a *tick*. After a write that completes in cycle ``W`` the
ticks therefore fall in cycles ``W + 1 + PRESCALE``, ``W + 2 + 2 * PRESCALE``
and so on, and a tick in cycle ``W`` itself uses the old ``PRESCALE``.

At the end of a tick each limiter's token count becomes
``min(BURST, tokens - take + RATE)``, where ``tokens`` is the count at the
start of the tick and ``take`` is 1 when a doorbell took a token of the
limiter in that cycle. The take is decided against the count before the
refill. A rate of 0 never refills. The prescaler counts cycles of ``i_clk``
only, so nothing refills while the clock is stopped. To make up for that,
every enabled limiter's count becomes its ``BURST`` at the clock edge at
which ``o_qacceptn`` rises after a quiescence. A quiescence is accepted only
with no valid input and no open transaction, so a device that keeps a port
busy never earns this fill. The prescaler and the refills raise no
``o_qactive`` and start no bank clock.

Rule for a checker. While a limiter's ``LIMIT_CFG`` is not written and no
quiescence ends, the doorbells that it passes over any run of cycles number
at most its tokens at the start of the run plus its ``RATE`` times the ticks
in the run, and a doorbell checked while its hit limiter holds a token is
never throttled. The check cycle of a doorbell lies in the range above but
is not seen at the ports, so the outcome of a doorbell is exact only when
no cycle of that range holds a tick, a fill or the take of its limiter's
last token by another doorbell. Otherwise either outcome is allowed.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

A write to ``LIMIT_MATCH[l]`` or ``LIMIT_CFG[l]`` whose transfer completes in
cycle ``W`` changes the value, mask and enable that match the doorbells
paired after ``W``. A doorbell paired in ``W`` or before is matched under the
old fields and decided against the old token count, also when its check
falls in ``W + 1``. A write to ``LIMIT_CFG[l]`` also sets the token count of
``l`` to the new ``BURST`` at the end of ``W + 1``, whether or not the
limiter is enabled. A take from ``l`` in ``W + 1`` and a tick in ``W + 1``
are lost in that fill. A tick in ``W`` uses the old rate and burst. Reads of
``LIMIT_CFG`` return the new fields from ``W + 1``, and ``LIMIT_TOKENS`` the
new count from ``W + 2``. A write to ``LIMIT_MATCH`` leaves the token count
alone.

``LIMIT_TOKENS`` returns the count at the start of the cycle in which the
read completes. A write that clears bits of ``THROTTLED`` in the cycle in
which a doorbell of one of those limiters is throttled leaves that bit at
1. ``THROTTLE_COUNT`` follows the rule of every counter of the configuration
port when a clearing write meets a throttled doorbell, and each register
shows a throttled doorbell within the bound of the configuration port's
counters. ``o_err_irq`` is high while ``ERR_CTRL.THROTTLE_IRQ`` is 1 and a
bit of either port's ``THROTTLED`` is 1, in addition to its memory error
condition.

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
     - clear the pending bit of the identity in ``wdata[31:0]``
   * - ``0x030``
     - ``SET_EN``
     - write, 32 bits
     - set the enable bit of the identity in ``wdata[31:0]``
   * - ``0x038``
     - ``CLEAR_EN``
     - write, 32 bits
     - clear the enable bit of the identity in ``wdata[31:0]``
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
write burst with a beat whose strobe is not ``0xFF`` executes each beat whose
strobe is ``0xFF`` and is answered SLVERR. Each error response (one per
transaction) counts in ``REG_ERR_COUNT``.

Each beat of a legal array burst is one operation on one word, in address
order. The port keeps up to 8 reads and 8 writes outstanding. A write is
answered once all its operations have entered the bank queue of the file.

Ordering
--------

Every operation on a file, from any AXI port, executes in one order, the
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
before that operation. Other writes to one file, from one port or several, may be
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
have both completed, when that doorbell makes an idle file deliverable. A line
is deasserted at most 16 cycles after the address handshake of a read, or the
last data handshake of a write, that leaves the file with nothing deliverable.
Each other file of the bank that is taken ahead of the file's own line change
adds one cycle to these bounds. At most ``FILES_PER_BANK - 1`` are (see
below), so without a backlog the bounds never exceed ``15 + FILES_PER_BANK``
cycles (79 at full size). Every line equals its file's deliverable state once,
for ``64 + FILES_PER_BANK`` cycles (128 at full size), no operation has been
accepted, no write response or read data has been given and none has waited
for the master.

Each bank sends at most one line change a cycle to the lines. A file has a
line change waiting from the cycle its line level changes, or it moves to
another slot, until the change is sent, and it has at most one at a time, so a
level that changes and changes back before it is sent still takes one. The
bank takes one file with a change waiting each cycle, in round-robin order of
local index (``f >> log2(NUM_BANKS)``). The search starts at the file after
the one taken last (file 0 after reset) and wraps from ``FILES_PER_BANK - 1``
to 0. A taken file sends its change, unless a guest file swap holds its
changes back. It then sends nothing in that cycle and keeps its change. At
most ``FILES_PER_BANK - 1`` other files (63 at full size) are therefore taken
ahead of a waiting change, however often they change, and each of them delays
the line by one cycle. For a file whose changes a swap holds back, this count
starts at the end of the swap.

When the bank has a backlog the bounds also grow by the time that the
operation waits in its port behind earlier transactions of the same port, and
by its queue wait at the bank router and in the bank queue. The queue wait is
at most the sum of the items below, taken over the operations ahead of it
(see Bank queues), over the rescans that those operations cause, and over
the rescans that still wait in the bank when it is offered although the
operations that caused them have finished executing (a claim that empties
its word is answered before its rescan runs).

.. list-table::
   :header-rows: 1

   * - item ahead in the bank
     - cycles
   * - an operation or a rescan
     - 2
   * - a ``CLAIM``, ``TOP`` or register read behind another operation of its
       file
     - 4 more, or 5 more when that operation is a word read
   * - a rescan that a ``CLAIM``, ``TOP`` or register read waits for
     - 5 more

An operation that empties the word holding its file's best identity causes
one rescan, and so does a ``CLAIM`` that takes the last identity of its word.
A rescan that finds its word empty causes one more, whether an operation
ahead emptied the word or a double-bit error in its enable word cleared it.
The rescans of a file therefore end after at most ``WORDS_PER_FILE`` of them,
and no stall of the bank is without a bound. The restart of a stopped bank
clock adds 2 cycles, and only to an operation that finds the bank empty. A
set counts toward a moderation release once it has left the queue, so the
same wait delays a count release and the opening of a window.

A claim, with no other operation of its file in the bank, answers at most 10
cycles after its address handshake when ``rready`` is high. This holds also
for two claims to one file accepted in consecutive cycles. Each word that a
rescan of the file finds emptied by a double-bit error in its enable word adds
5 cycles to these figures.

Bank queues
~~~~~~~~~~~

Each bank has a queue of 8 entries in front of a pipeline that executes up to
3 operations at a time. A set that the queue merges into an earlier entry
takes no entry of its own. An operation leaves the queue when it starts to
execute, and it has finished executing when it leaves the pipeline.

The doorbell port, the remote doorbell port, the register port and the wired
gateway are the four sources of the bank router. Each offers one operation at
a time and keeps offering it until its bank takes it. A bank takes at most
one operation a cycle, and only while its queue has a free entry. When
several sources offer operations for the same bank, the bank takes them in
round-robin order of the doorbell port, the remote doorbell port, the register
port and the wired gateway, starting with the source after the one it took
last. After reset the doorbell port comes first. An operation that is offered
therefore enters its queue after at most three operations of the other
sources, at most one from each, have entered the same queue before it. Two
doorbells of the two doorbell ports to one row that are offered in the same
cycle enter the queue in consecutive cycles, and the second merges into the
first when the first still waits in the queue as the youngest entry of its
row and no operation of its file other than a set has entered the queue
after it.

The operations ahead of an operation are those that are in its bank queue or
executing in the first cycle in which it is offered to the router, and those
that the router takes into that queue before it. There are at most 14 of them
(8 in the queue, 3 executing and 3 taken by the router, a merged entry
counting once), and every other operation of the bank that entered the queue
before it has finished executing by then.

The register port offers the operations of its reads and its writes in turn
when it has both, so an operation of one can wait for the bank router to take
one operation of the other. That wait counts as a wait in the port. Wired
messages are offered in the order in which the gateway sends them (see Wired
sources), and each waits until the messages sent before it have entered their
bank queues.

A bank takes no operation from its queue before initialization has ended,
while the gateway can already send wired messages to it. An operation that
waits at the bank router or in a bank queue when initialization ends is
bounded as if its port had accepted it in the last cycle of initialization,
which is at most ``ROWS_PER_BANK + 16`` cycles after the first clock edge that
samples ``i_rst_n`` high. A message with nothing ahead has therefore executed
by ``ROWS_PER_BANK + 32`` cycles after that edge (1,056 at full size), and a
read of its file whose address handshake completes after that cycle sees its
set. Each operation ahead of it moves that cycle by its items, as above.

Moderation
----------

Moderation delays the line of a file until enough sets have arrived or
enough time has passed, so that a burst of doorbells interrupts a core once.
Each file has its own ``MODERATION`` register, which belongs to the file and
moves with it when the file changes slot. A file has a count limit
``COUNT`` (0 is off), a timer limit ``TIMER`` in moderation ticks (0 is off)
and an urgency mark ``URGENCY``. All three are 0 after reset.

The line of the slot that holds file ``f`` is asserted when ``f`` has a
deliverable identity and either that identity is below ``URGENCY`` or the
file is *released*. ``CLAIM`` and ``TOP`` ignore moderation. The bounds of
Interrupt lines apply to a released file and to an urgent identity, and so
do their extensions for waiting line changes and for a backlog.

A file is either *held* or *released*. A held file with a deliverable
identity has an open *window*. The window opens in the operation that makes
the best identity deliverable, whatever the operation is: a set, ``SET_EN``,
a write of ``THRESHOLD``, ``DELIVER``, ``PENDING`` or ``ENABLE``, a
``RESTORE`` beat, or the rescan that follows a claim. While the best identity
is being found again after a claim, nothing changes. The window closes, and
the file returns to held, when its best identity is known and is not
deliverable (or there is none). The count and the tick count of the window
are then cleared.

While the window is open the file counts sets and ticks:

* Count. Every set executed on the file while the window is open counts one,
  including the set that opens it. Sets are doorbells, wired messages,
  ``SET_PEND`` and ``RESTORE`` beats. A set counts whatever its identity, also
  one that is masked, above the threshold or already pending. A doorbell that
  is dropped and a ``SET_PEND`` value that is ignored are not sets. A ``RESTORE``
  beat counts one, also when its data is 0. Sets that the bank queue merges
  count one by one. A merged entry executes as one operation, so when it
  opens the window every set it holds counts, also one that alone would not
  have opened it. Where masked and deliverable identities of one row are set
  close together, the count at the opening therefore depends on the queue.
  A set executed while the best identity is being found again after a claim
  may count in the window that was open before the claim or open a new one.
  The file is released when the count reaches ``COUNT``.
* Timer. The window counts the moderation ticks that occur after it opened.
  A tick occurs every ``PRESCALE + 1`` cycles from a counter that runs from
  reset, whatever the files do. The tick count of each file is compared with
  ``TIMER`` once every ``FILES_PER_BANK`` cycles (``NUM_FILES / NUM_BANKS``,
  64 at full size), and the file is released at the first comparison at
  which ``TIMER`` ticks have occurred.

With ``COUNT`` and ``TIMER`` both 0 a window is released in the cycle it
opens, which is the behavior after reset. A write that makes ``COUNT`` and
``TIMER`` both 0 releases an open window. A released file stays released
until its window closes, whatever is written to ``MODERATION`` meanwhile.

The bounds below hold for a file whose window is opened by a doorbell to an
idle file, with no other operation in the file's bank, where the doorbell's
address and data handshakes have both completed in cycle ``A``. ``P`` is
``PRESCALE`` and ``T`` is ``TIMER``.

.. list-table::
   :header-rows: 1

   * - release
     - line low at least through cycle
     - line asserted no later than cycle
   * - timer (best identity not urgent)
     - ``A + (T - 1) * (P + 1) + 1``
     - ``A + 16 + T * (P + 1) + FILES_PER_BANK``
   * - count
     - the cycle in which the set that brings the count to ``COUNT`` is accepted
     - 16 cycles after that set is accepted
   * - urgent identity
     -
     - ``A + 16``

Each other file of the bank that is taken ahead of the file's own line
change adds one cycle to the last column, up to ``FILES_PER_BANK - 1``. The
last column is therefore at most ``A + 15 + FILES_PER_BANK`` (79 cycles after
``A`` at full size) for a count release or an urgent identity, and
``A + 15 + T * (P + 1) + 2 * FILES_PER_BANK`` for a timer release.
Behind a backlog the last column also grows by the queue wait of the set
that opens the window, or for a count release of the set that brings the
count to ``COUNT``, as Interrupt lines bounds it. The lower bounds do not
change.

A write of ``MODERATION`` takes effect within 4 cycles of its transfer. It
applies to an open window, whose count and ticks so far are compared with the
new limits, so a write can release a held file at once. ``URGENCY`` applies to
the line at once. The line shows the effect of the write within 16 cycles of
its transfer, or for a release by the timer within ``16 + FILES_PER_BANK``
cycles, and both bounds grow by one cycle for each other file of the bank
taken ahead, up to ``FILES_PER_BANK - 1``. When ``MOD_PRESCALE`` is written,
the tick period that is running ends at its old length, and the periods after
it have the new length.

The rule of Interrupt lines for quiet ports compares each line with the level
that moderation gives, so the line of a held file stays low. For a file with a
running timer the rule applies from the latest cycle at which the timer can
release it.

An urgent identity asserts the line of a held file, and the window keeps
counting. If a claim then leaves a deliverable identity that is not urgent,
the line of a held file falls. A window with ``TIMER`` not 0 whose file is
held is a *running timer*, and a Q-Channel request is denied while one is
open. A window with ``TIMER`` 0 does not deny a request.

Guest file swap
---------------

A write of ``SWAP`` exchanges the files of two guest slots while doorbells
keep arriving. Doorbells name files and are never stopped. The register
pages and the lines name slots, so after the swap each core reaches the file
that has moved into its slot.

The write is refused with ``PSLVERR`` and changes nothing when either slot
is a host slot (``s % FILES_PER_CORE`` is 0), either slot is at or above
``NUM_FILES``, both slots are the same, or a swap is in progress. An accepted
write sets ``SWAP.BUSY`` and ``STATUS.SWAP_BUSY`` from the next cycle until
the swap ends, and ``SWAP`` then reads the two slots of that write.

The swap runs in this sequence:

1. From the cycle after the ``SWAP`` transfer completes, the register port
   accepts no read or write address. It still takes the write data of writes
   whose addresses it has accepted.
2. The line events of both files are held back in their delivery slices. An
   event already on its way to the lines still lands, so from the fourth
   cycle after the ``SWAP`` transfer until the swap ends both lines keep
   their levels.
3. Once every register port operation accepted before the swap has executed
   in its bank, and no line event of either file is on its way to the lines,
   both ``SLOT_FILE`` entries are exchanged.
4. Both files send their line levels to their new slots, and the register
   port accepts addresses again. The swap has ended.

A register port access whose address handshake completed in or before the
cycle in which the ``SWAP`` transfer completed reaches the file that was in
the slot before the swap. An access accepted after the swap has ended reaches
the file that is in the slot after it. The claim result carries the file
number, so a ``COMPLETE`` written after the swap names the right file
through either slot.

When every master accepts responses at once and has already given the write
data of its accepted writes, and the banks have no other traffic, a swap ends
within 64 cycles of its ``SWAP`` transfer. Each beat of the array bursts that
the register port accepted before the transfer adds 3 cycles, because it must
still reach the old file. Each ``CLAIM`` or ``TOP`` accepted before the
transfer that follows another operation of its file adds 10 cycles, and 5 more
for each word that its rescans find emptied by a double-bit error. With a
backlog in a bank, the time that those operations wait in its queue is added
as well.

Each of the two lines shows the state of its new file within
``15 + FILES_PER_BANK`` cycles after the swap ends (79 at full size). Both
moved files have a line change waiting when the swap ends, and at most
``FILES_PER_BANK - 1`` other files of its bank are taken ahead of each (see
Interrupt lines). When both moved files sit in one bank, each can count the
other among them. When no third file is taken ahead of it, a line shows its
new file within 16 cycles.

A ``SLOT_FILE`` read whose transfer completes during the swap may return
the entry before or after it, and a read that starts after
``STATUS.SWAP_BUSY`` has read 0 returns the entry after it.

Moderation settings, the open window, its count and its ticks move with the
file. A reset in mid-swap ends it like any reset: every slot holds its reset
file (file ``f`` in slot ``f``), and the first access after the reset sees
that map.

Memory errors
-------------

Every SRAM row holds one pending word and one enable word, each with its own
(72,64) SECDED code. A row is read from the SRAM by every operation and
rescan that finds it neither in the bank pipeline nor among the last four
distinct rows of the bank that passed the write stage. Every operation and
rescan on a row passes the write stage with it, also one that leaves the
row unchanged and so does not write it. Only such a read can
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
asserted while ``ERR_STATUS.UE`` and ``ERR_CTRL.UE_IRQ`` are both 1, or while
``ERR_CTRL.THROTTLE_IRQ`` is 1 and a doorbell port has a bit of
``THROTTLED`` set.

``INJECT`` flips one or two bits of the next SRAM write of the chosen bank
after it is armed. An operation writes its row only when it changes the row,
or to repair an error it found, and initialization writes are never
injected. Row bits 63:0 are the pending word, 71:64 its check bits,
135:72 the enable word and 143:136 its check bits. A bit number above 143
flips nothing, and when both bit numbers are equal that bit is flipped once.
An injection that names a bank the design does not have is never taken, so
it stays armed.

Configuration port
------------------

The configuration port is an APB4 slave with 32-bit data. The registers
below offset ``0x1000`` answer without wait states. The unit windows
(``MODERATION`` from ``0x1000`` to ``0x1FFF``, ``SLOT_FILE`` from ``0x2000``
to ``0x27FF``, ``SWAP`` at ``0x2800`` alone, ``CORE_SET`` from ``0x3000`` to
``0x3FFF`` and ``ROUTE`` from ``0x4000`` to ``0x4FFF``) are served by the
unit that owns them, and ``o_apb_pready`` may stay low for up to 8 cycles of
their access phase. A window address whose index is out of range, or that is
not a multiple of 4, is answered in the first cycle of the access phase with
``PSLVERR`` and reads 0. ``PSTRB`` and ``PPROT`` are ignored, so every write
replaces the whole register. A write to a read-only register is ignored and
answered without ``PSLVERR``. An access to an unmapped address is answered
with ``PSLVERR`` and reads 0. An unmapped address is answered in the first
cycle of the access phase.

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
     - bit 0 ``INIT_DONE``, bit 1 ``SWAP_BUSY`` (a guest file swap is in progress), bit 2 ``REMOTE_BUSY`` (see Remote doorbell port)
   * - ``0x010``
     - ``ERR_CTRL``
     - read and write
     - 0
     - bit 0 ``UE_IRQ``, ``o_err_irq`` on an uncorrectable error; bit 1
       ``THROTTLE_IRQ``, ``o_err_irq`` on a throttled doorbell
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
   * - ``0x03C``
     - ``WIRED_DROP_COUNT``
     - read, write clears
     - 0
     - steered wired messages dropped because their core set has no member,
       saturating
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
   * - ``0x050``
     - ``MOD_PRESCALE``
     - read and write
     - 0
     - bits 15:0 ``PRESCALE``, one moderation tick every ``PRESCALE + 1`` cycles
   * - ``0x054``
     - ``REMOTE_DROP_COUNT``
     - read, write clears
     - 0
     - dropped doorbells of the remote doorbell port, saturating
   * - ``0x058``
     - ``REMOTE_ERR_COUNT``
     - read, write clears
     - 0
     - error responses of the remote doorbell port, refusals of closed files
       included, saturating
   * - ``0x05C``
     - ``RATE_PRESCALE``
     - read and write
     - 0
     - bits 15:0 ``PRESCALE``, one rate limiter tick every ``PRESCALE + 1``
       cycles (see Doorbell rate limiting)
   * - ``0x080 + 4 * j``
     - ``REMOTE_EN[j]``
     - read and write
     - 0
     - bit ``i`` is 1 when file ``32 * j + i`` accepts remote doorbells, ``j``
       from 0 to 15; bits of files at or above ``NUM_FILES`` read 0 and are
       ignored on write
   * - ``B + 4 * l``
     - ``LIMIT_MATCH[l]``
     - read and write
     - 0
     - bits 15:0 ``VALUE`` and bits 31:16 ``MASK`` of limiter ``l``
   * - ``B + 0x080 + 4 * l``
     - ``LIMIT_CFG[l]``
     - read and write
     - 0
     - bit 0 ``ENABLE``, bits 15:8 ``RATE`` (tokens a tick) and bits 25:16
       ``BURST`` (bucket size) of limiter ``l``, other bits read 0
   * - ``B + 0x100 + 4 * l``
     - ``LIMIT_TOKENS[l]``
     - read
     - 0
     - bits 9:0, the token count of limiter ``l``
   * - ``B + 0x180``
     - ``THROTTLED``
     - read, write 1 to clear
     - 0
     - bit ``l`` is 1 when limiter ``l`` has throttled a doorbell
   * - ``B + 0x184``
     - ``THROTTLE_COUNT``
     - read, write clears
     - 0
     - throttled doorbells of the port, saturating
   * - ``0x1000 + 4 * f``
     - ``MODERATION[f]``
     - read and write
     - 0
     - bits 9:0 ``URGENCY``, bits 15:12 ``COUNT`` and bits 27:16 ``TIMER``
       of file ``f``, other bits read 0
   * - ``0x2000 + 4 * s``
     - ``SLOT_FILE[s]``
     - read
     - ``s``
     - bits 8:0, the file in slot ``s``
   * - ``0x2800``
     - ``SWAP``
     - read and write
     - 0
     - a write names the first slot in bits 8:0 and the second in bits 24:16.
       A read returns the slots of the last accepted swap in the same fields
       and bit 31 ``BUSY``

The limiter registers sit in one window of 1 KiB for each doorbell port,
at ``B`` = ``0x5000`` for the doorbell port and ``B`` = ``0x5400`` for the
remote doorbell port, and answer without wait states. ``l`` runs from 0 to
31. Other addresses of these windows are unmapped.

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

Wired sources
-------------

Each bit of ``i_wired`` is a wired source from an on-die device. The route
entry of source ``i``, ``ROUTE[i]``, enables it, makes it an edge or a level
source and names the target of its messages. A message is one set of the
entry's identity in the target file. It is ordered in the file's bank like a
doorbell, and no message is lost when the bank queue is full. The sources
share one path into the banks, which takes at most one message a cycle and
serves waiting sources in round-robin order, within groups of 16 sources and
among the groups. A source with a message waiting sends it before more than
``W - 1`` messages of other sources have gone, where ``W`` is ``NUM_WIRED``
rounded up to a multiple of 16, or ``NUM_WIRED`` itself when it is at most 16
(255 at full size).

Every input is synchronized to ``i_clk``. The *trigger* of a source is its
input XOR its ``INVERT`` bit.

Route table
~~~~~~~~~~~

``ROUTE[i]`` sits at ``0x4000 + 4 * i`` in the configuration port, one word
per source, and resets to 0. It is a window register, with the wait states
and the index check of the configuration port's windows.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``ENABLE``
     - the source raises messages
   * - 1
     - ``LEVEL``
     - 0 for a rising edge of the trigger, 1 for a high trigger
   * - 2
     - ``INVERT``
     - the trigger is the inverted input
   * - 3
     - ``STEER``
     - 0 for a fixed file, 1 for a core set
   * - 13:4
     - ``IDENTITY``
     - identity set by each message
   * - 24:16
     - ``FILE``
     - target file, with ``STEER`` 0
   * - 19:16
     - ``CORE_SET``
     - core set that picks the core, with ``STEER`` 1
   * - 21:20
     - ``SLOT``
     - slot within the picked core, with ``STEER`` 1

Other bits read 0. With ``STEER`` 1, bits 24:22 also read 0.

A write is refused with ``PSLVERR`` and changes nothing when ``ENABLE`` is 1
and ``IDENTITY`` is 0 or at or above ``NUM_IDS``. It is also refused, whatever
``ENABLE`` is, when its target is out of range: ``FILE`` at or above
``NUM_FILES`` with ``STEER`` 0, or ``CORE_SET`` at or above ``NUM_CORE_SETS``
or ``SLOT`` at or above ``FILES_PER_CORE`` with ``STEER`` 1. At full size the
fields cannot exceed these limits, so only an enabled entry with identity 0
is refused.

``LEVEL`` and ``INVERT`` may be changed only by a write that finds the source
disabled. A write that changes them while the source is enabled is not
refused and is taken whole, but the messages of that source are then
unspecified until a later write finds it disabled. An edge that the source sees in the 4 cycles after the transfer of
the write that enables it may or may not raise a message. An edge source that
is enabled while its trigger is already high raises no message until the next
rising edge.

A message uses either the old or the new entry of its source as a whole,
never a mix of the two. A message whose trigger changes at least one cycle
after the transfer of a ``ROUTE`` write has completed uses the new entry.

Edge sources
~~~~~~~~~~~~

Each rising edge of the trigger raises one message. A source holds one
message waiting for the path into the banks and one caught edge, and further
edges merge with them until the waiting message is sent. Two rising edges at
least 8 cycles apart therefore raise two messages when no other source has a
message waiting. Closer edges raise at least one. A pulse of any width is
caught, also one shorter than a clock period and one that comes and goes
while ``i_clk`` is stopped. The edge is held in the source until the
running gateway takes it, and ``o_qactive`` is high while it is held. A
disabled source ignores its edges and holds none. When a write disables a
source, an edge caught in the 4 cycles before its transfer, and a message of
the source still waiting for the path into the banks when the transfer
completes, may or may not reach the bank. The same holds for the waiting
message of a level source.

Level sources
~~~~~~~~~~~~~

While its trigger is high and it has no outstanding message, a level source
raises a message. The message stays outstanding until a ``COMPLETE`` write on
the register port carries its file in bits 24:16 and its identity in bits 9:0,
which is the claim result that returned it. The slot whose page takes the
``COMPLETE`` does not matter, so the completion matches even after the file
has moved to another slot. A ``COMPLETE`` that matches no outstanding message
changes nothing, and one that matches several ends them all. An accepted write
of the source's ``ROUTE`` register also ends its outstanding message, and so
does disabling the source.

A level source whose trigger is still high when its message ends raises the
next message as if its trigger had risen in some cycle from the ``COMPLETE``'s
last data handshake to its response handshake, so the new message may be
ordered before the master accepts the response. Its latency counts from the
response handshake. A source whose input fell at least 8 cycles before the
address handshake of the ``COMPLETE`` raises no further message.

An identity that a level source is routed to must not also be a doorbell
target or the identity of another source in the same file. Otherwise a
completion can end a message whose identity was claimed for another reason.

Latency
~~~~~~~

The latency of a message counts from the first clock edge that samples its
trigger's rise, or for a pulse shorter than a cycle, from the first clock edge
after the pulse began. With no other wired traffic and no back-pressure from
the bank, the message of a fixed-file source enters the bank queue within 12
cycles. Each operation of another source that the bank router takes into the
same queue while the message is offered adds one cycle to this bound and to
the line bounds below, at most three. The line of an idle, unmoderated file is then asserted within 28
cycles for a fixed-file message and within 32 cycles for a steered one.

Steering
--------

A steered message goes to one core of its core set. There are
``NUM_CORE_SETS`` sets, and their members are written in ``CORE_SET``. These
are window registers of the configuration port and reset to 0.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - ``0x3000 + 16 * k + 4 * j``
     - ``CORE_SET[k][j]``
     - read and write
     - bit ``i`` is 1 when core ``32 * j + i`` is a member of set ``k``

``j`` runs from 0 to 3. Bits of cores at or above ``NUM_CORES`` read 0 and
are ignored on write.

Each set has a pointer, the core it picked last, which resets to
``NUM_CORES - 1``. A message of set ``k`` looks at the members in order of core
number, starting after the pointer and wrapping, with the pointer's own core
last. It picks:

#. the first member whose ``i_core_awake`` view is high,
#. with no awake member, the first member that will be woken anyway, because
   its ``o_wake_req`` is high or a line of one of its slots is asserted,
#. with neither, the pointer's core if it is a member, and otherwise the first
   member.

The pointer then becomes the picked core. A burst of messages to a set with
no awake member therefore wakes exactly one core, without waiting for its wake
request. A dropped message leaves the pointer unchanged.

The message goes to slot ``core * FILES_PER_CORE + SLOT`` and sets its
identity in the file that sits in that slot when the message looks the slot
up. When a guest file swap moves that file, the order of the lookup and the
swap is free, so either file of the slot may receive the message.

A steered message whose core set has no member is dropped and counted in
``WIRED_DROP_COUNT``. A level source whose message was dropped stays
outstanding, and raises no further message, until its ``ROUTE`` register is
written or it is disabled.

With no back-pressure from the bank queue, the pick uses the view of
``i_core_awake`` and the wake state (``o_wake_req`` and the lines) as they
stood at some cycle at most 4 cycles before the message enters its bank
queue, so ``i_core_awake`` itself is taken at most 6 cycles before. Each
operation of another source that the bank router takes into the same queue
while the message is offered adds one cycle to both figures, at most three.
Under back-pressure from the bank queue they can be older. They are never taken from before the first
clock edge that samples the trigger's rise. The pick uses membership written
at least one cycle before the trigger changed.
A membership write after the trigger changed may or may not apply to the
message, because under back-pressure the message can wait in the gateway
before its core is picked.
A test that expects a given core keeps ``i_core_awake``, ``o_wake_req`` and
the lines of the set's cores steady from the trigger's rise until the line is
asserted.

Wake handshake
--------------

Each core has a four-phase handshake with the power controller, made of
``o_wake_req[c]`` and ``i_wake_ack[c]``. ``i_core_awake[c]`` is high while
the core runs. The power controller raises it when the core has woken and
lowers it when the core goes to sleep, independently of the handshake. The
handshake uses the views of ``i_wake_ack[c]`` and ``i_core_awake[c]`` (see
Asynchronous inputs) and the lines of the core as they stand.

.. list-table::
   :header-rows: 1

   * - phase
     - condition
     - ``o_wake_req[c]``
   * - request
     - a line of core ``c`` is asserted, and the views of ``i_core_awake[c]``
       and ``i_wake_ack[c]`` are low
     - rises within 2 cycles
   * - wait
     - ``o_wake_req[c]`` is high and the view of ``i_wake_ack[c]`` is low
     - stays high, also when the line falls or the core wakes
   * - release
     - the view of ``i_wake_ack[c]`` is high
     - falls within 2 cycles
   * - end
     - the view of ``i_wake_ack[c]`` is still high
     - stays low until the view of ``i_wake_ack[c]`` is low

A condition that holds for less than 2 cycles may or may not raise a request.
Counted from the inputs, a request therefore rises within 4 cycles of the
edge that first samples ``i_core_awake[c]`` low while a line of the core is
asserted, and falls within 4 cycles of the edge that first samples
``i_wake_ack[c]`` high. Because the views lag, a request can also rise for a
core whose ``i_core_awake[c]`` rose in the 2 cycles before its line.

The power controller raises ``i_wake_ack[c]`` only while ``o_wake_req[c]`` is
high and lowers it after ``o_wake_req[c]`` has fallen. It may lower it in the
cycle after ``o_wake_req[c]`` falls. A new request of the core then waits
until the view of the acknowledge is low.

A request falls only at a clock edge that sees the acknowledge in its view,
so ``o_qactive`` is high while any ``o_wake_req`` is high (see Q-Channel).
This matters for a request that rises after a quiescence has been accepted,
from a core whose awake view falls after the decision. The clock controller
must then run the clock until the request has fallen.

``o_wake_req`` is low during reset. A request that a reset withdrew may still
be acknowledged after the reset, and this is not an error of the power
controller. After reset a core whose ``i_wake_ack`` is high gets no request
until the view of its acknowledge is low.

The late acknowledge can also come after initialization, when a line of the
core may already have raised a new request. The new request takes the late
acknowledge as its own and falls once the acknowledge is in its view. When
the late acknowledge is first sampled at the edge where the new request
rises, or at the edge before, it is not yet in the view. The request then
rises while ``i_wake_ack[c]`` is already high and falls 1 or 2 cycles later,
possibly too briefly for the power controller to see it. A late acknowledge
that rises while ``o_wake_req[c]`` is low may fall at any time, also while
such a request is high. No wake is lost, because a core that still sleeps with an asserted line is
requested again once the view of the acknowledge is low.

Q-Channel
---------

The Q-Channel lets the clock controller stop ``i_clk`` while the block is
quiescent.

.. list-table::
   :header-rows: 1

   * - state
     - ``i_qreqn``
     - ``o_qacceptn``
     - ``o_qdeny``
   * - running
     - 1
     - 1
     - 0
   * - request
     - 0
     - 1
     - 0
   * - quiescent
     - 0
     - 0
     - 0
   * - exit
     - 1
     - 0
     - 0
   * - denied
     - 0
     - 1
     - 1
   * - end of denial
     - 1
     - 1
     - 1

Let ``Q`` be the first clock edge that samples ``i_qreqn`` low. The block
takes the request at edge ``Q + 2``, when the view of ``i_qreqn`` falls, and
answers it within 6 cycles of edge ``Q``. It is accepted by lowering
``o_qacceptn`` or denied by raising ``o_qdeny``. Transfers can still be
accepted at edges ``Q + 1`` and ``Q + 2``. From the cycle after edge ``Q + 2``
until the request is denied or the block has exited, every ready output is
low (``awready``, ``wready`` and ``arready`` of every AXI port and
``o_apb_pready``) and no transfer is accepted. A transfer accepted at edge
``Q + 2`` or before counts in the conditions below, so the acceptance and the
last accepted transfer never fall in one cycle.

A request is accepted only when all of these hold, and ``o_qactive`` has been
low in at least one of the two cycles before the acceptance unless, in the 4
cycles before it, an enabled wired input changed or ``i_core_awake`` fell for
a core with an asserted line:

* initialization has ended,
* every bank queue and pipeline is empty and no rescan waits,
* no AXI transaction is open on any port and no APB transfer is open,
* no moderation window with a running timer is open,
* no wired message waits, no edge is held, and the gateway and steering are
  empty,
* no ``o_wake_req`` is high and no view of ``i_wake_ack`` is high,
* no core with an asserted line has its ``i_core_awake`` view low,
* no guest file swap is in progress and no line change is unsent.

Otherwise it is denied. A request that finds a wake handshake open is
denied within the bound above and does not wait for the handshake to end. A
denied request keeps ``o_qdeny`` high until the view of ``i_qreqn`` rises,
and ``o_qdeny`` falls within 4 cycles of the first edge that samples
``i_qreqn`` high. The ports accept transfers again once
``o_qdeny`` has risen.

The clock controller may stop ``i_clk`` only while ``i_qreqn`` and
``o_qacceptn`` are both low. It must run the clock again before it raises
``i_qreqn`` and keep it running until ``o_qacceptn`` has risen, because the
block sees the rise only through its synchronizer. ``o_qacceptn`` rises
within 4 cycles of the first edge that samples ``i_qreqn`` high, and the
ports accept transfers again no later than the cycle after ``o_qacceptn``
rises. An edge caught while the clock was stopped meets the latency bounds
of its message counted from the first clock edge after the clock restarts.

``o_qactive`` is high, also while the clock is stopped, whenever

* an AXI valid input (``awvalid``, ``wvalid`` or ``arvalid`` of any port)
  or ``i_apb_psel`` is high,
* a wired input of an enabled source differs from its synchronized value, an
  edge is held, or a wired message is on its way in the gateway or steering,
* a core with an asserted line has ``i_core_awake`` or its view low,
* an ``o_wake_req`` is high,
* the block is not idle by its own state: initialization has not ended, a
  bank queue, bank pipeline or rescan holds work, an AXI transaction is open,
  a moderation window with a running timer is open, a guest file swap is in
  progress, or a line change is unsent.

It follows these conditions without a clock, is low otherwise, and is low
while ``i_rst_n`` is low. A wired change therefore keeps ``o_qactive`` high
from the input until its message has reached its line, and the clock
controller ends the quiescence when it sees ``o_qactive`` high. A wired input
that changes in the last cycles before the answer need not deny the request.
It is then seen after the acceptance, through ``o_qactive``. The same holds
for a core that falls asleep with an asserted line: ``o_qactive`` rises at
once from ``i_core_awake``, while the acceptance sees it only through the
view. Its wake request then keeps ``o_qactive`` high until the acknowledge has
been taken, also when the core wakes again first. An ``i_qreqn`` that is low
when reset ends is a new request, taken two edges after the first edge that
samples ``i_rst_n`` high.

Idle
----

The block is idle once every transaction has ended, the wired inputs are
steady, every wake handshake is closed, no line of a sleeping core is
asserted, no moderation timer runs and no swap is in progress. After 128
idle cycles with ``BANK_IDLE`` at its reset value, no SRAM is enabled, every
bank clock is stopped, ``o_wake_req`` and ``o_qactive`` are low, and the
gateway and steering hold no message. A quiescence request made then is
accepted.
