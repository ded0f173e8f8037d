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

A code review of the RTL and the testbench, after every unit ran at the top
level, added the cases under Code review. Two of its fixes changed the
architecture (the quiesce hand-off and the loaded drain), and a reviewer who had
not written them read the requirements and the changed parts of the
microarchitecture and worked cases through them. Those findings are under
Review of the quiesce hand-off and the loaded drain.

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

Code review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - A quiescing region spends its held credits one at a time on read-owns to sets the walk has passed. Each started another full pass of 512 sets, so 8 credits could add 8 passes (9,179 cycles for 2,048 lines).
     - serious
     - A read-own that decides after the region joined the walk hands its line to the walk, which queues a walk recall behind it in the line's list. Isolation waits for those recalls, and the extra passes are removed.
     - ``quiesce_read_own_behind_walk`` (4,151 cycles), ``case_quiesce_read_own_late`` (both sizes), ``quiesce_credit_behind_walk``, ``case_model_quiesce_read_own``, ``case_model_quiesce_read_own_waiters``; assertions ``a_own_handoff``, ``a_handoff_room``, ``a_done_after_handoffs``
   * - C2
     - The drain target was measured with the other regions idle only, although the reconfiguration use case drains one region while the others run.
     - serious
     - The loaded workload is fixed in the test plan as the mixed random region mix at full credit rate, and the drain and the throughput are measured in one run, dirty and clean. The write bandwidth a loaded dirty drain needs is stated in the interface specification.
     - ``drain_loaded_clean`` (seeds 1 to 3, both targets met), ``drain_loaded`` (dirty, drain missed, known issue), ``drain_loaded_stress``
   * - C3
     - A region's read-own data waits at its port with ready low when the region times out. The line was written poisoned although the region never held it.
     - serious
     - The response unit reports by slot each data beat a region port accepted. A read-own whose region took no beat only has its ownership cleared, without poison.
     - ``fail_read_own_at_port``, ``case_fail_with_data_at_port``; assertion ``data_sent_reported``
   * - C4
     - Error data sent to a region carries the slot of a tracker that ended when the error was queued. A later read-own of the region reuses that tracker, so the error beats were reported as its data, and a failure then poisoned the line although the read-own's data never left the home.
     - serious
     - Error data is left out of the beats reported as taken.
     - ``fail_after_error_data`` (fails without the fix)
   * - C5
     - A second error on one ingress port before the first was logged was lost, because the ingress kept one pending record per port. Errors on several ports, from memory and from timeouts in one cycle waited behind one record a cycle.
     - serious
     - One record lane per port and channel, per unit and per region timeout. The log stores every lane in one cycle in lane order and counts what does not fit as overflow. No record waits and no port stalls.
     - ``errors_back_to_back``, ``errlog_records``, ``errlog_overflow``, ``quiesce_software``, ``unit:cha_ingress_tb``, ``unit:cha_regs_tb``; reference log in ``cha_regs_checker``
   * - C6
     - A region that floods stale messages on its request, response and data channels was undercounted, because a drop counter owed at most 15 pulses and drained one a cycle.
     - serious
     - The region port reports 0 to 3 drops a cycle, and the register adds them, saturating at 32 bits.
     - ``stale_flood`` (1,000 counted exactly), ``stale_flood_mixed``, ``unit:cha_ingress_tb``; assertions ``a_stale_count``, ``a_isolated_count``
   * - C7
     - RRESP and RPOISON records carried port 0 and the ARID as transaction ID, and BRESP records port 0 and ID 0. The snoop engine logged an unexpected answer with address 0.
     - minor
     - Memory records take the requester's port and transaction ID, the writeback buffer keeps them for each issued write, and the snoop engine keeps the line of each tracker's last snoop.
     - ``mem_error_records``, ``unit:cha_mem_if_tb``, ``unit:cha_snoop_engine_tb``; assertions ``a_alloc_follows``, ``a_error_record``
   * - C8
     - Two regions timing out in the same cycle wrote one timeout record, naming the higher region.
     - minor
     - One timeout lane per region.
     - ``two_region_timeout``, ``unit:cha_regs_tb``
   * - C9
     - A ``CMD`` write with both quiesce and enable set pulsed both commands in one cycle, with no stated outcome.
     - minor
     - The write is refused with PSLVERR and has no effect.
     - ``regs_access``, ``unit:cha_regs_tb``
   * - C10
     - Two faults planted in the tracker were caught by no test: a second memory write for one entry while its first is outstanding, and the clean-up evict of a failed region starting while its write is outstanding.
     - serious
     - Assertions ``write_one_outstanding`` and ``evict_after_write`` in the tracker checker, and a case that reaches both situations. Each fault, planted in a copy of the RTL, fails the case on its assertion.
     - ``case_fail_with_write_outstanding``, ``case_timeout_during_writeback``
   * - C11
     - The merge of a write into an unissued writeback buffer entry was reached only by the memory interface's unit testbench.
     - minor
     - None needed in the design. A top-level test holds AW back while partial writes and a write to a poisoned line meet on one line.
     - ``wb_merge`` (product and formal size)
   * - C12
     - Port vectors of five entries, a 40-entry payload, 24 victim slots and a five-entry FIFO were indexed by wider numbers, so the netlist depended on an undefined value (SV-276 warnings in ``make elab``).
     - minor
     - The vectors are sized to the index range, or read by an AND-OR select.
     - ``make elab`` (no SV-276)
   * - C13
     - The tracker's top module held about 730 lines of logic, the top-level testbench held 30 tests in one 2,800-line module, and the one-hot selection beside each ingress arbiter stood three times.
     - minor
     - The tracker is split into allocation, lookup, victim search and end modules, the tests into files by feature, and the selection is one shared module (``cha_onehot_mux``).
     - ``unit:cha_tracker_tb`` (the same figures before and after), both regression lists
   * - C14
     - Under stalls on every channel, a region's evict completion waited at its port while its tracker, already freed, answered a host clean-unique, and the top checker fired because the completion left with that tracker number.
     - none in the design (a checker fault)
     - The specification states that a completion without a grant and an error answer end their transaction once queued, so their tracker number may already serve another request. The checker now holds only answers that keep their tracker.
     - ``case_evict_completion_behind_reuse``, ``mixed_random_stalls``
   * - C15
     - Loaded clean drain: the walk's set reads and spawns were each held to every second slot by separate arbiters, and the walk filled every gap in the others' lookups. It took 0.58 of the slots, and the other regions kept 59.4% to 60.4% (seeds 2 and 3 failed).
     - serious
     - The walk counts set reads and spawns together and, while another source has offered a lookup within the last 8 cycles, starts at most one every second cycle.
     - ``drain_loaded_clean`` seeds 1 to 3 (5,153 to 5,160 cycles, 71.1% to 72.3% kept)

