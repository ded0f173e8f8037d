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

Arrays
------

Miss table
----------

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
until its home port takes it. A home port takes a line when it loads beat 0,
and the next read for that home starts in the same cycle, so the lines of one
home can leave one every two cycles while no recall reads the RAM. An error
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
their event. The events output counts writebacks and evicts sent, error answers
and timeouts reported in each cycle.

Home ports
----------

``cha_rc_home`` holds one ``cha_rc_home_port`` for each home and the recall
picker in front of the pipeline. Every output toward a home comes from a flop,
and every ready toward a home depends only on state, so no path runs from a
home's inputs to its outputs.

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
* empties the recall queue and the answer buffer;
* takes no acknowledge and no writeback data in that cycle;
* logs ``RC_ERR_ABORT`` with the new epoch in the record's ID.

Messages already in the output registers, including beat 1 of a line whose beat
0 has been loaded, still leave. They carry the old epoch, and a home with a new
epoch drops them.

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
#. beat 0 of the writeback line offered by the writeback table.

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
