Test Plan
=========

The home agent is verified at the top level against one transaction-level
reference model, written from the interface specification. The testbench drives
the host and the four region ports from behavioural requester models, answers
AXI from a memory model that keeps a shadow copy with per-word poison, and runs
software on APB4. The reference model predicts every answer, grant and data beat
and checks memory against the shadow memory at the end of each test. The port
and invariant assertions are in checker modules bound into the units and the
top, and are meant to run in every top-level test.

``make test`` runs the regression list ``dv/tests/tests.list``: directed cases
from ``dv/tests/cases/`` (a case ``NAME`` runs as ``case_NAME``) and random and
measurement tests on fixed seeds. Each test prints its progress and ends with
one verdict line. ``make formal`` runs the proofs of continuous integration, and
``make formal-deep`` and ``make model`` run the longer proofs and the protocol
models outside it.

The status column says "planned" for a test that is not yet in the regression
list, and "listed" for one that is. A listed test that fails is also in the
known-issues list. This plan records no results, and a planned test has not been
run.

Use cases
---------

.. list-table::
   :header-rows: 1
   :widths: 22 22 38 18

   * - Use case
     - Test
     - What it checks
     - Status
   * - 1. Host and regions share data at full rate
     - ``mixed_random``, ``mixed_random_all_regions``
     - Random requests from the host and the regions on fixed seeds, random backpressure on every channel, 60-cycle memory; the second test runs all four regions. Every read matches the shadow memory and every request is answered once.
     - listed
   * -
     - ``mixed_random_stalls``
     - The same traffic on 256 shared lines against a memory with a fixed 60-cycle read latency, and every ready and memory response channel also stopping now and then for up to 60 cycles, so that the home's queues toward one port fill while the other ports keep running.
     - listed
   * -
     - ``case_evict_completion_behind_reuse``
     - A region's evict completion is held at its port while the tracker that sent it, already free, answers a host clean-unique whose acknowledge is held. The queued completion leaves carrying a tracker number that the host owes an acknowledge for.
     - listed
   * -
     - ``ingress_rate``
     - One request per cycle taken while a general tracker is free, for a 48-request host burst and for a burst from all five sources.
     - listed
   * -
     - ``r_busy_read``, ``r_busy_mixed``
     - R channel at least 90% busy with read misses queued from all five ports, counted from the first R beat to the last; the mixed run adds host writebacks of every second line.
     - listed
   * -
     - ``r_busy_full_filter``
     - The same with 32 filter sets full of owned lines and recall answers after 20 cycles, so every miss makes a victim.
     - listed
   * -
     - ``miss_to_ar``
     - 32 single misses on an idle home, each on AR within 8 cycles of being taken; worst and mean reported.
     - listed
   * -
     - ``reads_48_in_flight``
     - Host read misses and region read-owns of distinct lines against a 600-cycle memory whose AR is always ready. The reads outstanding on AR and R reach ``MEM_READS`` and never exceed it, counted as the ``cg_memory_read`` cover point counts them, and every read matches the shadow memory. It runs at the product size only, because at the formal size ``REQUEST_LIMIT`` (3) is below ``MEM_READS`` (4).
     - listed
   * - 2. Reconfiguration of one region
     - ``drain``
     - A region owning 2,048 dirty lines, four in every set, is quiesced and isolated within 6,000 cycles, owns no line afterwards, and every line reads back its data.
     - listed
   * -
     - ``drain_clean``
     - The same drain with all 2,048 lines clean, so the recalls carry no data and nothing is written to memory.
     - listed
   * -
     - ``drain_loaded``
     - The drain above while the three other regions run the mixed workload below. In the same run the drain must stay within 6,000 cycles, W must be busy in at least 95% of the drain's cycles and each other region must keep at least 60% of its unloaded throughput. The drain is also reported against its W bandwidth bound.
     - listed
   * -
     - ``drain_loaded_w_busy``
     - The same workload and run, judged on W occupancy (at least 95%) and kept throughput (at least 60%) only. The drain time is reported against the 6,000-cycle target and against the W bandwidth bound.
     - listed
   * -
     - ``drain_loaded_clean``
     - The loaded drain with all 2,048 lines of region 0 clean, so the drain writes nothing to memory. Both targets must hold in the same run.
     - listed
   * -
     - ``drain_loaded_stress``
     - The same with the stress workload below. The throughput figure must hold, and the drain is reported against the memory write bandwidth bound that the test computes from its own unloaded write rate.
     - listed
   * -
     - ``quiesce_read_own_behind_walk``
     - During the drain of 2,048 dirty lines the quiescing region spends each of its held credits, one at a time, on a read-own to a set the walk has already read, and dirties the line. It owns nothing at isolation, the host reads back every such line, and the drain stays within 6,000 cycles.
     - listed
   * -
     - ``quiesce_reenable``
     - Quiesce under host and region traffic with requests sent on held credits, re-enable with a new window, and three more rounds so that the fifth enable wraps the epoch to 1.
     - listed
   * -
     - ``case_reenable_credits``, ``case_stale_epoch``
     - The region model keeps its credits unless the epoch changes. Messages with the old epoch on every channel are dropped and counted.
     - listed (``case_stale_epoch`` planned)
   * - 3. A region hangs mid-recall
     - ``region_failure``
     - A region stops answering while the host reads its lines and another region keeps running. Fenced within ``TIMEOUT`` + 1,000 cycles, host reads of its lines return poison after the scrub, and every other request is answered.
     - listed
   * -
     - ``case_timeout_late_writeback``
     - The region's writeback data is sent in each cycle from 4 before to 4 after the expiry. Each run ends either with the data taken and no failure, or with the data dropped, counted and the line poisoned.
     - listed
   * -
     - ``timeout_recall_beats``
     - A recall of a dirty region line with ``TIMEOUT`` at 300 is answered after 288 to 316 cycles, so its answer and beats reach the port from 17 cycles before to 12 after the expiry. When the answer and both beats are taken before the expiry cycle, the recall completes with its data unpoisoned. When any of them comes in the expiry cycle or later, that message is dropped and counted and the line is poisoned whole.
     - listed
   * - 4. The snoop filter overflows
     - ``filter_overflow``
     - Random traffic from the host and all regions on 96 lines in two sets, three times what those sets hold, so nearly every allocation makes a victim. Coherence and data are checked.
     - listed
   * -
     - ``rand_overflow``
     - A working set of three times the filter size, the same number of lines in every set, with random requests of every opcode from the host and all regions on fixed seeds. Every ready and both memory response channels are held back at random for at most 4 cycles at a time, answers come within 10 cycles and memory reads take 60 cycles, as the victim bound requires. In every cycle the lines the requester models hold must fit the filter's ways and victim slots. The wait caused by victims is bounded from the ports (see below) and must stay within the victim bound, and the allocation rate is reported.
     - listed

Victim wait at the ports
------------------------

The specification measures the victim bound on signals inside the home, which the
testbench does not see. ``rand_overflow`` and ``victim_fifo_wait`` bound the wait
from the ports instead. A request can wait on a victim only after it is taken and
after the transaction before it on its line has ended. Answers on one line leave
in line order, so the latest port event of an earlier transaction on the line (its
answer, its acknowledge or a beat of its write data) comes no later than that end.
The cycles from the later of the two to the first cycle the request's answer is
presented are therefore at least its wait caused by victims. They also hold its own
snoops, memory read and answer queueing, so the figure is an upper bound, and a
test that keeps it within the victim bound shows the bound met. The slot hold time
is not measured.

Throughput workload during a drain
----------------------------------

The drain target and the figure "other regions keep at least 60% of their
unloaded throughput during a drain" must hold together, because the
reconfiguration use case drains one region while the others keep running.
``drain_loaded`` measures both in one run with this workload:

* Region 0 owns 2,048 dirty lines, spread evenly over the 512 sets, and is
  quiesced.
* Regions 1, 2 and 3 each work on 128 lines of their own window, disjoint from
  every other region's lines, so they never meet region 0 or each other.
* Each of them runs the region request mix of the mixed random traffic
  (``mixed_random``), with the region model's default mix: a read-own of a line
  it holds Invalid, and for a line it owns a store, an evict when clean, a
  writeback when dirty (half of them with partial byte enables) or, in 15% of
  requests, a write-partial. It sends a request whenever it holds a credit.
* Every requester answers at once and holds no ready low, and the host is idle.
* Throughput is the number of completed requests (data or completion received)
  per 1,000 cycles, counted per region.

The mix is that of the random traffic of use case 1, so the figure describes
ordinary running accelerators rather than a load chosen for the drain. It was
fixed before the test was first run with it.

The unloaded figure comes from the same workload with no quiesce, over 6,000
cycles after 500 cycles of warm-up. The loaded figure is counted from the
quiesce write to the quiesce-done status bit. W occupancy is the number of
cycles in which a W beat is accepted (WVALID and WREADY) divided by the drain's
cycles. ``drain_loaded`` fails if the drain takes more than 6,000 cycles, if W
is busy in fewer than 95% of the drain's cycles or if any region's ratio is
below 0.60. The interface specification shows that at this workload the
6,000-cycle figure cannot be met together with 60% kept, so
``drain_loaded_w_busy`` runs the same workload and checks only the W occupancy
and the ratios, and reports the drain against the target and the W bound. Both
tests check memory against the shadow before they judge the targets.

