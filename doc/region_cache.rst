Region Cache Specification
==========================

``cha_rc_top`` is the coherent cache in an accelerator region's wrapper. It
gives the soft accelerator in the embedded-FPGA fabric a write-back,
write-allocate cache of host memory, holds every line either Invalid or Owned,
and keeps the region's side of the two-state owner protocol on one region port
of each of the four home instances (``cha_top``). It also holds the crossing
between the fabric clock and the home clock. The home's rules at a region port,
which this block keeps, are those of the Cartmel-HA Interface Specification
(sections "Region ports" to "Epoch wraparound").

The figures below are the product sizes. The formal sizes
(``CHA_FORMAL_SIZE``) change the figures but none of the rules.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Parameter
     - Name
     - Product
     - Formal
   * - Home ports (address bits [7:6] select the home)
     - ``RC_HOMES``
     - 4
     - 1
   * - Sets, ways (2,048 lines, 128 KiB)
     - ``RC_SETS``, ``RC_WAYS``
     - 256, 8
     - 2, 2
   * - Miss entries (lines with a read-own outstanding or filling)
     - ``RC_MISS``
     - 32
     - 2
   * - Writeback entries (victims leaving the cache)
     - ``RC_WB``
     - 64
     - 2
   * - Accelerator requests in the cache (tags)
     - ``RC_TAGS``
     - 64
     - 4
   * - Crossing FIFO entries, each direction
     - ``RC_CDC_DEPTH``
     - 16
     - 4
   * - Recalls queued per home
     - ``RC_RECALL_DEPTH``
     - 4
     - 2

A line is 64 bytes, moved as two 256-bit beats as in the home. The set index
is address bits [13:6] and the tag bits [47:14], so the lines of one home fill
the quarter of the sets whose index bits [1:0] equal the home number.

Clocks and resets
-----------------

The cache core runs on the home clock ``clk`` (333 MHz) with the active-low
asynchronous reset ``rst_n``. The accelerator port runs on the fabric clock
``fab_clk``, asynchronous to ``clk``, at a quarter of the home clock up to
400 MHz, with its own active-low asynchronous reset ``fab_rst_n``. The
integrator deasserts each reset synchronously to its own clock.

``rst_n`` resets the whole block, the fabric side of the crossing included. It
must be asserted together with the resets of the four homes, since the cache
keeps nothing that a home could still be owed, and together with the
accelerator's reset, since every request in flight is lost without a
response. No home port accepts a transfer
while ``rst_n`` is low, and every home port accepts transfers from the first
cycle after it. The accelerator port stays closed after ``rst_n`` until
software sets ``FAB_CTRL.ENABLE``.

``fab_rst_n`` resets the fabric side alone, at any time and whether
``fab_clk`` runs or not, while the core keeps running and keeps answering the
homes. It has these effects:

* Requests still in the request FIFO when the core sees the reset are
  discarded. They never reach the core and get no response. A request the core
  takes before it sees the reset is one already in the core (below).
* Requests already in the core complete as usual, including their traffic to
  the homes, and their responses are dropped at the crossing.
* ``acc_req_ready_o`` and ``acc_rsp_valid_o`` are low while ``fab_rst_n`` is
  low. After the reset ends, ``acc_req_ready_o`` stays low until every request
  of the old fabric has left the core (``FAB_STATUS.RESET_HOLD`` reads 1 until
  then), so a tag that the new accelerator reuses never meets an old request,
  and no response of the old fabric reaches the new one.

The core sees the start of a fabric reset within 3 home cycles and the release
of the hold reaches the fabric side within 3 fabric cycles. An accelerator may
present a request in the first fabric cycle after its reset ends and waits for
``acc_req_ready_o`` as usual.

Ports
-----

Accelerator port
~~~~~~~~~~~~~~~~

Both channels are valid/ready on ``fab_clk``, with the usual rules: once
valid is high it stays high with its payload unchanged until the transfer, and
valid does not depend on ready.

.. list-table::
   :header-rows: 1
   :widths: 25 8 20 47

   * - Signal
     - Dir
     - Type
     - Description
   * - ``acc_req_valid_i``, ``acc_req_ready_o``
     - in, out
     - 1, 1
     - request handshake
   * - ``acc_req_i``
     - in
     - ``cha_rc_acc_req_t``
     - ``opcode`` (``ACC_LOAD``, ``ACC_STORE``), ``tag``, ``addr`` (bit 5 selects the beat, bits [4:0] are ignored), ``byte_en``, ``data``
   * - ``acc_rsp_valid_o``, ``acc_rsp_ready_i``
     - out, in
     - 1, 1
     - response handshake
   * - ``acc_rsp_o``
     - out
     - ``cha_rc_acc_rsp_t``
     - ``opcode`` and ``tag`` of the request, ``error``, ``poison`` (one bit a 64-bit word) and ``data`` of a load

