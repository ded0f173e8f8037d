Region Cache Microarchitecture
==============================

The region cache core runs on the home clock. Requests from the accelerator
cross into it through ``cha_rc_cdc``, go through the one-operation-a-cycle
pipeline ``cha_rc_pipe`` against the arrays of ``cha_rc_arrays``, and leave as
responses through the response buffer of the crossing. Misses wait in
``cha_rc_miss``, victims in ``cha_rc_wb``, and ``cha_rc_home`` holds one port
toward each home instance. ``cha_rc_regs`` holds the registers, counters and
error log.

Crossing
--------

``cha_rc_cdc`` moves accelerator requests from ``fab_clk`` to ``clk`` and
responses back. Each direction is an asynchronous FIFO (``cha_rc_async_fifo``)
of ``RC_CDC_DEPTH`` entries (16, or 4 at the formal size). Each pointer is one
Gray register, which crosses through ``cha_sync``. Full and empty compare Gray
values. The binary value is derived from the Gray one for each step and for the
counts, and is never stored. The entries are flops written on the writer's clock and read through a
multiplexer on the reader's clock, addressed by the Gray pointer with its top
two bits folded into one, which is a permutation of the binary index. The
request FIFO commits each entry on the fabric edge after the one that wrote it,
so its write side keeps two flags: a commit flag, which advances the write
pointer, and a held flag, which points the next write past the entry waiting
for its commit.
Every other signal that crosses is a single level that goes through
``cha_sync``. ``cha_sync`` is the only multi-flop synchronizer of the block, and
``cha_reset_sync`` is built from it.

Responses from the pipeline never wait. ``cha_rc_rsp_buffer`` writes each one
into a RAM of ``RC_TAGS`` entries (``cha_ram_1r1w``) at the address of its tag
and pushes the tag into a queue of the same depth. The oldest tag is read out
when the response FIFO has room for it and for the read before it, so the
buffer sends one response a cycle into the FIFO. A response can therefore
never overflow the buffer as long as every tag has at most one request in the
cache.

.. list-table:: Crossing ports
   :header-rows: 1
   :widths: 26 8 14 52

   * - Signal
     - Dir
     - Clock
     - Description
   * - ``acc_req_valid_i``, ``acc_req_ready_o``, ``acc_req_i``
     - in, out
     - ``fab_clk``
     - accelerator requests
   * - ``acc_rsp_valid_o``, ``acc_rsp_ready_i``, ``acc_rsp_o``
     - out, in
     - ``fab_clk``
     - accelerator responses
   * - ``cdc_pipe_req_valid_o``, ``pipe_cdc_req_ready_i``, ``cdc_pipe_req_o``
     - out, in
     - ``clk``
     - head of the request FIFO, taken by the pipeline
   * - ``pipe_cdc_rsp_valid_i``, ``pipe_cdc_rsp_i``
     - in
     - ``clk``
     - one response a cycle, always taken
   * - ``regs_cdc_fab_enable_i``
     - in
     - ``clk``
     - ``FAB_CTRL`` ENABLE
   * - ``cdc_regs_port_ready_o``, ``cdc_regs_reset_hold_o``, ``cdc_regs_fab_in_reset_o``, ``cdc_regs_reqs_o``
     - out
     - ``clk``
     - ``FAB_STATUS`` fields

Normal operation
~~~~~~~~~~~~~~~~

The port accepts a request while it is open, enabled and the request FIFO is
not full. ``FAB_CTRL`` ENABLE reaches the fabric side through ``cha_sync``, so
the port closes within 3 fabric cycles of the write. The core
counts the requests it holds (``REQS``): one more for each request the
pipeline takes from the FIFO and one less for each response the pipeline
writes, dropped or not. ``PORT_READY`` is the fabric side's ready state seen on
``clk``, through a register and ``cha_sync``, held one cycle longer and held
while a request it accepted waits in the FIFO. To stop the port, you clear ENABLE and wait until ``PORT_READY`` and
``REQS`` both read 0. No request of the accelerator is then in the cache.

The figures below were measured by ``make unit UNIT=cha_rc_cdc_tb`` with the
fabric clock at the home clock and a different phase.

.. list-table:: Crossing figures at equal clocks
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Measured
   * - requests accepted and responses delivered in 2,000 fabric cycles, pipeline always ready
     - 2,000 and 2,000
   * - request accepted at the port to taken by the pipeline, alone
     - 4 home cycles
   * - response from the pipeline to valid at the port, alone
     - 5 fabric cycles
   * - end of a fabric reset to the first accepted request, nothing in the core
     - 7 or 8 fabric cycles

Resets
~~~~~~

No port accepts a transfer while the logic behind it is in reset. The core
reset ``rst_n`` resets both sides of the crossing, and the fabric reset
``fab_rst_n`` resets the port alone. The integrator synchronizes ``rst_n`` to
``clk``. Every other reset reaches its domain through a ``cha_reset_sync``,
which asserts at once and releases on the domain's clock.