Review of the quiesce hand-off and the loaded drain
---------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - The loaded drain with region 0's 2,048 lines clean met its time but the others kept 59.8% and 59.4% on seeds 2 and 3, with W only 40% busy, so write bandwidth was not what held them back. No test covered a loaded clean drain.
     - serious
     - A loaded clean drain test, and the walk pacing of C15.
     - ``drain_loaded_clean`` seeds 1 to 3 (run)
   * - V2
     - The dirty loaded drain's write bandwidth bound (6,483 cycles) explains only about 480 of the 3,337 cycles over the target. The rest comes from this design, and the others' write rate in the bound is this design's own unloaded rate.
     - minor
     - The known-issues line gives the bound and the design's own excess separately.
     - ``drain_loaded`` seeds 1 to 3 (run), arithmetic
   * - V3
     - The README still described the extra walk passes and the old loaded drain figures.
     - minor
     - README updated.
     - reading
   * - V4
     - The specification said that a request queued behind a late read-own recalls the line first. A run showed the walk's recall transaction going first and the host's request then reading memory.
     - minor
     - The specification states that either may go first, with exactly one recall either way.
     - a directed run with the host queued behind the read-own
   * - V5
     - ``drain_loaded`` is marked known-issue as a whole, so its throughput check no longer gates continuous integration.
     - minor
     - None in the test. ``drain_loaded_clean`` and ``drain_loaded_stress`` check the throughput target in every run, and the known-issues list says so.
     - reading

