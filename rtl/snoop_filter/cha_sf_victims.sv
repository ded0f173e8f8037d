// Snoop filter victim buffer and allocation queue

module cha_sf_victims
  import cha_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  cha_line_t                         lkp_line_c4_i,
  output logic                              vic_hit_c4_o,
  output cha_victim_t                       vic_slot_c4_o,
  input  cha_victim_t                       park_slot_c5_i,
  output logic                              park_ok_c5_o,
  input  logic                              lkp_valid_c5_i,
  input  cha_trk_t                          lkp_trk_c5_i,
  input  cha_port_t                         lkp_port_c5_i,
  output logic                              slot_grant_c5_o,
  output cha_victim_t                       slot_c5_o,
  output logic                              wait_room_c5_o,
  input  logic                              insert_valid_c5_i,
  input  cha_victim_rec_t                   insert_rec_c5_i,
  input  logic                              wait_push_c5_i,
  input  logic                              free_valid_q_i,
  input  cha_victim_t                       free_slot_q_i,
  input  logic            [NUM_REGIONS-1:0] failed_i,
  output logic                              wake_valid_q_o,
  output cha_trk_t                          wake_trk_q_o
);

  localparam int unsigned QUEUE_PTR_W = (ALLOC_FIFO_DEPTH > 1) ? $clog2(ALLOC_FIFO_DEPTH) : 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(ALLOC_FIFO_DEPTH + 1);

  function automatic logic [QUEUE_PTR_W-1:0] next_ptr(logic [QUEUE_PTR_W-1:0] ptr);
    return (ptr == QUEUE_PTR_W'(ALLOC_FIFO_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Failure by port number, zero for the host and unused numbers
  logic [2**PORT_W-1:0] port_failed;

  assign port_failed = (2 ** PORT_W)'(failed_i);

  logic            [NUM_VICTIMS-1:0] slot_valid_q;
  cha_victim_rec_t [NUM_VICTIMS-1:0] slot_rec_q;
  logic            [NUM_VICTIMS-1:0] resv_valid_q;
  cha_trk_t        [NUM_VICTIMS-1:0] resv_trk_q;
  cha_port_t       [NUM_VICTIMS-1:0] resv_port_q;

  logic            [NUM_VICTIMS-1:0] line_hit;
  logic            [NUM_VICTIMS-1:0] resv_hit;
  logic            [NUM_VICTIMS-1:0] slot_open;
  logic                              open_any;
  cha_victim_t                       open_slot;
  cha_victim_t                       resv_slot;

  // Compare the line with every slot
  always_comb begin
    vic_slot_c4_o = '0;
    for (int unsigned slot = 0; slot < NUM_VICTIMS; slot++) begin
      line_hit[slot] = slot_valid_q[slot] && (slot_rec_q[slot].line == lkp_line_c4_i);
      if (line_hit[slot]) vic_slot_c4_o = cha_victim_t'(slot);
    end
  end

  assign vic_hit_c4_o = |line_hit;

  // Check that a parking slot still holds its line; slot numbers past the last slot read as empty
  logic [2**VICTIM_W-1:0] slot_held;

  assign slot_held = (2 ** VICTIM_W)'(slot_valid_q);
  assign park_ok_c5_o = slot_held[park_slot_c5_i]
      && !(free_valid_q_i && (free_slot_q_i == park_slot_c5_i));

  // Pick a slot for an allocation
  always_comb begin
    open_slot = '0;
    resv_slot = '0;
    for (int slot = NUM_VICTIMS - 1; slot >= 0; slot--) begin
      slot_open[slot] = !slot_valid_q[slot] && !resv_valid_q[slot];
      resv_hit[slot]  = resv_valid_q[slot] && (resv_trk_q[slot] == lkp_trk_c5_i);
      if (slot_open[slot]) open_slot = cha_victim_t'(slot);
      if (resv_hit[slot]) resv_slot = cha_victim_t'(slot);
    end
  end

  assign open_any = |slot_open;

  // Allocation queue. Entries of a region that fails are cancelled in place, because the
  // tracker drops that region's undecided requests and may reuse their numbers.
  cha_trk_t  [ALLOC_FIFO_DEPTH-1:0] queue_trk_q;
  cha_port_t [ALLOC_FIFO_DEPTH-1:0] queue_port_q;
  logic      [ALLOC_FIFO_DEPTH-1:0] queue_live_q;
  logic      [     QUEUE_PTR_W-1:0] queue_head_q;
  logic      [     QUEUE_PTR_W-1:0] queue_tail_q;
  logic      [   QUEUE_COUNT_W-1:0] queue_count_q;
  logic                             queue_empty;
  logic                             head_live;
  logic                             queue_pop;
  logic                             wake;

  assign queue_empty = (queue_count_q == '0);
  assign wait_room_c5_o = (queue_count_q != QUEUE_COUNT_W'(ALLOC_FIFO_DEPTH));
  assign head_live = queue_live_q[queue_head_q] && !port_failed[queue_port_q[queue_head_q]];
  assign wake = !queue_empty && head_live && open_any;
  assign queue_pop = !queue_empty && (!head_live || open_any);

  // A reserved slot goes to its own tracker only, and open slots wait for the queue to drain
  assign slot_grant_c5_o = (|resv_hit) || (open_any && queue_empty);
  assign slot_c5_o = (|resv_hit) ? resv_slot : open_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (wait_push_c5_i) queue_tail_q <= next_ptr(queue_tail_q);
      if (queue_pop) queue_head_q <= next_ptr(queue_head_q);
      if (wait_push_c5_i != queue_pop) begin
        queue_count_q <= wait_push_c5_i ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < ALLOC_FIFO_DEPTH; entry++) begin : g_queue
    logic push_here;

    assign push_here = wait_push_c5_i && (queue_tail_q == QUEUE_PTR_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_trk_q[entry]  <= '0;
        queue_port_q[entry] <= '0;
        queue_live_q[entry] <= 1'b0;
      end else if (push_here) begin
        queue_trk_q[entry]  <= lkp_trk_c5_i;
        queue_port_q[entry] <= lkp_port_c5_i;
        queue_live_q[entry] <= !port_failed[lkp_port_c5_i];
      end else if (port_failed[queue_port_q[entry]]) begin
        queue_live_q[entry] <= 1'b0;
      end
    end
  end

  // Wake the queue head once a slot is reserved for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q_o <= 1'b0;
      wake_trk_q_o   <= '0;
    end else begin
      wake_valid_q_o <= wake;
      if (wake) wake_trk_q_o <= queue_trk_q[queue_head_q];
    end
  end

  // Slot state
  for (genvar slot = 0; slot < NUM_VICTIMS; slot++) begin : g_slot
    logic insert_here;
    logic free_here;
    logic reserve_here;
    logic release_here;

    assign insert_here = insert_valid_c5_i && (insert_rec_c5_i.slot == cha_victim_t'(slot));
    assign free_here = free_valid_q_i && (free_slot_q_i == cha_victim_t'(slot));
    assign reserve_here = wake && (open_slot == cha_victim_t'(slot));
    assign release_here = (lkp_valid_c5_i && resv_hit[slot]) || port_failed[resv_port_q[slot]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[slot] <= 1'b0;
      end else if (insert_here) begin
        slot_valid_q[slot] <= 1'b1;
      end else if (free_here) begin
        slot_valid_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_rec_q[slot] <= '0;
      end else if (insert_here) begin
        slot_rec_q[slot] <= insert_rec_c5_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resv_valid_q[slot] <= 1'b0;
        resv_trk_q[slot]   <= '0;
        resv_port_q[slot]  <= '0;
      end else if (reserve_here) begin
        resv_valid_q[slot] <= 1'b1;
        resv_trk_q[slot]   <= queue_trk_q[queue_head_q];
        resv_port_q[slot]  <= queue_port_q[queue_head_q];
      end else if (release_here || insert_here) begin
        resv_valid_q[slot] <= 1'b0;
      end
    end
  end

endmodule
