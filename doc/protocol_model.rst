Protocol models
===============

The coherence protocol of the home agent and its lookup pipeline are checked
with two Murphi models before and beside the RTL. The message-level model
(``model/cha_protocol.m``) plays the host, two regions and the home against
each other with messages on separate channels, and checks ownership, data,
answers and progress. The pipeline model (``model/cha_pipeline.m``) steps the
tracker CAM, the filter lookup pipeline, the victim buffer and the allocation
FIFO cycle by cycle. Both are checked exhaustively by rumur at small sizes,
and each has cover statements that show the races it is meant for are
reached. Where a model had to settle something that the architecture left open, the
choice is listed below and is binding for the RTL and the reference model.
A third model (``model/cha_rc_protocol.m``) checks the region cache's side of
the protocol, with its pipeline and tables, against the home's rules. It is
described under Region cache model.

Running the models
------------------

Run ``make model``. It calls ``model/run.sh``, which turns each model into C
with rumur, compiles it with ``cc -O2 -mcx16`` and runs it, with every product
in ``build/model/``. The script prints the number of states and the run time
of every configuration and exits non-zero if any configuration finds an error
or cannot be built. It is not part of CI. You can select configurations with
``RUNS`` (for example ``RUNS=cha_protocol_victims bash model/run.sh``) and the
checker threads with ``THREADS`` (default 8). An optional first argument names
the build folder.

A configuration is the model with some constants overridden. The script
writes the changed copy next to the checker, so a counterexample trace in
``build/model/NAME.log`` refers to ``build/model/NAME.m``. A run whose name
starts with ``no_`` takes one rule of the design out and passes only if the
checker then reports the error listed for it in the script. These runs show
that each property can fail and that each rule is needed. A cover of a
feature that a configuration leaves out (failure in ``victims``, for
example) is met trivially.

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 34 16 14 36

   * - Run
     - States
     - Check time
     - Result
   * - ``cha_protocol_victims``
     - 604,292
     - 11 s
     - no error, 12 covers hit
   * - ``cha_protocol_regions``
     - 4,662,758
     - 51 s
     - no error, 12 covers hit
   * - ``cha_protocol_victim_fail``
     - 5,619,338
     - 55 s
     - no error, 12 covers hit
   * - ``cha_protocol_no_read_own_recall``
     - 2,643
     - 0 s
     - expected error found
   * - ``cha_protocol_no_outbound_drain``
     - 12,267
     - 0 s
     - expected error found
   * - ``cha_pipeline_base``
     - 291,802
     - 40 s
     - no error, 5 covers hit
   * - ``cha_pipeline_no_insert_bypass``
     - 8
     - 0 s
     - expected error found
   * - ``cha_pipeline_no_victim_forward``
     - 3,503
     - 0 s
     - expected error found
   * - ``cha_pipeline_no_park_check``
     - 4,404
     - 1 s
     - expected error found
   * - ``cha_pipeline_no_reserve``
     - 53,030
     - 3 s
     - expected error found
   * - ``cha_pipeline_no_level_wake``
     - 146,577
     - 13 s
     - expected error found
   * - ``cha_rc_protocol_victims``
     - 1,531,809
     - 84 s
     - no error, 10 covers hit
   * - ``cha_rc_protocol_errors``
     - 325,279
     - 17 s
     - no error, 10 covers hit
   * - ``cha_rc_protocol_ways``
     - 1,392,700
     - 66 s
     - no error, 10 covers hit
   * - ``cha_rc_protocol_no_victim_cam``
     - 26,898
     - 1 s
     - expected error found
   * - ``cha_rc_protocol_no_tag_bypass``
     - 2,363
     - 0 s
     - expected error found
   * - ``cha_rc_protocol_no_macro_stall``
     - 8,994
     - 0 s
     - expected error found
   * - ``cha_rc_protocol_no_replay_order``
     - 5,723
     - 0 s
     - expected error found
   * - ``cha_rc_protocol_no_unsent_answer``
     - 186,137
     - 4 s
     - expected error found
   * - ``cha_rc_protocol_no_free_same_cycle``
     - 32,392
     - 1 s
     - expected error found
   * - ``cha_rc_protocol_no_ack_hold``
     - 148,703
     - 5 s
     - expected error found
   * - ``cha_rc_protocol_no_turns``
     - 31,268
     - 1 s
     - expected error found

The figures above were measured by ``make model`` (rumur v2025.02.02, eight
checker threads) on an eight-core machine shared with other jobs. The check
times do not include generating and compiling the checkers, which took
between half a minute and four minutes each, so the whole target took about
13 minutes. Under heavy load from other jobs the ``regions`` check took
170 s, and ``victim_fail`` with the silent drop still in took 418 s, which is
why that configuration leaves the silent drop out. A run that stops at an error reports
a state count that varies from run to run, because the checker threads race
to the first error.

