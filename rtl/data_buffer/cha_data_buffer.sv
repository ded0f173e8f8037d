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
  input  logic         ing_dbuf_wr_valid_q_i,
  input  cha_dbuf_wr_t ing_dbuf_wr_q_i,
  output logic         dbuf_ing_wr_ready_q_o,
  input  logic         mem_dbuf_wr_valid_i,
  input  cha_dbuf_wr_t mem_dbuf_wr_i,
  output logic         dbuf_mem_wr_ready_o,

  // Inbound beat report
  output logic                  dbuf_in_beat_valid_q_o,
  output cha_trk_t              dbuf_in_beat_slot_q_o,
  output logic     [BEAT_W-1:0] dbuf_in_beat_num_q_o,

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

  // Clear a clean word only when it is written whole, otherwise OR in the new poison
  function automatic logic [POISON_W-1:0] merge_poison(
    logic [POISON_W-1:0] old_poison, logic [POISON_W-1:0] new_poison, logic [BE_W-1:0] byte_mask);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      if ((byte_mask[word*8+:8] == '1) && !new_poison[word]) result[word] = 1'b0;
      else result[word] = old_poison[word] | new_poison[word];
    end
    return result;
  endfunction

  function automatic logic [POISON_W-1:0] filled_words(logic [BE_W-1:0] byte_mask);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      result[word] = (byte_mask[word*8+:8] != '0);
    end
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] expand_bytes(logic [BE_W-1:0] byte_mask);
    logic [DATA_W-1:0] result;
    for (int unsigned byte_index = 0; byte_index < BE_W; byte_index++) begin
      result[byte_index*8+:8] = {8{byte_mask[byte_index]}};
    end
    return result;
  endfunction

  // Byte-valid and poison state
  logic         [NUM_TRACKERS-1:0][BEATS-1:0][    BE_W-1:0] byte_valid_q;
  logic         [NUM_TRACKERS-1:0][BEATS-1:0][POISON_W-1:0] poison_q;

  // Ingress writes wait in a short FIFO
  logic                                                     ing_valid;
  cha_dbuf_wr_t                                             ing_head;
  logic                                                     ing_pop;

  logic         [ ING_COUNT_W-1:0]                          unused_ingress_count;

  cha_fifo #(
    .T    (cha_dbuf_wr_t),
    .DEPTH(ING_DEPTH)
  ) u_ingress (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_i     (1'b0),
    .push_valid_i(ing_dbuf_wr_valid_q_i),
    .push_ready_o(dbuf_ing_wr_ready_q_o),
    .push_data_i (ing_dbuf_wr_q_i),
    .pop_valid_o (ing_valid),
    .pop_ready_i (ing_pop),
    .pop_data_o  (ing_head),
    .count_o     (unused_ingress_count)
  );

  // Arbitrate reads per bank
  // Each bank alternates between the two readers when both want it in one cycle.
  logic [BEATS-1:0] rsp_rd_req;
  logic [BEATS-1:0] mem_rd_req;
  logic [BEATS-1:0] rd_turn_mem_q;
  logic [BEATS-1:0] rsp_rd_gnt;
  logic [BEATS-1:0] mem_rd_gnt;
  logic [BEATS-1:0] rd_en;
  cha_trk_t [BEATS-1:0] rd_slot;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      rsp_rd_req[bank] = rsp_dbuf_rd_valid_i && (rsp_dbuf_rd_beat_i == BEAT_W'(bank));
      mem_rd_req[bank] = mem_dbuf_rd_valid_i && (mem_dbuf_rd_beat_i == BEAT_W'(bank));
      mem_rd_gnt[bank] = mem_rd_req[bank] && (!rsp_rd_req[bank] || rd_turn_mem_q[bank]);
      rsp_rd_gnt[bank] = rsp_rd_req[bank] && !mem_rd_gnt[bank];
      rd_en[bank] = rsp_rd_gnt[bank] || mem_rd_gnt[bank];
      rd_slot[bank] = mem_rd_gnt[bank] ? mem_dbuf_rd_slot_i : rsp_dbuf_rd_slot_i;
    end
  end

  assign dbuf_rsp_rd_ready_o = (rsp_rd_gnt != '0);
  assign dbuf_mem_rd_ready_o = (mem_rd_gnt != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_turn_mem_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (rsp_rd_req[bank] && mem_rd_req[bank]) rd_turn_mem_q[bank] <= !rd_turn_mem_q[bank];
      end
    end
  end

  // Arbitrate writes per bank
  // A write to an address that a reader asks for in the same cycle waits, because the RAM returns
  // undefined data for a read of the word being written. Reader requests rather than grants are
  // compared to keep the read arbitration off this path.
  logic [BEATS-1:0] ing_wr_req;
  logic [BEATS-1:0] mem_wr_req;
  logic [BEATS-1:0] wr_turn_mem_q;
  logic [BEATS-1:0] ing_wr_win;
  logic [BEATS-1:0] mem_wr_win;
  logic [BEATS-1:0] ing_wr_block;
  logic [BEATS-1:0] mem_wr_block;
  logic [BEATS-1:0] ing_wr_gnt;
  logic [BEATS-1:0] mem_wr_gnt;
  logic [BEATS-1:0] wr_en;
  cha_trk_t [BEATS-1:0] wr_slot;
  logic [BEATS-1:0][BE_W-1:0] wr_bytes;
  logic [BEATS-1:0][POISON_W-1:0] wr_poison;
  logic [BEATS-1:0][DATA_W-1:0] wr_data;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      ing_wr_req[bank] = ing_valid && (ing_head.beat == BEAT_W'(bank));
      mem_wr_req[bank] = mem_dbuf_wr_valid_i && (mem_dbuf_wr_i.beat == BEAT_W'(bank));
      mem_wr_win[bank] = mem_wr_req[bank] && (!ing_wr_req[bank] || wr_turn_mem_q[bank]);
      ing_wr_win[bank] = ing_wr_req[bank] && !mem_wr_win[bank];
      ing_wr_block[bank] = (rsp_rd_req[bank] && (rsp_dbuf_rd_slot_i == ing_head.slot)) ||
                           (mem_rd_req[bank] && (mem_dbuf_rd_slot_i == ing_head.slot));
      mem_wr_block[bank] = (rsp_rd_req[bank] && (rsp_dbuf_rd_slot_i == mem_dbuf_wr_i.slot)) ||
                           (mem_rd_req[bank] && (mem_dbuf_rd_slot_i == mem_dbuf_wr_i.slot));
      ing_wr_gnt[bank] = ing_wr_win[bank] && !ing_wr_block[bank];
      mem_wr_gnt[bank] = mem_wr_win[bank] && !mem_wr_block[bank];
      wr_en[bank] = ing_wr_gnt[bank] || mem_wr_gnt[bank];
      wr_slot[bank] = mem_wr_gnt[bank] ? mem_dbuf_wr_i.slot : ing_head.slot;
      // Memory data fills only bytes that no requester or snoop data has written
      // A slot poisoned in this cycle counts as full already
      wr_bytes[bank] = mem_wr_gnt[bank] ?
                       (mem_dbuf_wr_i.byte_en & ~byte_valid_q[mem_dbuf_wr_i.slot][bank] &
                        ~{BE_W{trk_dbuf_poison_i[mem_dbuf_wr_i.slot]}}) :
                       ing_head.byte_en;
      // Memory poison enters only the words that memory data fills
      wr_poison[bank] = mem_wr_gnt[bank] ? (mem_dbuf_wr_i.poison & filled_words(wr_bytes[bank])) :
        ing_head.poison;
      wr_data[bank] = mem_wr_gnt[bank] ? mem_dbuf_wr_i.data : ing_head.data;
    end
  end

  assign dbuf_mem_wr_ready_o = (mem_wr_gnt != '0);
  assign ing_pop = (ing_wr_gnt != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_turn_mem_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (ing_wr_req[bank] && mem_wr_req[bank] && wr_en[bank]) begin
          wr_turn_mem_q[bank] <= !mem_wr_gnt[bank];
        end
      end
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

  // Poison a lost line as a whole before later writes land on it
  logic [NUM_TRACKERS-1:0][BEATS-1:0][    BE_W-1:0] slot_valid;
  logic [NUM_TRACKERS-1:0][BEATS-1:0][POISON_W-1:0] slot_poison;

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_TRACKERS; slot++) begin
      slot_valid[slot]  = trk_dbuf_poison_i[slot] ? '1 : byte_valid_q[slot];
      slot_poison[slot] = trk_dbuf_poison_i[slot] ? '1 : poison_q[slot];
    end
  end

  // Update byte-valid and poison
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_valid_q <= '0;
      poison_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_TRACKERS; slot++) begin
        for (int unsigned bank = 0; bank < BEATS; bank++) begin
          if (trk_dbuf_clear_i[slot]) begin
            byte_valid_q[slot][bank] <= '0;
            poison_q[slot][bank] <= '0;
          end else if (wr_en[bank] && (wr_slot[bank] == cha_trk_t'(slot))) begin
            byte_valid_q[slot][bank] <= slot_valid[slot][bank] | wr_bytes[bank];
            poison_q[slot][bank] <= merge_poison(
              slot_poison[slot][bank], wr_poison[bank], wr_bytes[bank]
            );
          end else if (trk_dbuf_poison_i[slot]) begin
            byte_valid_q[slot][bank] <= '1;
            poison_q[slot][bank] <= '1;
          end
        end
      end
    end
  end

  // Store each beat in its own bank
  logic [BEATS-1:0][DATA_W-1:0] bank_rd_data;

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    cha_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(DATA_W)
    ) u_ram (
      .clk      (clk),
      .rd_en_i  (rd_en[bank]),
      .rd_addr_i(rd_slot[bank]),
      .rd_data_o(bank_rd_data[bank]),
      .wr_en_i  (wr_en[bank]),
      .wr_addr_i(wr_slot[bank]),
      .wr_data_i(wr_data[bank]),
      .wr_mask_i(expand_bytes(wr_bytes[bank]))
    );
  end

  // Report ingress writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_in_beat_valid_q_o <= 1'b0;
    end else begin
      dbuf_in_beat_valid_q_o <= ing_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_pop) begin
      dbuf_in_beat_slot_q_o <= ing_head.slot;
      dbuf_in_beat_num_q_o  <= ing_head.beat;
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
      rsp_rd_valid_bytes_q <= byte_valid_q[rsp_dbuf_rd_slot_i][rsp_dbuf_rd_beat_i];
      rsp_rd_poison_q <= poison_q[rsp_dbuf_rd_slot_i][rsp_dbuf_rd_beat_i] |
                         {POISON_W{read_error_q[rsp_dbuf_rd_slot_i]}};
    end
    if (mem_rd_fire) begin
      mem_rd_bank_q <= mem_dbuf_rd_beat_i;
      mem_rd_valid_bytes_q <= byte_valid_q[mem_dbuf_rd_slot_i][mem_dbuf_rd_beat_i];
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
