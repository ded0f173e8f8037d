Microarchitecture
=================

This guide describes the units inside ``cha_top`` and the signals between them.
You need it if you change a unit. The behaviour seen at the ports is specified in
the interface specification (``interface.rst``), which wins wherever the two differ.
Types and sizes are in ``cha_pkg``. Every size there has a product value and a
formal value, selected by the ``CHA_FORMAL_SIZE`` define.

Naming
------

Signals between units are named ``source_destination_meaning``. Signals on the
request pipeline end in the cycle in which they are valid (``_c2`` to ``_c6``,
counted from the cycle in which the request is taken at the port). Other
registered unit outputs end in ``_q``. Port arrays are indexed by port number:
regions are ports 0 to ``NUM_REGIONS-1`` and the host is ``HOST_PORT``, the last.

Every valid/ready pair below follows the usual rule: a transfer happens in a
cycle with both high, and a valid, once high, stays high with its payload stable
until the transfer. Signals described as pulses or vectors have no ready and are
always taken.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Ingress
     - ``cha_ingress``
     - Port registers, region credit FIFOs, credit counts and credit return, isolation gates, epoch, window, instance and opcode checks, round-robin over the five request sources, steering of inbound responses, two inbound data streams (one per beat number)
   * - Tracker
     - ``cha_tracker``
     - 64 entries in one pool for requests, walk transactions and victims, the victim-start queue, the same-line CAM, per-line wait lists, lookup scheduling, per-entry state and action schedulers
   * - Snoop filter
     - ``cha_snoop_filter``
     - Filter RAM with PLRU, the lookup pipeline, the decision table, forwarding, the victim buffer, the allocation FIFO, the clear after reset
   * - Snoop engine
     - ``cha_snoop_engine``
     - Snoop and recall queues per port, collection of snoop and recall answers, per-tracker timeout timers
   * - Memory interface
     - ``cha_mem_if``
     - AXI5 manager, read queue and hold queue, writeback buffer with merging and poison, issued-write table
   * - Data buffer
     - ``cha_data_buffer``
     - 64 line slots in four RAMs (by beat and by writer), inbound, full and poison state, byte ranking
   * - Response unit
     - ``cha_response``
     - Per-port response and data queues toward the requesters
   * - Region control
     - ``cha_region_ctrl``, ``cha_sf_walk``, ``cha_regs``, ``cha_error_log``
     - Region state machines, the filter walk, APB4 registers, the error log and the interrupt

The request pipeline
--------------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Where
     - Work
   * - 0
     - port
     - the host request is taken into the port register, or the region request passes the gate, epoch and credit checks and enters the region FIFO
   * - 1
     - ingress
     - instance, window and opcode checks, round-robin among the five sources
   * - 2
     - tracker
     - ``ing_trk_req_c2`` is allocated an entry and compared with every valid entry's line
   * - 3
     - filter
     - ``trk_sf_lkp_c3`` is accepted and the filter set is read
   * - 4
     - filter
     - tags of 16 ways and the victim buffer are compared
   * - 5
     - filter
     - the decision table runs and the row is written back
   * - 6
     - tracker
     - ``sf_trk_dec_c6`` (registered) starts the entry's actions; a memory read goes to the memory interface
   * - 7
     - memory interface
     - AR is valid (empty read queue)

A request that hits the CAM joins the tail of its line's wait list in cycle 2 and
does not take a lookup slot. A lookup not accepted in cycle 3 (``sf_trk_lkp_ready_c3``
low) stays pending in the tracker and is offered again.

Ingress to tracker
------------------

``ing_trk_req_valid_c2``, ``ing_trk_req_c2`` (``cha_ing_req_t``) and ``trk_ing_req_ready_c2``.
One checked request a cycle. ``error`` is ``ERR_NONE`` for a good request, otherwise
the tracker allocates an entry that skips the lookup and answers with an error
completion (or error data for a read) through the response unit. ``trk_ing_req_ready_c2``
comes from a register and is described under The tracker pool.

``trk_ing_alloc_idx_c2`` names the entry that a request handed over in the same
cycle takes. The ingress writes the request's ``txn_id`` into its transaction-ID
table at that index in the handover cycle, and the memory interface reads the
table for the R and B error records. ``trk_ing_no_requester`` has a bit set for
every entry that a walk transaction or a victim starts on in the cycle, and the
ingress writes 0 into the table for it. A handover from a port that has failed is
dropped by the tracker, and its table write lands on a free entry, which the
next start on that entry writes again.

Inbound responses, ``ing_rsp_valid_q`` and ``ing_rsp_q`` (``cha_ing_rsp_t``), one a
cycle, go to the tracker (``RSP_ACK``) and to the snoop engine (``RSP_SNP_ACK``,
``RSP_SNP_ACK_DATA``). Both always accept. Each checks that the named tracker
expects the response from that port and reports a protocol error otherwise.