``drain_loaded_stress`` runs the same sequence with a write-heavy stress
workload instead: each other region alternates a read-own of a line it holds
Invalid and a writeback of a line it holds dirty, so about half of its requests
write a full line. Its throughput ratio must stay at or above 0.60. Its drain is
reported together with the bound that memory write bandwidth sets: the drain's
4,096 W beats and 60% of the others' unloaded W beats share one W beat a cycle,
so the drain cannot end before ``4096 / (1 - 0.6 w)`` cycles, where ``w`` is the
others' unloaded W beats per cycle, measured by the same test.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 22 26 34 18

   * - Feature
     - Tests
     - Cover points
     - Status
   * - Host requests and grants
     - ``host_basic``, ``mixed_random``
     - every host opcode with every answer (data, completion, data request, stale completion); grant Shared and Unique
     - listed
   * - Region requests
     - ``region_basic``, ``mixed_random``, ``write_partial_order``
     - every region opcode with every answer; write-partial with no, some and all bytes enabled
     - listed
   * - Snoops and recalls
     - ``mixed_random``
     - host answer with and without data; region answer with and without data; answer before, between and after its data beats
     - listed
   * - Credits and epoch
     - ``quiesce_reenable``, ``case_reenable_credits``
     - all 8 credits in use; credit pulse while a refill runs; epoch values 0 to 3 and back to 1
     - listed
   * -
     - ``case_quiesce_held_credit``
     - an idle region holds its 8 credits across a quiesce and queues a read-own after the isolation; the isolation moves the epoch on and zeroes ``CREDIT_COUNT``, nothing is sent or dropped while isolated, and after the next enable, two epochs on, the read-own is answered exactly once
     - listed
   * -
     - ``case_fail_reenable_epoch_wrap``
     - a region fails holding credits in epoch 1, is enabled (epoch 2), quiesced (epoch 3) and enabled again (epoch 0); after each enable messages of every older epoch are dropped as stale on all three channels, all 8 new credits are spent at once with no credit drop, and ``CREDIT_COUNT`` is 0 while failed or isolated
     - listed
   * -
     - ``credit_overrun_active``, ``credit_overrun_quiesce``, ``credit_overrun_reenable``
     - a region sends four requests beyond its credits while active, while quiescing with the walk running (after spending its eight held credits), and after a re-enable in mid-traffic that follows a quiesce with three credits spent; the host and the other regions run traffic throughout. Each request without a credit is dropped and never answered, and the error log holds exactly one ``ERR_NO_CREDIT`` record for it with the region's port, the request's address and its ``txn_id``. ``DROP_CREDIT`` and ``CREDIT_COUNT`` read back the model's counts at quiet points (8 when idle and active, 0 after the quiescing region spent its credits, 5 while isolated with three spent, 8 again after the re-enable), every other request completes against the reference model, the drain completes and no line stays owned
     - listed
   * -
     - ``credit_drop_refill_owed``
     - software quiesces region 0 in the register write after its enable, so most of the enable pulses are never sent, while the region sends twelve read-owns from the first cycle of its epoch without waiting for a pulse. The first eight enter the FIFO on the count loaded at the enable and the last four are dropped, logged as ``ERR_NO_CREDIT`` and never answered. The test fails unless a pulse was still owed at the drops. No pulse follows the quiesce command, ``CREDIT_COUNT`` reads 0 once the region is isolated, and after the next enable exactly eight pulses arrive and the count reads 8. The checks that assume a region keeps to its own credits are switched off while it breaks the rule.
     - listed
   * -
     - ``credit_count_failed``
     - region 0 fails by a recall timeout while three of its requests wait in its FIFO behind trackers held by host reads on a closed AR. ``CREDIT_COUNT`` must read 5 before the failure, and 0 at the failure, every 25 cycles while the held reads drain and after the scrub, with no pulse sent. After the scrub the enable loads 8 and sends exactly eight pulses.
     - listed
   * - Ordering on one line
     - ``conflicted_no_lookup``, ``hot_lines``, ``case_two_ports_one_line``
     - a burst of requests to one line, taken at one per cycle without a lookup each; random traffic on a few hot lines; two ports on one line
     - listed
   * -
     - ``hot_lines_fast`` (formal size)
     - the host and both regions at full rate on eight lines, with every answer 4 cycles after its message and a memory with a fixed 2-cycle latency, so that a request waits mostly on the home's own work behind victims and replayed lookups. Every request must be answered with the right data, and memory must equal the shadow after the flush.
     - listed
   * -
     - ``shared_txn_id``
     - region 0 sends a read-own and then a write-partial of another line with one ``txn_id``, twice, so the data request leaves while the read-own waits for memory, and the host sends a read-shared and an evict with one ``txn_id``; the testbench gives the answers their own IDs back after the port
     - listed
   * -
     - ``case_five_ports_one_line``
     - five ports on one line within 4 cycles; wait list of 8 or more on one line
     - listed
   * -
     - ``walk_spawn_race``
     - host reads and write-partials inserted on the lines of a quiescing region while the walk spawns its own transactions on them, starting 0 to 243 cycles after the quiesce
     - listed
   * - Victim buffer and allocation FIFO
     - ``filter_overflow``, ``r_busy_full_filter``, ``case_model_park_on_freed_slot``, ``case_model_alloc_fifo_order``, ``case_model_alloc_wake_same_cycle``
     - victim buffer full; request parked on a slot; parked slot freed in the cycle of the park decision; FIFO head served first; allocation queued in the cycle of a free
     - listed
   * -
     - ``victim_fifo_wait``, ``case_victim_writeback``, ``case_victim_writeback_small``
     - allocation FIFO with 24 or more entries, shown by every general tracker waiting for a slot while the victim answers are held; victim whose owner is writing it back, in both orders, at the product and the formal size
     - listed
   * -
     - ``case_reads_behind_slow_recalls`` (formal size)
     - region 0 owns both ways of a set dirty and answers recalls 150 cycles after taking them, far inside ``TIMEOUT``. The host then reads eight new lines of the set back to back against a 2-cycle memory, so every allocation makes a victim and the later reads wait through each recall and the home's work after it. Each read must get the line's data.
     - listed
   * -
     - ``victim_start_queue_full``
     - every victim slot holds a snoop or recall whose answer is held, with the owners spread over all five ports, 24 allocations wait for slots and host reads on a closed AR take the other trackers. The held answers are released together and the answers to the new victims are held again, so the requests reach ``REQUEST_LIMIT``, 16 victims run and 8 wait in the victim-start queue, the most the reserve allows. The depth is read inside the tracker, and the test fails unless it reaches 8 and never passes it.
     - listed
   * -
     - ``victim_bound_worst``
     - the victim bound's worst case under its conditions: region 0 owns 24 full sets dirty, the host reads every one of those lines up to the request limit against a 60-cycle memory, and region 1 allocates 96 lines into the same sets, with the host and both regions taking one transfer in five cycles and answering after 16. The victim wait checker times the start wait, run time, slot hold time and request wait inside the home and fails the test past 1,001, 1,000, 2,001 and 6,003 cycles. The victim is chosen inside the filter, so the test cannot make each victim the line with the latest decided transaction, hold that transaction's read for a write of its line, or fill the writeback buffer ahead of the victim's copy.
     - listed (known issue)
   * - Back-to-back lookups of one set
     - ``case_model_victim_forward``, ``case_model_same_line_back_to_back``
     - same-set lookups in consecutive cycles, with a victim from the first; same-line requests in consecutive cycles
     - listed
   * -
     - ``victim_back_to_back``
     - a read-own of each way of a full set in turn, 0 to 2 cycles behind the allocation that makes a victim, so that at least one round reads the victim itself
     - listed
   * - Memory port
     - ``tracker_reuse``, ``raw_order``, ``mixed_random``
     - 48 reads in flight; snoop data long before slow memory data; read held for a B; write merged into a buffered line; writeback buffer full; R beats of different IDs interleaved
     - listed
   * - Poison
     - ``errors``, ``poison_partial_write``
     - RPOISON on two words of a line; write-partial over poisoned snoop data; partial write merged into a poisoned buffered write
     - listed
   * - Data buffer merge
     - ``dbuf_same_cycle_merge``
     - a host read of a line a region owns dirty, with the recall answer delay swept from 40 to 80 cycles against memory latencies of 56, 60 and 64 cycles, so that recall data and the R beat of the same beat arrive in one cycle; RPOISON on the parallel read in every second iteration never shows through the region's full line; memory ends with the dirty line. A region writeback with byte enables races a host read of the line at offsets of -6 to 6 cycles, in both orders. The data buffer's checker covers the same-cycle write in each bank.
     - listed
   * - Data buffer readers and writers
     - ``dbuf_read_contest``
     - 16 groups of 8 host reads, 0 to 3 cycles apart, of lines region 0 holds dirty, so the copy of the recalled line to memory and the host's data read the same slot at once; then 4,000 cycles of host reads beside region writebacks. The host gets the region's line, every read matches the reference model and memory matches the shadow. The data buffer checker's count of read contests in bank 0 must grow in both phases, and the count in bank 1 is reported. A read contest in bank 1 and a write held by a read cannot occur at the top level (the microarchitecture guide, under Data buffer organization), so only ``unit:cha_data_buffer_tb`` reaches them
     - listed
   * -
     - ``dbuf_two_streams``
     - all four regions and the host write back their own lines at full rate for 6,000 cycles, 20% of region requests write-partial, so that beats of both beat numbers from different ports wait at the ingress together. The data buffer checker's count of cycles with two inbound writes must be non-zero, and every read matches the reference model
     - listed
   * -
     - ``unit:cha_data_buffer_tb``
     - 20,000 cycles of random inbound pairs, memory writes (1 in 50 a read error), response reads, copy reads of beat 0 then beat 1, clears and poison marks on four slots. Every read is compared with a model of the byte ranking, poison and read error rules written from the interface specification (Memory errors and poison) and the microarchitecture guide (Data buffer organization), and every inbound beat report with the beats sent to its bank. The test fails unless a write is held by a read in each bank, the readers contest each bank, two inbound beats are written in one cycle and a pair names one slot in both banks
     - listed
   * - Writeback buffer merge
     - ``wb_merge``
     - write-partials with byte enables, a poisoned host writeback, a region writeback of its dirty bytes only and a write-partial over poisoned snoop data meet on one line behind a held AW; fewer AW transfers than writes in at least one group; every word's poison follows the merge rule
     - listed
   * - Request errors and drops
     - ``errors``, ``reset_first_cycle``
     - window, instance and opcode errors on read and write opcodes from the host and a region; window edges; a region request while isolated
     - listed
   * -
     - ``case_failed_drop``
     - drop while failed
     - listed
   * - Unexpected messages
     - ``unexpected_messages``
     - acknowledge to an idle tracker; second snoop answer; beat for a slot that asked none; repeated beat number
     - listed
   * -
     - ``case_recall_duplicate_beat``
     - a recall answer sends beat 0 twice, the copy with another word 0, before beat 1; the host's grant and memory carry the first beat 0, and the copy is dropped, logged once as ``ERR_UNEXP_DATA`` from the region's port and counted in ``DROP_UNEXPECTED``
     - listed
   * -
     - ``case_duplicate_beat_own_write_partial``, ``case_duplicate_beat_walk_recall``, ``case_duplicate_beat_victim_recall``
     - the same copy of beat 0 in the recall answer of a write-partial to the writer's own line, whose write data the same tracker then takes from the same port, in the answer to a quiesce walk's recall and in the answer to a filter victim's recall; one drop is counted each time and the line keeps the first beat 0
     - listed
   * - Recall answered before the region took it
     - ``early_recall_answer``
     - an answer to a recall that still waits at the region's port is dropped, counted and logged with the recall's tracker and line, and the recall completes on the answer that follows
     - listed
   * - Memory errors
     - ``errors``
     - RRESP error on a read
     - listed
   * -
     - ``mem_errors_random``
     - RPOISON and RRESP errors injected into random traffic
     - listed
   * -
     - ``case_bresp_error``
     - RRESP error on beat 0 and on beat 1; BRESP error
     - listed
   * - Quiesce
     - ``drain``, ``quiesce_reenable``
     - quiesce of a region owning lines in every set; requests on held credits during a quiesce
     - listed
   * -
     - ``quiesce_software``
     - quiesce and re-enable from the register port while other requesters run: windows written while active apply only at the enable, ``STATE`` and ``region_epoch_o`` move to the next epoch, exactly ``REGION_CREDITS`` credits return, messages while isolated and messages with the old epoch are dropped, counted and logged
     - listed
   * -
     - ``case_quiesce_full_fifo``, ``case_walk_join``
     - quiesce with a full region FIFO; second region joining a walk mid-pass; walk limit 1 and 16
     - listed
   * -
     - ``quiesce_request_at_isolation``
     - idle regions 1 and 3 hold their 8 credits through a quiesce and present a read-own with the old epoch in the first cycle in which ``region_epoch_o`` shows the epoch of the isolation. The request must be dropped, counted in ``DROP_ISOLATED``, logged as ``ERR_ISOLATED`` and never answered, with the quiesce-done bit set, ``STATE`` isolated with the new epoch and ``CREDIT_COUNT`` 0. The two idle quiesces must take the same number of cycles. Region 2 then spends a held credit in the cycle before that point, when an idle isolation would be decided. That read-own must be taken and answered exactly once, the isolation must come later, and the line must be recalled first. Every region is then enabled again and served
     - listed
   * -
     - ``quiesce_stuck_request``
     - a region keeps its request valid high in every cycle through a quiesce, once after spending its 8 held credits (every request dropped as ``ERR_NO_CREDIT``) and once with a stale epoch on every request while it holds 8 credits (every request dropped as ``ERR_STALE_EPOCH``). Each quiesce must end in isolation, with the quiesce-done bit, ``STATE`` isolated with the new epoch and ``CREDIT_COUNT`` 0, within 6,000 cycles of the command. The Interface Specification (Quiesce) gives a bound only at the formal sizes, so this is a fixed limit equal to the drain figure of a region that owns 2,048 lines. The drop counters and the error log must match the model, and the region is then enabled again and served
     - listed
   * - Failure and scrub
     - ``region_failure``
     - failure during host reads of the region's lines; scrub; lost lines read back poisoned
     - listed
   * -
     - ``fail_before_data``, ``reload_stale_response``
     - failure before a read-own's data; queued completion discarded at a failure
     - listed
   * -
     - ``case_timeout_during_writeback``
     - failure during a writeback, a write-partial and an acknowledge wait; enable after scrub done; enable before scrub done ignored
     - listed
   * -
     - ``fail_read_own_at_port``
     - a region fails while the data of its read-own of a host-Modified line and of a clean line waits at its port with ready low; the host reads both back with their data and no poison; expiry measured from the data presentation
     - listed
   * -
     - ``case_fail_partial_datareq_at_port``
     - a region fails with the data request of its write-partial to a host-Modified line still waiting at its port, while a host read waits behind it; the host's snoop data reaches memory and the host with no poison
     - listed
   * -
     - ``case_fail_read_own_victim``
     - a region fails with the data of its read-own still waiting at its port, after 18 host reads into the line's set have made the line a filter victim; memory keeps the line unpoisoned and the host reads it clean
     - listed
   * -
     - ``case_fail_writeback_decided``
     - host reads and region 0's slow recalls hold every tracker while memory holds AR, and region 1 writes back each line of a full set and stops taking messages 20 cycles later; every line whose writeback was decided without its data is written with every poison bit set, never left stale in memory
     - listed
   * -
     - ``case_fail_writeback_decided_small``
     - formal size: region 0 holds its response ready low behind five evict completions, which fill its response register and queue, and its writeback of a dirty line waits in the ingress FIFO behind three host reads held at AR. The writeback is decided about 20 cycles before the expiry with its data request still in the tracker. Memory must hold the line with every poison bit set and the host must read it poisoned
     - listed
   * -
     - ``case_fail_writeback_decided_expiry_small``
     - formal size: as above with one held evict completion, so the response queue has room, and the writeback decided one cycle before the expiry, before its data request has left the tracker; the same checks
     - listed
   * -
     - ``case_fail_after_late_ack``
     - a region takes its read-own data at once and its acknowledge is sent 52 cycles later with ``TIMEOUT`` at 50, so the region still fails after the read-own completed; no ``STATE`` read tells the checkers, and the host's later read of the line returns every poison bit set
     - listed
   * -
     - ``case_fail_read_own_behind_completion``
     - a region holds its response ready low with an evict completion queued, so the data of its read-own of a host-Modified line waits inside the home behind it; the held completion fails the region, and both lines read back with no poison while a new owner works after the scrub
     - listed
   * -
     - ``case_fail_read_own_victim_after_failure``
     - a region's read-own waits on a held host snoop when the region fails on another read-own's data, and 18 host reads then make the line a filter victim; the read-own's ownership clear reaches the victim only after the host answers, and memory ends with the host's data unpoisoned
     - listed
   * -
     - ``case_fail_requests_snoop_outstanding``
     - a region fails while two write-partials and a read-own of it wait on a held host snoop and on slow recalls of another region; the snoops and recalls finish and the three lines reach memory unpoisoned
     - listed
   * -
     - ``case_fail_write_partial_own_recall``
     - a region write-partials a line it owns dirty and holds the recall of it; the region owned the line at the failure, so memory holds it with every poison bit set
     - listed
   * -
     - ``case_fail_partial_data_held_snoop``
     - a region takes the data request of its write-partial to a host-Modified line and never sends the data; the line is written with every poison bit set although the host's snoop data was collected
     - listed
   * -
     - ``case_fail_stale_writeback_queued``
     - a region's writeback crosses the recall of a host read and turns stale, and its completion held at the port fails the region; the line keeps the recall data unpoisoned
     - listed
   * -
     - ``case_fail_read_own_on_lost_line``
     - region 0 fails owning a dirty line, and region 1 read-owns it before the scrub and fails before taking a beat; memory holds the lost line with every poison bit set
     - listed
   * -
     - ``case_fail_partial_on_lost_line``, ``case_fail_partial_on_lost_line_queued``
     - region 0 fails owning a dirty line, and region 1 write-partials it before the scrub and fails before taking the data request, which waits at its port or, behind six held completions, inside the home; memory must hold the lost line with every poison bit set
     - listed
   * -
     - ``case_quiesce_read_own_fail_no_data``
     - a quiescing region spends a held credit on a read-own after the walk has started, takes none of its data and fails; the line handed to the walk keeps its memory data, and the line whose walk recall was held is lost
     - listed
   * -
     - ``case_quiesce_read_own_fail_after_data``
     - as above, but the region takes and acknowledges the read-own's data and holds the hand-off recall; both lines are lost
     - listed
   * -
     - ``fail_behind_full_alloc_fifo``
     - the host fills 128 sets and its snoop answers are held, so every victim slot is taken and a host allocation heads the allocation FIFO. Region 0 queues read-owns behind it and fails by a recall timeout, and the host then sends 64 more allocations into the freed trackers. The test fails unless the FIFO, read inside the filter, reaches ``ALLOC_FIFO_DEPTH`` entries and the victim wait checker counts requests sent back. After the release every host request is answered, the lost line reads back poisoned and memory matches the shadow. It runs at the product size only.
     - listed
   * - Registers, error log and interrupt
     - ``errors``
     - reset values of the global registers and ``CREDITS``; PSLVERR for unmapped and read-only; error log pop; interrupt set and clear
     - listed
   * -
     - ``regs_access``
     - reset value of every register, ``DROP_CREDIT`` and ``CREDIT_COUNT`` included; read and write of every writable field under byte strobes; PSLVERR and no change for writes to read-only registers, for every unmapped and misaligned offset, and for ``CMD`` with both bits set; write-only registers read 0; reads have no side effects; ``CMD`` without ``PSTRB[0]`` and commands in the wrong state are ignored
     - listed
   * -
     - ``irq_sources``
     - each status source in turn (quiesce done, region failed, scrub done, error logged, log overflow, memory error from RRESP and from BRESP): masked, enabled, masked again, not cleared by writing 0 or by a write without its byte strobe, cleared by writing 1; ``irq_o`` within 2 cycles of each write; OR of two enabled bits
     - listed
   * -
     - ``errlog_records``
     - one record of each code with its port, address and ``txn_id``: window, instance and opcode errors from the host and a region, stale epoch and isolated on a request, a response and a data beat in one cycle, unexpected responses and data, RPOISON on two beats, RRESP on beat 1, BRESP, timeout
     - listed
   * -
     - ``errlog_overflow``
     - 16 records fill the log, 5 more are counted as lost and not written, the log takes records again after it is read and keeps the lost count
     - listed
   * - Error records, one per event
     - ``errors_back_to_back``
     - 64 request errors on the host port in consecutive cycles: the first 16 logged in order and 48 counted as lost
     - listed
   * -
     - ``mem_error_records``
     - an RRESP error on a region read-own and RPOISON on a host read, each with the requester's port and ``txn_id``; BRESP errors on a region and a host writeback with the writer's port and ``txn_id``
     - listed
   * -
     - ``two_region_timeout``
     - two regions whose recalls wait at their ports fail in one cycle when ``TIMEOUT`` is lowered below both waits: two timeout records and both failed bits
     - listed
   * -
     - ``stale_flood``, ``stale_flood_mixed``
     - 1,000 stale-epoch requests in consecutive cycles, then 1,000 stale messages on the request, response and data channels at once: ``DROP_STALE`` reads exactly 1,000, 16 records are logged and the rest counted as lost, no credit returns, and the region works afterwards
     - listed

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Test
     - Status
   * - A filter victim whose owner is already writing it back
     - ``case_victim_writeback`` (both orders)
     - listed
   * - A host read-unique to a line owned by a quiescing region
     - ``case_quiesce_host_ru`` (walk reaching the set last)
     - listed
   * - A quiesce ordered while the region's partial write sits in the data buffer
     - ``case_quiesce_partial_in_buffer``
     - listed
   * - A timeout on one region while a second region is mid-drain
     - ``case_timeout_during_drain``
     - listed
   * - Epoch wraparound after four reloads
     - ``quiesce_reenable``
     - listed
   * - Writeback crossing a snoop, evict crossing a snoop, region writeback crossing a recall
     - ``case_writeback_crossing_snoop``, ``case_evict_crossing_snoop``, ``case_region_writeback_crossing_recall``
     - listed
   * - Clean-unique crossing a snoop
     - ``case_clean_unique_crossing_snoop``
     - listed
   * - Write-partial to a host-Modified and to a region-owned dirty line, answer delayed; write-partial to the writer's own dirty line
     - ``write_partial_order``, ``case_write_partial_late_snoop``, ``case_write_partial_own_line``
     - listed