The reviewer also worked these cases and found that they hold: a read-own cannot
decide in the join cycle, because the join waits until no tracker holds a request
of the region; requests on the wire, in the ingress FIFO or in stage ``c2`` at the
quiesce command drain before the join, and one arriving in the join cycle is
handed off; the hand-off FIFO cannot overflow for a region that keeps its
credits, because the ingress returns no credit while the region quiesces; a
read-own parked on a victim slot holds off the join; a re-enable cannot happen
while a hand-off transaction is in flight; the recall follows the region's
acknowledge; a write-partial and then a read-own of one line after the join; two
regions quiescing at once with late read-owns; 16 hand-offs queued with a walk
limit of 1; a failure with 8 hand-offs queued or with a hand-off recall held; and
a reset while a late read-own's acknowledge is held. Each was run as a directed
case or shown from the code, and 16 existing quiesce and failure tests passed on
the changed design.

Review of the tracker pool
--------------------------

The 24-slot victim buffer left only 40 trackers for requests, so the 48 reads in
flight of the memory port could not be reached. The trackers became one pool
with a reserve for victims, and a reviewer who had not written the change read
the requirements and the changed parts of both specifications and worked cases
through them by hand. The first row is the case that led to the change.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RC1
     - A victim reserve for all 24 slots leaves requests 40 entries. A smaller reserve (16) with 48 misses in flight leaves a new victim with no tracker in the cycle after it is made, and a request parked on its slot waits for another recall to end before its own starts, beyond the stated bound.
     - serious
     - Requests and walk transactions hold at most 48 entries, so 16 are kept for victims. A victim-start queue of the slots gets freed entries before requests and walk spawns. The allocation FIFO depth and the victim bound are restated with the start wait.
     - ``reads_48_in_flight``; ``victim_fifo_wait`` (victims queued for entries with the victim answers held); ``rand_overflow``; assertions ``request_limit`` and ``victim_queue_room``; the bound checker of the victim wait
   * - P1
     - The FIFO was said to hold 48 live requests and 16 cancelled ones. A region with 47 requests queued behind a live head times out, and the 47 freed entries take new requests to full sets, so 31 of them find the FIFO full and are sent back, and their waits were not counted.
     - minor
     - The depth stays 64. The specification states that after a failure no depth covers every case, that a request finding the FIFO full is sent back and looks up again, and that the victim bound does not apply while cancelled entries are queued. The bound checker counts a send-back as a victim-caused wait.
     - the bound checker of the victim wait (send-backs timed in every test); no directed test of a failure behind a full FIFO
   * - P2
     - The run time of 512 cycles was not derived and no longer holds with 48 requests: a victim waiting for a host read that is answered last of 48 at one beat in 5 cycles runs about 560 cycles.
     - minor
     - The specification derives the run time term by term from the request limit, the port rates and the 24 victims (943 cycles, stated as 1,000), and restates the slot hold time (2,001 cycles) and the victim bound (6,003 cycles).
     - ``rand_overflow``, ``victim_fifo_wait`` and the bound checker, which reports the run time; no test builds the worst case of every term at once
   * - P3
     - No test was named that fills the victim-start queue, so the start wait, the new half of the slot hold time, might never be exercised.
     - minor
     - Cover points for the queue non-empty, the queue holding 8 records, and a request end with a victim end while the queue is non-empty. ``victim_fifo_wait`` and ``r_busy_full_filter`` queue victims for entries, but no test yet fills the queue to 8 records.
     - ``victim_fifo_wait``, ``r_busy_full_filter``; cover points of the tracker checker (the 8-record point not reached)