.. list-table:: Reset domains of the crossing
   :header-rows: 1
   :widths: 24 28 48

   * - Reset
     - Synchronized to
     - Flops
   * - ``rst_n``
     - ``clk`` (by the integrator)
     - request FIFO read side, response FIFO write side, response buffer, request count, hold
   * - ``rst_n``
     - ``fab_clk``
     - request FIFO write pointer and held flag, response FIFO read side
   * - ``rst_n`` and ``fab_rst_n``
     - ``fab_clk``
     - port: the alive flag, the open and enable synchronizers, port ready, and the request FIFO's commit flag
   * - ``rst_n`` and ``fab_rst_n``
     - ``clk``, three stages
     - the open flag, and through ``cha_sync`` the core's view of a fabric reset

The fabric can be reset at any time, with its clock running or stopped, while
the core runs. Its requests still in the request FIFO are discarded, its
requests in the core complete and their responses are dropped, and the port
stays closed until none of its requests is left in the core. A new
accelerator therefore never has a tag in common with an old request, and no
response of the old accelerator reaches it. The handshake runs as follows.

#. ``fab_rst_n`` falls. The port's reset asserts at once, so ``acc_req_ready_o``
   and ``acc_rsp_valid_o`` fall in the same instant, and the open flag of the
   core clears.
#. Within 3 home cycles the core sees the fabric in reset (``FAB_IN_RESET``), and
   it enters the hold (``RESET_HOLD``) a cycle later. While held, the core pops and discards the
   request FIFO one entry a cycle, empties the response buffer and drops every
   response of the pipeline. A request already offered to the pipeline stays
   offered until it is taken, which keeps the valid and ready rules, and its
   response is dropped like the others. The fabric side pops and discards the
   response FIFO one entry a cycle for as long as its port is not open.
#. The hold ends in the first cycle in which the core no longer sees the fabric
   in reset, the fabric side reports itself out of reset (its alive flag through
   ``cha_sync``), ``REQS`` is 0, and the response buffer and both FIFOs are
   empty. The open flag sets in that cycle.
#. The open flag reaches the fabric through ``cha_sync`` within 3 fabric cycles
   and opens the port, so a request presented from the first cycle after the
   reset is accepted then.

The fabric reset does not reset the FIFO pointers. A pointer that jumped to 0
would change several Gray bits at once, which the other side cannot tell from
a pointer in motion. Each side instead discards up to the other side's
pointer, one entry a cycle, so every pointer moves by one Gray step at a time.

The open flag's reset synchronizer has three stages against two for the core's
view of the fabric reset. The open flag is then still in reset when that view
is certain to show the reset, so the core never opens the port on a view of
the fabric taken before the reset.

A fabric reset can assert inside the setup and hold window of any fabric
edge, where the request FIFO's push enable and the response FIFO's pop enable
change with it. A pointer register that such an edge loads is left at its old
or its new value, because only one Gray bit changes, and both are valid
pointers. The entry written on that edge can settle to a mix of two requests,
so it is never committed. Its commit flag is reset by the port reset, which
asserts at once, and the new fabric's requests write over it before any of
them is committed. The held flag, which selects the write address, is not reset
by the port reset, so the address is stable on the racing edge and the push
writes past the entry that the same edge commits. That entry was written a
cycle earlier and is whole. The core either takes it before it sees the reset,
and drops its response, or discards it during the hold. RTL simulation cannot
produce these races, so the unit testbench places the pointer values they can
leave.

With the fabric clock stopped the core keeps running. It completes the
requests it holds and keeps their responses in the buffer, which has an entry
for every tag. A fabric reset with the clock stopped closes the port at once,
and the hold lasts until the fabric clock runs again, because the fabric side
must report itself out of reset. ``FAB_IN_RESET`` shows ``fab_rst_n`` as the
core sees it and falls once the reset is released, even with the clock stopped.

A core reset loses every request in the crossing and in the core, so you must
reset the accelerator with the core, or have it forget the requests it has
outstanding. The port is closed during the core reset and opens by the same
handshake afterwards.

Checks
~~~~~~

``cha_rc_cdc_checker`` is bound to ``cha_rc_cdc``. It asserts that every Gray
pointer moves by at most one bit on each edge of its clock, that neither FIFO
overflows or underflows, that a request commits on the fabric edge after its
write and never during a port reset, that the held flag follows a push, that an entry written on the last fabric edge before a port reset never
reaches the pipeline, that the buffer writes the response FIFO only when
there is room, and that the tag queue never fills. At the port it asserts that
nothing is accepted or delivered while either reset is active, and that a
response waiting for ready is held stable. Toward the pipeline it asserts the
valid and ready rules, that no new request is offered while held, that the
port opens only with nothing of the old fabric left, and that every response
has exactly one request of its tag in the core.