Inbound data beats are written to the data buffer by the ingress on two
streams, one per beat number (``ing_dbuf_wr_valid_q[beat]``, ``ing_dbuf_wr_q[beat]``
and one ``dbuf_ing_wr_ready_q`` for both). The ingress forwards a beat only if
``trk_ing_dat_expect[slot]`` with ``trk_ing_dat_port[slot]`` (requester data after a
data request) or ``snp_ing_dat_expect[slot]`` with ``snp_ing_dat_port[slot]`` (snoop
or recall data) names the sending port and the slot has not yet taken a beat
with that beat number. Other beats are dropped and logged as unexpected data.
Because the tracker and the snoop engine count a beat only when the data buffer
reports it, the ingress keeps its own bit per slot and beat number, set from the
write register pair and cleared in any cycle in which neither flag of the slot
is high, and compares the held beat with the write register for the beat passed
in the cycle before. Each port holds one beat in its input register, and each stream
picks round-robin among the ports whose held beat has its beat number, so two
beats from different ports can leave the ingress in one cycle. The two winners
load one register pair, which the data buffer takes as a whole.

The data buffer reports every inbound beat written, per bank, on
``dbuf_in_beat_valid_q[beat]`` and ``dbuf_in_beat_slot_q[beat]``. The tracker and
the snoop engine count the beats of each slot from both banks. The data buffer
never reports one slot in both banks in the same cycle (see Data buffer
organization).

Tracker and snoop filter
------------------------