Review of the region credit count
---------------------------------

Requests that a region sends without a credit are dropped, counted and logged,
because the regions run customer logic. A reviewer who had not written the
change read the requirements and the changed parts of the architecture and
worked cases through them.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RC3
     - The home's credit count of a region was undefined across quiesce, re-enable and failure. Counting every credit pulse let the count reach 13 after a re-enable, and charging a request with a stale epoch left the home one credit short, so the region's last request was dropped and the region waited for ever.
     - serious
     - The count loads ``REGION_CREDITS`` in the cycle the new epoch appears, is zero at reset and while the region is failed, is charged only by requests that pass the gate and epoch checks, and adds only the pulses for requests that left the FIFO. A request is checked before a pulse of the same cycle is added. A request without a credit, or one that finds the FIFO full, is dropped, counted in ``DROP_CREDIT`` and logged as ``ERR_NO_CREDIT``.
     - ``credit_overrun_active``, ``credit_overrun_quiesce``, ``credit_overrun_reenable``, ``unit:cha_ingress_tb``, ``unit:cha_regs_tb``; assertions ``a_count_conserved``, ``a_count_load``, ``a_count_failed``, ``a_push_with_credit``, ``a_count_covers_region``, ``a_handoff_room``


Review of the data buffer write bandwidth
-----------------------------------------

The data buffer was reorganized with a RAM per beat and per writer, and the
loaded drain's write bandwidth was restated at the fixed workload. RC2 and RC4
are the cases of the release review that this change answers. A reviewer who
had not written the plan worked cases through it and found B1 to B3.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RC2
     - With two writes a cycle, memory data and recall data for one slot and beat land in the same cycle (recall latency equal to memory latency). The stale memory data can win, and memory poison can mark words that the dirty data replaced.
     - serious
     - In such a cycle memory fills only bytes that neither the slot nor the inbound write holds, and its poison enters only the words it fills. The checker asserts both on that cycle and the resulting valid bytes and poison.
     - ``dbuf_same_cycle_merge`` (the same-cycle case met in 3 iterations, both beats each), the data buffer checker in every test
   * - RC4
     - Keeping W busy does not bring a loaded dirty drain within 6,000 cycles at the fixed workload. 4,096 beats leave 0.317 W beats a cycle for the others, who write 0.418 at 60% kept.
     - serious
     - The interface specification states the arithmetic at the fixed workload. W priority for the drain cannot meet both targets, because at most 128 beats can be deferred past the drain against an excess of 605, so it is not built and the miss stays listed with its bound.
     - ``drain_loaded`` seeds 1 to 3 (run), arithmetic
   * - B1
     - Read contests alternated between the readers. With response lines spaced by one idle cycle the copy for W lost one cycle in seven and read at most 0.857 beats a cycle, no better than the old W figure.
     - serious
     - The copy read wins every contest, so it never waits. A response read waits at most one cycle per line, because the streaming copy holds each bank every second cycle.
     - the data buffer checker (the copy read never waits), ``drain_loaded_w_busy``
   * - B2
     - The bound stated for the loaded drain counted one inbound beat per W beat, but the running regions send 1.11 (1.13 with the tracker pool), because a write-partial to a line the writer holds dirty brings in recall data and write data. The inbound bound is above the W bound (7,760 against 7,041 cycles with the tracker pool). The deferral argument counted 48 general trackers where the build then had 40.
     - minor
     - The interface specification states both bounds and names the inbound one as the reason for the miss. The deferrable beats are counted from the tracker pool's limit of 48 entries for requests (128 beats).
     - ``drain_loaded`` seed 1, arithmetic
   * - B3
     - No test or cover point was planned for the same-cycle write, a write held by a read, or a read contest.
     - minor
     - The directed test is in the test plan, and the checker covers the three cases in each bank.
     - ``dbuf_same_cycle_merge``, cover points of the data buffer checker (a held write and a contest in bank 1 were not reached by ``mixed_random``, ``mixed_random_stalls``, ``dbuf_bank_share`` or ``dbuf_same_cycle_merge``, and ``make coverage`` has not been run)