The ``cha_rc_protocol`` rows come from a later ``make model`` of all 22
runs, on the same machine while other jobs kept it at a load average of 30
to 60. That run took 25 minutes in all, and each region cache check took
less than a minute and a half. With two stores in its budget, the region
cache's ``victims`` check took 562 s on four checker threads under the same
load, which is why every region cache configuration allows one store.

Message-level model
-------------------

Contents
~~~~~~~~

The model has one filter set with one way, a victim buffer with one slot and
its victim tracker, and up to two lines, so that each allocation of the second
line makes a victim of the first. Every request to a line joins that line's
wait list in the order the home takes it, and only the head of the list looks
up. A lookup is atomic: it reads the row and the victim buffer, decides,
writes the row back, sends any snoop or recall and reads memory. The
transaction then sends its answer once every snoop or recall is answered,
collects write data after a data request and waits for the acknowledge. It
ends only when all of these are in, and only then can the next request on the
line look up.

.. list-table:: Agents
   :header-rows: 1
   :widths: 20 80

   * - Agent
     - Behaviour
   * - Host
     - MESI cache with one outstanding request per line. Sends read-shared
       and read-unique from Invalid, clean-unique from Shared, writeback from
       Modified and evict from Shared or Exclusive. May drop a Shared line
       silently and store into an Exclusive or Modified line. A line with a
       writeback in flight is still held and is given to a snoop.
   * - Region (two)
     - Invalid, Owned clean or Owned dirty per line, one outstanding request
       per line. Sends read-own and write-partial from Invalid, writeback from
       dirty and evict from clean, and stores into an owned line. Uses request
       credits and gets none back while quiescing.
   * - Home
     - Wait lists, line transactions, the filter row and the victim buffer,
       memory, the region state machines with quiesce, walk, timeout, scrub
       and enable.

Every channel (request, snoop, response in, response out, data in, data out)
of each port is a FIFO of depth two, so the order within a channel is kept
and the order between channels is free. The two data beats of a line travel
as one message. An unexpected message (an answer that no transaction waits
for, data for a writeback that is no longer held, a completion where data was
due) is an error, at the home and at every agent.

Data is a version number. Each store, and each write-partial when it is
merged, makes the next version of the line. A shadow keeps the latest version
and a flag that says whether poison is allowed. The flag is set when a region
fails while it holds the line or is named for it, or when a transaction loses
data that it was owed, and cleared by the next full-line store.

.. list-table:: Properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - one owner
     - A host line in Exclusive or Modified, or a region line in Owned, has no
       other holder, and a Shared host line has no region owner.
   * - inclusion
     - Every held line is named by the filter row or the victim buffer,
       unless a snoop or recall of it is on its way to the holder or the
       holder's writeback has already decided.
   * - data
     - Every held copy and every read answer is the latest version, or
       poison where poison is allowed. A write-partial must merge over the
       latest version.
   * - one answer
     - Every answer finds a matching outstanding request, checked at the
       agents, so a second answer is an error.
   * - progress
     - The agents send a limited number of requests (the budget). When it is
       spent, every request must be answered, every channel empty, the
       victim slot free and every quiescing or failed region settled, and
       only then is the idle rule enabled. Any other state without a way
       forward is reported as a deadlock.
   * - isolation
     - An isolated region holds nothing and the filter names it nowhere.

Cover statements show that the races these properties are meant for are
reached: a victim, a request parked on it, a host writeback or clean-unique
crossing a snoop, a region writeback crossing a recall, a merged
write-partial, poisoned data at the host, isolation after a quiesce, a
failure, a cancelled request of the failed region, a scrub that poisons a
line and a victim written back poisoned. A region fails only while a
transaction waits on it, so with one line a failure never meets a decided
request of its own, and the cancel is reached in ``victim_fail`` only.

Order on a line is not a separate property. The model serializes by wait
list, and a transaction that overtook another (a snoop ahead of the data of
the transaction before, for example) shows up as a second owner or stale
data. The configurations cut the model down so that each finishes within
five minutes on a loaded eight-core machine. Every configuration has a
budget of four requests and at most one store or write-partial, and each
region is quiesced, failed and re-enabled at most once.

.. list-table:: Configurations
   :header-rows: 1
   :widths: 22 78

   * - Configuration
     - Contents
   * - ``victims``
     - Two lines, host and two regions, one store in all. No write-partial,
       no silent drop, no quiesce and no failure.
   * - ``regions``
     - One line, host and two regions, one store or write-partial in all,
       quiesce, timeout, scrub and re-enable.
   * - ``victim_fail``
     - Two lines, host and one region, no silent drop, quiesce, timeout,
       scrub and re-enable, so that victims meet failures.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The pipeline timing of a lookup. A lookup here is one atomic step, so
  forwarding, same-set hazards and the allocation FIFO are checked only in the
  pipeline model.
- The allocation FIFO. With two lines and one way the line that needs a slot
  either hits the row or parks on the victim, so a full victim buffer never
  meets an allocation. The model stops with an error if it does.
- Tracker and data buffer limits, memory latency, the posted write buffer
  and read-after-write holds. Memory is read at decision time and written
  when a transaction ends, which is what the in-order write buffer and the
  read hold give.
