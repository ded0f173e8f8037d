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
whose line belongs to a miss entry that has acknowledged its grant but not yet
filled is not taken. That entry's fill is picked instead, and the recall is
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
       bytes), completes the oldest waiter and hands the others to replay.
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
have replayed, so a newer request to the line joins behind them. A replay that
misses again, because a recall or a victim took the line, turns its own entry
back into a miss, with the rest of the list still behind it. Every fill
therefore completes one request, and a replay never needs a free entry.

A new request that misses when no entry is free, or while other requests are
parked, goes to the parked list. A new request whose line matches a parked
request parks too, whatever it would have done, so it cannot pass the parked
one. The oldest parked request is retried when an entry is free, one at a time,
ahead of new requests. Hits to other lines go on while requests are parked.

Abort
~~~~~

``home_abort_i[h]`` leaves a pending abort that S0 picks first. In S1 the abort
clears the valid and dirty bits of every set of home h and turns every miss
entry of home h into an error entry, whose waiters then get error responses in
order. Operations of home h that were in S0 to S3 when the abort arrived still
respond to the accelerator, but send no recall answer and no victim, and the
victim's reservation is given back. ``pipe_regs_abort_busy_o[h]`` stays high until
the last error response of home h has left S3.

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
     - 4 (two requests, fill, replay)
     - 0.25 by slots
   * - Load and full-beat store hits
     - 1
     - 1

The second stream has no slack. Its target equals the slot bound, so it is met
only if every slot is used, and a load stream makes no stall because its
victims are clean. The 64 tags also bound it: two tags a line allow 32 lines in
flight, so each line must finish within 128 cycles of its first request. With
the home answering in 80 cycles, the crossings, the pipeline and any wait in the
request FIFO behind fills and replays share the remaining 48 cycles.

.. list-table:: Latencies in home cycles
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - Load hit, S0 to the response
     - 3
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
     - Ended by an error answer or an abort. The entry has left the line CAM and
       its waiters get error responses in order.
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
while the home waits for that acknowledge. Read-own offers and acknowledges go out per home, lowest entry
first, and an offer once shown is held until the home unit takes it.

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

Home ports
----------

Registers and error log
-----------------------