Home ports
~~~~~~~~~~

Home port ``h`` is the region side of one region port of home instance ``h``.
Every signal is an array indexed by home, ``[RC_HOMES-1:0]``, and runs on
``clk``. Each connects to the signal of the home's region port named in the
last column.

.. list-table::
   :header-rows: 1
   :widths: 25 7 13 25 30

   * - Signal
     - Dir
     - Type
     - Home's signal
     - Description
   * - ``home_req_valid_o``, ``home_req_o``
     - out
     - 1, ``cha_req_t``
     - ``region_req_valid_i``, ``region_req_i``
     - request, one a cycle, only with a credit
   * - ``home_credit_i``
     - in
     - 1
     - ``region_credit_o``
     - credit pulse
   * - ``home_epoch_i``
     - in
     - ``EPOCH_W``
     - ``region_epoch_o``
     - the home's current epoch for this region
   * - ``home_snp_*``
     - in
     - ``cha_snp_t``
     - ``region_snp_*``
     - recalls
   * - ``home_rsp_in_*``
     - in
     - ``cha_rsp_t``
     - ``region_rsp_out_*``
     - completions and data requests
   * - ``home_rsp_out_*``
     - out
     - ``cha_rsp_t``
     - ``region_rsp_in_*``
     - acknowledges and recall answers
   * - ``home_dat_in_*``
     - in
     - ``cha_dat_t``
     - ``region_dat_out_*``
     - grant data and error answers
   * - ``home_dat_out_*``
     - out
     - ``cha_dat_t``
     - ``region_dat_in_*``
     - writeback and recall data

Register port
~~~~~~~~~~~~~

APB4 on ``clk`` with the signals of the home's register port (``apb_*``) and one
level interrupt ``irq_o``.

Accelerator requests
--------------------

A load returns one beat of a line with its poison. A store writes the bytes
whose ``byte_en`` bit is set and leaves the others unchanged. A store with no
byte enabled is legal and completes like a load, with no data in its response.
Every request gets exactly one response, with the request's ``tag`` and
``opcode``. A store's response has ``data`` and ``poison`` zero, and is sent
only when the store is in a line the cache owns, so the store is then visible
to every other agent.

The accelerator chooses the tags. A tag must not be reused until the response
of the request that holds it has been taken, so at most ``RC_TAGS`` requests
are in the cache at once. A reused tag is not detected and its outcome is
undefined.

Requests to one line complete in the order the cache accepted them, and a load
returns every byte written by stores to its line accepted before it, with the
poison of each word as those stores and the fills left it. Requests to
different lines complete in any order, so an accelerator that must order two
lines waits for the response of the first.

A request that cannot be served, because its home answered its read-own with an
error or because its home was aborted, gets a response with ``error`` set,
``data`` zero and ``poison`` zero. A store that gets an error response wrote
nothing.

The cache is write-back and write-allocate. A load or store that misses
fetches the line with ``OP_READ_OWN`` and then completes as a hit.

Lines and poison
~~~~~~~~~~~~~~~~