Resets
------

The home has one reset, so each reset test resets the whole block together with
the requester and memory models.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Test
     - Status
   * - A request held valid from the first cycle after reset is taken only after the filter clear; an APB read in the first cycles after reset; a region request while isolated is dropped and counted
     - ``reset_first_cycle``
     - listed
   * - Reset in mid-traffic with host and region requests outstanding, then traffic again
     - ``reset_mid_traffic``
     - listed
   * - Reset in mid-traffic with recalls and a quiesce in flight
     - ``case_reset_during_quiesce``
     - listed
   * - Reset in mid-traffic while an APB write is in flight; every register then reads its reset value
     - ``reset_apb_in_flight``
     - listed
   * - An APB write and a host request in the first cycle after reset; an enable during the filter clear acts at once and its credits follow the clear
     - ``first_cycle_after_reset``
     - listed
   * - Reset while a failed region's lines are scrubbed and another region has requests in flight, then both regions enabled again from epoch 0
     - ``case_reset_during_scrub``
     - listed
   * - Start from random state in every flop and memory before reset
     - every reset test above, and ``host_basic``, ``mixed_random``, ``miss_to_ar``, ``write_partial_order``, ``regs_access``, ``errors``, ``quiesce_reenable``, ``region_failure``, ``victim_back_to_back``, ``case_five_ports_one_line``, ``dbuf_bank_share``, ``credit_overrun_active`` and ``credit_count_failed``, each marked ``random-start`` in the list
     - listed

Every other test starts the design from unknown values, which the reset must
clear. The entries marked ``random-start`` in ``dv/tests/tests.list`` start it
instead from random two-state values in every flop and memory of ``cha_top``,
drawn from the entry's seed, and then run as usual. The testbench stays in four
states. Each such run prints a signature of the design's outputs before the
first clock edge and at the end of the first reset, and fails if any output bit
is unknown before the first edge, which shows that the random start did not take
effect. The list holds every reset test and at least one test of each test file
this way. Run one entry by hand with ``make sim TEST=name SEED=n START_STATE=n``.
These entries run in the simulator only, because the Verilator build is compiled
without random reset values, so they add no coverage data.

Second review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Case
     - Test
     - Status
   * - A read-own from a quiescing region to a set the walk has passed is recalled before isolation
     - ``quiesce_credit_behind_walk``
     - listed
   * - Every held credit of a quiescing region spent on a read-own behind the walk, each after the line before was recalled, costs no extra pass
     - ``quiesce_read_own_behind_walk``
     - listed
   * - A read-own behind the walk while the walk's recall of another line is held, at the formal and the product sizes
     - ``case_quiesce_read_own_late``
     - listed
   * - A response held by a quiescing region delays isolation; responses queued for a failed region are discarded and never reach the reloaded accelerator
     - ``reload_stale_response``
     - listed
   * - A partial write over a poisoned word keeps the poison; a full-word write clears it
     - ``poison_partial_write``
     - listed
   * - A failure before the region received any data of its read-own does not poison the line
     - ``fail_before_data``
     - listed
   * - Error data taken by a region names a tracker that a later read-own of the region reuses; the read-own's data never leaves the home, so the failure does not poison the line
     - ``fail_after_error_data``
     - listed
   * - A region fails while the error answer to its read-own still waits for room at its port; the entry ends without an evict lookup or a poisoned write, the scrub finishes and the region is enabled again. The erroneous address differs from a line the region owns dirty only in its instance bits, and that line reads back poisoned. Afterwards the host must have ``REQUEST_LIMIT`` reads in flight at once against a 600-cycle memory, which an entry left over from the failure would prevent, and the re-enabled region is quiesced within 6,000 cycles
     - ``fail_with_error_queued``
     - listed
   * - A request that would park on a slot freed in the same cycle looks up again instead
     - ``case_model_park_on_freed_slot`` (written for the formal size)
     - listed
   * - R stays 90% busy with a full filter and slow recall answers (victim buffer now 24 slots)
     - ``r_busy_full_filter``
     - listed

System tests
------------

The system testbench ``cha_sys_tb`` (``dv/tb_sys/``) joins the region cache to
the home agent. One ``cha_top`` (instance 0, 3.0 ns clock) has its region port 0
wired to home port 0 of ``cha_rc_top``. The cache's home ports 1 to 3 are served
by the behavioural homes of the cache's testbench, and the home's region ports 1
to 3 stay isolated with their inputs idle. The host model, the AXI memory model
and the home's APB driver come from the home's testbench, the cache's APB driver
from the cache's testbench, and an accelerator driver of its own runs on the
fabric clock with random valid and ready.

The testbench keeps one shadow memory, written from the two specifications, for
every line either agent touches. A line starts with the memory model's value
(the behavioural home's value for homes 1 to 3). An accelerator store enters the
shadow when the cache takes it, and a load must return the shadow as it stood
then, because requests to one line complete in the order the cache took them.
The host writes a line (a store into its Exclusive or Modified copy) only while
no accelerator request is open on it, and the write enters the shadow at once,
so every load has exactly one expected value. Host reads may overlap accelerator
requests to their line. A host grant must equal the line's committed value when
the home took the read (every store whose response has arrived), with any prefix
of the stores that were open then or were taken while the read was open. Loads
and grants are compared word by word, with the data of a poisoned word ignored
and every poison bit compared. The lines of homes 1 to 3 are also checked by the
cache testbench's reference model, which its behavioural homes use for grant,
recall and writeback data.

Each test ends with a flush. The host reads every line of home 0, which recalls
it from the cache, and then writes back or evicts it, and after a quiet spell of
200 cycles at the memory port memory must equal the shadow. The behavioural
homes recall every line the cache still owns, and their memory must equal the
shadow too. Every ``LINES_VALID`` register of the cache must then read 0, every
read-own grant on region port 0 must have had its acknowledge, and
``DROP_STALE``, ``DROP_ISOLATED`` and ``DROP_CREDIT`` of region 0 and
``DROP_UNEXPECTED`` must read 0 at the home. The bound checkers of both tops run
in every test, and a test fails on any of their reports.

Run one test with ``make sys-sim TEST=sys_share SEED=1``, and the list with
``TB=sys bash dv/run_tests.sh dv/tests/sys_tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Test
     - What it does
     - Status
   * - ``sys_share``
     - Fabric at 0.9 of the home clock, backpressure and answer delays at the host and memory. 48 lines of home 0 (12 in each of four cache sets, so fills make victims) and 12 lines of homes 1 to 3. 4,000 accelerator loads and full, partial and empty stores, with random host reads, upgrades, stores, writebacks and evicts on the lines of home 0. Fails if the cache counts no writeback or evict
     - listed
   * - ``sys_quiesce_full``
     - Fabric at 1.2. Every line of the cache's home-0 quarter (64 sets by 8 ways, 512 lines) is made dirty, and ``LINES_VALID0`` must read 512. The reload sequence of the Region Cache Specification follows: port disabled, fabric clock stopped, region 0 quiesced at the home, fabric reset with its clock stopped and released on the restarted clock, a second window, enable with epoch 2 (read in ``HOME_STATUS``), port enabled. The drain must end with 512 recalls answered with data, region 0 isolated and not failed, ``LINES_VALID0`` 0, ``RECALL_DATA`` 512 and memory equal to the shadow. Then 1,500 checked requests on 64 old lines and 32 lines of the new window, with host traffic, and the flush
     - listed
   * - ``sys_poison``
     - Fabric at 0.5. RPOISON on three words of one line and an RRESP error on another, both on the accelerator's fetch. Loads must return exactly that poison with no error response, full-word stores must clear it and partial stores keep it, every grant must be acknowledged, ``ERROR_ANSWERS`` must read 0, and the home must show the memory error, log it and keep region 0 active with no failed bit. The host then reads both lines through recalls and gets their poison, 500 more requests run, and the flush compares memory's poison per word
     - listed

``sys_quiesce_full`` prints the drain as ``MEASURE sys_quiesce_full
drain_cycles``, counted from the end of the access phase of the ``CMD`` write to
the first cycle with the home's ``irq_o`` high (the quiesce-done interrupt is the
only one enabled, and it rises up to 2 cycles after the event), together with the
number of lines drained. One cache can own at most the 512 lines of its quarter
at one home, so the home's target of 2,048 lines within 6,000 cycles cannot be
set up from the cache. The figure is printed beside it and checked against no
target, and the home's own figure comes from ``drain``.

The system tests do not cover the following:

