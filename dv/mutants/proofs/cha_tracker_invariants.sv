// Tracker invariants for the proof harnesses

module cha_tracker_invariants
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
    input  logic                              check_i,
    input  cha_trk_entry_t [NUM_TRACKERS-1:0] entry_q_i,
    input  cha_line_t      [NUM_TRACKERS-1:0] line_q_i,
    input  logic                              alloc_ok_q_i,
    input  cha_trk_t                          alloc_idx_q_i,
    input  logic                              victim_ok_q_i,
    input  cha_trk_t                          victim_idx_q_i,
    output logic           [NUM_TRACKERS-1:0] settled_o
);

  // A settled entry is decided and takes no further lookup before it ends
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_settled
    assign settled_o[trk] = entry_q_i[trk].valid && entry_q_i[trk].decided && !entry_q_i[trk].done
        && !entry_q_i[trk].lookup_busy && !entry_q_i[trk].lookup_pend && !entry_q_i[trk].waiting
        && !entry_q_i[trk].parked && !entry_q_i[trk].alloc_wait && !entry_q_i[trk].evict_busy
        && !entry_q_i[trk].victim_search && !entry_q_i[trk].victim_wait;
  end

  // An entry snoops only once it is settled
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_snoop
    always_comb begin
      if (check_i && (entry_q_i[trk].snoop_pend || entry_q_i[trk].snoop_out)) begin
        assert (settled_o[trk] && !(entry_q_i[trk].snoop_pend && entry_q_i[trk].snoop_out)
            && (32'(entry_q_i[trk].snoop_port) < NUM_PORTS));
      end
    end
  end

  // A free entry holds nothing but the two flags that free inputs may set on it
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_free
    cha_trk_entry_t rest;

    always_comb begin
      rest = entry_q_i[trk];
      rest.early_wake = 1'b0;
      rest.data_sent = 1'b0;
      rest.datareq_sent = 1'b0;
      if (check_i && !entry_q_i[trk].valid) assert (rest == '0);
    end
  end

  // An entry with an error answer only sends it, or cancels it and clears the region's
  // ownership with an evict lookup
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_error
    cha_trk_entry_t rest;

    always_comb begin
      rest = entry_q_i[trk];
      rest.valid = 1'b0;
      rest.error = 1'b0;
      rest.data_pend = 1'b0;
      rest.comp_pend = 1'b0;
      rest.data_sent = 1'b0;
      rest.datareq_sent = 1'b0;
      rest.early_wake = 1'b0;
      rest.orphan = 1'b0;
      rest.evict_pend = 1'b0;
      rest.evict_busy = 1'b0;
      rest.lookup_pend = 1'b0;
      rest.replay = 1'b0;
      rest.decided = 1'b0;
      rest.done = 1'b0;
      if (check_i && entry_q_i[trk].error) begin
        assert (rest == '0);
        if (entry_q_i[trk].evict_pend) begin
          assert (!entry_q_i[trk].decided && !entry_q_i[trk].evict_busy && !entry_q_i[trk].lookup_pend);
        end
        if (entry_q_i[trk].evict_busy)
          assert (entry_q_i[trk].decided != entry_q_i[trk].lookup_pend);
        if (entry_q_i[trk].lookup_pend || entry_q_i[trk].decided)
          assert (entry_q_i[trk].evict_busy);
      end
    end
  end

  // A victim entry uses only its search, its snoop and its write
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_victim
    cha_trk_entry_t rest;

    always_comb begin
      rest = entry_q_i[trk];
      rest.valid = 1'b0;
      rest.victim = 1'b0;
      rest.victim_slot = '0;
      rest.victim_search = 1'b0;
      rest.victim_wait = 1'b0;
      rest.victim_snoop = 1'b0;
      rest.victim_wait_idx = '0;
      rest.decided = 1'b0;
      rest.snoop_pend = 1'b0;
      rest.snoop_out = 1'b0;
      rest.snoop_port = '0;
      rest.write_pend = 1'b0;
      rest.write_out = 1'b0;
      rest.dirty = 1'b0;
      rest.done = 1'b0;
      rest.early_wake = 1'b0;
      rest.data_sent = 1'b0;
      rest.datareq_sent = 1'b0;
      if (check_i && entry_q_i[trk].victim) begin
        assert (entry_q_i[trk].valid && (rest == '0));
        assert (32'(entry_q_i[trk].snoop_port) < NUM_PORTS);
        if (entry_q_i[trk].victim_search || entry_q_i[trk].victim_wait) begin
          assert (!entry_q_i[trk].decided && !(entry_q_i[trk].victim_search && entry_q_i[trk].victim_wait)
              && !entry_q_i[trk].snoop_pend && !entry_q_i[trk].snoop_out && !entry_q_i[trk].write_pend
              && !entry_q_i[trk].write_out && !entry_q_i[trk].dirty && !entry_q_i[trk].done);
        end
      end
    end
  end

  // Victim states belong to the victim entries, line lists to the request entries
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_kind
    always_comb begin
      if (check_i) begin
        if (!entry_q_i[trk].victim) begin
          assert (!entry_q_i[trk].victim_search && !entry_q_i[trk].victim_wait
              && !entry_q_i[trk].victim_snoop);
        end else begin
          assert (!entry_q_i[trk].listed && !entry_q_i[trk].waiting && !entry_q_i[trk].walk);
        end
        if (entry_q_i[trk].waiting) begin
          assert (entry_q_i[trk].valid && entry_q_i[trk].listed && !entry_q_i[trk].decided
              && !entry_q_i[trk].error && !entry_q_i[trk].done && !entry_q_i[trk].lookup_pend
              && !entry_q_i[trk].lookup_busy && !entry_q_i[trk].parked && !entry_q_i[trk].alloc_wait);
        end
        assert (!(entry_q_i[trk].lookup_pend && entry_q_i[trk].lookup_busy));
        assert (!(entry_q_i[trk].walk && (entry_q_i[trk].orphan || entry_q_i[trk].error)));
        if ((entry_q_i[trk].decided || entry_q_i[trk].error)
            && (entry_q_i[trk].lookup_pend || entry_q_i[trk].lookup_busy)) begin
          assert (entry_q_i[trk].evict_busy);
        end
        if (entry_q_i[trk].read_pend || entry_q_i[trk].read_out) assert (entry_q_i[trk].decided);
        if (entry_q_i[trk].evict_pend || entry_q_i[trk].evict_busy) begin
          assert (entry_q_i[trk].decided || entry_q_i[trk].error);
        end
        if (entry_q_i[trk].datareq_pend || entry_q_i[trk].data_pend || entry_q_i[trk].comp_pend
            || entry_q_i[trk].ack_wait || entry_q_i[trk].data_wait || entry_q_i[trk].write_pend
            || entry_q_i[trk].write_out) begin
          assert (entry_q_i[trk].decided || entry_q_i[trk].error);
        end
        if (entry_q_i[trk].parked || entry_q_i[trk].alloc_wait) begin
          assert (!entry_q_i[trk].lookup_pend && !entry_q_i[trk].lookup_busy
              && !(entry_q_i[trk].parked && entry_q_i[trk].alloc_wait)
              && !entry_q_i[trk].decided && !entry_q_i[trk].error);
        end
        if (entry_q_i[trk].evict_pend || entry_q_i[trk].evict_busy) begin
          assert (entry_q_i[trk].orphan);
        end
        if (entry_q_i[trk].orphan) begin
          assert (!entry_q_i[trk].datareq_pend && !entry_q_i[trk].data_pend && !entry_q_i[trk].comp_pend);
        end
        if (entry_q_i[trk].valid && entry_q_i[trk].listed && !entry_q_i[trk].tail) begin
          assert (!entry_q_i[entry_q_i[trk].next].victim && (entry_q_i[trk].next != cha_trk_t'(trk))
              && entry_q_i[entry_q_i[trk].next].valid && entry_q_i[entry_q_i[trk].next].waiting);
        end
      end
    end
  end

  // One head and one tail per line, as the tracker's bound checker asserts
  logic has_head;
  logic has_tail;

  always_comb begin
    has_head = 1'b0;
    has_tail = 1'b0;
    if (check_i) begin
      for (int unsigned first = 0; first < NUM_TRACKERS; first++) begin
        for (int unsigned second = first + 1; second < NUM_TRACKERS; second++) begin
          if (entry_q_i[first].valid && entry_q_i[second].valid && entry_q_i[first].listed
              && entry_q_i[second].listed && (line_q_i[first] == line_q_i[second])) begin
            assert (entry_q_i[first].waiting || entry_q_i[second].waiting);
            assert (!(entry_q_i[first].tail && entry_q_i[second].tail));
          end
          if (entry_q_i[first].valid && entry_q_i[second].valid && entry_q_i[first].listed
              && entry_q_i[second].listed && !entry_q_i[first].tail && !entry_q_i[second].tail) begin
            assert (entry_q_i[first].next != entry_q_i[second].next);
          end
        end
        if (entry_q_i[first].valid && entry_q_i[first].listed && !entry_q_i[first].tail) begin
          assert (line_q_i[entry_q_i[first].next] == line_q_i[first]);
        end
      end

      // Every list has a head and a tail, and a list of one has no other member
      for (int unsigned member = 0; member < NUM_TRACKERS; member++) begin
        if (entry_q_i[member].valid && entry_q_i[member].listed) begin
          has_head = 1'b0;
          has_tail = 1'b0;
          for (int unsigned other = 0; other < NUM_TRACKERS; other++) begin
            if (entry_q_i[other].valid && entry_q_i[other].listed
                && (line_q_i[other] == line_q_i[member])) begin
              has_head |= !entry_q_i[other].waiting;
              has_tail |= entry_q_i[other].tail;
              if (other != member) assert (entry_q_i[other].waiting || !entry_q_i[other].tail);
            end
          end
          assert (has_head && has_tail);
        end
      end
    end
  end

  // The next request and the next victim take free entries, never the same one, and requests
  // hold no more entries than their limit
  logic [NUM_TRACKERS-1:0] request_held;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      request_held[entry] = entry_q_i[entry].valid && !entry_q_i[entry].victim;
    end
    if (check_i) begin
      if (alloc_ok_q_i) assert (!entry_q_i[alloc_idx_q_i].valid);
      if (victim_ok_q_i) assert (!entry_q_i[victim_idx_q_i].valid);
      if (alloc_ok_q_i && victim_ok_q_i) begin
        assert (alloc_idx_q_i != victim_idx_q_i);
      end
      assert ($countones(request_held) <= REQUEST_LIMIT);
    end
  end

endmodule