The unit testbench ``cha_rc_cdc_tb`` runs random traffic against a model of the
pipeline and the accelerator with backpressure on both sides, and checks
every request at the pipeline against the one sent and every response against
its request. It passed the cases below at the product size with seeds 1 to 6
in the simulator. It has not been run in Verilator with the present crossing.
At the formal size its rate check, the set-up checks of the reset cases and
some result checks of the fabric reset cases fail, because four tags cannot
carry one request a cycle or fill the response buffer and the placed cases need
a pointer that reaches 23, and no assertion fails.

.. list-table:: Crossing testbench
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Result
   * - random traffic with the fabric clock at 0.25, 0.5, 0.9, 1.0 and 1.2 times the home clock
     - every request answered once
   * - fabric clock stopped with requests in the core, then restarted
     - every request answered once
   * - fabric reset with requests in the core and responses in the buffer, at 0.5, 1.2 (a pulse shorter than a home cycle) and 0.25, and with the clock stopped
     - no old response delivered, no request accepted while an old one is in the core
   * - core reset alone in traffic
     - nothing accepted in reset, traffic resumes
   * - a request held valid through each reset
     - accepted once the port opens
   * - port disabled in traffic
     - nothing accepted, status reads idle
   * - fabric reset on the edge that moves a pointer from 23 to 24, with the register values it can leave placed by the testbench: the request FIFO's write pointer at 23 or 24, the response FIFO's read pointer at 23 or 24 with one old response waiting
     - exactly one request of the new accelerator taken, the request written on the reset's edge never taken, one response delivered

Pipeline
--------

``cha_rc_pipe`` takes one operation a cycle through four stages. It holds the
operation pick (``cha_rc_pipe_pick``), the arrays (``cha_rc_arrays``) and the
miss table (``cha_rc_miss``), so you connect only ``cha_rc_pipe`` at the top. Line
state and pseudo-LRU bits are flops, read in S1 and written at the end of S1, so
every operation decides on the state that all operations ahead of it left. Data
moves later, in S2 and S3, and never changes a decision.

.. list-table:: Stages
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S0
     - Picks one operation and reads its set's tags. A new request's byte enables
       and data are written into the per-tag store here, and a waiting request's
       payload and a fill's two beats are read here.
   * - S1
     - Compares the tags with the valid bits, looks up the miss table's line CAM,
       the parked-request CAM and the writeback table, decides, and writes line
       state, pseudo-LRU and, for a fill, the tag. The miss table's lists change
       at the end of S1.
   * - S2
     - Reads or writes the data and poison macros. A recall that found a
       writeback entry gets that entry's data.
   * - S3
     - Merges a partial store and writes it back, writes a fill whose victim was
       read in S2, and sends the accelerator response, the recall answer and the
       victim.

S0 picks in this order: a pending abort, then fills and recalls, which take turns
when both wait, then replays and error responses of waiting requests, then the
retry of the oldest parked request, and new accelerator requests last. A recall
whose line belongs to a miss entry that has both beats of its grant but has not
yet filled is not taken. That entry's fill is picked instead, and the recall is
taken in a later cycle against the installed line.

.. list-table:: Operations
   :header-rows: 1
   :widths: 14 46 40

   * - Operation
     - Decision in S1
     - Data and outputs
   * - New request
     - Parks behind a parked request of its line. Otherwise joins the line's miss
       entry, hits, allocates a miss entry, or parks when no entry is free or
       other requests are parked.
     - Load hit reads its macro in S2 and responds in S3. A full-beat store
       writes in S2. A partial store reads in S2 and writes the merged beat in
       S3. A store without enabled bytes touches no macro.
   * - Retry
     - As a new request, without the parking rules. It stays at the head of the
       parked list when no entry is free.
     - As a new request.
   * - Fill
     - Takes an invalid way, otherwise the pseudo-LRU way. Writes the tag, sets
       the line valid (dirty if the oldest waiter is a store with enabled
       bytes), completes the oldest waiter, and the next one too when it is a
       load, and hands the others to replay.
     - Writes both beats in S2, or in S3 after reading a dirty victim in S2.
       The victim goes to the writeback table in S3, or the reservation is given
       back when the way was invalid.
   * - Replay
     - Hits and completes, or misses again and turns its entry back into a miss.
       A replay whose entry has already missed again stays in the list.
     - As a new request.
   * - Error response
     - Removes the oldest waiter of an entry ended by an error answer or an
       abort.
     - Responds with ``error`` set and data zero.
   * - Recall
     - Invalidates a hit. Otherwise a writeback entry of the line is told of the
       recall.
     - Answers with data for a dirty hit and a writeback entry, without data
       otherwise, in S3.
   * - Abort
     - Clears the valid bits of the home's quarter and ends the home's miss
       entries.
     - None.

Hazards and stalls
~~~~~~~~~~~~~~~~~~

Only S1 stalls. S2 and S3 always move, and responses are always taken by the
crossing's response buffer, so a slow or stopped fabric never stops the
pipeline. The rules are:

* A fill writes its tag in S1 while the next operation reads its set in S0. The
  next operation then uses the fill's tag row, which is kept in a bypass register,
  so no slot is lost.
* An operation waits in S1 for one cycle when it would use in S2 a data macro
  (way and beat) that the operation in S2 writes in S3. Those writes are partial
  stores and fills behind a dirty victim. Loads and full-beat stores cause no
  stall.
* A request, replay or recall waits in S1 while its line is the victim of a fill
  in S2 or S3, which has left the array but is not yet in the writeback table.
  The wait is at most two cycles.
* S0 picks nothing in the cycle in which an abort is in S1.

Ordering
~~~~~~~~

Requests to one line complete in the order S1 sees them. A request that meets a
miss entry of its line joins the end of the entry's list. The fill completes the
oldest waiter and leaves the entry in the CAM in a replay state until the rest
have replayed, so a newer request to the line joins behind them. When the next
waiter is a load, the fill completes it as well, from the fill data with the
oldest waiter's store merged in. Its response leaves in the cycle after the
first one, and a response that S3 makes in that cycle waits in a one-entry
register, as do the next ones until a cycle in which S3 makes none. S0 lets a
fill take a second load only while that register is empty and no other fill with
a second load is in S1 to S3, so the register never needs two places. A replay
that misses again, because a recall or a victim took the line, turns its own
entry back into a miss, with the rest of the list still behind it. Every fill
therefore completes at least one request, and a replay never needs a free entry.

A new request that misses when no entry is free, or while other requests are
parked, goes to the parked list. A new request whose line matches a parked
request parks too, whatever it would have done, so it cannot pass the parked
one. A request whose line has an error entry parks as well, and a retry that
meets one stays parked. The error entry leaves the CAM in the cycle its last
beat arrives, but S0 puts its error responses ahead of new requests only from
the next cycle, so a request picked in that cycle would otherwise take a new
entry and could complete ahead of the old waiters. Error responses are picked
ahead of retries, so the parked request runs after them. The oldest parked request is retried when an entry is free, one at a time,
ahead of new requests. Hits to other lines go on while requests are parked.

Abort
~~~~~

``home_abort_i[h]`` leaves a pending abort that S0 picks first. In S1 the abort
clears the valid and dirty bits of every set of home h and turns every miss
entry of home h into an error entry, whose waiters then get error responses in
order. Operations of home h that were in S0 to S3 when the abort arrived still
respond to the accelerator, but send no recall answer and no victim, and the
victim's reservation is given back. A request among them that would allocate a
miss entry parks instead, so it is retried after the abort like the requests
already parked. Each miss entry ended by the abort is marked aborted, and
``pipe_regs_abort_busy_o[h]`` stays high until the last error response of such
an entry of home h has left S3. Entries ended by an error answer are not
marked, so they raise neither the busy level nor the abort done bit.

From ``home_abort_i[h]`` until the abort leaves S1, the miss table offers home h
no read-own and no acknowledge (``pipe_miss_abort_wait_i[h]``). The port gives
credits again from the cycle after the abort, and a read-own sent in that
window would go out in the new epoch for an entry that the abort then ends.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Slots of the streaming targets
   :header-rows: 1
   :widths: 40 30 30

   * - Stream
     - Slots a line
     - Lines a cycle
   * - Load misses, one beat a line
     - 2 (request, fill)
     - 0.5 by slots, 0.355 by 32 entries over 90 cycles
   * - Load misses, both beats a line
     - 3 (two requests, a fill that completes both)
     - 0.333 by slots
   * - Load and full-beat store hits
     - 1
     - 1

The second stream would have no slack with four slots a line (two requests, a
fill and a replay), so the fill completes the second load itself. The 64 tags
also bound the stream: two tags a line allow 32 lines in flight, so each line
must finish within 128 cycles of its first request. With the home answering in
80 cycles, the crossings, the pipeline and any wait in the request FIFO share
the remaining 48 cycles.

.. list-table:: Latencies in home cycles
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - Load hit, S0 to the response
     - 3, or 4 right behind a fill that completes two loads
   * - Miss allocated in S1 to the read-own offered to the home unit
     - 1, with a writeback reservation free
   * - Second grant beat taken to the acknowledge offered
     - 1
   * - Recall taken to its answer
     - 3, plus one a stall

Arrays
------

``cha_rc_arrays`` holds the tag, data and poison arrays and the line state.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Array
     - Organization
     - Access
   * - Tags
     - ``cha_ram_1r1w``, one row per set with the tags of all ways
     - Read in S0, written by a fill in S1 with a mask on the fill's way
   * - Data
     - One ``cha_ram_1rw`` per way and beat, ``RC_SETS`` by 256 bits (16 macros)
     - One access per macro a cycle, from S2 or, for a merge or a fill behind a
       dirty victim, from S3
   * - Poison
     - One ``cha_ram_1rw`` per way and beat, 4 bits a set, beside each data macro
     - With its data macro
   * - Valid, dirty
     - Flops, one bit per line
     - Read in S1, written at the end of S1, cleared for a home's quarter at once
   * - Pseudo-LRU
     - Flops, a tree of ``RC_WAYS - 1`` bits per set
     - Read in S1, written at the end of S1
   * - Lines valid
     - A counter per home
     - Up by a fill into an invalid way, down by a recall, zero at an abort

