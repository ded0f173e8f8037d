// Victim wait bound checker

// The decision record is taken whole although only its tracker and wait flags are read.
/* verilator lint_off UNUSEDSIGNAL */
module cha_victim_wait_checker
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
  input logic                                          clk,
  input logic                                          rst_n,
  input logic                                          sf_trk_dec_valid_c6_i,
  input cha_decision_t                                 sf_trk_dec_c6_i,
  input logic                                          sf_trk_vic_valid_c6_i,
  input cha_victim_rec_t                               sf_trk_vic_c6_i,
  input logic                                          trk_sf_vic_free_valid_q_o,
  input cha_victim_t                                   trk_sf_vic_free_slot_q_o,
  input logic            [           NUM_TRACKERS-1:0] insert_onehot,
  input cha_trk_entry_t  [           NUM_TRACKERS-1:0] entry_q,
  input logic                                          victim_start,
  input cha_victim_rec_t                               victim_start_rec,
  input logic            [$clog2(NUM_VICTIMS + 1)-1:0] victim_queue_count
);

  // Bounds of the interface specification, Victim bound
  localparam int unsigned RUN_LIMIT = 1000;
  localparam int unsigned START_LIMIT = RUN_LIMIT + 1;
  localparam int unsigned HOLD_LIMIT = START_LIMIT + RUN_LIMIT;
  localparam int unsigned FIFO_HOLD_TIMES = (REQUEST_LIMIT + NUM_VICTIMS - 1) / NUM_VICTIMS;
  localparam int unsigned WAIT_LIMIT = (FIFO_HOLD_TIMES + 1) * HOLD_LIMIT;

  // The bounds hold only while the neighbours keep the specification's conditions, so a
  // test that keeps them sets bound_on (or the run gives +victim_bound)
  bit bound_on;
  bit bound_used;

  initial bound_on = $test$plusargs("victim_bound");

  longint unsigned cycle;

  // Per slot: made, started, held
  longint unsigned made_cycle         [ NUM_VICTIMS];
  longint unsigned start_cycle        [ NUM_VICTIMS];
  bit              slot_held          [ NUM_VICTIMS];
  bit              slot_run           [ NUM_VICTIMS];

  // Per tracker entry: the open wait and the sum of the request's waits
  longint unsigned wait_from          [NUM_TRACKERS];
  longint unsigned wait_sum           [NUM_TRACKERS];
  bit              wait_open          [NUM_TRACKERS];

  // Worst figures, overall and while the bound is checked
  longint unsigned worst_start;
  longint unsigned worst_run;
  longint unsigned worst_hold;
  longint unsigned worst_wait;
  longint unsigned checked_worst_wait;
  longint unsigned checked_worst_hold;
  int unsigned     victims_made;
  int unsigned     waits_timed;
  int unsigned     victims_queued;
  int unsigned     send_backs;
  int unsigned     queue_most;
  logic            sent_back;

  // Open figures of this cycle, read by the assertions in the next
  longint unsigned open_start;
  longint unsigned open_run;
  longint unsigned open_hold;
  longint unsigned open_wait;

  function automatic longint unsigned most(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      for (int slot = 0; slot < NUM_VICTIMS; slot++) begin
        slot_held[slot] = 1'b0;
        slot_run[slot]  = 1'b0;
      end
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        wait_open[entry] = 1'b0;
        wait_sum[entry]  = 0;
      end
      open_start = 0;
      open_run   = 0;
      open_hold  = 0;
      open_wait  = 0;
    end else begin
      cycle++;
      if (bound_on) bound_used = 1'b1;

      // Free a slot: its hold time and run time end
      if (trk_sf_vic_free_valid_q_o && slot_held[trk_sf_vic_free_slot_q_o]) begin
        worst_hold = most(worst_hold, cycle - made_cycle[trk_sf_vic_free_slot_q_o]);
        worst_run  = most(worst_run, cycle - start_cycle[trk_sf_vic_free_slot_q_o]);
        if (bound_on)
          checked_worst_hold = most(
            checked_worst_hold, cycle - made_cycle[trk_sf_vic_free_slot_q_o]
          );
        slot_held[trk_sf_vic_free_slot_q_o] = 1'b0;
        slot_run[trk_sf_vic_free_slot_q_o]  = 1'b0;
      end

      // Fill a slot
      if (sf_trk_vic_valid_c6_i) begin
        made_cycle[sf_trk_vic_c6_i.slot] = cycle;
        slot_held[sf_trk_vic_c6_i.slot]  = 1'b1;
        slot_run[sf_trk_vic_c6_i.slot]   = 1'b0;
        victims_made++;
      end

      // Start the victim on a tracker entry
      if (victim_start && slot_held[victim_start_rec.slot]) begin
        start_cycle[victim_start_rec.slot] = cycle;
        slot_run[victim_start_rec.slot] = 1'b1;
        worst_start = most(worst_start, cycle - made_cycle[victim_start_rec.slot]);
        if (cycle != made_cycle[victim_start_rec.slot]) victims_queued++;
      end

      // A new request on an entry starts a new sum
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (insert_onehot[entry]) begin
          wait_open[entry] = 1'b0;
          wait_sum[entry]  = 0;
        end
      end

      if (32'(victim_queue_count) > queue_most) queue_most = 32'(victim_queue_count);

      // Close the open wait at the next decision, and open one at a park, an allocation
      // wait, or a request sent back with no action
      sent_back = sf_trk_dec_valid_c6_i && !sf_trk_dec_c6_i.park && !sf_trk_dec_c6_i.alloc_wait &&
          !(sf_trk_dec_c6_i.snoop_host || sf_trk_dec_c6_i.recall || sf_trk_dec_c6_i.read_mem ||
            sf_trk_dec_c6_i.data_request || sf_trk_dec_c6_i.send_data || sf_trk_dec_c6_i.send_comp ||
            sf_trk_dec_c6_i.write_mem || sf_trk_dec_c6_i.wait_ack) &&
          !entry_q[sf_trk_dec_c6_i.trk].walk && !entry_q[sf_trk_dec_c6_i.trk].evict_busy;
      if (sent_back) send_backs++;
      if (sf_trk_dec_valid_c6_i) begin
        if (wait_open[sf_trk_dec_c6_i.trk]) begin
          wait_sum[sf_trk_dec_c6_i.trk] += cycle - wait_from[sf_trk_dec_c6_i.trk];
          wait_open[sf_trk_dec_c6_i.trk] = 1'b0;
          waits_timed++;
          worst_wait = most(worst_wait, wait_sum[sf_trk_dec_c6_i.trk]);
          if (bound_on)
            checked_worst_wait = most(checked_worst_wait, wait_sum[sf_trk_dec_c6_i.trk]);
        end
        if (sf_trk_dec_c6_i.park || sf_trk_dec_c6_i.alloc_wait || sent_back) begin
          wait_open[sf_trk_dec_c6_i.trk] = 1'b1;
          wait_from[sf_trk_dec_c6_i.trk] = cycle;
        end
      end

      // Largest figures still running
      open_start = 0;
      open_run   = 0;
      open_hold  = 0;
      for (int slot = 0; slot < NUM_VICTIMS; slot++) begin
        if (slot_held[slot]) begin
          open_hold = most(open_hold, cycle - made_cycle[slot]);
          if (slot_run[slot]) open_run = most(open_run, cycle - start_cycle[slot]);
          else open_start = most(open_start, cycle - made_cycle[slot]);
        end
      end
      open_wait = 0;
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        open_wait =
          most(open_wait, wait_sum[entry] + (wait_open[entry] ? cycle - wait_from[entry] : 0));
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Bounds, checked on the figures still running so that a hang fails at the bound
  a_victim_start_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_on |-> open_start <= START_LIMIT)
  else $error("a victim waited %0d cycles for a tracker entry, bound %0d", open_start, START_LIMIT);

  a_victim_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_on |-> open_run <= RUN_LIMIT)
  else $error("a victim ran for %0d cycles, bound %0d", open_run, RUN_LIMIT);

  a_slot_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_on |-> open_hold <= HOLD_LIMIT)
  else $error("a victim slot was held for %0d cycles, bound %0d", open_hold, HOLD_LIMIT);

  a_victim_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_on |-> open_wait <= WAIT_LIMIT)
  else $error("a request waited %0d cycles for victims, bound %0d", open_wait, WAIT_LIMIT);

  final
    $display(
      "victim wait checker: %0d victims (%0d queued for an entry, at most %0d at once), %0d waits timed (%0d send-backs); worst start wait %0d, run %0d, slot hold %0d, request wait %0d cycles; bounds %0d, %0d, %0d and %0d cycles, %s",
      victims_made,
      victims_queued,
      queue_most,
      waits_timed,
      send_backs,
      worst_start,
      worst_run,
      worst_hold,
      worst_wait,
      START_LIMIT,
      RUN_LIMIT,
      HOLD_LIMIT,
      WAIT_LIMIT,
      bound_used ? $sformatf(
        "checked (worst hold %0d and request wait %0d while checked)",
        checked_worst_hold,
        checked_worst_wait
      ) : "not checked in this test"
    );

endmodule

bind cha_tracker cha_victim_wait_checker u_cha_victim_wait_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .sf_trk_dec_valid_c6_i    (sf_trk_dec_valid_c6_i),
  .sf_trk_dec_c6_i          (sf_trk_dec_c6_i),
  .sf_trk_vic_valid_c6_i    (sf_trk_vic_valid_c6_i),
  .sf_trk_vic_c6_i          (sf_trk_vic_c6_i),
  .trk_sf_vic_free_valid_q_o(trk_sf_vic_free_valid_q_o),
  .trk_sf_vic_free_slot_q_o (trk_sf_vic_free_slot_q_o),
  .insert_onehot            (insert_onehot),
  .entry_q                  (entry_q),
  .victim_start             (victim_start),
  .victim_start_rec         (victim_start_rec),
  .victim_queue_count       (victim_queue_count)
);