``trk_sf_lkp_c3`` (``cha_lookup_t``) carries the tracker entry, its opcode and port,
the line, and for ``LKP_WALK`` the region being walked. Only the head of a
line's wait list looks up. The filter returns one decision per accepted lookup on
``sf_trk_dec_valid_c6`` and ``sf_trk_dec_c6`` (``cha_decision_t``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning for the tracker entry
   * - ``park``, ``park_slot``
     - the line is in victim slot ``park_slot``; do nothing until that slot frees, then look up again
   * - ``alloc_wait``
     - a victim slot was needed and none was free; the filter has queued the entry and wakes it with ``sf_trk_wake_valid_q`` and ``sf_trk_wake_trk_q``, then it looks up again
   * - ``snoop_host``
     - send a snoop-invalidate to the host
   * - ``recall``, ``recall_region``
     - send a recall to that region
   * - ``read_mem``
     - read the line from memory now, in parallel with any snoop
   * - ``data_request``
     - once every snoop and recall is answered, send data-request-and-complete and wait for two data beats from the requester
   * - ``send_data``, ``grant``
     - once every snoop, recall and memory read is answered, send the slot's data to the requester with ``grant``
   * - ``send_comp``, ``grant``
     - send a completion with ``grant`` (``GRANT_NONE`` for evicts and stale writebacks)
   * - ``write_mem``
     - copy the slot to the writeback buffer before the end; the tracker also does so whenever a snoop or recall answer carried dirty data
   * - ``wait_ack``
     - wait for the requester's completion acknowledge
   * - ``poison``
     - the line was lost with a failed region; data sent or written is fully poisoned

At most one of ``snoop_host`` and ``recall`` is set, because a line is never held by
the host and a region at once. The filter row is updated at decision time.

When a decision moves a valid entry out of the RAM, ``sf_trk_vic_valid_c6`` and
``sf_trk_vic_c6`` (``cha_victim_rec_t``) give the tracker the victim record, which
starts on an entry of the pool as described under The tracker pool. The victim
entry finds the line's decided transaction by a CAM search, waits for it to end,
recalls the owner or snoops the host as the record says, writes dirty data to
memory, and then frees the slot with ``trk_sf_vic_free_valid_q`` and
``trk_sf_vic_free_slot_q``. The tracker wakes the
entry parked on that slot. The filter checks in the decision stage that a slot it
parks a request on is still valid and holds the line, including a free in the
same cycle, and otherwise sends the request back with ``alloc_wait`` low and
``park`` low and no actions, which the tracker treats as a replay.

The walk reads a set with ``walk_sf_rd_valid``, ``walk_sf_rd_set`` and
``sf_walk_rd_ready``, and gets the row on ``sf_walk_row_valid`` and ``sf_walk_row``
(``cha_walk_row_t``). The filter raises ``sf_walk_contend_c3`` in every cycle in
which the tracker offers a lookup that is not a walk transaction's, and the walk
paces its set reads and spawns on it as described under The drain budget. It
spawns one tracker transaction per owned line
(``walk_trk_spawn_*``), which is an ordinary member of the line's wait list with
opcode ``OP_WALK``. The tracker pulses ``trk_walk_spawn_done`` when one ends.

The decision stage also reports, on ``sf_walk_own_valid_c6`` and
``sf_walk_own_c6`` (``cha_spawn_t``), every decision that writes an entry owned
by the region that sent the request. In practice this is every granted
read-own. The walk keeps the report only for a region whose ``rcm_walk_handoff``
bit is set, as described under Region control.

The tracker pool
----------------

Every tracker entry can hold a request (or its error answer), a walk
transaction or a victim. The entry number is the data buffer slot, the ARID and
the ``trk_id`` of every message of the transaction. Requests and walk
transactions together hold at most ``REQUEST_LIMIT`` entries, and the other
``VICTIM_RESERVE`` entries are free or hold victims.

.. list-table::
   :header-rows: 1

   * - Size
     - ``NUM_TRACKERS``
     - ``NUM_VICTIMS``
     - ``REQUEST_LIMIT``
     - ``VICTIM_RESERVE``
     - ``ALLOC_FIFO_DEPTH``
   * - product
     - 64
     - 24
     - 48
     - 16
     - 64
   * - formal (``CHA_FORMAL_SIZE``)
     - 4
     - 1
     - 3
     - 1
     - 4

The product limit equals ``MEM_READS``, so every request can have its memory
read in flight at once. A reserve as large as the victim buffer would leave
requests 40 entries. Walk transactions count against the limit, because the
walk alone may hold 16 entries and would otherwise take the whole reserve. At the formal size the reserve covers the
one slot, so a victim never waits for an entry.

Allocation
~~~~~~~~~~

Two entries are picked one cycle ahead and held in registers. The picks are
made from the entries that are free in the next cycle, which are the entries
free now and not started in this cycle, and the entries ending in this cycle.
The victim pick is the highest-numbered of them and the request pick the
lowest. ``N`` below is the number of entries held by requests and walk
transactions in the next cycle, counting this cycle's starts and ends, and
``F`` is the number of free entries.

.. list-table::
   :header-rows: 1

   * - Pick
     - Valid in the next cycle when
   * - request (``request_ok_q``, ``alloc_idx_q``)
     - ``N < REQUEST_LIMIT``, and either ``F >= 2``, or ``F = 1`` and the victim-start queue will be empty
   * - victim (``victim_ok_q``, ``victim_idx_q``)
     - ``F >= 2``, or ``F = 1`` and the request pick is not valid

A freed entry therefore goes to a queued victim before a request or a walk
spawn, and the two picks never name the same entry. ``trk_ing_req_ready_c2`` is
the request pick's valid bit while the ingress has the insertion turn, and
``trk_walk_spawn_ready`` is the same bit while the walk has it. The walk takes the
turn in the cycle after it offered a spawn that was not taken, as before. Both
readies come from registers. A request from a failed port that is handed over
is dropped and takes no entry.

Victim starts
~~~~~~~~~~~~~

At most one victim starts per cycle. Victim records that find no entry wait in
the victim-start queue, in the order in which they were made. The queue has
``NUM_VICTIMS`` entries, one for every slot, since a slot is named by at most
one record. In every cycle:

#. If the queue holds a record and the victim pick is valid, the head starts on
   the victim pick.
#. If the queue is empty, a record on ``sf_trk_vic_valid_c6`` starts on the
   victim pick in the same cycle, which is the path of an unloaded home.
#. Otherwise the record joins the tail of the queue.

A start writes the entry's line, the port to recall or snoop and the slot, and
the victim entry runs its CAM search in the next cycle. A search that starts
late is still correct, because no transaction on the victim's line can decide
while the line is in the victim buffer: a lookup of the line parks on the slot.

A victim made with no free entry goes through these cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``t``
     - The record arrives and joins the queue. The filter already holds the slot, so a lookup of the line parks on it, and the owner region counts as busy in ``trk_rcm_busy``.
   * - ``u``
     - Some entry ends (its end is granted).
   * - ``u + 1``
     - The entry is in its done cycle and counts as free for the picks. If it held a victim, its slot is freed on ``trk_sf_vic_free_valid_q``.
   * - ``u + 2``
     - The victim pick names the entry and the queue head starts on it.
   * - ``u + 3``
     - The entry holds the victim, the CAM search runs and ``trk_dbuf_clear`` pulses for the entry.

A record joins the queue only when no entry was free in the cycle before, so
every entry is taken, at least ``VICTIM_RESERVE`` of them by victims, and at
most ``NUM_VICTIMS - VICTIM_RESERVE`` records are queued. Each running victim
hands its entry to the queue head one cycle after its slot is freed. The start
wait is therefore at most one victim run time plus one cycle, and the
interface specification builds the victim bound on it (Victim bound).

Victim ends are granted one per cycle, round-robin over the entries that hold
victims, because the free pulse carries one slot. Walk ends are granted one per
cycle over the entries that hold walk transactions. Other entries end without
arbitration.

Failure, quiesce and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

A queued record that names a region keeps that region busy, so a quiesce does
not isolate a region while a victim of it waits for an entry. A queued victim
whose owner fails starts as usual, finds its recall target failed and writes
the line to memory poisoned, as a running victim does. The evict lookup of a
failed region's read-own parks on the slot when its line has become a victim.
One cycle after that park, the queued record of the slot loses the region as
owner and a running victim drops its recall of the region, so the line is not
poisoned. A reset empties the queue and frees every entry.

The allocation FIFO
~~~~~~~~~~~~~~~~~~~

Only requests allocate filter entries, so at most ``REQUEST_LIMIT`` live
requests wait in the allocation FIFO. Its depth stays ``NUM_TRACKERS``. A
request of a failed region is cancelled in place and popped only when it reaches
the head, while its tracker entry is reused at once, so cancelled entries can
fill the rest of the FIFO and, after several failures, all of it. A request
that finds the FIFO full gets an empty decision and looks up again. The bound
checker counts the time from such a decision to the next as a victim-caused
wait.

Checks
~~~~~~

The tracker's checker asserts that requests and walk transactions never hold
more than ``REQUEST_LIMIT`` entries, that the victim-start queue never takes a
record while full, and that a request pick beside a queued victim comes with a
victim pick. It covers the queue non-empty, the queue holding
``NUM_VICTIMS - VICTIM_RESERVE`` records, and a request end in the same cycle as
a victim end while the queue is non-empty. The bound checker of the victim wait
times the start wait, run time, slot hold time and request wait in every test.
``victim_fifo_wait`` queues victims for entries while the victim answers are
held, but there requests and victims take the entries in turn, so the queue
does not reach ``NUM_VICTIMS - VICTIM_RESERVE`` records.

Tracker and snoop engine
------------------------

``trk_snp_cmd_valid`` and ``trk_snp_cmd`` (``cha_snp_cmd_t``) queue a snoop-invalidate
(host port) or recall (region port) for a tracker. ``snp_trk_port_ready[port]``
says that port's queue has room. The engine collects the answer and, when the
acknowledge and any data beats are in, pulses ``snp_trk_done[trk]`` with
``snp_trk_dirty[trk]`` high if data came. ``snp_trk_lost[trk]`` pulses instead when the
region failed before answering. The tracker drives ``trk_snp_wait_valid[trk]`` and
``trk_snp_wait_region[trk]`` while the entry waits on a region for anything else
(write data, acknowledge), and the engine runs the programmed timeout for every
entry that waits on a region, expiring with ``snp_rcm_expire[region]``.

Answers at a failure
~~~~~~~~~~~~~~~~~~~~

The ingress decides the isolation gate of a region's answers and data beats in
the cycle in which the port takes them, and the result travels with the message
in its holding register. A message taken in the cycle before the expiry
therefore goes on after the region has failed, while one taken in the expiry
cycle or later is dropped at the holding register and counted in
``DROP_ISOLATED``. ``ing_region_held[region]`` is high while an answer or beat of
the region that passed the gate still waits in a holding register.

A message that passed the gate can still be on its way when the region fails. It
may wait for the response or beat arbitration, and a beat then passes the write
register, the inbound FIFO of the data buffer and the beat report before the
engine sees it. The engine therefore declares a recall of a failed region lost
only after ``FAIL_GRACE`` (8) cycles of the failure in which
``ing_region_held[region]`` is low, and until then it still matches the region's
answers. A recall whose answer and beats were all taken before the expiry
completes normally, with its data kept and unpoisoned. A recall that misses a
message is declared lost after its taken beats have been written, so the poison
that ``snp_trk_lost`` raises on the slot comes after every inbound write and
covers the whole line. Without the grace, a beat written in the cycle of the
poison would clear the poison of the words it writes. The tracker's grace for
requester data and acknowledges has the same length and also waits while
``ing_region_held`` is high.

From a holding register, an answer reaches the engine in 1 cycle and a beat in 3
when the data buffer takes it at once, so the grace leaves room for short stalls
of the inbound FIFO. A recall that was never answered is declared lost 8 cycles
after the expiry, which delays the lost-line copy and the scrub by as much. With
``TIMEOUT`` at 300, ``make sim TEST=timeout_recall_beats SEED=1`` finds the expiry
306 cycles after the recall is presented: an answer and beats taken up to cycle
305 complete the recall, and a beat taken in cycle 306 is dropped and the line is
lost.

Tracker, memory interface and data buffer
-----------------------------------------

``trk_mem_rd_*`` (``cha_mem_rd_t``) issue a read for a tracker, whose number is the
ARID and the data buffer slot. The memory interface writes R beats into the slot
through ``mem_dbuf_wr_*`` and pulses ``mem_trk_rd_done_*`` on the last beat, with
``error`` set for an RRESP error. ``trk_mem_wr_*`` (``cha_mem_wr_t``) copy a slot into
the writeback buffer: the memory interface reads both beats through
``mem_dbuf_rd_*`` and pulses ``mem_trk_wr_done_*`` when the copy is complete, after
which the slot may be reused. ``poison`` sets every poison bit of the line.

``trk_dbuf_clear[slot]`` clears a slot's byte-valid and poison state when the entry
is allocated. ``trk_dbuf_poison[slot]`` marks every byte of a slot valid and every
word poisoned. The tracker raises it when a decision says ``poison`` (the line was
lost with a failed region), before any requester data can land, so that later
writes follow the poison rule below instead of being overridden by a blanket
poison at the memory write. A slot's bytes are ranked: inbound data (snoop, recall and requester
data) always writes its enabled bytes, memory data writes only bytes not yet
valid. For poison, a write that is not poisoned clears a 64-bit word's poison bit
only if it writes all eight bytes of the word, and otherwise the bits are ORed.