Poison is kept per 64-bit word. A fill stores the poison of the grant. A store
that writes all eight bytes of a word clears its poison, and a store that
writes part of a word leaves it as it was (the home's poison rule). Loads
return the poison of the four words of their beat. Writeback and recall data
carry the poison of every word. A memory read error or a line lost with a
failed region reaches the cache as a normal grant with poison set, so the line
is filled, acknowledged and held as any other.

Messages to and from a home
---------------------------

The cache sends these messages on home port ``h``, for lines of home ``h``
only. Every request, response and data beat carries home ``h``'s current epoch.
The ``txn_id`` of a request names the table and entry that sent it: bit 7 is 0
for a miss entry and 1 for a writeback entry, and the low bits hold the entry
number. Responses and data beats carry ``txn_id`` 0.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Message
     - When
   * - ``OP_READ_OWN``
     - A miss entry fetches a line the cache holds Invalid, with no other miss entry and no writeback entry for the line, while the cache holds a credit of home ``h``.
   * - ``OP_WRITEBACK``
     - A dirty victim leaves the cache. Both beats follow the home's ``RSP_COMP_DATAREQ``, with ``byte_en`` all ones and the ``trk_id`` of the data request.
   * - ``OP_EVICT``
     - A clean victim leaves the cache.
   * - ``RSP_ACK``
     - Both beats of a grant are in the fill buffer. It carries the grant's ``trk_id``. Whatever the pipeline and the fabric do, it is sent within 4 cycles of the second beat when the home takes responses at once, no other home's beat waits for the fill buffer and no recall answer of its home is queued. Each such beat or answer ahead of it adds a cycle.
   * - ``RSP_SNP_ACK``
     - The answer to a recall of a line held clean or not held (see below).
   * - ``RSP_SNP_ACK_DATA``
     - The answer to a recall of a line held dirty, followed by both beats with ``byte_en`` all ones and the recall's ``trk_id``.

The cache never sends ``OP_WRITE_PARTIAL``, ``OP_READ_SHARED``,
``OP_READ_UNIQUE`` or ``OP_CLEAN_UNIQUE``.

Credits and epoch
~~~~~~~~~~~~~~~~~

The cache counts its credits for each home by the home's region rules: zero at
reset and in every cycle in which ``home_epoch_i[h]`` differs from its value in
the cycle before, up one for every cycle with ``home_credit_i[h]`` high, down
one for every request sent. It sends no request without a credit. A change of
``home_epoch_i[h]`` also aborts home ``h`` (see Abort).

Recalls
~~~~~~~

The cache takes every recall, response and data beat of a home without waiting
for any of its own requests, for a credit, or for the fabric. A recall of a line
is answered exactly once, through the port it came from, with the recall's
``trk_id``, whatever its ``opcode`` field holds. A line is Invalid to every
request that enters the pipeline after its recall, so its read-own may leave
before the recall's answer, and the home serves it after the recall.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Where the recalled line is
     - Answer
   * - In the array, dirty
     - ``RSP_SNP_ACK_DATA`` and both beats; the line becomes Invalid
   * - In the array clean, or nowhere in the cache
     - ``RSP_SNP_ACK``; the line becomes Invalid
   * - In a writeback entry whose ``OP_WRITEBACK`` has not been sent
     - ``RSP_SNP_ACK_DATA`` with the entry's data; the writeback is never sent and the entry frees
   * - In a writeback entry whose ``OP_EVICT`` has not been sent
     - ``RSP_SNP_ACK``; the evict is never sent and the entry frees
   * - In a writeback entry whose ``OP_WRITEBACK`` has been sent
     - ``RSP_SNP_ACK_DATA`` with the entry's data; the entry frees at the stale ``RSP_COMP`` that follows
   * - In a writeback entry whose ``OP_EVICT`` has been sent
     - ``RSP_SNP_ACK``; the entry frees at its ``RSP_COMP``
   * - In a miss entry that has sent its ``RSP_ACK``
     - the entry's fill completes first, then the recall is answered as for a line in the array
   * - In a miss entry that has not sent its ``RSP_ACK``
     - happens only when the home refused the line's writeback or evict and still counts it owned; the recall is logged as ``RC_ERR_UNEXP_RECALL`` and answered ``RSP_SNP_ACK``

A recall is answered on the home port within 12 cycles of the cycle it is
taken, when no other recall of any home is queued and the home takes responses
at once, whether ``fab_clk`` runs or not. A
recall's progress never depends on a free miss or writeback entry.

Completions
~~~~~~~~~~~

A read-own ends with two data beats with ``GRANT_OWNED``, taken in either order
and interleaved with other traffic, and the cache's ``RSP_ACK``. A writeback
ends with ``RSP_COMP_DATAREQ`` and the two data beats, or, stale, with
``RSP_COMP``. An evict ends with ``RSP_COMP``.

An error answer is recognized by its ``error`` bit alone. For a read-own it is
two data beats with ``error`` set. The miss entry then ends with no line
installed and no acknowledge, and every request waiting on it gets an error
response. For a writeback or an evict it is ``RSP_COMP`` with ``error`` set,
and the entry frees, so the data of a refused writeback is lost. Each error
answer is logged as ``RC_ERR_ANSWER`` and counted in ``ERROR_ANSWERS``.

A response or data beat that no entry of the cache expects (its ``txn_id``
names an entry that is free or does not wait for that message) is taken,
dropped, logged as ``RC_ERR_UNEXP_RSP`` or ``RC_ERR_UNEXP_DATA``, and changes
nothing else. The one exception is an ``RSP_COMP_DATAREQ`` for an evict. It is
logged as unexpected and answered with two beats whose poison bits are all
set, as a writeback's data would be, so that a home that asks for data is not
left waiting.

Order on one line
-----------------

At most one miss entry and at most one writeback entry exist for a line, and
they never both wait on the home at once in a way the home can see: the
read-own of a line is sent only when no writeback entry holds it. A line that
leaves the cache as a victim can be fetched again at once, and its read-own
then waits for the writeback entry to free.

Requests to one line that miss wait on the line's miss entry in the order they
were accepted. The fill of the line completes the oldest of them in the same
operation, and the next one too when it is a load, and the others then run
again in order ahead of any newer request to the line. If a recall takes the line before they run, they miss again, and
the first of them fetches the line with a new read-own. Every fill completes at
least one request, so a line shared with a busy host still makes progress.

A recall that finds the line in a miss entry that has acknowledged its grant is
served after that entry's fill, so the oldest waiting request completes first.

Flow control and pipeline
-------------------------

One operation enters the cache pipeline per cycle. Fills whose beats are both
buffered and recalls take turns when both wait, so a recall waits behind at
most one fill. Requests waiting on a line that has just been filled come next,
and new accelerator requests last. A request that finds no free miss entry or
no writeback entry to reserve waits without holding back fills, recalls or
requests to lines that hit.

Responses to the accelerator wait on ``clk`` in a response buffer with one entry
per tag, so the pipeline never waits on a slow or stopped fabric. Outbound
messages to a home are arbitrated per home port, with recall answers and their
data first, then acknowledges, then requests. The two beats of a line are sent
back to back.

Abort
-----

A change of ``home_epoch_i[h]``, or a write of 1 to ``HOME_CMD`` bit ``h``,
aborts home ``h``:

* every miss entry of home ``h`` ends, and every request waiting on it gets an
  error response;
* every writeback entry of home ``h`` frees without sending anything more;
* every line of home ``h``'s quarter of the sets becomes Invalid, dirty or not,
  so its data is lost;
* the recalls of home ``h`` queued in the cache are dropped unanswered, and the
  credit count of home ``h`` is zero;
* a response or data beat presented to home ``h`` and not yet taken is
  withdrawn in the cycle after the abort, since the home has discarded the
  transactions of its old epoch. This is the one case in which a valid of the
  cache falls without a transfer.

An operation of home ``h`` already in the pipeline when the abort comes still
sends its response to the accelerator, with the data it read, but sends
nothing more to the home.

A request of home ``h`` that waits for a free miss entry when the abort comes
is not ended by it. It takes an entry after the abort and sends its read-own in
the new epoch, which is acknowledged as usual.

``HOME_STATUS.ABORT_BUSY[h]`` reads 1 from the abort until every request that
the abort ended has had its error response, and ``IRQ_STATUS`` bit ``4 + h`` is
then set. Requests parked when the abort comes are not counted, because they
take entries after the abort and wait on the home. An error answer with no abort
sets neither bit. This happens at every abort, the epoch changes at a home's
isolation and enable included. An abort that ended at least one entry also logs
``RC_ERR_ABORT``. A message that home ``h`` still sends for an entry that
the abort ended is unexpected (see Completions). In the reload sequence below
nothing is outstanding at either epoch change, so the abort changes nothing. The
register command is for a home that has reported the region failed, since a
failed home answers nothing more.

Timeouts
--------

Every miss entry and writeback entry is timed from its allocation.
``MISS_TIMEOUT`` sets the period in cycles, and 0 turns timing off. An entry
still waiting between ``MISS_TIMEOUT`` and ``2 * MISS_TIMEOUT`` cycles after it
was allocated is reported once: a record ``RC_ERR_MISS_TIMEOUT`` or
``RC_ERR_WB_TIMEOUT`` with its line, a count in ``TIMEOUTS`` and
``IRQ_STATUS`` bit 2. The entry is kept until it is answered or aborted.

Fabric port and reload
----------------------

``FAB_CTRL.ENABLE`` opens the accelerator port. While it is 0, ``acc_req_ready_o``
is low, requests already in the cache complete and their responses are
delivered. ``FAB_STATUS.REQS`` counts the requests in the cache, from the cycle
the core takes a request from the crossing to the cycle its response enters the
response buffer.

To load a new accelerator into the region, software follows these steps:

#. Write 0 to ``FAB_CTRL.ENABLE`` and wait until ``FAB_STATUS`` reads 0 in both
   its port-ready bit and its request count. A request taken at the crossing
   just before the write can still be in the request FIFO, where it is not yet
   counted, and the port-ready bit stays 1 until the core has taken it.
#. Quiesce the region at each home and wait for the quiesce-done interrupts.
   The homes recall every line the cache owns, and the cache answers from the
   core while the fabric is idle. Each home's isolation moves its epoch on,
   which aborts that home in the cache and zeroes its credits.
#. Assert ``fab_rst_n``, load the new accelerator, and release the reset.
#. Write the new windows at each home and enable the region there. Each home's
   new epoch aborts that home in the cache, which then holds nothing of it.
#. Write 1 to ``FAB_CTRL.ENABLE``.

A fabric reset at any other time is also safe for the core and the homes, with
the effects listed under Clocks and resets. Lines the old accelerator stored
stay in the cache and are visible to the new one.

Registers
---------

The registers are 32 bits wide on the APB4 port, at the byte offsets below.
``PREADY`` is always high, so every access takes two cycles. Reads have no side
effects. Bits not listed read as 0 and ignore writes. A write changes only the
bytes whose ``PSTRB`` bit is set, and a write-one-to-clear clears only bits in
those bytes. ``HOME_CMD`` and ``COUNTER_CLEAR`` act only if ``PSTRB[0]`` is set,
and any write to ``ERRLOG_POP`` pops. ``PSLVERR`` is raised for an access to an
unmapped offset and for a write to a read-only register, and such a write
changes nothing. Reading a write-only register returns 0 without an error.

.. list-table:: Region cache registers
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``FAB_CTRL``
     - RW
     - 0
     - [0] accelerator port enable
   * - 0x004
     - ``FAB_STATUS``
     - RO
     - 0x6
     - [0] request ready open at the crossing, [1] held after a fabric reset, [2] fabric side in reset, [14:8] requests in the cache; bits 1 and 2 are set after ``rst_n`` as after a fabric reset
   * - 0x008
     - ``MISS_TIMEOUT``
     - RW
     - 65536
     - [23:0] entry timeout period in cycles; 0 turns timing off
   * - 0x00C
     - ``HOME_CMD``
     - WO
     - 0
     - [3:0] abort home
   * - 0x010
     - ``HOME_STATUS``
     - RO
     - 0
     - [3:0] abort in progress per home, [15:8] epoch of each home
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] error logged, [1] log overflow, [2] entry timeout, [7:4] abort done per home
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x020
     - ``LINES_VALID0``
     - RO
     - 0
     - [9:0] valid lines of home 0
   * - 0x024
     - ``LINES_VALID1``
     - RO
     - 0
     - [9:0] valid lines of home 1
   * - 0x028
     - ``LINES_VALID2``
     - RO
     - 0
     - [9:0] valid lines of home 2
   * - 0x02C
     - ``LINES_VALID3``
     - RO
     - 0
     - [9:0] valid lines of home 3
   * - 0x040
     - ``ERRLOG_INFO``
     - RO
     - 0
     - head record: [31] valid, [27:24] code (``cha_rc_err_e``), [17:16] home, [7:0] id
   * - 0x044
     - ``ERRLOG_ADDR_LO``
     - RO
     - 0
     - head record line byte address [31:0]
   * - 0x048
     - ``ERRLOG_ADDR_HI``
     - RO
     - 0
     - [15:0] head record line byte address [47:32]
   * - 0x04C
     - ``ERRLOG_POP``
     - WO
     - 0
     - any write removes the head record
   * - 0x050
     - ``ERRLOG_STATUS``
     - RO
     - 0
     - [3:0] records held (0 to 8), [31:16] records lost because the log was full, saturating at 0xFFFF
   * - 0x080
     - ``HITS``
     - RO
     - 0
     - [31:0] requests that hit, saturating
   * - 0x084
     - ``MISSES``
     - RO
     - 0
     - [31:0] requests that allocated a miss entry, saturating
   * - 0x088
     - ``RECALLS``
     - RO
     - 0
     - [31:0] recalls answered, saturating
   * - 0x08C
     - ``RECALL_DATA``
     - RO
     - 0
     - [31:0] recalls answered with data, saturating
   * - 0x090
     - ``WRITEBACKS``
     - RO
     - 0
     - [31:0] ``OP_WRITEBACK`` requests sent, saturating
   * - 0x094
     - ``EVICTS``
     - RO
     - 0
     - [31:0] ``OP_EVICT`` requests sent, saturating
   * - 0x098
     - ``ERROR_ANSWERS``
     - RO
     - 0
     - [31:0] error answers taken, saturating
   * - 0x09C
     - ``TIMEOUTS``
     - RO
     - 0
     - [31:0] entries reported for timeout, saturating
   * - 0x0A0
     - ``COUNTER_CLEAR``
     - WO
     - 0
     - [0] clear every counter; the counters restart from the events of the write's access cycle, and a read whose setup phase is two or more cycles after that access sees them