- Error answers (window, instance, opcode), memory errors and RPOISON.
- Byte enables. A region writeback writes the whole line, and a write-partial
  is one new version over the line it merges into.
- Epochs and credits beyond their effect. A failure discards every message
  to and from the region, which is what the gate and the emptied outbound
  queues do. An enable discards the inbound messages still in flight, as the
  stale-epoch drop does, and keeps the outbound ones, which carry no epoch.
  Each region holds one credit.
- A third line, more than one store per configuration, and regions that
  send after isolation (the gate drops them and they are owed no answer).

Decisions
~~~~~~~~~

The decision table below is the one the model runs. The filter entry holds an
owner (valid bit and region) and a host-present bit, never both.

.. list-table:: Coherence decisions
   :header-rows: 1
   :widths: 22 40 38

   * - Request
     - Actions
     - Entry afterwards
   * - host read-shared, read-unique
     - Recall the owner if any. Read memory. Send data (Shared or Unique)
       after the recall answer and the read, then wait for the acknowledge.
       A host-present bit that is already set means a silent drop and needs
       no snoop.
     - host-present, no owner
   * - host clean-unique
     - If host-present and no owner, completion Unique without a memory
       read. Otherwise as read-unique.
     - host-present, no owner
   * - host writeback
     - If host-present, data request, then the data is written to memory.
       Otherwise stale completion.
     - host-present cleared
   * - host evict
     - Completion.
     - host-present cleared
   * - region read-own
     - Snoop the host if host-present, otherwise recall the owner if any
       (the requester included). Read memory. Send data Owned after the
       answer and the read, then wait for the acknowledge.
     - owner = requester, host-present cleared
   * - region writeback
     - If the requester is the owner, data request, then the data is written
       to memory. Otherwise stale completion.
     - owner cleared if it was the requester
   * - region evict
     - Completion.
     - owner cleared if it was the requester
   * - region write-partial
     - Snoop the host or recall the owner (the writer included). Only after
       the answer, data request. The line with the requester's bytes on top
       is written to memory.
     - untracked
   * - walk for region r
     - Recall r only if r still owns the line.
     - owner cleared

Only host reads, clean-unique and read-own allocate on a miss. A writeback,
evict, write-partial or walk that misses changes nothing in the filter. A
lookup that hits the victim buffer parks, whatever its opcode. A request that
meets a line owned by a failed region gets no recall. The line is taken as
fully poisoned dirty data, written to memory and sent on.

The model also fixes these points:

- A stale writeback completion, or a clean-unique completion without data,
  is only correct because every snoop and recall of a line with a writeback
  or clean-unique outstanding invalidates the requester's copy and the
  filter was cleared at that snoop's decision. The model found no other
  path by which the home could ask for data that the requester no longer
  holds.
- A read-own from a quiescing region ends by putting its own tracker back at
  the tail of the line's wait list as a walk transaction for that region,
  and the region is not isolated until it has ended. A freshly allocated
  tracker would do the same job, but it can deadlock: in the model's first
  run, with a bounded wait list, the ending read-own could not queue its
  recall because every entry was taken by requests waiting on that same
  line.
- A region is isolated only when its snoop, response and data channels
  towards it are empty, besides the conditions of the architecture.
- On a region failure the home drops the region's undecided requests. A
  decided read-own or write-partial that has sent the region nothing yet
  finishes its snoops, writes any data it collected with that data's own
  poison, clears the region's ownership in the row or in the victim entry,
  and answers nothing. A read-own whose data has gone out stops waiting for
  the acknowledge and leaves the line owned by the failed region, to be
  poisoned by the scrub or by the next request. A writeback or write-partial
  that is waiting for its data after the data request writes a fully
  poisoned line. An open recall to the failed region counts as answered with
  fully poisoned dirty data.

Findings
~~~~~~~~

.. list-table:: Message-level findings
   :header-rows: 1
   :widths: 24 50 26

   * - Run
     - What the checker showed
     - Rule the design follows
   * - first run, unbounded traffic
     - Both regions quiescing. A read-own from region 1 ended while its
       line's list already held a host read, two walk recalls and an evict
       from each region. The read-own had to queue its recall and found the
       list full, and the waiters could not move until it ended.
     - The read-own's own tracker is re-queued as the recall.
   * - ``no_read_own_recall``
     - A quiescing region spends a credit it still holds on a read-own after
       the walk has read the set. The read-own is answered, the walk
       finishes and the region is isolated while it owns the line.
     - Recall after a quiescing read-own, and isolation waits for it.
   * - ``no_outbound_drain``
     - A region's evict completion is still in its response channel when
       the region is isolated, so the region is isolated with a request
       unanswered. Outbound messages carry no epoch, so after the re-enable
       the new accelerator would receive the old completion.
     - Isolation waits for the outbound channels to drain, and a failure
       empties them.
   * - ``victims``, ``regions``, ``victim_fail``
     - No error with the decisions above.
     -