Data buffer organization
~~~~~~~~~~~~~~~~~~~~~~~~

Each beat of a slot is kept in two RAMs, one written only by inbound data from
the ingress and one written only by memory read data. Each writer therefore has
its own write port in both beat banks, and memory data never waits for inbound
data or the reverse. A read takes one slot and beat from both RAMs of that
beat's bank at the same address. A byte mask in flops, set by inbound writes,
then selects each byte: the inbound RAM's byte where inbound data has written
it, and the memory RAM's byte otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - RAM
     - Size
     - Written by
     - Write mask
   * - inbound, beat 0 and beat 1
     - 64 x 256 bits each
     - ingress beats with that beat number
     - the beat's byte enables
   * - memory, beat 0 and beat 1
     - 64 x 256 bits each
     - R beats with that beat number
     - the bytes that memory fills (below)

.. list-table:: State in flops, per slot and beat
   :header-rows: 1
   :widths: 18 10 72

   * - State
     - Bits
     - Use
   * - inbound
     - 32
     - bytes written by inbound data, which select the inbound RAM at a read
   * - full
     - 1
     - memory data has filled every other byte, or ``trk_dbuf_poison`` marked the line
   * - poison
     - 4
     - one bit per 64-bit word
   * - read error
     - 1 per slot
     - memory returned an error for the slot's read

