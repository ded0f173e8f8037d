Design Review
=============

Before design work started, the architecture was reviewed by working concrete
cases through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Each finding came with a
failing case. The first review's findings were fixed in the architecture before
the RTL was written, unless the fix column says otherwise. A second review of
the plan added six cases. Their fixes are rules in the interface specification
(or, for the victim buffer size, in the shared sizes), and the listed test shows
whether the design keeps each rule.

The last column names the test or run that shows the case. A name without a
mark is in the regression list. A name marked "planned" is in the test plan but
not yet in the regression list, so the case has not been run. The pipeline
cases from the protocol models (``case_model_`` names other than the quiesce and
reload ones) are written for the formal size. They sweep the race's timing, and
at the product size they may not reach it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - With every victim slot taken, a request that needs one leaves the pipeline and tries again, but a newer allocation behind it takes each slot as it frees, so the first request can wait for ever.
     - serious
     - Waiting allocations queue in a FIFO. A freed slot is kept for the FIFO head, and while the FIFO is not empty every new allocation joins its tail.
     - ``filter_overflow``, ``case_model_alloc_fifo_order``, ``victim_fifo_wait`` (victim buffer and allocation FIFO held full, worst wait against the victim bound), ``rand_overflow``
   * - R2
     - A region's write-partial to a line the host holds Modified: the region's bytes are written first and the host's snoop data then overwrites them.
     - serious
     - The data request of a write-partial waits until every snoop and recall is answered. Requester bytes rank above snoop data, which ranks above memory data.
     - ``write_partial_order``, ``case_write_partial_late_snoop``, ``case_write_partial_own_line``
   * - R3
     - A transaction ends while its memory read is still out. Its tracker number is reused as ARID, and the old read's beats land in the new transaction's slot.
     - serious
     - A transaction ends only when every snoop, recall and memory read it issued has been answered, also after a region failure.
     - ``tracker_reuse``; assertion ``arid_unique`` in the memory interface checker
   * - R4
     - In one cycle, a new request and a victim or walk transaction both join the list of one line, and neither sees the other, so the line gets two heads.
     - serious
     - One list insertion per cycle, compared with the insertion of the cycle before. Victims no longer join line lists.
     - ``case_model_same_line_back_to_back``, ``walk_spawn_race`` (a delay sweep, since the cycle cannot be forced from the ports); one-owner property of ``make formal`` (bounded, see the test plan)
   * - R5
     - A lookup one cycle behind a decision that moved line V to the victim buffer finds V neither in the row nor in the buffer, allocates it again and grants a second owner.
     - serious
     - The decision stage forwards the victim it made together with the row, and a match counts as a victim-buffer hit.
     - ``case_model_victim_forward``, ``victim_back_to_back`` (product and formal size). The formal proofs do not cover it, because two lines in a 2-way set make no victim.
   * - R6
     - A region is isolated while another requester's recall to it is still queued or in flight, so the recall is never answered or its dirty data is lost.
     - serious
     - Isolation also needs the ingress stages empty and no transaction waiting on a message to or from the region.
     - ``case_quiesce_host_ru`` (host read-unique to a line of a quiescing region, walk reaching the set last)
   * - R7
     - The writeback buffer held each line until its B, about 64 cycles, which allows only a quarter line of writes per cycle. Draining 2,048 dirty lines took about 8,000 cycles, and mixed traffic could not keep R 90% busy.
     - serious
     - Line data is freed at the last W beat. Issued addresses wait for B in a 32-entry in-order table, and reads to those lines wait in a hold queue beside the read queue.
     - ``raw_order``, ``r_busy_mixed``, ``drain``
   * - R8
     - Requests still in a region's ingress FIFO were thrown away at isolation and never answered.
     - serious
     - The FIFO keeps draining during a quiesce while credits are withheld.
     - ``case_quiesce_full_fifo``; ``make formal`` checks that no answer is extra or mismatched (bounded, see the test plan)
   * - R9
     - The victim bound of one recall was wrong: a victim waited behind every request on its line, and an allocation could wait through several slot turnovers.
     - serious
     - A victim tracker waits only for the line's decided transaction, other requests wait on the slot, and the bound is stated from the FIFO position.
     - ``rand_overflow``, ``victim_fifo_wait`` (wait caused by victims bounded at the ports)
   * - R10
     - A drain needs 512 set reads and 2,048 spawned lookups, 43% of 6,000 cycles, but the walk was capped at a third of the lookups and its spawned lookups were not counted.
     - serious
     - Spawned lookups count as walk work, and the walk may take every second lookup slot while others wait.
     - ``drain_loaded`` (known issue), ``drain_loaded_clean``, ``drain_loaded_stress`` (drain time and other regions' throughput in one run)
   * - R11
     - Forwarding in the compare stage chained one decision into the next lookup's compare, two stages of logic in one cycle.
     - serious
     - Forwarding uses registered decision results in the decision stage.
     - ``make synth`` (whole design at 333 MHz, met by the synthesis estimate, no layout yet)
   * - R12
     - A request that met a busy line used one lookup on arrival and another when woken, so the ingress fell below one request per cycle.
     - serious
     - The same-line search runs before the filter read, and the filter is read only when the search misses. AR moves to cycle 6 or 7.
     - ``conflicted_no_lookup``, ``ingress_rate``, ``miss_to_ar``
   * - R13
     - A region that keeps its old credits across a re-enable can overflow its FIFO.
     - minor
     - A region zeroes its credits when its epoch changes, and the home sends no credit in that cycle.
     - ``case_reenable_credits``
   * - R14
     - A failed region's own writeback or write-partial, already decided, left memory stale.
     - minor
     - The poison rule covers them: the line is written with every poison bit set.
     - ``case_timeout_during_writeback``
   * - R15
     - A region that joins the walk while a set read is in flight could miss that set.
     - minor
     - A region joins at the first set not yet read.
     - ``case_walk_join``
   * - R16
     - A reset of the home alone leaves memory owing responses on IDs that are then reused.
     - minor
     - The specification requires the neighbours to be reset with the home.
     - ``reset_mid_traffic``
   * - R17
     - With the filter full, every allocation makes a victim, so allocations run at about 8 per slot hold time.
     - minor
     - None. It is inherent in an inclusive filter with a bounded victim buffer. The buffer now has 24 slots (see S6), and the overflow test reports the rate.
     - ``rand_overflow`` (allocation rate reported)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - An idle region is told to quiesce while it holds unused credits. The walk starts at once, and after it has passed a set the region uses a credit for a read-own of a line in that set and dirties it. Nothing recalls the line, and the region is isolated while it owns it, so the data is lost at reload and the filter still names the region.
     - serious
     - Every line a region gains by read-own during a quiesce is recalled before it is isolated.
     - ``quiesce_credit_behind_walk``, ``case_model_quiesce_read_own``
   * - S2
     - A region holds its response ready low, so a completion for it stays queued after its transaction ended. The region fails or finishes its quiesce, is reloaded, and the new accelerator receives the old completion as the answer to its own request with the same ID.
     - serious
     - A quiescing region is isolated only when its outbound queues are empty, with its timer running on them. A failure discards every message queued for the region.
     - ``reload_stale_response`` (after a quiesce and after a failure), ``case_model_stale_completion_after_reload``
   * - S3
     - A write-partial of one byte to a poisoned line clears the poison of the whole 64-bit word, so seven lost bytes read as good data. Keeping poison always would instead stop a full overwrite from repairing the word.
     - serious
     - One rule in the data buffer, the writeback buffer and the memory model: a write that is not poisoned clears a word's poison only if it writes all eight bytes, otherwise the poison bits are ORed.
     - ``poison_partial_write``
   * - S4
     - A region's read-own of a host-Modified line has collected the host's data, but no data has gone to the region when the region fails. The line is then poisoned although the home held the only good copy.
     - serious
     - A read-own or write-partial that has sent the region nothing finishes its snoops, writes the collected data with its own poison and clears the region's ownership. Only lines the region held can be lost.
     - ``fail_before_data``, ``fail_read_own_at_port``, ``case_fail_with_data_at_port``
   * - S5
     - A request compares against the victim buffer and hits a slot that frees in the same cycle, then parks on it one cycle later and misses the wake-up. With light traffic the request and every later one to the line hang.
     - serious
     - The decision stage checks that the slot is still valid and holds the line, counting a free in that cycle, and otherwise sends the request back to look up again.
     - ``case_model_park_on_freed_slot``, and the snoop filter's unit testbench (``cha_snoop_filter_tb``) with the slot freed in the compare, decision and output cycles
   * - S6
     - With the filter full, every read miss needs a victim slot. At 0.45 misses per cycle, 8 slots allow each slot about 18 cycles, which leaves too little for a recall that crosses to the fabric clock. A 20-cycle recall answer gives about 30 cycles per slot, 0.27 misses per cycle and about 53% R occupancy.
     - serious
     - The victim buffer has 24 slots, with 24 victim trackers and 40 general trackers. At 0.45 misses per cycle each slot may be held about 53 cycles, and 40 general trackers still cover the 32 that reads need.
     - ``r_busy_full_filter``

Protocol models
---------------

The protocol models found two further cases that neither review had listed.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M1
     - An allocation decides in the cycle its victim slot is being freed, sees the slot busy and joins the empty allocation FIFO. The free looked at the FIFO before the push, so the slot stays free and the request is never woken.
     - serious
     - The FIFO head is woken whenever a slot is free and the head is waiting, not only by the free pulse.
     - ``case_model_alloc_wake_same_cycle``; pipeline model run ``no_level_wake``
   * - M2
     - A read-own of a quiescing region ends while every tracker is taken by requests waiting on the same line. The recall of its line needs a new tracker, none can free, and the quiesce deadlocks.
     - serious
     - The read-own's line is handed to the walk, which queues a recall transaction behind it once a tracker frees. The requests waiting on the line recall it themselves and end meanwhile, so a tracker always frees.
     - ``case_model_quiesce_read_own_waiters``