The data macros have no write mask, so a partial store reads its beat in S2 and
writes the merged beat in S3. Poison is kept per 64-bit word. A store clears
the poison of every word it writes whole and keeps it otherwise, a fill stores
the grant's poison, and loads, recalls and victims carry it out.

``cha_ram_1rw`` maps an array to ``fakeram7_256x256`` macros when
``CHA_RAM_MACROS`` is defined, the array has more than 4,096 bits, and both
its depth and width are multiples of 256. Other arrays are flops. Read data stays
valid until the next read of the same array.

Miss table
----------

``cha_rc_miss`` holds ``RC_MISS`` entries, one per line with a read-own waiting,
out or filling, together with the per-tag request store (``cha_rc_miss_tags``)
and the fill buffer (``cha_rc_miss_fill``).

.. list-table:: Entry states
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - Miss
     - Waits for a writeback reservation, for the line to leave the writeback
       table, for the home unit to send the read-own and for both beats. Then
       its fill can be picked, whether or not the acknowledge has left.
   * - Replay
     - The line is installed and the waiters behind the oldest are replaying.
       The entry stays in the line CAM until its list is empty.
   * - Error
     - Ended by an error answer or an abort (then marked aborted). The entry has
       left the line CAM and its waiters get error responses in order. A request
       of its line parks until it frees.
   * - Done
     - Filled with no waiter left, but its acknowledge has not yet left. The
       entry is out of the line CAM and frees when the home unit takes the
       acknowledge.

Every accepted request keeps its line, beat and opcode in flops and its byte
enables and data in a 1R1W array, indexed by its tag. The waiting lists of the
entries and the parked list share one next-tag pointer per tag. An entry keeps
the head and tail of its list and a replay cursor, which S0 advances.

A new entry takes a writeback reservation in the cycle it is allocated, or a
later cycle when none is free, one a cycle. It offers its read-own only once it
holds the reservation and no writeback entry holds its line. The writeback
lookup is made in the allocation cycle, and a writeback entry freed in that
cycle does not hold the read-own.

Inbound beats are taken from one home a cycle, round-robin, so a home waits at
most ``RC_HOMES - 1`` cycles. A beat is accepted only for a live miss entry of
that home whose read-own has been sent and which lacks that beat. Beats with
``error`` clear are written into the fill buffer, one 1R1W array per beat. When
both beats are in, the entry offers ``RSP_ACK`` with the grant's ``trk_id``, or,
if either beat had ``error`` set, ends as an error entry and gives its
reservation back. The acknowledge waits for neither the fill op nor the
pipeline. An entry is not freed, and does not offer a new read-own after missing
again, until its acknowledge has left, so its transaction ID is never reused
while the home waits for that acknowledge. Read-own offers and acknowledges go
out per home, lowest entry first, and an offer once shown is held until the home
unit takes it.

Each miss entry counts timeout ticks in a 2-bit age and reports once at age 2.
The miss lane of home h carries, in this order, a beat error (``RC_ERR_ANSWER``
or ``RC_ERR_UNEXP_DATA``), an unexpected response (``RC_ERR_UNEXP_RSP``, held
in a one-entry register, a second one while it waits is dropped), and timeouts
(``RC_ERR_MISS_TIMEOUT``), which wait in their entries until the lane is free.

Error records, event counts and the count of reservations given back leave
``cha_rc_pipe`` through registers, one cycle after their cause. The pipeline's
own lane carries ``RC_ERR_UNEXP_RECALL`` for a recall of a line that is in
neither the array nor the writeback table but has a miss entry waiting for its
grant. Such a recall is answered as not held.

Writeback table
---------------

``cha_rc_wb`` holds every victim that has left the arrays until its home has
answered. It has ``RC_WB`` entries (64, or 2 at the formal size). A victim
arrives from the pipeline as one pulse with its line, its dirty bit and both
beats. The data goes whole into a 64 by 520-bit RAM behind ``cha_ram_1r1w``, and
the line, kind and state stay in flops. A dirty victim becomes ``OP_WRITEBACK``
and a clean one ``OP_EVICT``. The transaction ID is ``rc_wb_txn(entry)``, so bit 7
of every completion tells the table's completions from the miss table's.