Memory writes whole beats (or none, for a read error), so a beat's valid bytes
are its inbound bytes, or all 32 once it is full. The four RAMs hold 65,536 bits
in 16 ``fakeregfile_64x64`` macros, against 32,768 bits in 8 macros with one RAM
per beat. The flops hold 4,800 bits, against 4,672 when a byte-valid mask stood
in place of the inbound mask and full bit. ``trk_dbuf_clear`` clears all of a
slot's state.

The ingress pairs wait in a FIFO of two pairs. In every cycle each beat of the
head pair is written to the inbound RAM of its bank, and the memory beat to the
memory RAM of its bank. The pair leaves the FIFO when both of its beats are
written, and a beat already written is marked so that it is not written again.
The next pair therefore never overtakes the head, and each port's beats land in
the order the port sent them. A write is held for a cycle in two cases:

* A reader asks for the same slot and beat in that cycle, because the macros
  return undefined data for a read of the word being written. This holds a memory
  write or an inbound write.
* Both beats of the head pair name the same slot and beat 0 is not yet written.
  Beat 1 then waits for the next cycle, so that the tracker and the snoop engine
  see at most one beat of a slot per cycle.

Neither case arises from the design's own flows. The tracker reads a slot only
after the beats and the memory read it waits for have been reported, and a slot
expects data from one port at a time, so both holds are safety interlocks. The data buffer
unit testbench reaches them by driving the ports directly.

Memory data fills only the bytes that are neither valid in the slot nor written
by an inbound write to the same slot and beat in the same cycle, and none of a
slot poisoned in that cycle. Its poison enters only the words in which it fills
a byte. The two writes of such a cycle touch disjoint bytes, so the slot ends as
it would with the inbound write first. This is the rule of the interface
specification, under Memory errors and poison, for data that arrives in the same
cycle.

The memory interface reads both beats of a slot, one a cycle, to copy the line
into the writeback buffer, and every W beat is read from the data buffer once in
this way. The response unit reads the beats it sends to requesters, one a cycle.
When both readers ask for the same bank in one cycle, the copy read wins, so
``dbuf_mem_rd_ready`` is always high and W never waits for a response read. The
copy reads beat 0 and beat 1 of a line in consecutive cycles and starts the next
line's beat 0 in the cycle after, so while it streams it holds each bank every
second cycle. A response read that loses therefore gets the bank in the next
cycle, and then the two readers are in opposite banks until the response
reader's next line starts. A response read waits at most one cycle per line.
The two readers can meet only in bank 0. A response read of beat 1 follows its
beat 0, which was granted in the cycle before, while the copy reads bank 0 in the
cycle before each of its beat 1 reads.
Alternating wins would cost the copy a cycle whenever a response line starts in
its phase after a gap, which keeps the copy near 0.86 reads a cycle with
response lines spaced by one idle cycle.

Read data returns one cycle after the read. The inbound, full and poison bits
are captured in the read cycle, and the bytes are chosen after the RAM outputs.