A request that waits on a miss entry counts once in ``MISSES`` if it allocated
the entry, and not at all if it joined one. When a recall takes the line before
the waiting requests run again, the entry stays, and its new read-own (see Order
on one line) is not counted again. A request that runs again after a
fill counts in ``HITS`` when it then hits.

Error log
~~~~~~~~~

The log holds up to 8 records. ``ERRLOG_INFO``, ``ERRLOG_ADDR_LO`` and
``ERRLOG_ADDR_HI`` show the oldest record, and a write to ``ERRLOG_POP``
removes it. A record that finds the log full is not stored and adds 1 to
``ERRLOG_STATUS[31:16]``. A record that enters the log sets ``IRQ_STATUS`` bit
0, and a lost record sets bit 1. Records of one cycle enter in the order of
their sources: the home ports (unexpected messages), the miss table, the
writeback table, and the pipeline. Every record enters the log within 4 cycles
of its event.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Code
     - Value
     - Event, with the record's home, line and id
   * - ``RC_ERR_ANSWER``
     - 1
     - an error answer; the line and the request's ``txn_id``
   * - ``RC_ERR_MISS_TIMEOUT``
     - 2
     - a miss entry past its timeout; its line and ``txn_id``
   * - ``RC_ERR_WB_TIMEOUT``
     - 3
     - a writeback entry past its timeout; its line and ``txn_id``
   * - ``RC_ERR_UNEXP_RSP``
     - 4
     - an unexpected response; line 0 and the response's ``txn_id``
   * - ``RC_ERR_UNEXP_DATA``
     - 5
     - an unexpected data beat; line 0 and the beat's ``txn_id``
   * - ``RC_ERR_UNEXP_RECALL``
     - 6
     - a recall of a line in a miss entry that has not acknowledged, a second recall of a line while the first is queued, a snoop opcode other than ``SNP_RECALL``, or a line of another home; its line and the recall's ``trk_id``. The recall is still answered.
   * - ``RC_ERR_ABORT``
     - 7
     - an abort that ended at least one entry; line 0 and id 0