Two earlier runs of the model without a request budget, which used rumur's
liveness check for progress, were stopped by hand and are not part of
``make model``. The ``regions`` configuration explored 11.0 million states
in 723 s without a safety error, but its liveness phase did not finish. The
``victims`` configuration was stopped after 13.3 million states and 1,070 s,
with no error up to that point. Both runs were of an earlier revision of the
model, so count them as incomplete.

Pipeline model
--------------

Contents
~~~~~~~~

The pipeline model runs the tracker and the filter lookup one clock cycle per
rule. Three lines share one filter set with one way, so a read of a second
line evicts the first. There are three general tracker entries, one victim
slot with its victim tracker, and an allocation FIFO of three. In every cycle
the checker chooses the inputs freely: a new request (a line, and whether it
reads, which tracks the line, or drops it, as a writeback, evict or
write-partial does), the transaction that ends, whether the victim tracker's
recall finishes, and which waiting head gets the lookup slot. The slot is
never left empty while a head waits. A budget of five requests keeps the
state space finite.

.. list-table:: Pipeline stages
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work in the model
   * - 2
     - Allocate a free entry and search the CAM. An entry is visible to the
       CAM from the cycle after its insertion, so the insertion is also
       compared with the insertion of the cycle before. A hit appends the
       entry to the line's list. A miss makes it the head.
   * - 3
     - Read the row. A row written in the same cycle is bypassed.
   * - 4
     - Compare the row and the victim buffer, as they stood at the start of
       the cycle.
   * - 5
     - Merge the last decision's row and victim, check that a victim hit
       still holds the line and is not being freed, then park, replay, or
       decide. A decision writes the row and may move the old line into the
       victim slot, or queue the request on the allocation FIFO.

The victim tracker searches the CAM in the cycle after its victim was made,
waits for the one decided transaction on that line to end, recalls for any
number of cycles and frees the slot at the end of a cycle. A free wakes the
request parked on the slot and the FIFO head, using the state at the start of
the cycle, as registered logic would.

.. list-table:: Pipeline properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - one head
     - At most one entry per line is outside the wait state, and a CAM miss
       never meets a line whose list is not empty.
   * - inclusion
     - Every tracked line is in the row or the victim slot, never in both,
       and no decision is taken on a line that is in the victim slot.
   * - wake-up
     - A parked entry always waits on a slot that holds its line.
   * - no starvation
     - An allocation that joins the FIFO at position k is still waiting
       after at most k frees of the slot, and takes the slot after the kth.
   * - progress
     - When the budget is spent every entry comes free and the slot empties,
       otherwise the checker reports a deadlock.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The messages of a transaction. A decided transaction ends after any number
  of cycles.
- More than one set or way, the PLRU choice and more than one victim slot.
  All lines share one set, which is the worst case for forwarding.
- The walk. Its spawned transactions use the same single list insertion
  per cycle as new requests and behave like them.
- Ingress stalls other than a full tracker, error requests, and fairness of
  the lookup arbiter (the checker tries every order).

Decisions
~~~~~~~~~

- A request that joins the list of a transaction that ends in the same cycle
  becomes the head in the next cycle and looks up then.
- The decision stage replays a request whose registered victim hit no longer
  holds (slot free, another line, or a free in the same cycle) instead of
  parking it.
- The allocation FIFO head is woken whenever the slot is free and the head is
  waiting, not only by the free pulse. A woken head that no longer needs a
  slot leaves the FIFO, and the next head is then woken in the same way.
- A freed slot is reserved for the FIFO head, and while the FIFO is not empty
  every other allocation that needs a slot joins it.

Findings
~~~~~~~~

Each rule above was taken out in turn, and the checker found the
counterexample listed. ``make model`` repeats these runs and passes only if
each one still fails with the same error, which shows that the checks can
fail.

.. list-table:: Pipeline findings
   :header-rows: 1
   :widths: 22 50 28

   * - Run
     - Counterexample
     - Test case
   * - ``no_insert_bypass``
     - Two requests to one line in consecutive cycles. The second misses in
       the CAM, which does not show the first yet, and the line has two
       heads.
     - ``model_same_line_back_to_back``
   * - ``no_victim_forward``
     - Line A is in the row. A read of B makes A a victim, and a request
       for A (a writeback in the shortest trace) one cycle behind it misses
       both the forwarded row and the victim buffer, which it compared
       before the victim was written.
     - ``model_victim_forward``
   * - ``no_park_check``
     - A read of victim line A compares the victim buffer in the cycle
       before its recall finishes, then parks on the slot in the cycle it is
       freed. The free pulse found nobody parked, so the read waits for
       ever.
     - ``model_park_on_freed_slot``
   * - ``no_reserve``
     - With the slot busy, a read joins the FIFO. When the slot frees, a
       newer allocation decides first and takes it, so the FIFO head waits
       past its position.
     - ``model_alloc_fifo_order``
   * - ``no_level_wake``
     - A read decides in the cycle its slot is being freed, sees the slot
       busy and joins the empty FIFO. The free pulse looked at the FIFO
       before the push, so the slot stays free and the read is never woken.
       This case was not in the design review.
     - ``model_alloc_wake_same_cycle``