The table gives the accesses per cycle with R at its 90% target and two inbound
beats a cycle, the most the ingress delivers.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Access
     - Demanded per cycle
     - Offered per cycle
   * - memory writes
     - 0.9 (one per R beat)
     - one write port per bank in the memory RAMs, never shared
   * - inbound writes
     - up to 2 (one per bank)
     - one write port per bank in the inbound RAMs, never shared
   * - copy reads for W
     - up to 1 (one per W beat)
     - two read ports, one per bank, shared by both readers, with the copy first, so 1
   * - response reads
     - up to 1 (0.9 for read data at the R target)
     - the bank the copy leaves free, so 1 less at most one cycle per line
   * - all reads
     - up to 2
     - 2

With one RAM per beat, each bank's one write port took half of both writers'
beats, 0.95 writes a cycle at these rates, and every cycle in which both writers
had a beat for the same bank cost one of them a cycle.

Inbound streams in a loaded drain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a loaded dirty drain the draining region sends recall data at up to one beat
a cycle, and the running regions send their write data beside it. A single
inbound stream of one beat a cycle set the drain at about 9,700 cycles, with W
carrying a beat in 94% of them. With one stream per beat number the ingress
delivers two beats a cycle, more than the drain's one beat and the running
regions' write data together, so W becomes the limit, as the interface
specification shows under Write bandwidth of a loaded drain. The figures below
come from ``make sim TEST=drain_loaded SEED=1``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Count during the drain
     - Value
   * - drain
     - 7,798 cycles
   * - W beats
     - 7,788 (0.999 a cycle)
   * - cycles with two inbound writes
     - 2,985
   * - writes held by a read, pair beats held for a shared slot
     - 0, 0

Once W is the limit, the share of W between the drain and the running regions is
set where copies enter the writeback buffer. The tracker alternates walk copies
and other copies while both wait (see The drain budget), so the drain takes about
half of W when the others have writes waiting.

Tracker and response unit
-------------------------

``trk_rsp_cmd_valid`` and ``trk_rsp_cmd`` (``cha_rsp_cmd_t``) queue one message a cycle
for a port: a completion (``RSPK_COMP``), a data-request-and-complete
(``RSPK_DATAREQ``) or the slot's line as two data beats (``RSPK_DATA``).
``rsp_trk_port_ready[port]`` says the port's queues have room for one more command
of any kind, so a blocked port never holds up another. The tracker counts the
response as sent when the command is taken. For a region's read-own,
``rsp_trk_dat_sent_q`` also reports by slot, one cycle later, each data beat that the
region's port accepted, and a failure of the region decides from it whether the
region ever held the line. ``rsp_trk_datareq_sent_q`` likewise reports each
``RSP_COMP_DATAREQ`` that a region's port accepted, and a failure cancels a
write-partial whose data request the region never took. An error command sends an error completion, or two
beats of error data with every poison bit set, without reading the buffer.

Region control
--------------

``rcm_state`` gives each region's state. The ingress accepts region input only in
``REGION_ACTIVE`` and ``REGION_QUIESCING``, and returns credits only in
``REGION_ACTIVE``. ``rcm_epoch`` moves on at every enable and at the isolation
that ends a quiesce. ``rcm_credit_refill`` pulses in the cycle in which an
enable's epoch first appears, and the ingress then returns the full credit count.
``rcm_failed`` is high while a region is failed. A region's outbound queues present nothing while it is isolated or
failed, and are emptied on failure. Idle and busy vectors from the ingress,
tracker, snoop engine and response unit let the region controller decide when a
quiescing region may be isolated.

Region credits
~~~~~~~~~~~~~~

Each region port (``cha_ingress_region_port``) keeps three counters of up to
``REGION_CREDITS``: the credits the region holds, the enable's pulses still owed,
and the pulses owed for requests that left the FIFO. A credit pulse goes out
while the region is active and either owed counter is above zero, and the
enable's pulses go first. Only a pulse for a request that left the FIFO adds to
the held count. Leaving the active state clears both owed counters.

The held count is loaded with ``REGION_CREDITS`` by ``rcm_credit_refill`` and
forced to zero while ``rcm_state`` is ``REGION_ISOLATED`` or ``REGION_FAILED``. Both act on the value a
request is checked against in the same cycle, ahead of the register, so an
arrival in the first cycle of an enable's epoch sees the full count and an
arrival in the isolation or expiry cycle meets a zero count behind a closed gate. A request that passes
the gate and epoch checks is pushed only if that value is above zero and the
FIFO has room, and it lowers the count at the end of the cycle. Otherwise it
raises ``ing_reg_credit_drop`` and a record on the region's request lane. The
value also drives ``CREDIT_COUNT``.