* The host never writes a line, evicts it or writes it back while an
  accelerator request is open on it, so only host reads race the accelerator
  on one line.
* Only home 0 is quiesced in the reload, because the behavioural homes have no
  quiesce. The cache holds none of their lines at that point.
* The fabric clock runs at 0.5, 0.9 and 1.2 times the home clock, stopped only
  in the drain of ``sys_quiesce_full``, and no reset falls in mid-traffic.
* The tests run in the simulator only and add no coverage data.

Formal properties
-----------------

``make formal`` checks the proof properties with SymbiYosys at the formal size:
two regions, four trackers, a 4-set by 2-way filter and two line addresses. Both
lines fall in one set, so the filter never makes a victim at this size, and the
victim races are left to the directed cases.

Environment
~~~~~~~~~~~

The environment in ``formal/`` drives every port of ``cha_top``. Each requester is
a model that keeps its own state of both lines and sends only requests that are
legal for that state: the host with MESI rules, a region within its credits and
with its current epoch, and at most one open request per line and requester. A
store turns an exclusive line dirty. Snoops and recalls are answered as the
interface specification requires, with the data of a dirty line in either beat
order. Memory answers reads in order. It may answer any read beat with an RRESP
error or with RPOISON set and any write with a BRESP error, and it holds a
stalled beat unchanged.

The proofs start from a formal-only preset. The proof script gives the window
registers of both regions (window 0 over every line) and the interrupt enables
the reset values that software would write first, and the 4-cycle region timeout
where regions may hang. The product RTL is unchanged, and only those reset values
differ in the proof's netlist. Software then enables both regions through the
register port, so region 0 is active from cycle 2 and region 1 from cycle 4, and
the filter has cleared its sets by cycle 4. Afterwards software may quiesce
region 0 in any cycle, and once region 0 is isolated it may clear the interrupt
and enable the region again, any number of times. Each proof fixes the remaining
choices:

* the readies of the requesters and of memory are free in every cycle, or always
  high with memory answering at once and without errors (prompt neighbours);
* a region may stop answering at any cycle, for good;
* requests and stores may be limited to a budget per requester and to the cycles
  up to a given one (the request window);
* a reach proof may pick each request from the line states, which a free run can
  also do, so its trace is a run of the free environment.

A line is held by a requester as the requester's own state says. A region that is
failed, or isolated after it was enabled, holds nothing, because the home has
taken its lines back (with poison where they were lost), and its answers are no
longer checked. The region state from region control is the only signal that the
environment reads inside the design.

Properties
~~~~~~~~~~

The properties are stated at the ports:

* One owner per line: a requester that holds a line exclusive or dirty is its only
  holder.
* Inclusion: the home grants a line, or sends a write-partial its data request,
  only while no other requester holds the line, so every held line was tracked
  and recalled or snooped first.
* Exactly one answer: every completion and data beat fits an open request of the
  requester that receives it, with the opcode and grant that request allows, so
  no request gets a second answer and no answer comes without a request. Every
  snoop and recall names one of the two lines with the opcode of its port.
* Response bound: with prompt neighbours, a line that has open requests gets its
  next answer within 28 cycles of the previous answer on that line or of its
  first request.
* Quiesce bound: with prompt neighbours, the quiesce-done interrupt rises within
  the bound that the interface specification (Quiesce) states for the formal
  sizes, also for a region with both credits' requests in flight at the command
  and a line to recall.
* Quiesce drained: when the quiesce-done interrupt rises, the region holds no
  line and has no open request.

The invariants in ``cha_invariant_checker`` are checked with them in every proof
and in every simulation: a free tracker entry holds no state, each snoop and
read of an entry is either waiting to issue or issued, a waiting entry is on
its line's list, an outstanding snoop belongs to a tracker that waits for it on
the same port, such a tracker has the snoop outstanding or its end on the way, a
snoop ends once, the filter clear runs once, and credits return only to an active
region.

Proofs
~~~~~~

A bounded proof's depth counts the two reset cycles, so a depth of ``d`` checks
cycles 0 to ``d - 3`` after reset. Run times are from start to verdict, including
the model build, on a shared 8-core machine with at most three proofs at a time.
``make formal`` runs the first four proofs and the four reach proofs, which
took 1,658 s in all with ``FORMAL_JOBS=1`` (``quiesce_idle`` in a separate
run). With one job a proof its wall time is that of ``safety``, the longest. ``make formal-deep`` runs the rest, and a
proof of either set that fails is counted as a failure unless its set's
``known_issues.list`` names it.

.. list-table::
   :header-rows: 1
   :widths: 18 36 26 20

   * - Proof
     - Environment and method
     - Checked
     - Result and run time
   * - ``safety``
     - free environment, bounded model check (ABC ``bmc3``), depth 26
     - one owner, inclusion, exactly one answer, invariants, cycles 0 to 23
     - pass, 360 s
   * - ``response``
     - prompt neighbours, one request per requester by cycle 8, bounded model check (ABC ``bmc3``), depth 34
     - response bound, invariants, cycles 0 to 31
     - pass, 284 s
   * - ``quiesce_idle``
     - prompt neighbours, no requests, the quiesce in any cycle up to 8, bounded model check (Yices), depth 54, complete for this environment
     - quiesce bound of 40 cycles for an idle region, invariants, cycles 0 to 51
     - pass, 132 s
   * - ``quiesce_drained``
     - prompt neighbours, region 0 alone with up to three requests and the quiesce by cycle 28, bounded model check (Yices), depth 26
     - quiesce drained, invariants, cycles 0 to 23
     - pass, 128 s
   * - ``safety_recall`` (deep)
     - prompt neighbours with memory errors and poison free, region 0 reads line 0, the host then reads it, and region 0 reads it again, each request as soon as the line states allow, regions may stop answering (4-cycle timeout), the quiesce and re-enable of region 0 in any cycle; bounded model check (ABC ``bmc3``), depth 48
     - one owner, inclusion, exactly one answer, invariants, cycles 0 to 45
     - pass, 132 s
   * - ``safety_trip`` (deep)
     - the environment of ``safety_recall``, depth 94
     - one owner, inclusion, exactly one answer, invariants, cycles 0 to 91
     - time-out at its 6,600 s limit after 69 frames (cycles 0 to 66), so undecided (known issue)
   * - ``quiesce`` (deep)
     - prompt neighbours, region 0 reads line 0, may store into it, then sends a write-partial of line 0 and a read-own of line 1, all by cycle 32, and the quiesce in any cycle up to 32; bounded model check (ABC ``bmc3``), depth 118, complete for this environment
     - quiesce bound of 80 cycles, invariants, cycles 0 to 115
     - pass, 1,227 s
   * - ``quiesce_free`` (deep)
     - prompt neighbours, region 0 alone with up to three requests of its choice and the quiesce by cycle 28, bounded model check (ABC ``bmc3``), depth 114
     - quiesce bound of 80 cycles, invariants, cycles 0 to 111
     - time-out at its 4,800 s limit after 40 frames (cycles 0 to 37), before its first deadline, so undecided (known issue)
   * - ``safety_pdr`` (deep)
     - free environment, PDR (ABC ``pdr``), 2,400 s limit
     - one owner, inclusion, exactly one answer, invariants, unbounded
     - 14 invariants proved, none of the three properties; stopped by hand after 750 s (known issue)
   * - ``safety_induction`` (deep)
     - free environment, k-induction of length 12 (Yices)
     - one owner, inclusion, exactly one answer, invariants, unbounded
     - induction step fails on exactly one answer (known issue), 97 s

``quiesce_idle`` is complete for its environment: the command is written by
cycle 10 and each deadline falls by cycle 51, so the depth checks every quiesce of
every run to its deadline. The ``quiesce`` proof of the deep set is written the
same way for a loaded region. The command is written by cycle 34 and each
deadline falls by cycle 115, and its runs hold an idle region, a region with one
request in flight, and a region with a request in flight on each credit and
line 0 still owned, for that one sequence of requests. It passes on ABC ``bmc3``,
so the 80-cycle bound holds for every quiesce in that environment. Yices had
reached cycle 76 of it after 41 minutes. ``quiesce_free``, which lets region 0
choose its requests, stopped at its limit after cycle 37. Its earliest deadline
falls in cycle 87, so it has not checked the bound, and the bound stands unproved
for other sequences of requests. In ``reach_quiesce`` the loaded quiesce takes 69 cycles from the
command to the interrupt.

``safety`` reaches cycle 23 of the free environment, the first cycle in which the
host can hold a line, and no region holds a line within its depth, so it checks
the first grant only. Each further cycle roughly doubles its run time, which keeps
a bounded proof of the free environment near this depth. The data path is not
what costs the time: every proof script keeps only the cone of influence of its
assertions and assumptions, which leaves out the data words of the data buffer,
memory and the data beats, and the netlist of ``safety`` holds 5,978 flop bits.

``safety_recall`` and ``safety_trip`` give up free choices for depth. Their
neighbours are prompt and the requests follow one sequence on line 0 (region 0
reads it, the host reads it, region 0 reads it again), but in every cycle a region
may stop answering, software may quiesce region 0 or enable it again, and memory
may answer with errors and poison. They check states that ``safety`` never
reaches: a region that owns a line, the host's request that recalls it, a quiesce
or failure of the owner while the recall is out, and the owner's answer.
``reach_recall`` covers the recall in cycle 37 of this environment, within the
depth of both. The host receives the line in cycle 49 and region 0 owns it again
in cycle 73 (``reach_trip``), so only ``safety_trip`` is deep enough for the
whole trip. It stopped at its limit after cycle 66, which holds the host's grant
but not region 0's second read, so no proof checks the properties through the
whole trip.

Four wider environments were started at depth 48 or 94 and stopped by hand
between cycles 20 and 24, because their frame times doubled from about cycle 20
on: the free environment itself, prompt neighbours with free requests from all
three requesters, with and without a budget of two requests each, and the
sequence above with region 1 also sending two requests of its choice. An
assume-guarantee split of the properties over the tracker, the filter, the snoop
engine and region control was not written.

``response`` reaches cycle 31, which holds the first answer to a request sent
early but no wait behind a handover, so the response bound is not proved for a
line that changes hands.

Two unbounded methods were tried on the free environment, and neither closed.
PDR (``safety_pdr``) works on each assertion in turn. On the merged design it was
stopped by hand after 750 s, short of its limit, with 14 of the 35 invariant
assertions that the checker then held proved in every reachable state (the
write-once invariant has since been removed, because a poisoned write may wait
behind one that is out): the filter clear, the credit refill of
region 1, and for each tracker entry that reads are waiting or issued, that a
waiting entry is listed and that a tracker waiting for a snoop has it outstanding
or its end on the way. It proved none of one owner, inclusion and exactly one
answer. Two earlier runs did no better on those three: one on the design before
the last merge proved 18 invariants in 22 minutes, and one on the environment
before the preset start proved nothing in 41 minutes. k-induction of length 12
(``safety_induction``) fails its induction step on exactly one answer. The step
starts from a state that reset cannot reach,
in which the home still holds a data answer for a host request that has already
been answered. To exclude such states, invariants must tie the ingress stages,
the tracker entries, the response unit's queues and the data buffer to the
requesters' open requests, and these are not written.

The ``quiesce_drained`` proof found a fault that no simulation had shown. A
request that region 0 sent with a held credit in the cycle in which its drain
ended was still in the ingress FIFO when the region was isolated, and it entered
a tracker after the quiesce-done interrupt. The region idle signal of the ingress
now also counts a request entering the FIFO in the same cycle, and the proof
passes.

Reach
~~~~~

Each reach proof is a cover run that must reach every cover point in its
environment. A cover point that cannot be reached is a fault of the environment.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof
     - Cover points
     - Reached in cycle
   * - ``reach_free``
     - free environment of ``safety``: region 0 has requests open on both lines, and the host holds a line
     - 8 and 23
   * - ``reach_trip``
     - prompt neighbours: region 0 owns line 0, the host then holds it, and region 0 owns it again
     - 25, 49 and 73
   * - ``reach_failure``
     - prompt neighbours and a 4-cycle timeout: region 1 owns line 0 and stops answering once the host's read of the line is in, fails, and the host receives the line poisoned
     - 64
   * - ``reach_recall`` (deep)
     - environment of ``safety_recall`` and ``safety_trip``: region 0 takes a recall of line 0 while it owns the line and the host waits for it
     - 37
   * - ``reach_quiesce``
     - prompt neighbours: region 0 owns line 0, has a write-partial of line 0 and then also a read-own of line 1 in flight, is quiesced with both in flight and line 0 owned, raises the quiesce-done interrupt, and is enabled again and active
     - 25, 26, 27, 29 (the command), 98 (the interrupt) and 102

The traces show that the environments reach these cases, and each is a run of the
free environment. The handover, the failure and the loaded quiesce all lie far
beyond cycle 23, so ``safety`` does not check them. ``safety_recall`` checks one
owner, inclusion and exactly one answer through the recall of line 0 from
region 0 for the host and its answer, and ``safety_trip`` through the host's
grant, with a failure or quiesce of region 0 free in every cycle, but for one
sequence of requests only. Only the deep ``quiesce`` proofs check the
loaded quiesce, and only for its bound. Simulation checks all three.