Test cases
----------

Each counterexample has a directed case in ``dv/tests/cases/``. The pipeline
races depend on exact cycles that a top-level case cannot force, so those
cases repeat the race with a sweep of delays. They are meant for the formal
size, where one set has two ways and the victim buffer one slot. Lines whose
index differs by a multiple of 0x200 share a set at either size.

.. list-table:: Directed cases
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Race
   * - ``model_quiesce_read_own``
     - read-own and store from a quiescing region after the walk has passed
   * - ``model_quiesce_read_own_waiters``
     - read-own from a quiescing region with the other requesters queued on
       its line
   * - ``model_stale_completion_after_reload``
     - evict completion held at the region across a quiesce and re-enable
   * - ``model_same_line_back_to_back``
     - three requests to one line in consecutive cycles
   * - ``model_victim_forward``
     - request for a line one cycle behind the decision that evicts it
   * - ``model_park_on_freed_slot``
     - victim hit that reaches the decision stage as the slot frees
   * - ``model_alloc_fifo_order``
     - two allocations queued for a busy victim slot
   * - ``model_alloc_wake_same_cycle``
     - allocation that queues for the slot in the cycle it frees

The quiesce cases use the ``quiesce`` and ``wait_region`` commands and the
stale-completion case also holds the region's responses, so they need the
testbench to support those commands.

Region cache model
------------------

The region cache's side of the two-state protocol is checked by one Murphi
model (``model/cha_rc_protocol.m``) that joins the cache pipeline, the miss
table and the writeback table, clocked one cycle per rule, to a home that
acts at any time between cycles. The model was written before the cache RTL,
from the region cache plan and the home's rules in the interface
specification (Region requests, Snoops and recalls, Region credits, Data
beats, Order on one line, Snoop order and Checks at the port). Where it had
to settle something that the plan leaves open, the rule is listed under
Region cache decisions below, and the cache specification must state it.

Contents
~~~~~~~~

The cache has one home port, one set, two miss entries, two writeback
entries and up to three accelerator requests in flight. Each configuration
sets the ways and lines of the set. With two ways and two lines no fill ever
displaces a line, so the smallest size at which a recall meets a fill, a
writeback and a store has one way and two lines (``victims``). The ``ways``
configuration has two ways and three lines, so that the choice of an invalid
way and the pseudo-LRU are used.

.. list-table:: Pipeline stages in the model
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work in the model
   * - S0
     - Pick one operation from the registered state: a fill that a recall
       asked for, then fills and recalls taking turns, then the oldest
       request that waits to replay, then a new accelerator request. Read
       the tags.
   * - S1
     - Compare the tags (with a fill's tag write of the cycle before
       forwarded), the valid and dirty flops, the miss CAM, the writeback
       CAM and the lines of requests waiting to replay. Decide, and update
       line state and pseudo-LRU at the end of the cycle. A miss allocates
       a miss entry and reserves a writeback entry. A fill installs the
       line, claims the reserved writeback entry for a valid victim and
       completes its oldest request.
   * - S2
     - Read or write the data macro: loads, full-line stores, fills without
       a victim, victim reads and recall reads. The stage, S1 and S0 wait a
       cycle while the operation in S3 writes the same macro.
   * - S3
     - Partial-store merge writes and fill writes after a victim read,
       accelerator responses, recall answers into the answer buffer, victim
       data into its writeback entry.

Each channel between the cache and the home is a FIFO of depth two (the
request channel holds as many requests as there are credits), so the order
within a channel is kept and the order between channels is free. The two
beats of a grant travel as one message, and the cache takes each inbound
message in the cycle it reaches the head of its channel. The cache sends at
most one request and one outbound message (recall answer, acknowledge or
writeback data, in that priority) per cycle, and a request only with a
credit. Requests alternate between the miss and writeback tables.

The home serializes each line. It grants a read-own with memory's data and
waits for the acknowledge, answers a writeback of a line the cache owns with
``RSP_COMP_DATAREQ`` and waits for the data, answers a stale writeback and
every evict with ``RSP_COMP``, and returns a credit when a request leaves its
FIFO. At any time it may recall a line that the cache owns and that has no
transaction open, which stands for a host that wants the line. It never
recalls a line before the grant was acknowledged and never has two recalls
of one line out. In the ``errors`` configuration it may also answer any
read-own with an error answer, at once and whatever the line is doing.

Data is a version number per line. Each store that decides on a line makes
the next version. A shadow keeps the version of the last store that
responded.

