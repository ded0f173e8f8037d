// Line data buffer

module cha_data_buffer
  import cha_pkg::*;
#(
    parameter int unsigned ING_DEPTH = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_TRACKERS-1:0] trk_dbuf_clear_i,
    input logic [NUM_TRACKERS-1:0] trk_dbuf_poison_i,

    // Writers
    input  logic         [BEATS-1:0] ing_dbuf_wr_valid_q_i,
    input  cha_dbuf_wr_t [BEATS-1:0] ing_dbuf_wr_q_i,
    output logic                     dbuf_ing_wr_ready_q_o,
    input  logic                     mem_dbuf_wr_valid_i,
    input  cha_dbuf_wr_t             mem_dbuf_wr_i,
    output logic                     dbuf_mem_wr_ready_o,

    // Inbound beat report, one per bank
    output logic     [BEATS-1:0] dbuf_in_beat_valid_q_o,
    output cha_trk_t [BEATS-1:0] dbuf_in_beat_slot_q_o,

    // Readers
    input  logic                      rsp_dbuf_rd_valid_i,
    input  cha_trk_t                  rsp_dbuf_rd_slot_i,
    input  logic         [BEAT_W-1:0] rsp_dbuf_rd_beat_i,
    output logic                      dbuf_rsp_rd_ready_o,
    output logic                      dbuf_rsp_rd_data_valid_o,
    output cha_dbuf_rd_t              dbuf_rsp_rd_data_o,
    input  logic                      mem_dbuf_rd_valid_i,
    input  cha_trk_t                  mem_dbuf_rd_slot_i,
    input  logic         [BEAT_W-1:0] mem_dbuf_rd_beat_i,
    output logic                      dbuf_mem_rd_ready_o,
    output logic                      dbuf_mem_rd_data_valid_o,
    output cha_dbuf_rd_t              dbuf_mem_rd_data_o
);

  localparam int unsigned ING_COUNT_W = $clog2(ING_DEPTH + 1);

  function automatic logic [POISON_W-1:0] filled_words(logic [BE_W-1:0] byte_mask);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      result[word] = (byte_mask[word*8+:8] != '0);
    end
    return result;
  endfunction

  // Inbound bytes, full beats and poison
  // Memory writes whole beats, so a beat's valid bytes are its inbound bytes, or all of them once
  // memory data or a poisoned line has filled the rest.
  logic [NUM_TRACKERS-1:0][BEATS-1:0][    BE_W-1:0] inbound_q;
  logic [NUM_TRACKERS-1:0][BEATS-1:0]               full_q;
  logic [NUM_TRACKERS-1:0][BEATS-1:0][POISON_W-1:0] poison_q;
  logic [NUM_TRACKERS-1:0][BEATS-1:0][    BE_W-1:0] byte_valid;

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_TRACKERS; slot++) begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        byte_valid[slot][bank] = inbound_q[slot][bank] | {BE_W{full_q[slot][bank]}};
      end
    end
  end

  // Ingress beat pairs wait in a short FIFO
  // The ingress sends up to one beat per bank in a cycle, each from a different port. A pair
  // leaves the FIFO only when both of its beats are written, so a port's beats land in order.
  typedef struct packed {
    logic [BEATS-1:0]         valid;
    cha_dbuf_wr_t [BEATS-1:0] beat;
  } ing_pair_t;

  logic                           ing_valid;
  ing_pair_t                      ing_push_pair;
  ing_pair_t                      ing_pair;
  cha_dbuf_wr_t [      BEATS-1:0] ing_head;
  logic                           ing_pop;
  logic         [      BEATS-1:0] ing_done_q;

  logic         [ING_COUNT_W-1:0] unused_ingress_count;

  assign ing_push_pair.valid = ing_dbuf_wr_valid_q_i;
  assign ing_push_pair.beat  = ing_dbuf_wr_q_i;

  cha_fifo #(
      .T    (ing_pair_t),
      .DEPTH(ING_DEPTH)
  ) u_ingress (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (1'b0),
      .push_valid_i(ing_dbuf_wr_valid_q_i != '0),
      .push_ready_o(dbuf_ing_wr_ready_q_o),
      .push_data_i (ing_push_pair),
      .pop_valid_o (ing_valid),
      .pop_ready_i (ing_pop),
      .pop_data_o  (ing_pair),
      .count_o     (unused_ingress_count)
  );

  assign ing_head = ing_pair.beat;

  // Arbitrate reads per bank
  // The copy for W wins every contest. It streams beat 0 and beat 1 in turn, so a response read
  // that loses gets the bank in the next cycle.
  logic     [BEATS-1:0] rsp_rd_req;
  logic     [BEATS-1:0] mem_rd_req;
  logic     [BEATS-1:0] rsp_rd_gnt;
  logic     [BEATS-1:0] rd_en;
  cha_trk_t [BEATS-1:0] rd_slot;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      rsp_rd_req[bank] = rsp_dbuf_rd_valid_i && (rsp_dbuf_rd_beat_i == BEAT_W'(bank));
      mem_rd_req[bank] = mem_dbuf_rd_valid_i && (mem_dbuf_rd_beat_i == BEAT_W'(bank));
      rsp_rd_gnt[bank] = rsp_rd_req[bank] && !mem_rd_req[bank];
      rd_en[bank] = rsp_rd_req[bank] || mem_rd_req[bank];
      rd_slot[bank] = mem_rd_req[bank] ? mem_dbuf_rd_slot_i : rsp_dbuf_rd_slot_i;
    end
  end

  assign dbuf_rsp_rd_ready_o = (rsp_rd_gnt != '0);
  assign dbuf_mem_rd_ready_o = 1'b1;

  // Grant writes per bank
  // Each writer has its own RAM in every bank. A write to an address that a reader asks for in the
  // same cycle waits, because the RAM returns undefined data for a read of the word being written.
  // Reader requests rather than grants are compared to keep the read arbitration off this path.
  // Bank 1 of a pair also waits while bank 0 of the pair names the same slot and is not yet
  // written, so the beat report never names one slot twice in a cycle.
  logic [BEATS-1:0] ing_wr_req;
  logic [BEATS-1:0] mem_wr_req;
  logic [BEATS-1:0] ing_wr_block;
  logic [BEATS-1:0] mem_wr_block;
  logic [BEATS-1:0] ing_wr_gnt;
  logic [BEATS-1:0] mem_wr_gnt;
  logic [BEATS-1:0] same_cycle;
  logic [BEATS-1:0][BE_W-1:0] mem_fill;
  logic [BEATS-1:0][POISON_W-1:0] mem_fill_poison;
  logic ing_slot_shared;

  assign ing_slot_shared = ing_wr_req[0] && (ing_head[0].slot == ing_head[1].slot);

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      ing_wr_req[bank] = ing_valid && ing_pair.valid[bank] && !ing_done_q[bank];
      mem_wr_req[bank] = mem_dbuf_wr_valid_i && (mem_dbuf_wr_i.beat == BEAT_W'(bank));
      ing_wr_block[bank] = (rsp_rd_req[bank] && (rsp_dbuf_rd_slot_i == ing_head[bank].slot)) ||
                           (mem_rd_req[bank] && (mem_dbuf_rd_slot_i == ing_head[bank].slot)) ||
                           ((bank != 0) && ing_slot_shared);
      mem_wr_block[bank] = (rsp_rd_req[bank] && (rsp_dbuf_rd_slot_i == mem_dbuf_wr_i.slot)) ||
                           (mem_rd_req[bank] && (mem_dbuf_rd_slot_i == mem_dbuf_wr_i.slot));
      ing_wr_gnt[bank] = ing_wr_req[bank] && !ing_wr_block[bank];
      mem_wr_gnt[bank] = mem_wr_req[bank] && !mem_wr_block[bank];
      same_cycle[bank] = ing_wr_gnt[bank] && mem_wr_gnt[bank] &&
                         (ing_head[bank].slot == mem_dbuf_wr_i.slot);
      // Memory fills only bytes that neither the slot nor an inbound write in this cycle holds
      // A slot poisoned in this cycle counts as full already
      mem_fill[bank] = mem_dbuf_wr_i.byte_en & ~byte_valid[mem_dbuf_wr_i.slot][bank] &
                       ~{BE_W{trk_dbuf_poison_i[mem_dbuf_wr_i.slot]}} &
                       ~(same_cycle[bank] ? ing_head[bank].byte_en : '0);
      mem_fill_poison[bank] = mem_dbuf_wr_i.poison & filled_words(mem_fill[bank]);
    end
  end

  assign dbuf_mem_wr_ready_o = (mem_wr_gnt != '0);

  // Pop a pair once both of its beats are written
  assign ing_pop = ing_valid && ((ing_wr_req & ~ing_wr_gnt) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_done_q <= '0;
    end else if (ing_pop) begin
      ing_done_q <= '0;
    end else if (ing_wr_gnt != '0) begin
      ing_done_q <= ing_done_q | ing_wr_gnt;
    end
  end

  // Note memory read errors per slot
  // A memory write that enables no byte marks the slot's read as failed. The line then goes to
  // the requester with every poison bit set, while a copy to memory keeps its own poison bits.
  logic [NUM_TRACKERS-1:0] read_error_q;
  logic                    mark_write;

  assign mark_write = mem_dbuf_wr_valid_i && dbuf_mem_wr_ready_o && (mem_dbuf_wr_i.byte_en == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_TRACKERS; slot++) begin
        if (trk_dbuf_clear_i[slot]) begin
          read_error_q[slot] <= 1'b0;
        end else if (mark_write && (mem_dbuf_wr_i.slot == cha_trk_t'(slot))) begin
          read_error_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Merge the writes of this cycle into inbound, full and poison state
  // Memory bytes and inbound bytes are disjoint, so applying memory first gives the same
  // result as the other order.
  logic [NUM_TRACKERS-1:0][BEATS-1:0]               mem_hit;
  logic [NUM_TRACKERS-1:0][BEATS-1:0]               ing_hit;
  logic [NUM_TRACKERS-1:0][BEATS-1:0]               state_en;
  logic [NUM_TRACKERS-1:0][BEATS-1:0][    BE_W-1:0] inbound_d;
  logic [NUM_TRACKERS-1:0][BEATS-1:0]               full_d;
  logic [NUM_TRACKERS-1:0][BEATS-1:0][POISON_W-1:0] poison_d;

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_TRACKERS; slot++) begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        mem_hit[slot][bank] = mem_wr_gnt[bank] && (mem_dbuf_wr_i.slot == cha_trk_t'(slot));
        ing_hit[slot][bank] = ing_wr_gnt[bank] && (ing_head[bank].slot == cha_trk_t'(slot));
        state_en[slot][bank] = trk_dbuf_clear_i[slot] || trk_dbuf_poison_i[slot] ||
                               mem_hit[slot][bank] || ing_hit[slot][bank];

        // Poison a lost line as a whole before the writes land on it
        full_d[slot][bank] = trk_dbuf_poison_i[slot] || full_q[slot][bank];
        poison_d[slot][bank] = trk_dbuf_poison_i[slot] ? '1 : poison_q[slot][bank];
        inbound_d[slot][bank] = inbound_q[slot][bank];

        if (mem_hit[slot][bank]) begin
          full_d[slot][bank] = full_d[slot][bank] || (mem_dbuf_wr_i.byte_en != '0);
          poison_d[slot][bank] =
              merge_poison(poison_d[slot][bank], mem_fill_poison[bank], mem_fill[bank]);
        end

        if (ing_hit[slot][bank]) begin
          inbound_d[slot][bank] = inbound_d[slot][bank] | ing_head[bank].byte_en;
          poison_d[slot][bank] =
              merge_poison(poison_d[slot][bank], ing_head[bank].poison, ing_head[bank].byte_en);
        end

        if (trk_dbuf_clear_i[slot]) begin
          inbound_d[slot][bank] = '0;
          full_d[slot][bank] = 1'b0;
          poison_d[slot][bank] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inbound_q <= '0;
      full_q <= '0;
      poison_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_TRACKERS; slot++) begin
        for (int unsigned bank = 0; bank < BEATS; bank++) begin
          if (state_en[slot][bank]) begin
            inbound_q[slot][bank] <= inbound_d[slot][bank];
            full_q[slot][bank] <= full_d[slot][bank];
            poison_q[slot][bank] <= poison_d[slot][bank];
          end
        end
      end
    end
  end

  // Store each beat in its own bank
  logic [BEATS-1:0][DATA_W-1:0] bank_rd_data;

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    cha_data_buffer_bank u_bank (
        .clk               (clk),
        .rd_en_i           (rd_en[bank]),
        .rd_slot_i         (rd_slot[bank]),
        .rd_inbound_bytes_i(inbound_q[rd_slot[bank]][bank]),
        .rd_data_o         (bank_rd_data[bank]),
        .ing_wr_en_i       (ing_wr_gnt[bank]),
        .ing_wr_slot_i     (ing_head[bank].slot),
        .ing_wr_bytes_i    (ing_head[bank].byte_en),
        .ing_wr_data_i     (ing_head[bank].data),
        .mem_wr_en_i       (mem_wr_gnt[bank]),
        .mem_wr_slot_i     (mem_dbuf_wr_i.slot),
        .mem_wr_bytes_i    (mem_fill[bank]),
        .mem_wr_data_i     (mem_dbuf_wr_i.data)
    );
  end

  // Report ingress writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_in_beat_valid_q_o <= '0;
    end else begin
      dbuf_in_beat_valid_q_o <= ing_wr_gnt;
    end
  end

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_report
    always_ff @(posedge clk) begin
      if (ing_wr_gnt[bank]) dbuf_in_beat_slot_q_o[bank] <= ing_head[bank].slot;
    end
  end

  // Return read data a cycle later
  logic                rsp_rd_fire;
  logic                mem_rd_fire;
  logic [  BEAT_W-1:0] rsp_rd_bank_q;
  logic [  BEAT_W-1:0] mem_rd_bank_q;
  logic [    BE_W-1:0] rsp_rd_valid_bytes_q;
  logic [    BE_W-1:0] mem_rd_valid_bytes_q;
  logic [POISON_W-1:0] rsp_rd_poison_q;
  logic [POISON_W-1:0] mem_rd_poison_q;

  assign rsp_rd_fire = rsp_dbuf_rd_valid_i && dbuf_rsp_rd_ready_o;
  assign mem_rd_fire = mem_dbuf_rd_valid_i && dbuf_mem_rd_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_rsp_rd_data_valid_o <= 1'b0;
      dbuf_mem_rd_data_valid_o <= 1'b0;
    end else begin
      dbuf_rsp_rd_data_valid_o <= rsp_rd_fire;
      dbuf_mem_rd_data_valid_o <= mem_rd_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_rd_fire) begin
      rsp_rd_bank_q <= rsp_dbuf_rd_beat_i;
      rsp_rd_valid_bytes_q <= byte_valid[rsp_dbuf_rd_slot_i][rsp_dbuf_rd_beat_i];
      rsp_rd_poison_q <= poison_q[rsp_dbuf_rd_slot_i][rsp_dbuf_rd_beat_i] |
                         {POISON_W{read_error_q[rsp_dbuf_rd_slot_i]}};
    end
    if (mem_rd_fire) begin
      mem_rd_bank_q <= mem_dbuf_rd_beat_i;
      mem_rd_valid_bytes_q <= byte_valid[mem_dbuf_rd_slot_i][mem_dbuf_rd_beat_i];
      mem_rd_poison_q <= poison_q[mem_dbuf_rd_slot_i][mem_dbuf_rd_beat_i];
    end
  end

  assign dbuf_rsp_rd_data_o.byte_valid = rsp_rd_valid_bytes_q;
  assign dbuf_rsp_rd_data_o.poison = rsp_rd_poison_q;
  assign dbuf_rsp_rd_data_o.data = bank_rd_data[rsp_rd_bank_q];
  assign dbuf_mem_rd_data_o.byte_valid = mem_rd_valid_bytes_q;
  assign dbuf_mem_rd_data_o.poison = mem_rd_poison_q;
  assign dbuf_mem_rd_data_o.data = bank_rd_data[mem_rd_bank_q];

endmodule