Each property also runs as a concurrent assertion in every top-level simulation:

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Property
     - Assertion
     - Form in simulation
   * - One owner per line
     - ``a_one_owner`` (``cha_top_checker``)
     - holders followed from grants, evicts, snoop answers and writeback completions at the ports
   * - Inclusion
     - ``a_inclusion`` (``cha_top_checker``)
     - as above, checked at each grant
   * - Exactly one answer
     - ``a_rsp_requested``, ``a_dat_requested`` and the answer checks (``cha_top_checker``)
     - every answer fits an open request, and requests left open are reported at the end of the test
   * - Response bound
     - ``a_response_bound`` (``cha_proof_checker``)
     - every request of a live requester is answered by the end of the test; open requests are counted per port and ``txn_id``, and the longest wait of an ID for its next answer is reported but not checked
   * - Quiesce bound and quiesce drained
     - ``a_quiesce_bound``, ``a_quiesce_drained`` (``cha_top_checker``)
     - the drain limit of the interface specification (6,000 cycles for up to 2,048 lines), and no line held at isolation
   * - Invariants
     - the assertions of ``cha_invariant_checker``
     - the same expressions as in the proofs, at both sizes

The simulation forms differ from the proofs where the testbench differs from the
proof environment. The 28-cycle response bound of the ``response`` proof holds
only there: every neighbour takes every message at once, memory answers without
delay, each requester sends one request by cycle 8, and no region hangs or is
quiesced. The testbench neighbours are not prompt, and the interface
specification states no wait bound that holds for them (a requester that holds
an acknowledge holds its line), so in simulation the response bound is checked
only as an answer to every request by the end of the test.

Region cache proofs
-------------------

The region cache (``cha_rc_top``) has its own proofs at its formal size
(``CHA_FORMAL_SIZE``): one home port, 2 sets by 2 ways, 2 miss entries, 2
writeback entries, 4 tags and crossing FIFOs of 4 entries. ``make formal`` runs
the proofs in ``formal/rc/`` with those of the home, and ``make formal-deep`` runs
the longer ones in ``formal/deep/`` whose names begin with ``rc_``. With
``FORMAL_ONLY='rc_.*'`` in the environment, ``formal/run.sh`` runs only the
cache's proofs of a set.

Environment
~~~~~~~~~~~

The environment in ``formal/rc/cha_rc_formal_top.sv`` drives every port of the
cache. The fabric clock is tied to the home clock and both resets are released
together, so the crossing is proved only at equal clocks and never with a fabric
reset alone. Software writes the fabric port enable once after reset.

The accelerator offers one request at a time and holds it until it is taken. It
picks a load or a store, one of eight lines of the home (two sets, four tags
each), a beat, byte enables and data, and a tag that has no request in the
cache. It takes responses when it likes. The core proofs cut the crossing's
request outputs in the proof script, and the same accelerator then drives the
pipeline directly. Its response is the pipeline's response, which has no ready.

The home keeps to its region-port rules. It enables the port once (epoch 0 to 1),
in a cycle of its choice or in the first cycle after reset, and sends the
``REGION_CREDITS`` pulses of the enable and one for each request after it
arrived, never in the cycle of the new epoch. It grants each read-own with beat 0
and then beat 1 (or answers it with an error on both beats), completes a
writeback with ``RSP_COMP_DATAREQ`` while the cache owns the line in its view and
with a stale ``RSP_COMP`` otherwise, and completes an evict with ``RSP_COMP``,
in any order and after any delay. It recalls only a line the cache owns in its
view, which starts with the acknowledge of the grant, one recall of a line at a
time and at most two recalls at once. It serves no writeback, evict or read-own of a
line while it recalls that line. Tracker numbers are free 8-bit values that are unique
among the grants, recalls and data requests still open. Every message it offers
is held until the cache takes it, and it takes the cache's answers and data when
it likes, or at once in the recall bound proofs. The home never changes the
epoch again, never aborts and never fails, and software never aborts a home.

A RAM read in the cycle its word is written returns ``x``, which the proof script
turns into a free value. The script maps the design to gates before it cuts the
cone of the properties, which leaves the data paths out of the proof.

Properties
~~~~~~~~~~

The properties are stated at the ports, except that the cache's hold on a
recalled line ends with the pipeline's recall answer, so that a read-own sent
while the answer waits at the home port is legal.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Property
     - Proof (``cha_rc_formal_top``)
     - Simulation (``cha_rc_proof_checker``)
   * - Every recall answered exactly once
     - ``a_recall_once``: every ``RSP_SNP_ACK`` or ``RSP_SNP_ACK_DATA`` and every
       data beat fits a recall taken and not yet answered, no beat follows an
       answer without data, and a recall ends with its answer and both beats
     - ``a_recall_once``, ``a_recall_data_once``, per home, cleared by an abort
   * - Recall bound
     - ``a_recall_bound``: with the home taking answers at once and one recall at
       a time, the answer is on the port within 12 cycles of the cycle the
       recall was taken
     - ``a_recall_bound``: 12 cycles to the first cycle the answer is presented,
       for a recall taken when no recall of any home was open and no other home
       took one in the same cycle, not counting the cycles in which its home
       holds a presented response
   * - Every accelerator request answered exactly once
     - ``a_response_once``: every response has the tag of a request in the cache
       and its opcode
     - ``a_response_once`` on the fabric clock, cleared by a fabric or core reset
   * - No read-own for a line held or with a writeback entry
     - ``a_read_own``: no read-own of a line granted and not since given up by a
       recall answer, a writeback or an evict, of a line with a read-own open,
       or of a line whose writeback or evict is not complete
     - ``a_read_own``, with the granted lines kept in a table as large as the
       cache and its writeback table, ``a_held_room`` if it overflows
   * - No request without a credit
     - ``a_credit``: the credit count by the home's region rules is above zero
       in the cycle of each request
     - ``a_credit``

``a_port_known`` in the proofs also requires each request's ``txn_id`` to name
an entry of the formal size that has no request open. Each proof has a reach
proof in the same environment with three cover points: a line filled, a line
recalled with data, and a line filled, stored into, recalled with its data and
filled again (``c_line_round_trip``). The bounded proofs are as deep as the
cycle in which the round trip is reached, plus one.

The exactly-once properties are checked as at most once, with the right tag or
tracker. That every request and recall is answered at all is checked by the
recall bound for recalls, and for accelerator requests only by the testbench's
scoreboard at the end of each test.

Proofs
~~~~~~

A depth of ``d`` checks cycles 0 to ``d - 1`` including the two reset cycles,
and each bounded proof is one cycle deeper than the cycle in which its reach
proof completes the round trip. The run times are wall times on the shared 8-core
machine, loaded by other work, with three proofs at a time. ``make formal`` runs
``rc_safety`` only, which stops at its 240 s limit, and every other proof of the cache is in
the deep set, because each takes longer than the 4 minutes that the cache has in
``make formal``.

The three safety proofs of the deep set do not finish. Each cycle beyond 28 at
least doubles the solver's time, so none reached the cycle of its round trip within
the time given, and the four properties stand unproved beyond the cycles
listed. These runs used an earlier environment in which the home could also
grant a read-own while it recalled the line. That environment allows every run
of the present one, so its cycles without a failure hold for the present one.
The reach proofs were run with the present environment.

.. list-table::
   :header-rows: 1
   :widths: 22 40 16 22

   * - Proof
     - Environment and method
     - Depth
     - Result and run time
   * - ``rc_safety``
     - free home, enable in any cycle, fabric clock tied, bounded model check (Yices)
     - 36
     - undecided: cycles 0 to 29 checked without a failure at the 240 s limit; failed in cycle 21 on the earlier RTL (see Findings); in ``known_issues.list``
   * - ``rc_safety_reach`` (deep)
     - environment of ``rc_safety``, cover (Yices)
     - 40
     - pass: filled in cycle 22, recalled with data in 32, round trip in 37; 439 s
   * - ``rc_safety_started`` (deep)
     - as ``rc_safety``, the home enables in the first cycle and the accelerator starts 4 cycles later, bounded model check (ABC ``bmc3``)
     - 37
     - undecided: cycles 0 to 33 checked without a failure at the 1,800 s limit; in ``known_issues.list``
   * - ``rc_safety_started_reach`` (deep)
     - environment of ``rc_safety_started``, cover (Yices)
     - 40
     - pass: filled in cycle 22, recalled with data in 32, round trip in 37; 629 s
   * - ``rc_recall_bound`` (deep)
     - as ``rc_safety_started``, one recall at a time, the home takes every answer at once, 12-cycle bound, bounded model check (ABC ``bmc3``)
     - 37
     - undecided: cycles 0 to 33 checked without a failure at the 1,800 s limit; in ``known_issues.list``
   * - ``rc_recall_bound_reach`` (deep)
     - environment of ``rc_recall_bound``, cover (Yices)
     - 40
     - pass: filled in cycle 22, recalled with data in 32, round trip in 37; 164 s
   * - ``rc_core_safety`` (deep)
     - as ``rc_safety_started`` below the crossing, bounded model check (ABC ``bmc3``)
     - 32
     - undecided: cycles 0 to 23 checked without a failure at the 1,800 s limit; in ``known_issues.list``
   * - ``rc_core_safety_reach`` (deep)
     - environment of ``rc_core_safety``, cover (Yices)
     - 36
     - pass: filled in cycle 16, recalled with data in 26, round trip in 31; 285 s

Findings
~~~~~~~~

``rc_safety`` failed in cycle 21 on ``a_port_known``, and in an earlier run of
the same environment also on ``a_read_own``, on the RTL before the abort was
changed to hold read-owns and acknowledges until it reaches the miss table. A
request that the pipeline took in the cycles around the abort of an epoch change
started a miss entry that the abort then ended, but the entry's read-own still
left, and the entry could be taken again for the same line:

* Stimulus: the accelerator sends loads of line 6 (address ``0x180``) with
  tags 0 and 1, taken in cycles 10 and 12. The home enables the port (epoch 0 to
  1) in cycle 13 and sends credit pulses in cycles 14 and 15.
* Expected: the abort ends every miss entry of the home with error responses,
  so no read-own leaves for a request taken before it, and the home never sees
  two read-owns of one line open at once.
* Seen: miss entry 0 starts for line 6 in cycle 14 and is marked as an error by
  the abort in cycle 15, but its read-own (``txn_id`` 0) leaves in cycle 16. The
  entry ends, starts again for tag 1 on line 6, and sends a second read-own of
  line 6 with ``txn_id`` 0 in cycle 20, while the home is answering the first,
  and the new entry takes the first read-own's answer.

With the present RTL, ``rc_safety`` checks cycles 0 to 29 without a failure
and is still undecided at its 240 s limit, so it stays in
``formal/rc/known_issues.list``.

The same fault
appeared in the core environment within 11 cycles when the accelerator may send
in the cycle of the enable, so the core proofs and ``rc_safety_started`` let the
accelerator start 4 cycles after the enable, as in the normal start, and check
everything else behind it. The abort of a later epoch change or of the register
command is not checked by any proof.

In simulation, ``make rc-sim TEST=rc_random_r100 SEED=4`` compiles the proof
checker with the testbench and passes with none of its assertions firing. With
the recall bound set to 2 cycles and the read-own check inverted, both fire in
that test. The credit check was not probed that way.

Protocol model counterexamples
------------------------------

Each counterexample that ``make model`` finds in the message-level or the
pipeline model becomes a directed case. The pipeline races depend on exact
cycles that the ports cannot force, so their cases sweep the delays, and they
are written for the formal size (one set of two ways, one victim slot). At the
product size they run the same stimulus, which may not reach the race.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Counterexample
     - Test
     - Status
   * - An ending read-own of a quiescing region needs a fresh tracker for its recall while every tracker waits on the same line, and the quiesce deadlocks
     - ``case_model_quiesce_read_own_waiters``
     - listed
   * - A quiescing region's read-own after the walk passed its set leaves it isolated while owning the line
     - ``case_model_quiesce_read_own``
     - listed
   * - A completion still queued for a region at isolation reaches the reloaded accelerator
     - ``case_model_stale_completion_after_reload``
     - listed
   * - Two requests to one line in consecutive cycles both miss the CAM and the line gets two heads
     - ``case_model_same_line_back_to_back``
     - listed
   * - A lookup one cycle behind the decision that made its line a victim misses both the row and the victim buffer
     - ``case_model_victim_forward``
     - listed
   * - A read parks on a victim slot in the cycle the slot is freed and is never woken
     - ``case_model_park_on_freed_slot``
     - listed
   * - A newer allocation takes a freed slot ahead of the allocation FIFO head
     - ``case_model_alloc_fifo_order``
     - listed
   * - An allocation joins the empty FIFO in the cycle its slot is freed and is never woken
     - ``case_model_alloc_wake_same_cycle``
     - listed

Region cache model cases
------------------------

The region cache's protocol model found the counterexamples listed under
"Region cache findings" of the protocol model document, and settled the open
rules listed there under "Region cache decisions". Each of them is a directed
test of the cache's top-level testbench (``dv/tb_rc/``), named ``rc_model_*``
and written for the formal size (two sets of two ways, two miss entries, two
writeback entries, four tags, one home, two credits). A test started at the
product size stops with an error. Run one test with ``make rc-sim
TEST=rc_model_fill_tag_bypass SEED=1 SIM_OPTS=+define+CHA_FORMAL_SIZE``, and the
formal-size list, which also holds the random, reset, register and recall tests
that fit that size, with ``SIZE=formal TB=rc bash dv/run_tests.sh
dv/tests/rc_tests_formal_size.list``.