Every entry moves through the states below. The entry stays in the line CAM in
every state except free, so a new miss of the line waits until the table reports
the free on ``wb_miss_free_valid_o``.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - State
     - Meaning
     - Leaves on
   * - queued
     - victim written, request not yet sent
     - the send (to sent), or a recall (to closing, request cancelled)
   * - sent
     - request sent, waiting for the home's answer
     - ``RSP_COMP`` or an error answer (to closing), ``RSP_COMP_DATAREQ`` (to data)
   * - data
     - data requested, waiting for a read of the RAM
     - the read (to read)
   * - read
     - line read and held for the home port
     - the home port taking it (to closing)
   * - closing
     - finished, still in the CAM
     - the free report (to free)

Reservations
~~~~~~~~~~~~

Each miss entry reserves one writeback entry before its read-own, so the fill's
victim always finds room and the acknowledge never waits for the table.
``wb_pipe_reserve_ok_o`` is high while the free entries outnumber the
reservations. A reserve pulse adds one reservation, a victim takes one and
occupies a free entry, and a release gives reservations back. The pipeline can
give them back as a count (``pipe_wb_release_count_i``), or as a single pulse
with the count at zero. The reservations never exceed the free entries, and the
bound checker asserts this.

Recalls
~~~~~~~

The pipeline looks up the recalled line in the CAM and, on a hit, sends
``pipe_wb_recall_valid_i`` with the entry. The table starts a RAM read in that
cycle, and the line appears on ``wb_pipe_recall_data_o`` in the next cycle.
Recall reads take the RAM before writeback reads. The answer follows the table
below. ``wb_pipe_lookup_writeback_o`` is high only while the entry still holds a
dirty line, which is every state but closing, and only until the first recall.
A second recall of the line is therefore answered without data.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Entry at the recall
     - Answer from the pipeline
     - Entry afterwards
   * - queued writeback
     - ``RSP_SNP_ACK_DATA`` with the entry's line
     - closing, request cancelled
   * - queued evict
     - ``RSP_SNP_ACK``
     - closing, request cancelled
   * - sent writeback
     - ``RSP_SNP_ACK_DATA`` with the entry's line
     - waits for the stale ``RSP_COMP``
   * - sent evict
     - ``RSP_SNP_ACK``
     - waits for its ``RSP_COMP``

A request sent in the cycle of its recall counts as sent, so the entry then
waits for the home's answer.

Answers, data and frees
~~~~~~~~~~~~~~~~~~~~~~~

``RSP_COMP`` frees the entry, whether it ends an evict, a stale writeback or a
recalled one. ``RSP_COMP_DATAREQ`` keeps the tracker number and queues the
entry for a data read. Reads are picked round-robin among the entries with data
requested whose home has room, and each home holds one line (``wb_home_data_o``)
until its home port takes it. The home port takes a line in the cycle its beat 1
leaves on the port, so the entry keeps the line in the CAM, and no read-own of
the line can leave ahead of the data. The next read for that home starts in the
same cycle, and the lines of one home leave about one every four cycles. An error
answer (``error`` set) frees the entry and is logged as ``RC_ERR_ANSWER``. A
completion that names no entry waiting for it is logged as ``RC_ERR_UNEXP_RSP``
and changes nothing. A data request for an evict breaks the home's rules. The
table answers it with the line and every poison bit set, so that no stale data
reaches memory, and logs it as unexpected.

Entries finish into the closing state, and one closing entry a cycle is freed,
round-robin, and reported to the miss table. A burst of finishes therefore
drains at one a cycle while the lines stay in the CAM.

Abort, timeouts and records
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An abort of home h (``home_abort_i[h]``) frees every entry of home h at once,
without a free report, because the miss entries of home h end in the same
cycle. A victim of home h in the abort cycle is dropped. The line held for home
h and a read on its way are discarded, and no request or data of home h is
offered in the abort cycle.

Every entry counts timeout ticks (``regs_all_timeout_tick_i``) in a 2-bit age
from its allocation. It reports ``RC_ERR_WB_TIMEOUT`` once, on the tick that
takes the age to 2, so between one and two timeout periods after the victim
arrived, and it is kept. Each home has one record lane. A record for a
completion goes first, and at most one completion of a home arrives a cycle.
Timeouts wait in their entries and leave one a cycle on a cycle without a
completion record, so no record is lost. The records leave one cycle after
their event. The events output counts, in each cycle, the writebacks and evicts
that left a home port (a cycle after the port took them, unless an abort
withdrew them), the recall answers and answers with data that a home took at
its port, error answers and timeouts reported.

Home ports
----------

``cha_rc_home`` holds one ``cha_rc_home_port`` for each home and the recall
picker in front of the pipeline. Every output toward a home comes from a flop,
and every ready toward a home depends only on state, so no path runs from a
home's inputs to its outputs. The readies stay low in reset and in the first
cycle after it.

Credits, epoch and abort
~~~~~~~~~~~~~~~~~~~~~~~~

Each port counts its home's credits by the region rules of the interface
specification. The count is zero after reset, goes up one for every credit
pulse and down one for every request, and a request is decided only while the
count is above zero. The port registers the request, so it appears on
``home_req_valid_o`` in the cycle after the decision, and the count has already
dropped by then. The count saturates at its all-ones value. A home that follows
its rules never takes it above ``REGION_CREDITS``, and the bound checker asserts
that.