.. list-table:: Region cache properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - one owner
     - A valid line in the array is owned in the home's view, is in one way
       only, and has no miss entry. A line has at most one miss entry.
   * - data
     - A load returns the shadow's version. A grant, a recall answer
       without data and an evict of an owned line find memory equal to the
       shadow. Recall data and writeback data equal the shadow.
   * - order and one response
     - A response goes only to a request in the pipeline, which then ends,
       and never while an older request to its line is still in the cache.
       A request joins a miss entry only behind every waiter there.
   * - recall answers
     - The home takes an answer only for its one open recall of the line,
       so a second or unasked answer is an error. The cache never meets a
       recall of a line whose miss entry has not received its grant.
   * - requests
     - No read-own for a line valid in the array or held by a writeback
       entry, no second read-own for a line at the home, no request beyond
       the home's FIFO (no request without a credit), and no data request
       or completion for a writeback entry that is not waiting for one.
   * - reservations
     - The reserved writeback entries never exceed the free ones, and every
       victim finds its reserved entry.
   * - turns
     - Between two recall picks, at most one fill is picked while a recall
       waits, not counting the fill that a recall asked for.
   * - progress
     - A budget of accelerator requests is issued. From every state, a state
       in which every request has had its response and every table,
       channel and home transaction is empty stays reachable (a rumur
       liveness property). A state with no way forward but a stutter of the
       clock is reported as a deadlock.

Covers show that each configuration reaches a recall meeting a filled miss
entry, a recall taking an unsent writeback, a recall crossing a sent
writeback, a miss waiting for a writeback of its line, a request waiting for
a miss entry, a replay, a stall of the data stage, a filled entry waiting
for its acknowledge to leave, a dirty victim leaving and, in ``errors``, an
error response. With two ways and three requests no miss can meet a
writeback of its own line, so that cover is met trivially in ``ways``. With
one way and two lines no acknowledge is still waiting when its fill op
ends, so that cover is met trivially in ``victims`` and ``errors``, and the
rule it is about is shown by ``ways`` and ``no_ack_hold`` only.

.. list-table:: Region cache configurations
   :header-rows: 1
   :widths: 22 78

   * - Configuration
     - Contents
   * - ``victims``
     - One way, two lines, four requests of which at most one is a store,
       one credit, no error answers.
   * - ``errors``
     - As ``victims`` with three requests, and the home may answer any
       read-own with an error answer.
   * - ``ways``
     - Two ways, three lines, three requests, no error answers.

What the region cache model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- More than one home, the per-home arbitration and the epoch. The abort
  (epoch change or software command) and a failed home are not modelled,
  so the rules for dropping entries, invalidating a home's quarter and
  cancelling in-flight operations are not checked.
- The fabric clock crossing, the response buffer and fabric reset. A
  response leaves the pipeline in S3 and is checked there.
- Beats and byte enables. A line is one beat, so every access to a way uses
  the same macro and the stall is taken for any two accesses to one way.
  Full and partial stores differ only in where they write the macro.
  Poison is not modelled.
- Credit counts above one, channel depths above two, and the timing of the
  home. One run by hand with two credits and three requests
  (``CREDITS=2 BUDGET=3``) found no error, but it is not part of ``make
  model``, and it did not reach a request waiting for a miss entry. The home acts between any two cycles, so latency targets, the
  recall answer bound and the home's 16-cycle acknowledge assumption are
  not checked. Of the starvation bounds only the turns of fills and
  recalls are checked. Sending the acknowledge after the fill op changes
  only latency here and is not caught.
- The home's own limits. The home always has a tracker for a request, so
  a deadlock that needs a home at its request limit (the reason for the
  writeback reservation) cannot occur in the model.
- The gate that offers a recall to the pipeline only while the answer
  buffer has room. The model's answer buffer holds two answers and reports
  an overflow as an error, which no configuration reached.
- Miss timeouts and the error log.

Region cache decisions
~~~~~~~~~~~~~~~~~~~~~~

The model runs the rules below. Each is binding for the cache RTL and its
reference model, and the cache specification must state it.

- A fill's victim enters the writeback CAM at the end of the fill op's S1,
  in the cycle in which the line leaves the valid flops. Its data is
  written into the entry in S3. The entry sends no request before its data
  is in. A recall that finds such an entry reads the entry's data in its own
  S3, which always comes after the fill op's S3.
- A recall that finds its line in a writeback entry is answered by that
  entry (the architecture's table), even when a miss entry for the line is
  waiting. Such a miss entry has not sent its read-own, because the
  writeback entry holds the line. A recall that finds a miss entry without
  a grant, and no writeback entry, is an error.
- A recall that finds in the miss CAM an entry whose grant is in (waiting
  for its fill op, or with its fill op in S0) leaves the pipeline without
  effect and goes back to the head of the recall queue. That entry's fill is
  the next pick unless it has been picked already, and the recall has the
  next turn after it, so it meets the installed line.
- S0 picks from registered state. A new request can therefore be picked in
  the cycle in which a fill op in S1 turns its other waiters into replays.
  In S1, a request that finds no miss entry for its line but an older
  request to the line waiting to replay, or waiting for a miss entry or a
  reservation, does not look up. It waits behind that request, so replays
  go in acceptance order ahead of newer requests to the line.
- Requests that wait to replay are picked oldest first. A request that finds
  no free miss entry or no writeback entry to reserve waits until both are
  available. The condition is a level, checked every cycle, and every such
  request then replays in order.
- A writeback entry that frees in the cycle in which a new miss entry looks
  up the writeback CAM also releases that miss entry, which otherwise
  would wait for a free that has already happened.
- A miss entry frees only when its fill op has finished and its
  ``RSP_ACK`` has left. The acknowledge waits for neither the fill op nor
  the pipeline, and the fill op does not wait for the acknowledge. A
  recall answer ahead of the acknowledge on the home port can delay it past
  the fill op.
- A writeback or evict sent in the cycle in which a recall finds its entry
  counts as sent. The recall is answered from the entry, and the entry then
  waits for the stale ``RSP_COMP``.
- An operation in S2 that reads or writes a way's macro (load, full store,
  partial-store read, fill without a victim, victim read, recall read)
  waits while the operation in S3 writes that macro (partial-store merge,
  fill after a victim read). S1 and S0 wait with it and S0 picks nothing in
  that cycle. S3 goes on.