Lines A, B and C share set 0, and D and E share set 1. The behavioural home
grants 12 cycles after a read-own and completes 6 cycles after a writeback or
evict, and the accelerator takes every response at once. A test is a sweep of
runs, and every run has lines of its own. A run ends when every request has its
response and the home has nothing open. The run's port events are then printed,
every line of the run is loaded back (both beats) and recalled, and
``FAB_STATUS`` must count no request, ``LINES_VALID0`` must read 0 and the error
log must hold no record that the run did not expect. Loads, recall data,
writeback data and clean answers are checked against the reference model, and
the bound port checker runs throughout.

The accelerator port reaches the pipeline through the crossing, so a race on
one pipeline cycle is found by sweeping the delay of the last stimulus, one run
per delay. A negative delay holds the home's grant and places the stimulus
around its release. The testbench records when a request enters the pipeline and when its
response leaves it (the crossing signals at the top), together with every
message on the home port and the accelerator port. A test prints, as a line
beginning ``race:``, the offset of the last stimulus from the event that marks
the race in every run, and fails unless the sweep falls on both sides of that
event. A load hit leaves the pipeline three cycles after it enters, so a request
that enters two cycles before a fill's response is picked while the fill is in
S1 and is the operation right behind it.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Model finding
   * - ``rc_model_victim_wait``
     - Loads of A and B, then a load of C that displaces A. A load of A is swept from 6 cycles before to 8 cycles after C's second grant beat (offsets from 7 cycles before to 7 after C's fill response), with A clean and with A dirty. A load that enters the pipeline after the fill misses, and its read-own waits for A's ``RSP_COMP`` (clean) or for A's second writeback beat (dirty), exactly one read-own follows, and the load returns the reference data. An earlier load hits, and C then displaces B. The same sweep with a recall of A in place of the load (from 4 cycles before the beat) must be answered once, ``RSP_SNP_ACK`` for the clean line and ``RSP_SNP_ACK_DATA`` with the stored bytes for the dirty one. The home holds A's victim request in its FIFO until the answer, so the recall is taken ahead of it
     - ``no_victim_wait`` (``model_rc_victim_wait``)
   * - ``rc_model_fill_tag_bypass``
     - A load of A, and a second load of A swept from 6 cycles before to 6 cycles after the grant's second beat. Exactly one read-own for A, and both loads return the reference data in order
     - ``no_tag_bypass``
   * - ``rc_model_merge_then_load``
     - With A owned, a partial store to A (beat 0) and a load of A (beat 0), 0 to 3 fabric cycles apart. At a gap of 0 they enter the pipeline in consecutive cycles, and the load must return the merged bytes. A recall of A, issued from 4 cycles before the store is sent to 6 cycles after it is taken, is answered with data. A fill of C that displaces A, released 0 to 6 cycles after the store, writes back the merged line. With two ways a hit makes A the most recently used line, so a load of B runs between the store and the fill, and the closest run has the fill's response two cycles after the store's
     - ``no_macro_stall``
   * - ``rc_model_replay_ahead_of_new``
     - Two loads of A before the grant, and a third request to A swept from 6 cycles before to 6 cycles after the grant's second beat, a load in one sweep and a full-beat store in the other. The same two sweeps follow with three loads waiting, so the fill completes two and the third replays. Responses in acceptance order, one read-own, and no load accepted ahead of the store sees it
     - ``no_replay_state`` (``model_rc_replay_ahead_of_new``)
   * - ``rc_model_recall_unsent_writeback``
     - A (dirty, then clean) and B fill set 0, the credit pulses stop, and loads of C and D take both credits, so C's fill leaves A's writeback or evict unsent. A recall of A is answered ``RSP_SNP_ACK_DATA`` (dirty) or ``RSP_SNP_ACK`` (clean), and no writeback or evict of A is sent after the credits resume. Then, with the credits running, a recall of dirty A swept from 4 cycles before to 6 after C's second grant beat must be answered with data, and a writeback of A sent before it must get only the stale ``RSP_COMP``
     - ``no_unsent_answer``
   * - ``rc_model_free_in_allocation_cycle``
     - Clean A held as an unsent evict (as above), a recall of A, and a load of A swept from 3 cycles before to 8 after the recall is issued. The recall is answered ``RSP_SNP_ACK``, no evict is sent, and once the credits resume exactly one read-own for A is sent and the load completes. Then with the evict sent and held in the home's FIFO, its completion is released from 3 cycles before the load is sent to 6 cycles after it is taken, and the one read-own for A must follow the ``RSP_COMP``
     - ``no_free_same_cycle``
   * - ``rc_model_ack_behind_recall_answers``
     - Dirty A and clean B fill set 0. C's grant is held while recalls of A and B are taken, and the home's response and data ready stay low from before the recalls until 4 to 12 cycles after C's second grant beat. Loads of D and E follow the grant, so E needs C's miss entry. C's ``RSP_ACK`` is sent exactly once, after both recall answers, C's fill finishes ahead of it, and C's entry sends no read-own before the acknowledge has left
     - ``no_ack_hold``
   * - ``rc_model_recall_between_fills``
     - Loads of A and B with both grants sent together, and a recall of A issued 0 to 4 cycles after A's ``RSP_ACK``. The recall is answered within 12 cycles of being taken at every delay
     - ``no_turns``
   * - ``rc_model_recall_meets_fill``
     - A load of B and a partial store to A, both grants sent together, and the home recalls each line 0 to 6 cycles after its ``RSP_ACK``. The recall of A is answered ``RSP_SNP_ACK_DATA``, after the store's response has left the pipeline, and the read-back load finds the stored bytes. The test prints how close the recall came to A's fill
     - decision on a recall that finds a filled miss entry
   * - ``rc_model_recall_writeback_with_miss``
     - Dirty A in a writeback entry, unsent (credits stopped) and then sent (held in the home's FIFO), a load of A waiting for the entry, and a recall of A. The answer is ``RSP_SNP_ACK_DATA`` from the entry, no writeback of A follows an unsent one, a sent one gets the stale ``RSP_COMP``, exactly one read-own for A comes after that, and the load returns the stored bytes
     - decision on a recall that finds a writeback entry and a miss entry
   * - ``rc_model_error_answer_waiters``
     - A load, a store and a load of a line the home refuses. Three error responses in order, no ``RSP_ACK``, no line installed, two ``RC_ERR_ANSWER`` records, and a later load sends a new read-own
     - decision on error answers
   * - ``rc_model_two_fills_two_loads``
     - Loads of A, B, A and B with both grants held and then sent back to back. One read-own per line, two responses per line in order. Then loads of A, B and A with the grants sent together and a hit to D sent 0 to 6 cycles after A's second grant beat (offsets from 2 cycles before to 3 after B's fill response). The four tags leave no room for a second load of B in this sweep
     - ``no_second_limit`` (``model_rc_two_fills_two_loads``)
   * - ``rc_model_reservation_wait``
     - Dirty A and B fill set 0, the fill of C displaces A, and the home holds A's writeback in its FIFO, so one writeback entry stays taken. Loads of X and Y in set 0 follow. Only one of them may send its read-own while A's writeback is held, and the second read-own must follow A's ``RSP_COMP``. The case stops the credit pulses instead, but then the credits and not the writeback entries hold back the second read-own
     - ``no_reserve_send`` (``model_rc_reservation_wait``)
   * - ``rc_model_replay_misses_again``
     - A store and two loads of A (three in a second sweep) before the grant, and the home recalls A 0 to 6 cycles after A's ``RSP_ACK``. The recall is answered ``RSP_SNP_ACK_DATA`` with the stored bytes, at most two read-owns of A are sent, a second one only after the acknowledge, and every load returns the reference data. The test prints how close the recall came to the last replay
     - decision on a replay that misses (``model_rc_replay_misses_again``)
   * - ``rc_model_parked_retry``
     - Loads of A and B with both grants held, then two loads of C, which park because both miss entries are busy. Once the grants are released 20 to 24 cycles later, exactly one read-own is sent for each line and both loads of C are answered in order. The four tags leave no room for the case's load of A that joins A's entry
     - decision on parked requests (``model_rc_parked_retry``)

In ``rc_model_recall_meets_fill`` the race is not reached at the ports. The
cache sends ``RSP_ACK`` in the cycle after A's fill enters the pipeline, and the
home can recall only after it has the acknowledge, so at every delay the recall
is taken no earlier than the cycle in which A's fill leaves the pipeline. The
test checks the outcome at every delay and reports the closest approach. The
model's case needs a fill that is still waiting to enter the pipeline after its
acknowledge has left, and no stimulus at the ports produced one.

In ``rc_model_replay_misses_again`` the race is not reached inside the cache.
The recall is taken from 3 cycles before to 4 cycles after the last replay's
response leaves the pipeline, but every waiting load had replayed and hit before
the recall was served, so no run sent a second read-own. The outcome is checked at
every delay.

The formal-size list also holds ``rc_abort_waiting_for_entry``, which follows
from running the abort tests at that size. A home fails with both miss entries
waiting on it and two more requests (C and D) waiting for a free entry. When the
home is aborted by a new epoch, the two requests in the entries must end with
error responses, C and D must then be served in the new epoch, and every
read-own sent after the epoch change must be acknowledged. When it is aborted by
``HOME_CMD``, C and D take the entries and wait without a credit, and the new
epoch that follows must end them with error responses, again with every read-own
sent after the change acknowledged. Each abort that ends an entry must leave one
``RC_ERR_ABORT`` record. It failed on the first RTL (a read-own left in the new
epoch for an entry the abort then ended, and no abort record was made) and
passes since the abort fix.

Region cache reset races and counters
-------------------------------------

RTL simulation cannot produce a fabric reset inside the setup and hold window of
a fabric edge. The crossing's unit testbench therefore places the register
values that such a reset can leave, by ``force`` and ``release`` on the FIFO's
pointer and entry registers at the reset edge, and then lets one request of the
new accelerator through. The register names sit in two tasks of the testbench.
The entry cases run in their own testbench, ``cha_rc_cdc_race_tb``, which is
the crossing's testbench started with those cases alone.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Status
   * - ``unit:cha_rc_cdc_tb``, placed reset cases
     - With 23 requests passed and answered, a fabric reset meets the edge that moves a pointer from 23 to 24: the request FIFO's write pointer is left at 23 or at 24, and the response FIFO's read pointer is left at 23 or at 24 with one old response waiting. The hold must end, exactly one request of the new accelerator must be taken, no request may be taken after the hold began but that one, the request written on the reset's edge must never be taken, and its response must be delivered
     - listed
   * - ``unit:cha_rc_cdc_race_tb``
     - With 23 requests passed and answered, a fabric reset meets the edge that commits the request at 23 and writes the next one at 24. The write pointer is left at 24 and entry 24 holds the racing request, and in a second case a mix of the two (the committed request's even bits and the racing request's odd bits). The write address follows the held flag, which the port reset leaves alone, so the racing push cannot land in entry 23. The pipeline must take exactly two requests after the reset, the committed one and one of the new accelerator, the racing request must never be taken, and every request taken must be one the accelerator sent
     - listed
   * - ``rc_counter_joins``
     - With every home holding its grant 60 cycles: one load of a new line, then two loads of one new line back to back, then a load and two stores of one new line. ``MISSES`` rises by 1 for each line and equals the read-owns the homes see, and ``HITS`` rises by 0, 0 and 2, because the fill completes a load behind the oldest and the stores run again
     - listed
   * - ``rc_recall_abort_counts``
     - Two dirty lines of home 2. A recall of the first is answered as usual. The home then stops taking responses, recalls the second, and moves its epoch on while the answer waits at the port, so the answer is withdrawn. The testbench counts the recall answers and those with data that the home takes on every port, and ``RECALLS`` and ``RECALL_DATA`` must each rise by exactly those counts (1 and 1)
     - listed
   * - ``rc_victim_abort_counts``
     - At home 0 with dirty lines and at home 1 with clean ones, one set is filled one line past its ways, so one victim request is sent as usual. The credit pulses then stop, misses in other sets take every credit but one, and the fill of one more line of the set takes the last, so its victim request waits at the port. One credit pulse lets the port take the request, and the epoch moves on in the next cycle, which withdraws it. The test fails unless the port took that request and no credit was left. ``WRITEBACKS`` and ``EVICTS`` must each rise by the writebacks and evicts that left on the ports (1 and 1)
     - listed

Region cache checker cases
--------------------------