Region cache
------------

The region cache's plan was reviewed in the same way before its RTL was
written, by reviewers who had only the requirements and the plan. Every fix
below is in the plan and in the region cache specification. The tests are in
the region cache's list (``make rc-sim``), the system tests in the system list
(``make sys-sim``).

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - The fill's ``RSP_ACK`` waited for a free writeback entry, while every writeback entry waited for a credit or for a home held at its request limit by the cache's own unacknowledged read-owns. No acknowledge came, no tracker freed, and the home failed the region.
     - serious
     - Each miss reserves a writeback entry before its read-own, and the acknowledge is sent once both beats are in the fill buffer and depends on nothing else.
     - ``rc_a1_ack_at_limit`` (misses to one home at its request limit, credits at zero, every fill displacing a victim; acknowledge latency measured)
   * - A2
     - Sixteen writeback entries held about 84 cycles each carry 0.19 victims a cycle, below the streaming target.
     - serious
     - 64 writeback entries.
     - ``rc_stream_one_beat``, ``rc_stream_two_beats`` (full cache)
   * - A3
     - A recall finds its line in a writeback or evict entry still waiting for a credit. Answering "not held" loses the dirty data, and sending the writeback later breaks a requester obligation.
     - serious
     - An unsent writeback answers with its data and an unsent evict with ``RSP_SNP_ACK``. The unsent request is cancelled and the entry frees.
     - ``rc_a3_recall_held_victim`` (dirty and clean), ``rc_model_recall_unsent_writeback``
   * - A4
     - A recall arrives between the fill op and the replays of the requests that joined the miss. The replays miss into an entry that has already sent its read-own and never complete.
     - serious
     - The fill op takes the entry out of the line CAM, the waiters replay in order ahead of newer requests to the line, a re-miss allocates a new entry, and every fill completes one request first.
     - ``rc_a4_recall_before_replay``, ``rc_model_replay_ahead_of_new``
   * - A5
     - Partial stores on single-port macros without a write mask are read-modify-writes, so back-to-back partial stores to one way and beat cannot run one a cycle.
     - serious
     - The hit target covers loads and full-beat stores. Partial stores lose one cycle per same-macro neighbour.
     - ``rc_hit_rate``, ``rc_partial_hit_rate``, ``rc_model_merge_then_load``
   * - A6
     - A memory read error comes back as a normal grant with every poison bit set. Treating it as an error answer sends no acknowledge, and the home fails the region.
     - serious
     - Error answers are recognized by the ``error`` bit alone. Poisoned grants are filled, acknowledged and returned with their poison.
     - ``rc_a6_poisoned_grant``, ``sys_poison`` (memory read error on the real home)
   * - A7
     - After a fabric reset the new accelerator reuses a tag that an old request still holds in the core, so a response is lost or delivered twice.
     - serious
     - Request ready stays low after a fabric reset until the old fabric's requests have left the core.
     - ``rc_a7_tag_reuse``, ``rc_fab_reset_traffic``
   * - A8
     - The data macros are exactly 256 bits wide and poison had no storage, so poisoned lines were returned and written back as good data.
     - serious
     - Poison has its own array per way and follows every fill, store, recall and writeback.
     - ``rc_a8_poison_words`` (poisoned fill, loads, partial and full-word stores, writeback and recall data word by word)
   * - A9
     - A response reserve held by a request waiting on a miss capped the cache at 16 requests, left half the miss entries unused and starved hits.
     - serious
     - A response buffer on the home clock with one entry per tag, so admission needs only a free tag.
     - ``rc_a9_misses_with_hits`` (32 misses in flight with hits beside them)
   * - A10
     - Fills always went first, so a burst of 32 fills from four homes kept a recall out for 40 to 70 cycles against the 12-cycle target and the home's 16-cycle assumption.
     - serious
     - Fills and recalls take turns.
     - ``rc_a10_recall_during_fills`` (recall latency during fill bursts from four homes)
   * - A11
     - With single-port tag macros a fill reads and then writes its set's tags in two slots, so streaming misses peak at 0.2 to 0.33 lines a cycle.
     - serious
     - The fill's tag write costs no pipeline slot (1R1W tag array), and the streaming targets are stated with their slot arithmetic.
     - ``rc_stream_one_beat``, ``rc_stream_two_beats``, ``rc_model_fill_tag_bypass``
   * - A12
     - A response crossing FIFO of 8 against a pointer round trip of about 12 home cycles carries only about 0.7 responses a cycle.
     - serious
     - 16 entries in each direction.
     - ``rc_hit_rate`` (one response a cycle at equal clocks), the crossing's unit testbench (``cha_rc_cdc_tb``)