- The operation one behind a fill compares against the fill's new tag. Line
  state and pseudo-LRU are flops read in S1 and written at its end, so the
  operation behind sees them without a bypass.
- A fill completes its oldest waiter in the fill op. A store there is
  merged onto the fill data, and the line is dirty from the fill op's S1.
- An error answer goes through the pipeline as a fill op that installs
  nothing, releases the reservation and sends no acknowledge. It answers
  the oldest waiter with an error response. Every other waiter replays in
  order and gets its error response on its replay, without a lookup.
- Outbound on a home port, recall answers go first, then acknowledges, then
  writeback data.

Region cache findings
~~~~~~~~~~~~~~~~~~~~~

Each rule below was taken out in turn, and the checker found the
counterexample listed. ``make model`` repeats these runs and passes only if
each still fails with the same error. The runs that end in a safety error
use one checker thread, so that they report their shortest counterexample
every time. The two that end in a deadlock have no other error to find and
use every thread.

.. list-table:: Region cache findings
   :header-rows: 1
   :widths: 22 50 28

   * - Run
     - Counterexample
     - Test case
   * - ``no_victim_cam``
     - The plan put the victim into its writeback entry in S3. Loads of A
       and B miss and fill. B's fill op makes A (clean) its victim, and a
       load of A one cycle behind it finds A neither in the valid flops nor
       in the writeback CAM. It allocates a miss entry that does not wait
       for the evict and sends ``OP_READ_OWN`` for A while A's evict is
       still in the cache. A recall of A in the same slot would find the
       line nowhere and lose dirty data.
     - ``model_rc_victim_enters_cam``
   * - ``no_tag_bypass``
     - A load of A misses and is granted. A second load of A is picked in
       the cycle in which A's fill op is in S1, so it compares the tags
       read before the fill's write. It misses, finds no miss entry (the
       fill op has taken A's out of the CAM) and allocates a second one for
       a line that is in the array.
     - ``model_rc_fill_tag_bypass``
   * - ``no_macro_stall``
     - A is installed by a fill. A partial store to A follows the fill op,
       and a load of A follows the store. The load reads the macro in S2
       in the cycle in which the store's merge is written in S3, and
       returns the data from before the store.
     - ``model_rc_merge_then_load``
   * - ``no_replay_order``
     - Two loads of A wait on one miss entry. A third load of A is picked
       in the cycle in which the fill op, in S1, turns the second load into
       a replay. The third load hits in S1 one cycle before the second
       replays, so the two complete out of acceptance order.
     - ``model_rc_replay_ahead_of_new``
   * - ``no_unsent_answer``
     - A store to A and a load of B miss. B's fill op makes the dirty A its
       victim while the home recalls A. The recall finds A's writeback not
       yet sent and answers ``RSP_SNP_ACK``, so the home takes stale memory
       and the store is lost.
     - ``model_rc_recall_unsent_writeback``
   * - ``no_free_same_cycle``
     - A's clean victim entry is cancelled by a recall, and the entry frees
       in the cycle in which a new load of A looks up the writeback CAM.
       The load's miss entry records the line as held, ignores the free
       and never sends its read-own.
     - ``model_rc_free_in_allocation_cycle``
   * - ``no_ack_hold``
     - Found in the ``ways`` configuration with the plan's rules. A store
       to A and a load of B fill both ways, and a load of C misses. The
       home recalls A and B, and the two recall answers hold the outbound
       port when C's grant arrives. C's fill op finishes before C's
       acknowledge leaves, the entry is freed with the acknowledge still
       owed, and the home waits for it for ever.
     - ``model_rc_ack_behind_recall_answers``
   * - ``no_turns``
     - Fills always go before recalls. Loads of A and B miss, and both
       grants arrive together. The home recalls A as soon as A's
       acknowledge arrives, and both fill ops are picked before the recall.
       The model checks the turns as a bound on fills, not as a latency.
     - ``model_rc_recall_between_fills``
   * - ``victims``, ``errors``, ``ways``
     - No error with the decisions above.
     -

Region cache test cases
~~~~~~~~~~~~~~~~~~~~~~~