The held count, the FIFO's entries and the owed returns add up to at most
``REGION_CREDITS`` at all times, because each moves one credit from one to the
next and the enable loads the count only when the FIFO is empty (an isolated
region's FIFO has drained, and a failed region's FIFO is flushed). A request
that finds the count above zero therefore finds room, and the room check never
decides alone. The ingress checker asserts the sum (``a_count_conserved``).

Quiesce and the walk
~~~~~~~~~~~~~~~~~~~~

A quiesce runs in two steps. After the command, region control waits until the
region's ingress FIFO and stage ``c2`` are empty (``ing_rcm_idle``) and no
tracker holds a request of the region (``trk_rcm_busy`` low). It then pulses
``rcm_walk_join`` and sets ``rcm_walk_handoff`` for the region, which stays set
until the region leaves the quiescing state. The walk starts the region's pass
at the first set not yet read and ends it when it has read every set once.

At the join no request of the region is undecided, so every line the region has
won so far is in the filter RAM or the victim buffer before the walk reads its
first set. A line in the victim buffer is recalled by its victim entry, queued or
running, and a filter entry is found by the pass. Only the requests that the region sends after the join
with the credits it still holds can make it an owner again. The ingress returns
no credit while the region is quiescing and takes a request only against the
region's credit count, which cannot rise until the next enable. There are
therefore at most ``REGION_CREDITS`` such requests per quiesce, also from a
region that sends requests without credits.

Each of these read-owns is handed to the walk at its decision. The walk queues
the line and its region in the hand-off FIFO (``HANDOFF_DEPTH`` entries, which is
``NUM_REGIONS * REGION_CREDITS``, one for every credit of every region) and
spawns an ``OP_WALK`` transaction for it, ahead of the row spawns and under the
same in-flight limit. The spawned transaction joins the line's wait list behind
the read-own, which is still in its tracker because it waits for memory data and
the acknowledge. It looks up only when the read-own has ended, and it recalls
the line only if the line is still owned by the region at that lookup, like
every walk transaction. The pass is never repeated.

The region's walk is done (``walk_rcm_done``) when its pass has ended, its
hand-off FIFO entries have all been spawned, none is arriving in this cycle, and
every hand-off it spawned has ended. The tracker reports the end of a walk
transaction without naming its region, so the walk tracks hand-offs as it
tracks the end of a pass: a region with spawned hand-offs, no queued ones and no
pass running raises the spawn barrier, no walk transaction is spawned, and the
region's hand-offs count as ended when no walk transaction is in flight. A
hand-off that arrives after the region's pass has ended clears its done state
again. Region control isolates the region when the walk is done for it, no
tracker is busy with it, and its ingress, snoop and response queues are idle.
The ingress counts a request entering the region's FIFO in that cycle as busy,
so the new epoch never strands a request sent with a held credit.

The following cases were checked against this rule.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A read-own decides before the quiesce command, or after the command but before the join
     - The join waits for its tracker to end, so its entry is in the RAM when the pass reads the set. It is not handed off.
   * - A read-own decides in the same cycle as the walk's read of its set, or one cycle before or after
     - The walk's row takes decisions made up to the cycle before its own decision stage, through the RAM bypass and the forwarding register. The read-own decides after the join, so it is also handed off. The line may be spawned twice, and the second transaction finds it no longer owned and does nothing.
   * - A read-own decides after the walk has passed its set, or after the pass has ended
     - It is handed off and recalled behind the read-own. Isolation waits for that recall.
   * - Another request to the line is queued behind the read-own when the hand-off arrives
     - The spawned transaction joins the wait list behind it. The other request recalls the line, and the spawned transaction finds it not owned by the region.
   * - The read-own parks on a victim slot or waits for a slot
     - It is not handed off until the lookup that decides it.
   * - The region fails with hand-offs queued
     - The hand-offs are kept and spawned. A walk transaction of a failed region writes the line to memory poisoned if the region still owns it, as the scrub does. The scrub's done state waits for them as it waits for the pass.
   * - A second region quiesces while the first has hand-offs queued
     - Both regions share the FIFO. Neither can hold more than ``REGION_CREDITS`` entries, so the FIFO never refuses a hand-off.

The walk's checker asserts that no hand-off ever meets a full FIFO
(``a_handoff_room``).

The drain budget
~~~~~~~~~~~~~~~~

A drain of 2,048 owned lines needs 512 set reads and 2,048 walk lookups, 2,560
lookup slots in all. At most ``WALK_LIMIT`` (16 after reset) walk transactions
are in flight, each holding a tracker entry under the request limit. With the other regions idle, the
walk spawns at most one transaction every second cycle, because the tracker
gives its insertion slot to the walk and to the ingress in turn. The drain
therefore takes at least 4,096 cycles, and the rest is the round trip of the
last recalls. Each read-own handed off during the quiesce adds one walk
transaction and one recall round trip rather than a pass.