Review of the two inbound data streams
--------------------------------------

The second inbound data stream (one write stream per beat bank) and the copy
turns at the writeback buffer changed the architecture, and a reviewer who had
not written them worked cases through the microarchitecture and the
specification: a port's two beats, one slot from two ports, memory and inbound
data for one slot and beat in one cycle, the beat report, full queues, a region
failing with beats in flight, an epoch change and reset. Neither finding is in
the change itself. Both are older and lie on the path of a region that fails
with beats already taken.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - A recall beat taken two cycles before the region's expiry reaches the data buffer in the cycle after the snoop engine declared the recall lost, and the inbound merge clears the poison that the lost line had just received, so the waiting host gets a half-poisoned line.
     - minor
     - The snoop engine declares a recall lost only after a grace of 8 cycles, counted while no message that passed the gate waits in an ingress holding register, and still matches the failed region's answers meanwhile.
     - ``timeout_recall_beats`` (sweep of the answer's delay across the expiry; fails on the RTL before the fix)
   * - T2
     - The gate was checked on the ingress holding register, not at the port handshake, so a beat taken in the cycle before the expiry was dropped as isolated, and one taken earlier could be kept and still have its line poisoned.
     - minor
     - Each region answer and beat records whether it passed the gate in the cycle the port took it, and the tracker's grace waits while such a message is held.
     - ``timeout_recall_beats``
   * - T3
     - Cases that held: a port's two beats in either order, one slot from two ports, the beat report of two slots in one cycle, memory and inbound data for one slot and beat in one cycle (six poison cases), read contests, a full pair FIFO, requester data at a failure, slot reuse after a lost recall, epoch change and isolation, reset, the copy turns and the drain arithmetic (W bound 7,153 cycles).
     - none
     - none
     - ``drain_loaded`` seed 1 (run), ``dbuf_two_streams``, ``dbuf_read_contest``

Review of the region cache as built
-----------------------------------

The cache's RTL departs from its plan in a few points (a fill also completes the
load behind its oldest waiter, reservations taken after allocation, a replay
that misses again reusing its entry, requests waiting in S1 for a victim still
in S2 or S3, error entries, a parked list for requests that find no free entry,
registered requests and responses at the home ports). A reviewer who had not
written them read the requirements, the plan, the specification and the
microarchitecture and worked cases through these points.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - AB1
     - An entry leaves the line lookup in the cycle its second error beat arrives, and its error responses take priority only from the next cycle. A new request to the line picked in that cycle takes a new entry, and its answer can overtake the older waiters of the line.
     - minor
     - A request whose line has an entry still sending error responses parks, and error responses go ahead of retries, so it runs after the old waiters.
     - ``rc_error_answer_order`` (fails on the RTL before the fix)
   * - AB2
     - An error answer without an abort raised ``ABORT_BUSY`` and the abort-done interrupt, because the busy level counted every entry in the error state.
     - minor
     - Each entry carries an aborted flag, and only entries ended by an abort count.
     - ``rc_error_answer_no_abort`` (fails on the RTL before the fix)
   * - AB3
     - The specification kept ``ABORT_BUSY`` up until every request of the home had its response, which parked requests served in the new epoch may never get.
     - minor
     - The specification counts only the requests that the abort ended.
     - ``rc_abort_waiting_for_entry``, ``rc_abort_cmd``