These cases are for the cache's testbench, at the formal size (two sets of
two ways, two miss entries). Lines A, B and C share one set and one home.
The home model answers a read-own with its grant a few cycles after it and
recalls only when told. Where a race depends on an exact pipeline cycle,
the case sweeps the delay of the last stimulus over the range given, one run
per delay, because the accelerator port reaches the pipeline through the
crossing. Every case checks the responses against the reference model and
ends with every request answered and every table empty.

.. list-table:: Region cache directed cases
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Stimulus and expected outcome
   * - ``model_rc_victim_enters_cam``
     - From an empty cache, load A and load B and wait for both responses.
       Load C, which displaces A (clean, least recently used). Send a load
       of A 0 to 8 cycles after C's second grant beat. The cache sends
       ``OP_EVICT`` for A and no ``OP_READ_OWN`` for A before the evict's
       ``RSP_COMP``, then exactly one, and the load returns memory's data.
       Repeat with a store to A before C, and with a recall of A in place
       of the load: the answer is ``RSP_SNP_ACK`` for the clean line and
       ``RSP_SNP_ACK_DATA`` with the stored bytes for the dirty one.
   * - ``model_rc_fill_tag_bypass``
     - From an empty cache, load A. Send a second load of A 0 to 6 cycles
       after the grant's second beat. Exactly one ``OP_READ_OWN`` for A is
       sent, and both loads return memory's data in order.
   * - ``model_rc_merge_then_load``
     - With A owned, send a partial store to A (beat 0) and a load of A
       (beat 0) in consecutive cycles. The load returns the merged bytes.
       Repeat with a recall of A in place of the load (answer with the
       merged line) and with a load of C that displaces A in place of the
       load (writeback data with the merged line).
   * - ``model_rc_replay_ahead_of_new``
     - From an empty cache, send two loads of A before the grant. Send a
       third request to A, a load and then in a second run a store, 0 to 6
       cycles after the grant's second beat. The responses come in
       acceptance order, and the second load does not see the store.
   * - ``model_rc_recall_unsent_writeback``
     - Store to A from an empty cache. Stop the home's credit pulses and
       load C, which displaces the dirty A, so A's writeback cannot be
       sent. Recall A. The answer is ``RSP_SNP_ACK_DATA`` with the stored
       bytes, and no ``OP_WRITEBACK`` for A is ever sent. Repeat with a
       clean A (``RSP_SNP_ACK``, no ``OP_EVICT``), and with the credit
       pulses running and the recall sent 0 to 6 cycles after C's second
       grant beat.
   * - ``model_rc_free_in_allocation_cycle``
     - With A owned clean and the credit pulses stopped, load C so that A
       becomes an evict entry that cannot be sent. Recall A, and send a
       load of A 0 to 6 cycles after the recall. The recall is answered
       ``RSP_SNP_ACK``, the evict is never sent, and once the credit pulses
       resume the cache sends ``OP_READ_OWN`` for A and the load completes.
       Repeat with the evict sent and its ``RSP_COMP`` timed 0 to 6 cycles
       around the load.
   * - ``model_rc_ack_behind_recall_answers``
     - Store to A and load B from an empty cache, so both ways are valid.
       Load C. Recall A and B back to back and hold the home's response
       ready low for 4 to 12 cycles from the arrival of C's second grant
       beat, so the recall answers hold the port. C's ``RSP_ACK`` is sent
       exactly once, after the two answers, the load of C completes, and
       the miss entry is not reused before the acknowledge has left.
   * - ``model_rc_recall_between_fills``
     - From an empty cache, load A and load B, and let the home send both
       grants together. Recall A 0 to 4 cycles after A's ``RSP_ACK``. At most
       one fill op runs ahead of the recall, so it is answered within the
       12-cycle recall target of the cache's specification at every delay.
   * - ``model_rc_recall_meets_fill``
     - From an empty cache, load B and store to A. Grant B and A, and
       recall A 0 to 6 cycles after A's ``RSP_ACK``, so that the recall
       can reach S1 before A's fill op. The store completes first and the
       recall is answered ``RSP_SNP_ACK_DATA`` with the stored bytes.
   * - ``model_rc_recall_writeback_with_miss``
     - Store to A, then load C, which displaces the dirty A, with the
       credit pulses stopped. Load A, which must wait for A's writeback
       entry. Recall A. The answer is ``RSP_SNP_ACK_DATA`` from the
       writeback entry, and then the cache sends ``OP_READ_OWN`` for A and
       the load returns the stored bytes. Repeat with the writeback sent
       before the recall (stale ``RSP_COMP`` after the answer).
   * - ``model_rc_error_answer_waiters``
     - Send a load, a store and a load of A, a line the home answers with an
       error answer. Each request gets an error response, in order, no
       ``RSP_ACK`` is sent and no line is installed. A later load of A
       sends a new ``OP_READ_OWN``.

The last three cases cover rules that the plan left open and that the model
settled (see Region cache decisions) rather than counterexamples that it
found.