The port compares ``home_epoch_i`` with its value in the cycle before. In a
cycle in which it differs, the port aborts the home. A pulse of
``regs_home_abort_i`` does the same. ``home_abort_o`` is high in that cycle
only, and the port then:

* zeroes the credit count, so no request is decided in that cycle;
* withdraws a registered request that has not yet left;
* empties the recall queue, the answer buffer and the inbound data FIFO;
* takes no acknowledge and no writeback data in that cycle;
* logs ``RC_ERR_ABORT`` if the home had a miss or writeback entry in that cycle.

The writeback table reports its homes with an entry on ``wb_home_busy_o``, and
the miss table reports its homes with an entry on ``miss_home_busy_o``. An
entry that already gives error responses is not counted, because the abort does
not end it.

A message in the output registers can still be taken in the abort's own cycle,
with the old epoch. In the next cycle the port withdraws whatever is left there,
including beat 1 of a line whose beat 0 has left.

Requests
~~~~~~~~

A port takes read-owns from the miss table and writebacks and evicts from the
writeback table. When both wait, it alternates between them, so neither waits
behind more than one request of the other. ``home_miss_req_ready_o`` and
``home_wb_req_ready_o`` mean that the request was sent.

Recalls
~~~~~~~

Each port keeps its recalls in a ring of ``2 * RC_RECALL_DEPTH`` entries (8, or
4 at the formal size). A recall stays in the ring from its arrival until its
answer has been loaded for the home. The ring holds up to ``RC_RECALL_DEPTH``
recalls that the pipeline has not yet taken, and ``home_snp_ready_o`` depends
only on that room. The cache therefore takes every recall whatever its own
requests are doing.

The port offers its oldest waiting recall while fewer than ``RC_RECALL_DEPTH``
of its answers are owed or buffered, because the pipeline answers with a pulse
that is always taken. The answer buffer has ``RC_RECALL_DEPTH`` entries of one
line each. The picker in ``cha_rc_home`` offers one recall a cycle to the
pipeline, round-robin across the homes, and holds an offer until the pipeline
takes it.

A recall of a line that is still in the ring breaks the home's rule of one
recall of a line at a time. So does a snoop opcode other than ``SNP_RECALL`` or
an address of another home. Such a recall is logged as ``RC_ERR_UNEXP_RECALL``
and is still queued and answered, so that the home receives its answer.

Outbound arbitration
~~~~~~~~~~~~~~~~~~~~

The response and data channels toward the home each have one output register,
loaded whenever it is empty or being taken. The response register takes, in
this order:

#. the response of the recall answer at the head of the answer buffer;
#. an acknowledge from the miss table.

The data register takes, in this order:

#. beat 1 of the line whose beat 0 it holds;
#. beat 0 of the data of the recall answer at the head of the answer buffer;
#. beat 0 of the writeback line offered by the writeback table, once the
   previous writeback line has left.

Beat 1 waits in a second register from the cycle beat 0 is loaded, so the two
beats of a line always leave back to back. Every beat carries byte enables all
ones, the poison of its words and the home's current epoch. An answer leaves the
buffer once its response and its beat 0 are loaded. The response and the data
of one answer can leave in either order.

Inbound messages
~~~~~~~~~~~~~~~~

Responses are always taken. Completions and data requests go to both tables in
the next cycle on ``home_tbl_rsp_valid_o``. Any other opcode is logged as
``RC_ERR_UNEXP_RSP``. Data beats pass through a two-entry FIFO to the miss
table, which keeps one beat a cycle flowing. A beat whose transaction ID names
the writeback table is taken, dropped and logged as ``RC_ERR_UNEXP_DATA``.

Each source of records (abort, recall, response, data) holds one record, and
the port sends the lowest held source each cycle on its record lane. A record
that finds its source's record still held is lost, and ``home_regs_err_lost_o``
pulses once for it.

Figures
~~~~~~~

A recall taken at cycle t is in the ring at t + 1 and can enter the pipeline at
once. With the pipeline answering P cycles after it takes a recall, the answer
is in the buffer one cycle later and on the port one cycle after that, so the
answer leaves at t + P + 3. An answer slot is owed from the pipeline's take to
the load of beat 0, P + 2 cycles, so four slots carry 4 / (P + 2) lines a cycle.
That is 0.5 lines a cycle, the bound of one data channel at two beats a line, for
P up to 6.

The port's testbench measures both with a pipeline model that answers 4 cycles
after it takes a recall and a home that is always ready. The figures below are
those of the product size. At the formal size the answer buffer has two entries
and the rate is not a target.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Target
     - Measured
     - Make target
   * - recall answer on the port after the recall is taken, no other recall queued
     - 12 cycles
     - 7 cycles
     - ``make unit UNIT=cha_rc_home_port_tb``
   * - dirty recalls of one home answered back to back
     - 0.45 lines a cycle
     - 0.500 lines a cycle
     - ``make unit UNIT=cha_rc_home_port_tb``