Interrupt
~~~~~~~~~

A status bit is set by its event and cleared by writing 1 to it. An event in
the same cycle as the clearing write leaves the bit set. ``irq_o`` is the OR of
every status bit whose enable bit is set, and it changes within 2 cycles of the
event or the write.

Targets
-------

These are the block's own targets, measured by ``make test`` against
behavioural homes. Hit figures are at equal clocks.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Target
   * - Hits, any mix of loads and full-beat stores
     - one request per cycle at the accelerator port
   * - Partial store hits
     - one per cycle, less one cycle for each partial store followed by an access to the same way and beat
   * - Load hit, request entering the pipeline to response entering the crossing
     - at most 5 home cycles
   * - Unconflicted miss, request entering the pipeline to ``OP_READ_OWN`` on the home port, credit held
     - at most 4 home cycles
   * - Misses in flight
     - 32 reached
   * - Streaming load misses against homes answering in 80 cycles, one beat per line
     - at least 0.33 lines per cycle
   * - The same, both beats of every line
     - at least 0.25 lines per cycle
   * - ``RSP_ACK`` after the second data beat of a grant, no other home's beat or recall answer ahead
     - within 4 home cycles
   * - Recall answered on the home port after it is taken, when no other recall of any home is queued and the home takes responses at once, fabric running or stopped
     - within 12 home cycles
   * - Dirty recalls of one home answered back to back
     - at least 0.45 lines per cycle
   * - Fabric clock ratios run by the tests
     - 0.25, 0.5, 0.9, 1.0 and 1.2 times the home clock, and stopped
