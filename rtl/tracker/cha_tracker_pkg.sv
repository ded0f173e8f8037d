// Tracker entry types

package cha_tracker_pkg;

  import cha_pkg::*;

  // State of one tracker entry
  typedef struct packed {
    logic             valid;
    logic             error;
    logic             walk;
    logic             listed;
    logic             tail;
    logic             waiting;
    logic             lookup_pend;
    logic             lookup_busy;
    logic             replay;
    logic             parked;
    logic             alloc_wait;
    logic             early_wake;
    logic             decided;
    logic             snoop_pend;
    logic             snoop_out;
    logic             read_pend;
    logic             read_out;
    logic             datareq_pend;
    logic             data_pend;
    logic             comp_pend;
    logic             data_sent;
    logic             datareq_sent;
    logic             data_wait;
    logic             write_pend;
    logic             write_out;
    logic             ack_wait;
    logic             poison;
    logic             orphan;
    logic             dirty;
    logic             evict_pend;
    logic             evict_busy;
    logic             done;
    logic             victim;
    logic             victim_search;
    logic             victim_wait;
    logic             victim_snoop;
    cha_trk_t         next;
    cha_victim_t      park_slot;
    cha_victim_t      victim_slot;
    cha_port_t        snoop_port;
    cha_grant_e       grant;
    logic [BEATS-1:0] beats;
    cha_trk_t         victim_wait_idx;
  } cha_trk_entry_t;

  // Lowest set bit of a tracker vector, zero if none
  function automatic cha_trk_t first_set(logic [NUM_TRACKERS-1:0] vector);
    cha_trk_t index;
    index = '0;
    for (int entry = NUM_TRACKERS - 1; entry >= 0; entry--) begin
      if (vector[entry]) index = cha_trk_t'(entry);
    end
    return index;
  endfunction

  // Highest set bit of a tracker vector, zero if none
  function automatic cha_trk_t last_set(logic [NUM_TRACKERS-1:0] vector);
    cha_trk_t index;
    index = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (vector[entry]) index = cha_trk_t'(entry);
    end
    return index;
  endfunction

endpackage