These tests give the cache's checkers input that keeps the Region Cache
Specification's rules around an abort, around the recall bound and after a
refused writeback, and each also checks the cache's own answers and lines.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Status
   * - ``rc_beat_order_abort``
     - Home 1 recalls a dirty line, takes beat 0 of its data and then holds its data ready low for 300 cycles with beat 1 presented. ``HOME_CMD`` aborts the home, beat 1 must be withdrawn and ``LINES_VALID`` of the home must read 0. The home is enabled with a new epoch, a store makes a second line dirty, and its recall must be answered with both beats and the stored data, which the home port checker sees as a new pair starting with beat 0. The first line then reads as memory holds it, because its store was lost with the abort
     - listed
   * - ``rc_beat_pair_abort``
     - Home 1 recalls a dirty line with its data ready held low, so beat 0 waits at the port. The ready rises in the cycle after the ``HOME_CMD`` access, in which the port aborts the home, so beat 0 is taken in the abort cycle and beat 1 must not be presented in the next cycle. The test fails unless beat 0 was taken in exactly that cycle. The home is enabled with a new epoch, and the recall of a second dirty line must be answered with both beats and the stored data
     - listed
   * - ``rc_abort_cmd_beat_taken``
     - A dirty recall of home 1 is answered while the home takes nothing, so the answer and beat 0 wait at the port. The home takes both in the cycle after the access phase of a ``HOME_CMD`` write, which is the cycle the abort reaches the port. Beat 1 must not be presented then or later, ``LINES_VALID`` of the home must read 0, ``ABORT_BUSY`` must be clear and the abort done bit set. After a new epoch a second dirty recall must leave with both beats, and both lines must read back
     - listed
   * - ``rc_abort_epoch_taken``
     - The home takes what the cache presents in the cycle a new epoch appears: the answer to a recall of a clean line, and later beat 1 of a dirty line's recall data, whose answer and beat 0 it took a cycle earlier. Each must carry the old epoch, and nothing may be presented in the next cycle. The testbench drives the new epoch on the port a cycle ahead of the home model's own enable, so that the model still takes the message. Both lines must read back after the aborts
     - listed
   * - ``rc_abort_waiting_grant_beat``
     - Homes 0 and 1 each hold three grants and release them in the same cycle, so their beats take turns into the miss table, and ``HOME_CMD`` aborts home 1 0 to 5 cycles into the beats. At least one abort must fall in a cycle in which a beat of home 1 waits for the miss table, whose FIFO the abort empties. Every load must get its response, home 0's with the reference data, at least one of home 1's must end with an error response at every offset, and home 1's lines must read as memory holds them after it is enabled again
     - listed
   * - ``rc_recall_withdrawn_by_abort``
     - Home 0 owns a dirty line and presents a recall of it as the other three homes move their epochs on, so the recall waits at the pipeline's input behind their aborts. Home 0 then moves its own epoch on once the recall has waited 1 to 6 cycles, one run for each. The recall must be gone from the pipeline's input in the cycle of its home's abort, the pipeline must never take it and home 0's port must send no answer in the next 40 cycles. ``RECALLS`` must not move, ``LINES_VALID0``, ``ABORT_BUSY`` and ``ERRLOG_STATUS`` must read 0, and loads of both beats then return memory's value, because the store was lost with the line. The pipeline checker's ``a_recall_held`` allows this withdrawal
     - listed
   * - ``rc_recall_after_refused_writeback``
     - Home 0 owns every way of one set dirty, and a fill in the set sends the writeback of one of them, which home 0 answers with an error. The entry frees, ``RC_ERR_ANSWER`` is logged with the line and the writeback's ``txn_id``, and the store is lost, while the home still counts the line owned. A load of the line then sends a read-own, and the home recalls the line before it grants it, so the recall meets the miss entry waiting for its grant. The recall must be taken once and answered ``RSP_SNP_ACK`` exactly once with no data, the grant must follow the answer and be acknowledged once, the load must return memory's value, and ``RC_ERR_UNEXP_RECALL`` must be logged with the line and the recall's ``trk_id``. ``MISSES`` must rise by 2, ``WRITEBACKS`` by 2 (the refused writeback and that of the victim of the load's fill), ``RECALLS`` and ``ERROR_ANSWERS`` by 1, and ``HITS``, ``RECALL_DATA`` and ``EVICTS`` not at all. The pipeline checker's ``a_open_miss_recall_before_grant`` allows this recall, because no beat of the grant has arrived, and its ``a_open_miss_recall_logged`` and ``a_open_miss_recall_bare`` check the record and the answer
     - listed
   * - ``rc_recall_bound_other_homes``
     - Homes 2, 3 and 1 recall five dirty lines together while fills of homes 1 to 3 that displace dirty victims run through the pipeline, and home 0 recalls a dirty line two cycles later. The test fails unless home 0's recall is taken after the five and before the last of their answers, so it is not alone and the recall bound does not apply to it. Every recall must be answered exactly once with its data, no recalled line may stay owned, and the lines must load back with their data
     - listed
   * - ``rc_recall_bound_held_response``
     - Home 0 recalls a dirty line around the second grant beat of one of its read-owns, with the recall placed from 4 cycles before to 4 cycles after the grant's release. From the second grant beat the home holds its response ready low until a response has waited 8 cycles, so in some runs the recall's answer waits behind the held ``RSP_ACK``. Each run must send exactly one ``RSP_ACK`` and one recall answer with its data, and leave the granted line owned and the recalled one not. The test fails unless at least one run presents the answer after the ``RSP_ACK`` is taken
     - listed
   * - ``rc_core_reset_alone``
     - A core reset with ``fab_rst_n`` high, while a response waits at the accelerator port and a request is presented to the disabled port. The accelerator is reset with the core and drops both. The port must stay closed through the reset, ``FAB_CTRL`` and ``REQS`` must read 0 after it, no request may be taken before ``FAB_CTRL.ENABLE`` is set although the homes are enabled, and then exactly one response, to the new request, must arrive
     - listed
   * - ``rc_core_reset_pulse``
     - As ``rc_core_reset_alone``, with the fabric clock at 0.25 of the home clock and a core reset one home cycle long, which falls between two fabric edges at seed 1. The homes keep their epoch until their first edge in the reset
     - listed
   * - ``rc_core_reset_widths``
     - As ``rc_core_reset_alone``, repeated for core resets of 1 to 8 home edges at fabric clocks of 0.25, 0.5 and 1 of the home clock, each starting 0 to 3 home cycles (seeded) after the port is busy, so that short resets fall between two fabric edges or span one. Every home's epoch must be 0 after each reset. The port checker must accept the dropped response and request up to the second fabric edge after ``rst_n`` rises, and the register and crossing checkers must hold at a reset one edge long
     - listed

Region cache miss count
-----------------------

Every test of the cache's top-level testbench ends by reading ``MISSES`` and
comparing it with the ``OP_READ_OWN`` requests that the cache sent on all home
ports since the last reset or ``COUNTER_CLEAR``. In the Region Cache
Specification (Registers, Messages to and from a home, Order on one line, Abort)
a request counts when it allocates a miss entry and not when it joins one, and
every entry sends one read-own unless an abort ends it first. An entry whose line
a recall takes before its waiting requests run again sends one more read-own,
which is not counted. The testbench takes a read-own as such a repeat when it
comes from the entry (``txn_id``) of its line's last read-own, no other line has
used that entry since, and a request of the line accepted before the line's last
fill is still without a response when the new grant or error answer is taken,
and it compares ``MISSES`` with the read-owns less the repeats. Error answers
and timeouts change neither count. Three events widen the comparison to a range:

* An abort, by a new epoch or by ``HOME_CMD``, may end entries that have not
  sent their read-own. The upper limit grows by the number of lines of that home
  with a request in the cache at the abort, counting requests without a
  response and those that a fabric reset left in the core.
* ``COUNTER_CLEAR`` may fall between an allocation and its read-own. The lower
  limit falls by the number of lines with a request in the cache at the clear.
* A fabric reset leaves requests in the core whose responses never reach the
  testbench. The lower limit falls by one for each read-own of such a line that
  would be a repeat but for those requests.

Both limits saturate at 0xFFFF_FFFF, which no test reaches. Every other test is
checked exactly, and the test prints the read-owns, the repeats and which of the
two checks it ran. The
specification does not say in which cycle an allocation is counted, so a test
that reads ``MISSES`` in mid-run does so only once every allocation it expects
has sent its read-own and no other can follow.

``rc_miss_joins`` makes two lines of one set miss at home 0 while the home holds
both read-owns in its request FIFO. Six more requests of other tags join the two
entries, four on the first line and two on the second, with two loads of the
first line back to back and partial and full stores among them.
``MISSES`` must read 2 with the grants held, after the fills and after one more
load of each line, which hits. The test is in ``dv/tests/rc_tests.list``.

Coverage
--------

``make coverage`` reports line and branch coverage of the RTL and the cover
points below. The Verilator build of ``make test`` is instrumented for it
(``--coverage-line`` and ``--coverage-user``, with the testbench and the
checkers left out by ``dv/coverage/cha_coverage.vlt``), and every test of
``dv/tests/tests.list`` run there writes its own data file under
``build/coverage/data``. ``make coverage`` merges those files with
``verilator_coverage``, so continuous integration builds the testbench only
once. Where a listed test has no data newer than the binary, ``make coverage``
runs the whole list in Verilator itself first.

A line counts as covered when a statement block that contains it has run, and a
branch arm when an ``if`` or ``else`` arm, a ``case`` item or one side of a
``?:`` operator has been taken. The instances of one source line are merged.
The target is 90% of lines and 90% of branch arms over the whole RTL. The check
fails below either target, when a listed test left no data (a test listed as a
known issue excepted), and when a line of the data or of the exclusion list
cannot be parsed.

Exclusions are listed with their reasons in ``dv/coverage/exclusions.tsv``. An
entry names the source text of its line, and the check fails if that text is gone
or matches no coverage point, so the list cannot go stale. Only arms that no
stimulus can reach at the product size are excluded. A hole that a test could
reach gets a test.

Four listed tests were written for holes and for a surviving test bug:
``register_decode`` (free offsets of every region block),
``unexpected_tracker_numbers`` (an acknowledge for a tracker number past the last
tracker, and one for every tracker from a region that waits for nothing),
``error_answers`` (the error answers the ``errors`` test leaves out) and
``dbuf_bank_share`` (requester data and memory data competing for the data buffer
banks, with the longest run of ``axi_r_ready_o`` low checked against 8 cycles).

.. list-table:: Coverage of the Verilator run of ``dv/tests/tests.list`` (``make coverage``)
   :header-rows: 1
   :widths: 22 26 26

   * - Unit
     - Lines
     - Branch arms
   * - ``common``
     - 29 of 29 (100%)
     - 24 of 24 (100%)
   * - ``data_buffer``
     - 98 of 98 (100%)
     - 72 of 72 (100%)
   * - ``ingress``
     - 88 of 90 (97.8%)
     - 37 of 40 (92.5%)
   * - ``mem_if``
     - 94 of 94 (100%)
     - 114 of 114 (100%)
   * - ``region_ctrl``
     - 263 of 263 (100%)
     - 95 of 98 (96.9%)
   * - ``snoop_engine``
     - 68 of 68 (100%)
     - 28 of 30 (93.3%)
   * - ``snoop_filter``
     - 179 of 179 (100%)
     - 103 of 104 (99.0%)
   * - ``top``
     - 15 of 15 (100%)
     - none
   * - ``tracker``
     - 191 of 191 (100%)
     - 160 of 164 (97.6%)
   * - Overall
     - 1,025 of 1,027 (99.8%)
     - 633 of 646 (98.0%)

The figures come from the Verilator run of every listed test except
``drain_loaded`` (a known issue, which leaves no data) and ``rand_overflow``,
which is marked simulator-only in the list because the unoptimized Verilator
build takes over 15 minutes a seed for it. 84 of the 85 cover point bins are hit.

The holes left are written to ``build/coverage/report.txt``. Three of them are
``if`` arms of the ingress request check that run but are not counted: each is a
``return`` inside a function, and the counts of the ``else`` arms below them
show how often they were taken. The others are a saturating counter and the error
log overflow count at their limits (2^32 and 2^16 events), a credit count above
``REGION_CREDITS``, an unaligned register address, a write to ``WIN_ENABLE``
without ``PSTRB[0]``, two snoop engine timer arms, the allocation FIFO pointer
wrapping, and four tracker paths for an allocation wake or a failed requester.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in the checker module ``cha_coverage``, bound
into ``cha_top``. Most sample the ports, and a few sample the signals between
the units. ``make coverage`` counts the hits of every bin from the data files,
because ``get_coverage()`` returns 0 in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Covergroup
     - Bins
   * - ``cg_host_answer``
     - Each host opcode with each answer it can get: data, completion with a
       grant, data request, stale completion and error answer
   * - ``cg_host_grant``
     - Data granted Shared and Unique
   * - ``cg_region_answer``
     - Each region opcode with each answer it can get, and host opcodes sent by a
       region
   * - ``cg_write_partial_bytes``
     - Write-partial data beats with no, some and all bytes enabled
   * - ``cg_snoop_answer``
     - Host and region answers without data, and with data before, between and
       after their two data beats
   * - ``cg_credit``
     - A region request sent with its last credit, so that all credits are in
       use, and one sent while the region held all its credits
   * - ``cg_epoch``
     - Every epoch step, 0 to 1, 1 to 2, 2 to 3 and the wrap from 3 to 0
   * - ``cg_region_state``
     - Every region state change: enable, quiesce, isolation, failure while
       active and while quiescing, enable after a failure
   * - ``cg_walk_join``
     - A region joining the walk alone, and while another region quiesces or
       fails
   * - ``cg_line_order``
     - Requests open on one line (1, 2 to 4, 5 to 7, 8 or more), and ports that
       sent a request for one line within 4 cycles (1 to 5)
   * - ``cg_memory_read``
     - Reads in flight at an AR: fewer than ``MEM_READS``, as many as the
       request limit (``REQUEST_LIMIT``), and ``MEM_READS``
   * - ``cg_memory_beat``
     - R beats of different IDs interleaved, RPOISON on one word and on two or more,
       RRESP errors on beat 0 and beat 1
   * - ``cg_memory_write``
     - A BRESP error
   * - ``cg_victim``
     - Victim slots in use (fewer than ``NUM_VICTIMS`` and all), and allocations
       waiting for a slot (1 to 7, 8 to 23, 24 or more)
   * - ``cg_error_log``
     - Every error log code
   * - ``cg_apb``
     - Register accesses with and without ``PSLVERR``

In the run above 84 of the 85 bins are hit. ``MEM_READS`` reads in flight were
never reached in that run, which predates the tracker pool: only 40 trackers
then took requests that read memory. With the pool, requests may hold
``REQUEST_LIMIT`` (48) entries, which equals ``MEM_READS``.