Review of the credit held across a quiesce
------------------------------------------

The plan moves a region's epoch on at the isolation that ends a quiesce and
holds the home's credit count of the region at 0 from that epoch change until
the next enable, so a region that holds credits across the quiesce loses them
at its port. The cases were worked cycle by cycle against the requirements, the
plan and the interface specification (Region credits, Epoch, Quiesce, Region
timeout and failure), with the region cache as a region that aborts a home at
each of its epoch changes. Nothing was run.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Q1
     - A quiescing region holds one credit and registers its request valid from its count. The home decides the isolation in cycle ``t``, in which no request arrives, and the new epoch, the isolated state and the zero count appear in ``t + 1``. The region committed its request in ``t`` with the credit still counted and presents it in ``t + 1`` with the old epoch, so it is dropped as isolated and never answered, which is the fault the plan sets out to mend. The port rule does not say whether a request in the cycle of an epoch change is paid, and the plan's request "sent in the isolation cycle" is taken in ``t`` but would find the gate closed in ``t + 1``. Driving the new epoch in ``t`` instead makes ``region_epoch_o`` depend on ``region_req_valid_i`` in the same cycle, and the region cache, which masks its request valid with its epoch compare, then closes a combinational loop through the port.
     - serious
     - The decision in cycle ``t`` takes the requests of cycle ``t``, and the new epoch, the isolated state and the zero count follow from the registered decision in ``t + 1``. The port rule states that no request may be presented in a cycle in which ``region_epoch_o`` differs from the cycle before, and that such a request is dropped as isolated, so a region with a registered valid must mask it with the epoch compare, as the region cache does.
     - ``quiesce_request_at_isolation``
   * - Q2
     - A region's request valid sticks high after its credits are spent, for example a broken accelerator that sends an evict every cycle, each dropped as ``ERR_NO_CREDIT``. Software quiesces the region, the walk finds nothing to recall and every isolation condition holds, but a request arrives in every cycle, so the isolation is never decided. No wait runs on the region, so it never fails, and an enable is ignored while it is quiescing, so it can no longer be reloaded. A stuck request with a stale epoch does the same while the home's count is above 0, because it charges no credit. Without the plan such a region is isolated and its requests are then dropped as isolated.
     - serious
     - Only a request that passes the gate, epoch and credit checks, and so enters the FIFO, postpones the isolation. After the command the region can spend only the credits the home counted, so the isolation is postponed a bounded number of times.
     - ``quiesce_stuck_request``
   * - Q3
     - Cases that held: a request with a held credit in the decision cycle (the isolation waits and the request is answered as in any quiesce), a quiesce while pulses after an enable are still owed (both counts 0 from the isolation), a failure during the quiesce and in the cycle the isolation would be decided (the expiry wins and the epoch stays), a second region quiescing (only its own epoch moves), an enable in the cycle after the isolation (two epoch changes in consecutive cycles, the count zeroed then loaded, pulses from the cycle after the load), wraparound after two reloads instead of four (nothing is queued for the region at either step), stale messages of both old epochs (dropped as isolated while isolated and as stale after the enable), the region cache (its abort at the isolation finds nothing outstanding, and a request parked then is ended with an error by the abort at the enable), and ``STATE`` and ``CREDIT_COUNT`` reads (the isolation epoch and 0 while isolated).
     - none
     - none. The Epoch section, the isolation row of the credit table and the region cache's reload and abort text change with the plan.
     - ``case_quiesce_held_credit``, ``quiesce_request_at_isolation``, ``credit_overrun_quiesce``, ``credit_overrun_reenable``, ``case_epoch_wrap``, ``quiesce_reenable``, ``case_quiesce_then_fail`` and ``sys_quiesce_full``; an enable in the cycle after the isolation has no test of its own
