// Data buffer checker

module cha_data_buffer_checker
  import cha_pkg::*;
(
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic         [       BEATS-1:0]                             ing_dbuf_wr_valid_q_i,
    input cha_dbuf_wr_t [       BEATS-1:0]                             ing_dbuf_wr_q_i,
    input logic                                                        dbuf_ing_wr_ready_q_o,
    input logic                                                        mem_dbuf_wr_valid_i,
    input cha_dbuf_wr_t                                                mem_dbuf_wr_i,
    input logic                                                        dbuf_mem_wr_ready_o,
    input logic         [       BEATS-1:0]                             dbuf_in_beat_valid_q_o,
    input cha_trk_t     [       BEATS-1:0]                             dbuf_in_beat_slot_q_o,
    input logic                                                        rsp_dbuf_rd_valid_i,
    input cha_trk_t                                                    rsp_dbuf_rd_slot_i,
    input logic         [      BEAT_W-1:0]                             rsp_dbuf_rd_beat_i,
    input logic                                                        dbuf_rsp_rd_ready_o,
    input logic                                                        dbuf_rsp_rd_data_valid_o,
    input logic                                                        mem_dbuf_rd_valid_i,
    input cha_trk_t                                                    mem_dbuf_rd_slot_i,
    input logic         [      BEAT_W-1:0]                             mem_dbuf_rd_beat_i,
    input logic                                                        dbuf_mem_rd_ready_o,
    input logic                                                        dbuf_mem_rd_data_valid_o,
    input logic         [NUM_TRACKERS-1:0]                             trk_dbuf_clear_i,
    input logic         [NUM_TRACKERS-1:0]                             trk_dbuf_poison_i,
    input logic                                                        ing_valid,
    input cha_dbuf_wr_t [       BEATS-1:0]                             ing_head,
    input logic                                                        ing_pop,
    input logic         [       BEATS-1:0]                             ing_done_q,
    input logic         [       BEATS-1:0]                             ing_wr_block,
    input logic         [       BEATS-1:0]                             mem_wr_block,
    input logic                                                        ing_slot_shared,
    input logic         [       BEATS-1:0]                             rsp_rd_req,
    input logic         [       BEATS-1:0]                             mem_rd_req,
    input logic         [       BEATS-1:0]                             rd_en,
    input cha_trk_t     [       BEATS-1:0]                             rd_slot,
    input logic         [       BEATS-1:0]                             ing_wr_req,
    input logic         [       BEATS-1:0]                             mem_wr_req,
    input logic         [       BEATS-1:0]                             ing_wr_gnt,
    input logic         [       BEATS-1:0]                             mem_wr_gnt,
    input logic         [       BEATS-1:0][    BE_W-1:0]               mem_fill,
    input logic         [       BEATS-1:0][POISON_W-1:0]               mem_fill_poison,
    input logic         [NUM_TRACKERS-1:0][   BEATS-1:0][    BE_W-1:0] byte_valid,
    input logic         [NUM_TRACKERS-1:0][   BEATS-1:0][POISON_W-1:0] poison_q
);

  localparam int unsigned STALL_LIMIT = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic mem_wr_fire;
  logic rsp_rd_fire;
  logic mem_rd_fire;

  assign mem_wr_fire = mem_dbuf_wr_valid_i && dbuf_mem_wr_ready_o;
  assign rsp_rd_fire = rsp_dbuf_rd_valid_i && dbuf_rsp_rd_ready_o;
  assign mem_rd_fire = mem_dbuf_rd_valid_i && dbuf_mem_rd_ready_o;

  // Count cycles each writer and reader waits
  int unsigned ing_stall_q;
  int unsigned mem_wr_stall_q;
  int unsigned rsp_rd_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_stall_q <= 0;
      mem_wr_stall_q <= 0;
      rsp_rd_stall_q <= 0;
    end else begin
      ing_stall_q <= (ing_valid && !ing_pop) ? ing_stall_q + 1 : 0;
      mem_wr_stall_q <= (mem_dbuf_wr_valid_i && !dbuf_mem_wr_ready_o) ? mem_wr_stall_q + 1 : 0;
      rsp_rd_stall_q <= (rsp_dbuf_rd_valid_i && !dbuf_rsp_rd_ready_o) ? rsp_rd_stall_q + 1 : 0;
    end
  end

  // Count the hazards reached, for the tests and the log
  // A write is held by a read when a reader asks for its slot and beat in that cycle.
  logic [BEATS-1:0] held_by_read;
  int unsigned held_write_count[BEATS];
  int unsigned read_contest_count[BEATS];
  int unsigned same_slot_pair_count;
  int unsigned two_inbound_count;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      held_by_read[bank] = (ing_wr_req[bank] && ing_wr_block[bank] &&
                            !((bank != 0) && ing_slot_shared)) ||
                           (mem_wr_req[bank] && mem_wr_block[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        held_write_count[bank]   <= 0;
        read_contest_count[bank] <= 0;
      end
      same_slot_pair_count <= 0;
      two_inbound_count <= 0;
    end else begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (held_by_read[bank]) held_write_count[bank] <= held_write_count[bank] + 1;
        if (rsp_rd_req[bank] && mem_rd_req[bank])
          read_contest_count[bank] <= read_contest_count[bank] + 1;
      end
      if (ing_wr_req[1] && ing_slot_shared) same_slot_pair_count <= same_slot_pair_count + 1;
      if (ing_wr_gnt == '1) two_inbound_count <= two_inbound_count + 1;
    end
  end

  final begin
    $display("data buffer checker: writes held by a read %0d in bank 0, %0d in bank 1",
             held_write_count[0], held_write_count[1]);
    $display("data buffer checker: read contests %0d in bank 0, %0d in bank 1",
             read_contest_count[0], read_contest_count[1]);
    $display("data buffer checker: %0d cycles with two inbound writes, %0d held for a shared slot",
             two_inbound_count, same_slot_pair_count);
  end

  // Requesters hold their requests until taken
  mem_wr_stable :
  assert property (mem_dbuf_wr_valid_i && !dbuf_mem_wr_ready_o |=> mem_dbuf_wr_valid_i && $stable(
      mem_dbuf_wr_i
  ));
  ing_wr_stable :
  assert property ((ing_dbuf_wr_valid_q_i != '0) && !dbuf_ing_wr_ready_q_o |=> $stable(
      ing_dbuf_wr_valid_q_i
  ) && $stable(
      ing_dbuf_wr_q_i
  ));
  rsp_rd_stable :
  assert property (rsp_dbuf_rd_valid_i && !dbuf_rsp_rd_ready_o |=> rsp_dbuf_rd_valid_i && $stable(
      rsp_dbuf_rd_slot_i
  ) && $stable(
      rsp_dbuf_rd_beat_i
  ));
  mem_rd_stable :
  assert property (mem_dbuf_rd_valid_i && !dbuf_mem_rd_ready_o |=> mem_dbuf_rd_valid_i && $stable(
      mem_dbuf_rd_slot_i
  ) && $stable(
      mem_dbuf_rd_beat_i
  ));

  // Read data follows each read by one cycle
  rsp_rd_latency :
  assert property (dbuf_rsp_rd_data_valid_o == $past(rsp_rd_fire));
  mem_rd_latency :
  assert property (dbuf_mem_rd_data_valid_o == $past(mem_rd_fire));

  // Every ingress write is reported once, after it is written, and a slot once a cycle
  in_beat_report :
  assert property (dbuf_in_beat_valid_q_o == $past(ing_wr_gnt));
  in_beat_one_slot :
  assert property ((dbuf_in_beat_valid_q_o == '1) |->
                   (dbuf_in_beat_slot_q_o[0] != dbuf_in_beat_slot_q_o[1]));

  // A pair leaves the FIFO only with both of its beats written
  ing_pop_complete :
  assert property (ing_pop |-> ((ing_wr_req & ~ing_wr_gnt) == '0));

  // Reference merge of one word's poison, written apart from the design
  function automatic logic [POISON_W-1:0] poison_after(
      logic [POISON_W-1:0] old_poison, logic [POISON_W-1:0] new_poison, logic [BE_W-1:0] byte_mask);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      if (byte_mask[word*8+:8] == '0) result[word] = old_poison[word];
      else if (new_poison[word]) result[word] = 1'b1;
      else if (byte_mask[word*8+:8] == '1) result[word] = 1'b0;
      else result[word] = old_poison[word];
    end
    return result;
  endfunction

  function automatic logic [POISON_W-1:0] touched_words(logic [BE_W-1:0] byte_mask);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      result[word] = (byte_mask[word*8+:8] != '0);
    end
    return result;
  endfunction

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    // No read and write of one RAM word in the same cycle
    no_read_during_inbound_write :
    assert property (!(rd_en[bank] && ing_wr_gnt[bank] && (rd_slot[bank] == ing_head[bank].slot)));

    in_beat_slot :
    assert property (ing_wr_gnt[bank] |=> (dbuf_in_beat_slot_q_o[bank] == $past(
        ing_head[bank].slot
    )));
    ing_bank_beat :
    assert property (ing_wr_req[bank] |-> (ing_head[bank].beat == BEAT_W'(bank)));
    no_read_during_memory_write :
    assert property (!(rd_en[bank] && mem_wr_gnt[bank] && (rd_slot[bank] == mem_dbuf_wr_i.slot)));

    // Memory fills only empty bytes, and its poison only the words it fills
    mem_fills_only_empty_bytes :
    assert property (mem_wr_gnt[bank] |->
                     ((mem_fill[bank] & byte_valid[mem_dbuf_wr_i.slot][bank]) == '0));
    mem_poison_only_filled_words :
    assert property (mem_wr_gnt[bank] |-> ((mem_fill_poison[bank] & ~touched_words(
        mem_fill[bank]
    )) == '0));

    // Memory and inbound data for one slot and beat in the same cycle
    // Expect the state that the inbound write followed by the memory write would leave.
    logic same_slot;
    logic check_q;
    cha_trk_t check_slot_q;
    logic [BE_W-1:0] old_valid;
    logic [BE_W-1:0] expect_fill;
    logic [BE_W-1:0] expect_valid_q;
    logic [POISON_W-1:0] expect_poison_q;

    assign same_slot = ing_wr_gnt[bank] && mem_wr_gnt[bank] &&
                       (ing_head[bank].slot == mem_dbuf_wr_i.slot);
    assign old_valid = byte_valid[mem_dbuf_wr_i.slot][bank];
    assign expect_fill = mem_dbuf_wr_i.byte_en & ~old_valid & ~ing_head[bank].byte_en;

    same_cycle_disjoint :
    assert property (same_slot |-> ((mem_fill[bank] & ing_head[bank].byte_en) == '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_q <= 1'b0;
      end else begin
        check_q <= same_slot && !trk_dbuf_clear_i[mem_dbuf_wr_i.slot] &&
                   !trk_dbuf_poison_i[mem_dbuf_wr_i.slot];
      end
    end

    always_ff @(posedge clk) begin
      if (same_slot) begin
        check_slot_q <= mem_dbuf_wr_i.slot;
        expect_valid_q <= old_valid | ing_head[bank].byte_en | expect_fill;
        expect_poison_q <= poison_after(
            poison_after(
                poison_q[mem_dbuf_wr_i.slot][bank], ing_head[bank].poison, ing_head[bank].byte_en
            ),
            mem_dbuf_wr_i.poison & touched_words(
                expect_fill
            ),
            expect_fill
        );
      end
    end

    same_cycle_state :
    assert property (check_q |-> (byte_valid[check_slot_q][bank] == expect_valid_q) &&
                                 (poison_q[check_slot_q][bank] == expect_poison_q));

    // Cases that verification must reach
    cover_same_cycle :
    cover property (same_slot);
    cover_same_cycle_overlap :
    cover property (same_slot && ((mem_dbuf_wr_i.byte_en & ing_head[bank].byte_en) != '0) &&
                    (mem_dbuf_wr_i.poison != '0));
    cover_write_held :
    cover property (held_by_read[bank]);
    cover_read_contest :
    cover property (rsp_rd_req[bank] && mem_rd_req[bank]);
  end

  cover_two_inbound_writes :
  cover property (ing_wr_gnt == '1);
  cover_pair_same_slot :
  cover property (ing_wr_req[1] && ing_slot_shared);

  // Memory writes whole beats, or none for a read error
  mem_whole_beats :
  assert property (mem_dbuf_wr_valid_i |->
                   ((mem_dbuf_wr_i.byte_en == '0) || (mem_dbuf_wr_i.byte_en == '1)));

  // Bounded waits for every writer and reader
  // The copy for W never waits, and a response read waits at most one cycle.
  ing_no_starve :
  assert property (ing_stall_q < STALL_LIMIT);
  mem_wr_no_starve :
  assert property (mem_wr_stall_q < STALL_LIMIT);
  rsp_rd_one_cycle :
  assert property (rsp_rd_stall_q < 2);
  mem_rd_never_waits :
  assert property (mem_dbuf_rd_valid_i |-> dbuf_mem_rd_ready_o);

  // Known control outputs
  outputs_known :
  assert property (!$isunknown(
      {
        dbuf_ing_wr_ready_q_o,
        dbuf_mem_wr_ready_o,
        dbuf_in_beat_valid_q_o,
        dbuf_rsp_rd_ready_o,
        dbuf_rsp_rd_data_valid_o,
        dbuf_mem_rd_ready_o,
        dbuf_mem_rd_data_valid_o
      }
  ));

endmodule

bind cha_data_buffer cha_data_buffer_checker u_cha_data_buffer_checker (.*);