Deliberate test bugs
--------------------

``make mutants`` plants each fault of ``dv/mutants/mutants.tsv`` (the home) and
of ``dv/mutants/rc_mutants.tsv`` (the region cache) in a copy of ``rtl/`` and
runs the test named in its row. These faults are deliberate test bugs and are
never applied to the RTL itself. Every row of both tables runs in continuous
integration, and each run prints the rows and faults it selected and then the
counts: faults killed, survivors proved equivalent, waived, and recorded as
known issues. A row added later with the id of an earlier row plants the same
fault and names another test for it, and the fault counts as killed if any of
its rows kills it. A run fails on a fault that neither dies nor has an outcome in
its survivors file, on a build error, a wall-clock time-out, a line that cannot
be found, a failing baseline test, and on a survivors file with more than two
waived faults.

Each table keeps 30 faults. A row leaves only when its fault does not build or
its line is gone from the RTL. It then moves, with its reason, to
``dv/mutants/retired.tsv`` or ``dv/mutants/rc_retired.tsv``, and a later draw adds
a row in its place with the same class. Rows are never rewritten: where edits move
a line, the runner finds the same text nearest the recorded line. ``M34``,
``M37`` and ``RC29`` have their text twice in their file, and the nearest one is
the line they were drawn on (the collector's reset, the snoop take and the
stage's reset).

Home table
~~~~~~~~~~

The rows cover every unit folder: ingress 4, tracker 6, snoop filter 4,
snoop engine 5, memory interface 5, data buffer 2 and region control 4, with 15
rows in control logic and 15 in data paths. These rows were redrawn or changed
after the first draw:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rows
     - Change
   * - ``M16``, ``M23``, ``M30``
     - retired when the ingress's pending error record became one record lane
       per source; ``M31``, ``M32`` and ``M33`` drawn in their place
   * - ``M32``, ``M33``
     - retired because they took the lines of ``M17`` and ``M18`` again, with
       the same faults; ``M34`` and ``M35`` drawn in their place
   * - ``M06``, ``M28``
     - retired when the data buffer was split into separate memory and inbound
       RAMs; ``M36`` and ``M37`` drawn in their place
   * - ``M08``
     - retired with the ingress's single inbound data register; ``M38`` drawn in
       its place
   * - ``M02``, ``M16``, ``M20``, ``M21``, ``M23``, ``M29``, ``M30``
     - the test column was set in place to the test that catches the fault,
       before rows were only added; no old or new text changed
   * - ``M01``, ``M31``
     - a second row names a test that catches the fault

Of the retired rows only ``M06`` had survived its test (it was waived: the
write-bank turn between requester and memory data could let one writer win
several conflicts in a row). The split data buffer gives each writer its own
RAM in every bank, so no line keeps a write turn and the fault has no line to
come back on. The other retired rows had been killed. No row came back.

A fault that survives its test is recorded in ``dv/mutants/survivors.tsv`` with
its outcome and evidence. ``dv/mutants/prove.sh DIR ID`` runs the proof files
of a fault in ``dv/mutants/proofs/``, each on a copy of ``rtl/`` with the fault
planted. An ``eqy`` file proves the unit with the fault equal to the unit without
it. It leaves the changed register or net unmatched, so that it is carried inside
the proof with the logic that reads it, and it passes only if every output and
every other register of the unit matches. A proof of a reset value therefore
shows that the register is written before anything reads it.

A fault that is harmless only because of what a neighbouring unit guarantees is
proved with SymbiYosys files instead. The first runs the unit that reads the
changed signal twice, once with the original line and once with the faulty one,
with the guarantee as an assumption, and every output must match. The second
proves the guarantee itself over the neighbouring units. Each file also has a
task without its assumption, which is expected to fail and shows that the
assumption is what the proof rests on.

The proofs are not part of continuous integration, because together they take
about half an hour on the shared machine. All seven were run again on the
current RTL, with the times given in ``dv/mutants/survivors.tsv``. The ``M19``
proof file was also run once against a change that does alter behaviour (the
timer's recall flag loaded with 1 at every restart), and ``eqy`` then failed 384
partitions and ended with ``DONE (FAIL)``.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Fault
     - Outcome
     - Evidence
   * - M04
     - proved
     - ``M04_region_ctrl.sby`` proves region control unchanged by the fault at
       the product size, given that the tracker's busy bit covers every recall
       queued or outstanding. ``M04_guarantee.sby`` proves that guarantee at the
       formal size for requesters that may answer any snoop or recall at any
       time. Its product-size task ends with an induction counterexample to a
       list invariant of the harness, so the guarantee is not proved at the
       product size.
   * - M09
     - proved
     - ``M09_region_ctrl.sby`` proves region control unchanged by the fault at
       the product size, given that the ingress idle output is low for the
       region of a request in the allocation register, and
       ``M09_guarantee.sby`` proves that guarantee at both sizes.
   * - M18
     - waived
     - Changes only whether the walk or a lookup reads the filter first in the
       first cycle after reset in which both ask, and that order is free.
   * - M19
     - proved
     - ``M19.eqy``, snoop engine at the product size
   * - M24
     - proved
     - ``M24.eqy``, tracker at the formal size
   * - M25
     - proved
     - ``M25.eqy``, snoop filter at the product size, with the filter RAM as a
       black box
   * - M34
     - proved
     - ``M34.eqy``, snoop engine at the product size
   * - M36
     - proved
     - ``M36_entry.sby`` proves the tracker entry unchanged by the fault at the
       product size, given that a decision for an entry other than a walk that
       snoops or recalls also carries another action, a park or an allocation
       wait. ``M36_guarantee.sby`` proves that guarantee at the formal size
       across the snoop filter, the tracker and the ingress.

Region cache table
~~~~~~~~~~~~~~~~~~

The region cache's 30 faults (ids ``RC01`` onwards) were drawn by the same
script with ``MUTANT_SET=rc``. Its units and their files are listed in
``dv/mutants/rc_units.tsv`` together with the test first expected to catch a
fault in each file. The draw takes 15 lines in control logic and 15 in data
paths, round-robin over the units. Each row runs its test on the region cache
testbench (``make rc-sim``) or on a unit testbench (``unit:NAME``). Use
``MUTANT_SET=rc bash dv/mutants/run.sh DIR [ID...]`` to run the table by hand, and
``MUTANT_UNITS`` to keep the rows of some units only.

``RC03`` selected the RAM macro in ``cha_ram_1rw`` and did not build, so it was
moved to ``dv/mutants/rc_retired.tsv`` and ``RC31`` was drawn in its place.
``RC28`` was retired when each crossing FIFO pointer became one Gray register,
and ``RC32`` was drawn in its place. ``RC28`` had been killed while its line
stood. Rows added later name the tests that catch ``RC10``, ``RC13`` (twice),
``RC15``, ``RC24``, ``RC25`` and ``RC27``. No row was rewritten.

The table below gives the verdicts of ``MUTANT_SET=rc bash dv/mutants/run.sh``
on every row: 25 faults killed, 4 survivors proved equivalent and 1 waived.
A survivor is recorded with its reason and evidence in
``dv/mutants/rc_survivors.tsv``, and ``MUTANT_SET=rc bash dv/mutants/prove.sh DIR
ID`` runs its proof files. The region cache's proofs are SymbiYosys miters that
start from reset: the original and the faulty unit run side by side with every
input shared and free, every output is compared in every cycle, and helper
assertions, which hold every other register and RAM word of the two copies
equal and the changed flag equal wherever it is read, let k-induction close.
Registers and RAM words without a reset start equal in both copies, which stand
for one chip. Each has a cover task that reaches the reads of the changed flag,
and each was shown able to fail by planting a killed fault of the same unit
under the fault's id from a scratch table. ``RC02`` is proved on the whole region
cache in one step from every state in which the registers of the two flat
netlists agree. ``RC21`` is proved harmless only under the APB4 rule that every
access phase follows a setup phase seen out of reset, and is waived because a
transfer cut by ``rst_n`` breaks that rule and its result is not specified.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 14 52

   * - Fault
     - Unit
     - Class
     - Verdict
     - Test
   * - RC01
     - ``cha_rc_cdc``
     - control
     - killed
     - ``unit:cha_rc_cdc_tb``
   * - RC02
     - ``cha_rc_pipe``
     - control
     - proved
     - ``RC02_top.sby``, the output drives nothing at the top level
   * - RC04
     - ``cha_rc_miss``
     - control
     - proved
     - ``RC04_miss.sby``, the flag is read only after it is loaded
   * - RC05
     - ``cha_rc_wb``
     - control
     - killed
     - ``rc_random_r100``
   * - RC06
     - ``cha_rc_home``
     - control
     - killed
     - ``unit:cha_rc_home_port_tb``
   * - RC07
     - ``cha_rc_regs``
     - control
     - killed
     - ``unit:cha_rc_regs_tb``
   * - RC08
     - ``cha_rc_cdc``
     - control
     - killed
     - ``unit:cha_rc_cdc_tb``
   * - RC09
     - ``cha_rc_pipe``
     - control
     - killed
     - ``rc_random_r100``
   * - RC10
     - ``cha_rc_arrays``
     - control
     - killed
     - ``rc_a1_ack_at_limit``
   * - RC11
     - ``cha_rc_miss``
     - control
     - killed
     - ``rc_random_r100``
   * - RC12
     - ``cha_rc_wb``
     - control
     - killed
     - ``rc_random_r100``
   * - RC13
     - ``cha_rc_home``
     - control
     - killed
     - ``rc_reset_errlog``
   * - RC14
     - ``cha_rc_regs``
     - control
     - killed
     - ``unit:cha_rc_regs_tb``
   * - RC15
     - ``cha_rc_cdc``
     - control
     - killed
     - ``rc_reset_first_cycle``
   * - RC16
     - ``cha_rc_cdc``
     - data
     - killed
     - ``unit:cha_rc_cdc_tb``
   * - RC17
     - ``cha_rc_pipe``
     - data
     - killed
     - ``rc_random_r100``
   * - RC18
     - ``cha_rc_miss``
     - data
     - killed
     - ``rc_random_r100``
   * - RC19
     - ``cha_rc_wb``
     - data
     - proved
     - ``RC19_wb.sby``, the flag is cleared at allocation
   * - RC20
     - ``cha_rc_home``
     - data
     - killed
     - ``unit:cha_rc_home_port_tb``
   * - RC21
     - ``cha_rc_regs``
     - data
     - waived
     - none, only an APB access without a setup phase sees it (``RC21_regs.sby`` proves it harmless under that rule)
   * - RC22
     - ``cha_rc_cdc``
     - data
     - killed
     - ``unit:cha_rc_cdc_tb``
   * - RC23
     - ``cha_rc_pipe``
     - data
     - killed
     - ``rc_random_r100``
   * - RC24
     - ``cha_rc_miss``
     - data
     - killed
     - ``rc_abort_cmd_acks_held``
   * - RC25
     - ``cha_rc_wb``
     - data
     - killed
     - ``rc_a3_recall_held_victim``
   * - RC26
     - ``cha_rc_home``
     - data
     - killed
     - ``unit:cha_rc_home_port_tb``
   * - RC27
     - ``cha_rc_regs``
     - data
     - killed
     - ``rc_errlog_lost_count``
   * - RC28
     - ``cha_rc_cdc``
     - data
     - retired, line gone
     - ``unit:cha_rc_cdc_tb`` (killed it while its line stood)
   * - RC29
     - ``cha_rc_pipe``
     - data
     - proved
     - ``RC29_pipe.sby``, the flag is written in the first cycle after reset
   * - RC30
     - ``cha_rc_miss``
     - data
     - killed
     - ``rc_random_r100``
   * - RC31
     - ``cha_rc_pipe``
     - control
     - killed
     - ``rc_random_r100``
   * - RC32
     - ``cha_rc_miss``
     - data
     - killed
     - ``rc_abort_during_errors`` (survives its drawn test ``rc_random_r100``)

Three region cache tests were written for these faults. ``rc_errlog_lost_count``
sends 33,600 and then 65,600 unexpected responses from the homes and reads the
lost count of ``ERRLOG_STATUS`` past half its range and at its saturation.
``rc_abort_cmd_acks_held`` aborts a home by ``HOME_CMD`` while its filled misses
cannot send their acknowledges, and then checks that misses on every home still
complete. Its twin ``rc_abort_epoch_acks_held`` aborts the home by a new epoch
instead.
``rc_reset_errlog`` resets the whole cache three times in mid-traffic and
reads ``ERRLOG_STATUS`` before the homes are enabled again, when no record may
have entered the log. ``rc_reset_traffic`` caught ``RC13`` on an earlier
pipeline and no longer does, because the traffic before its resets changed, so
``RC13`` has a row for each.

``RC32`` was drawn in place of ``RC28``, whose line is gone, and has a test of
its own. ``rc_abort_during_errors`` fails a home with 32 requests waiting on
eight of its misses, then aborts it by ``HOME_CMD`` and, one or two cycles
later, by a new epoch. The second abort therefore meets the entries that the
first one ended before their error responses have left. The test checks one
error response for each request, ``ABORT_BUSY`` and the abort interrupt, and
then that stores to every home still complete. With the fault, the second abort
gives back the writeback reservations a second time and the writeback table's
bound assertions fail. No miss can reserve again, so the stores never complete.
``MUTANT_SET=rc bash dv/mutants/run.sh DIR RC32`` counts the fault killed.
