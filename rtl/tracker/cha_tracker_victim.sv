// Tracker victim search

module cha_tracker_victim
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Victim start
  input logic      victim_start_i,
  input cha_trk_t  victim_idx_i,
  input cha_line_t victim_line_i,

  // Entry state and lines
  input cha_trk_entry_t [NUM_TRACKERS-1:0] entry_i,
  input cha_line_t      [NUM_TRACKERS-1:0] line_i,

  // Search result and release
  output logic     [NUM_TRACKERS-1:0] search_done_o,
  output logic                        search_found_o,
  output cha_trk_t                    search_idx_o,
  output logic     [NUM_TRACKERS-1:0] victim_release_o
);

  logic                         search_valid_q;
  cha_trk_t                     search_idx_q;
  cha_line_t                    search_line_q;
  logic      [NUM_TRACKERS-1:0] search_match;
  logic      [NUM_TRACKERS-1:0] done_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      done_vec[entry] = entry_i[entry].done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= 1'b0;
      search_idx_q   <= '0;
    end else begin
      search_valid_q <= victim_start_i;
      if (victim_start_i) begin
        search_idx_q <= victim_idx_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (victim_start_i) begin
      search_line_q <= victim_line_i;
    end
  end

  // Find the decided transaction on the victim line, one cycle after the start
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      search_match[entry] = search_valid_q && !entry_i[entry].victim && entry_i[entry].valid &&
                            entry_i[entry].listed && entry_i[entry].decided && !entry_i[entry].done &&
                            (line_i[entry] == search_line_q);
      search_done_o[entry] = search_valid_q && (search_idx_q == cha_trk_t'(entry));
    end
  end

  assign search_found_o = (search_match != '0);
  assign search_idx_o   = first_set(search_match);

  // Release a victim tracker when the transaction it waits for ends
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      victim_release_o[entry] = entry_i[entry].victim_wait && done_vec[entry_i[entry].victim_wait_idx];
    end
  end

endmodule