Registers and error log
-----------------------

``cha_rc_regs`` holds the APB4 registers, the counters, the timeout tick and
the interrupt, and ``cha_rc_error_log`` holds the error log. The register map
is in the specification, and ``sw/cha_rc_regs.h`` gives it to software. The
script ``dv/unit/rc_regs/check_rc_register_map.py`` compares the register
table of the specification, the header, the offsets of ``cha_rc_pkg`` and the
decode of ``cha_rc_regs`` and fails on any difference or on a line it cannot
parse.

The port follows the home's APB4 rules. ``PREADY`` is always high, and the read
data and ``PSLVERR`` are captured in the setup phase. ``PSLVERR`` is raised for
an unmapped offset, including any offset with bits [1:0] set, and for a write
to a read-only register, and such a write changes nothing. A read of a
write-only register returns 0. Writes act in the access phase and change only
the bytes whose ``PSTRB`` bit is set.

.. list-table:: Register block ports
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Description
   * - ``regs_cdc_fab_enable_o``
     - out
     - ``FAB_CTRL`` ENABLE
   * - ``cdc_regs_*_i``
     - in
     - ``FAB_STATUS`` fields from the crossing
   * - ``regs_all_timeout_tick_o``
     - out
     - one-cycle pulse every ``MISS_TIMEOUT`` cycles, none while it is 0
   * - ``regs_home_abort_o``
     - out
     - pulse per home in the access cycle of a ``HOME_CMD`` write with ``PSTRB[0]`` set
   * - ``home_abort_i``, ``pipe_regs_abort_busy_i``
     - in
     - abort of a home, and the pipeline's level while it ends the home's entries
   * - ``home_regs_epoch_i``
     - in
     - epoch of each home
   * - ``pipe_regs_lines_valid_i``
     - in
     - valid lines of each home's quarter
   * - ``pipe_regs_events_i``, ``wb_regs_events_i``
     - in
     - counter events of the pipeline with its miss table, and of the writeback table with the home ports' recall answers
   * - ``err_valid_i``, ``err_rec_i``
     - in
     - error records, one lane a source
   * - ``home_regs_err_lost_i``
     - in
     - a record that a home port could not queue, per home

``ABORT_BUSY`` of a home is a register of the abort pulse or the pipeline's
busy level, because that level starts a cycle after the abort. It reads 1 from
the cycle after the abort until the cycle after the level falls, and the fall
sets the home's abort done bit in ``IRQ_STATUS``.

The tick counter restarts after every tick. When you write a smaller
``MISS_TIMEOUT``, the next tick comes at most that many cycles later. An entry
of the miss or writeback table reports after two ticks, so between one and
two timeouts after it started.

The counters add the events of the three units in a register stage and count
them a cycle later, saturating at 0xFFFFFFFF. A ``COUNTER_CLEAR`` write drops
every event before its access cycle and keeps those of that cycle. The
timeout bit of ``IRQ_STATUS`` is set from the unregistered sum, so the
interrupt follows a timeout within 2 cycles.

A status bit is set by its event and cleared by writing 1 to it, and an event
in the same cycle as the clearing write leaves the bit set. ``irq_o`` is
registered from the enabled status bits, so it follows them one cycle later.

The error log keeps ``RC_LOG_DEPTH`` (8) records in a ring of flops. Each lane
carries one record a cycle, and the records of one cycle enter the log in the
next cycle in lane order: the home ports first, then the miss table of each
home, the writeback table of each home and the pipeline. When the log has room
for fewer records than arrive, the first ones in that order are stored, and
the rest add to the lost count in ``ERRLOG_STATUS``, which saturates at
0xFFFF. A record that a home port could not queue on its way to the log adds to
the lost count in the same way. A record that enters sets ``IRQ_STATUS`` bit 0, and a lost one sets bit
1. ``ERRLOG_ADDR_LO`` and ``ERRLOG_ADDR_HI`` give the byte address of the
record's line, with bits [5:0] zero. Any write to ``ERRLOG_POP`` removes the
oldest record, and a write to an empty log does nothing.

``cha_rc_regs_checker`` is bound to ``cha_rc_regs``. It asserts ``PREADY``,
``PSLVERR`` only in the access phase, abort pulses only from a ``HOME_CMD``
write, the abort busy bits, the interrupt rising and falling a cycle after the
enabled status, the tick period, counters that only grow between clears, and
the error log against a reference log. The unit testbench ``cha_rc_regs_tb``
(``make unit UNIT=cha_rc_regs_tb``) checks reset values, byte strobes, every
``PSLVERR`` case, write-only reads, the tick, aborts, interrupts, counters,
lines valid and the error log with lost records, at both sizes. It passed 323
checks at the product size and 314 at the formal size with seed 1.