While other sources use the filter, the walk is paced. Pacing is on in a cycle
with ``sf_walk_contend_c3`` high and for ``PACE_HOLD`` (8) cycles after the last
such cycle. While it is on, the walk starts at most one set read or spawn in a
cycle and none in the cycle after one, so set reads and spawned lookups together
take at most every second lookup slot. The hold keeps the walk paced through the
short gaps between the other sources' lookups. A walk that also fills those gaps
takes well over half of the slots: with a hold of one cycle, ``drain_loaded_clean``
(seed 1) drained in 4,459 cycles, the walk took 0.57 of the slots and the running
regions kept only 61%. A hold of 4 cycles gave 5,080 cycles and 71%, and holds
of 8 and 16 cycles gave 5,171 cycles and 63.5% to 64.9%, measured before the two
inbound streams.

A set read that the filter has not yet taken stays valid, and no spawn starts
beside it. While fewer than ``ROW_AHEAD`` (2)
rows are read or queued, a set read goes before a spawn, and otherwise a spawn
goes first. With the other regions idle, pacing is off and the walk runs as
above.

Pacing counts the walk's starts, not its slots in the filter. A spawned lookup
reaches the filter two or more cycles after its spawn, so a set read and a
spawned lookup can still take two slots in a row, but over a drain the walk
takes half of the slots (2,560 of the 5,169 cycles of ``drain_loaded_clean``,
seed 1). A loaded clean drain therefore takes about 2 x 2,560 = 5,120 cycles,
and the running regions get the other half of the lookups. The
walk's checker asserts that a paced walk starts no two set reads or spawns in
one cycle or in two cycles in a row, and that it starts one in the cycle after
a gap whenever it has a line to spawn and room for it.

With dirty lines each line needs two W beats, and under load the drain is set by
W rather than by lookup slots. The walk starts about 0.33 set reads or spawns a
cycle (2,560 in the 7,798 cycles of ``drain_loaded``, seed 1), well below the
paced rate, and its in-flight limit sets how many recalls wait for their copies.
The tracker issues copies to the writeback buffer in turns while both walk
transactions and other transactions have one waiting: a walk copy, then another,
and so on. With plain round-robin over the entries the walk's copies took most of
W, the drain ended at 7,356 cycles (seed 1), and the running regions kept 59.9%
to 61.3% of their throughput, below 60% in ``drain_loaded_stress``. The write
bandwidth that both loaded targets need together is given in the interface
specification, under Write bandwidth of a loaded drain. For ``drain_loaded`` the
table also gives the fraction of the drain's cycles in which W carried a beat,
from the test's own count of W beats.

The following figures were measured with ``make sim TEST=<test> SEED=<seed>``
at the reset settings. ``make test`` runs seed 1 of each test and seeds 2 and 3
of ``drain_loaded_clean``. The loaded tests report the throughput kept by
regions 1, 2 and 3 during the drain.

.. list-table::
   :header-rows: 1
   :widths: 28 8 16 24 24

   * - Test
     - Seed
     - Drain (cycles)
     - Throughput kept
     - Target
   * - ``drain``
     - 1, 2, 3
     - 4,130
     - other regions idle
     - within 6,000 cycles
   * - ``drain_clean``
     - 1, 2, 3
     - 4,120
     - other regions idle
     - within 6,000 cycles
   * - ``quiesce_read_own_behind_walk``
     - 1, 2, 3
     - 4,149
     - other regions idle
     - within 6,000 cycles
   * - ``drain_loaded_clean``
     - 1
     - 5,169
     - 63.1%, 64.3%, 63.9%
     - 6,000 cycles and 60%
   * - ``drain_loaded_clean``
     - 2
     - 5,167
     - 62.9%, 63.3%, 62.5%
     - 6,000 cycles and 60%
   * - ``drain_loaded_clean``
     - 3
     - 5,158
     - 62.2%, 62.6%, 62.8%
     - 6,000 cycles and 60%
   * - ``drain_loaded``
     - 1
     - 7,798 (missed), W 99.87%, W bound 7,153
     - 66.0%, 66.2%, 66.1%
     - 6,000 cycles and 60%
   * - ``drain_loaded``
     - 2
     - 7,883 (missed), W 99.98%, W bound 7,047
     - 65.3%, 65.9%, 66.2%
     - 6,000 cycles and 60%
   * - ``drain_loaded``
     - 3
     - 7,860 (missed), W 99.92%, W bound 6,998
     - 65.3%, 64.9%, 65.0%
     - 6,000 cycles and 60%
   * - ``drain_loaded_stress``
     - 1
     - 8,227 (bound 7,623)
     - 65.4%, 65.4%, 65.3%
     - 60%, drain reported against its bound
   * - ``drain_loaded_stress``
     - 2
     - 8,228 (bound 7,451)
     - 67.1%, 67.1%, 67.0%
     - 60%, drain reported against its bound
   * - ``drain_loaded_stress``
     - 3
     - 8,227 (bound 7,718)
     - 64.4%, 64.4%, 64.3%
     - 60%, drain reported against its bound
