// Data buffer unit testbench

module cha_data_buffer_tb;
  import cha_pkg::*;
  import cha_unit_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned SLOTS_USED = 4;
  localparam int unsigned MAX_CYCLES = CYCLES + 1000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design ports
  logic         [NUM_TRACKERS-1:0] trk_dbuf_clear;
  logic         [NUM_TRACKERS-1:0] trk_dbuf_poison;
  logic         [       BEATS-1:0] ing_dbuf_wr_valid_q;
  cha_dbuf_wr_t [       BEATS-1:0] ing_dbuf_wr_q;
  logic                            dbuf_ing_wr_ready_q;
  logic                            mem_dbuf_wr_valid;
  cha_dbuf_wr_t                    mem_dbuf_wr;
  logic                            dbuf_mem_wr_ready;
  logic         [       BEATS-1:0] dbuf_in_beat_valid_q;
  cha_trk_t     [       BEATS-1:0] dbuf_in_beat_slot_q;
  logic                            rsp_dbuf_rd_valid;
  cha_trk_t                        rsp_dbuf_rd_slot;
  logic         [      BEAT_W-1:0] rsp_dbuf_rd_beat;
  logic                            dbuf_rsp_rd_ready;
  logic                            dbuf_rsp_rd_data_valid;
  cha_dbuf_rd_t                    dbuf_rsp_rd_data;
  logic                            mem_dbuf_rd_valid;
  cha_trk_t                        mem_dbuf_rd_slot;
  logic         [      BEAT_W-1:0] mem_dbuf_rd_beat;
  logic                            dbuf_mem_rd_ready;
  logic                            dbuf_mem_rd_data_valid;
  cha_dbuf_rd_t                    dbuf_mem_rd_data;

  cha_data_buffer u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .trk_dbuf_clear_i        (trk_dbuf_clear),
      .trk_dbuf_poison_i       (trk_dbuf_poison),
      .ing_dbuf_wr_valid_q_i   (ing_dbuf_wr_valid_q),
      .ing_dbuf_wr_q_i         (ing_dbuf_wr_q),
      .dbuf_ing_wr_ready_q_o   (dbuf_ing_wr_ready_q),
      .mem_dbuf_wr_valid_i     (mem_dbuf_wr_valid),
      .mem_dbuf_wr_i           (mem_dbuf_wr),
      .dbuf_mem_wr_ready_o     (dbuf_mem_wr_ready),
      .dbuf_in_beat_valid_q_o  (dbuf_in_beat_valid_q),
      .dbuf_in_beat_slot_q_o   (dbuf_in_beat_slot_q),
      .rsp_dbuf_rd_valid_i     (rsp_dbuf_rd_valid),
      .rsp_dbuf_rd_slot_i      (rsp_dbuf_rd_slot),
      .rsp_dbuf_rd_beat_i      (rsp_dbuf_rd_beat),
      .dbuf_rsp_rd_ready_o     (dbuf_rsp_rd_ready),
      .dbuf_rsp_rd_data_valid_o(dbuf_rsp_rd_data_valid),
      .dbuf_rsp_rd_data_o      (dbuf_rsp_rd_data),
      .mem_dbuf_rd_valid_i     (mem_dbuf_rd_valid),
      .mem_dbuf_rd_slot_i      (mem_dbuf_rd_slot),
      .mem_dbuf_rd_beat_i      (mem_dbuf_rd_beat),
      .dbuf_mem_rd_ready_o     (dbuf_mem_rd_ready),
      .dbuf_mem_rd_data_valid_o(dbuf_mem_rd_data_valid),
      .dbuf_mem_rd_data_o      (dbuf_mem_rd_data)
  );

  // Reference state of every slot and beat, from the data buffer rules of the specification
  typedef struct {
    logic [BE_W-1:0]     inbound;
    logic                full;
    logic [POISON_W-1:0] poison;
    logic [BE_W-1:0]     known;
    logic [DATA_W-1:0]   data;
  } beat_state_t;

  beat_state_t model     [NUM_TRACKERS] [BEATS];
  bit          read_error[NUM_TRACKERS];

  typedef struct {
    logic [BE_W-1:0]     byte_valid;
    logic [POISON_W-1:0] poison;
    logic [BE_W-1:0]     known;
    logic [DATA_W-1:0]   data;
    cha_trk_t            slot;
    int                  beat;
  } read_expect_t;

  read_expect_t                    rsp_expect     [    $];
  read_expect_t                    mem_expect     [    $];
  cha_dbuf_wr_t                    ing_sent       [BEATS] [$];

  // Events of the cycle that ends at the next rising edge, applied one cycle later
  logic         [NUM_TRACKERS-1:0] pend_clear;
  logic         [NUM_TRACKERS-1:0] pend_poison;
  bit                              pend_mem_valid;
  cha_dbuf_wr_t                    pend_mem;

  int                              reads_checked;
  int                              cycle;
  bit                              mem_wr_taken;
  bit                              ing_taken;
  bit                              rsp_rd_taken;

  function automatic logic [POISON_W-1:0] poison_rule(
      logic [POISON_W-1:0] old_poison, logic [POISON_W-1:0] new_poison, logic [BE_W-1:0] bytes);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      if (bytes[word*8+:8] == '0) result[word] = old_poison[word];
      else if (new_poison[word]) result[word] = 1'b1;
      else if (bytes[word*8+:8] == '1) result[word] = 1'b0;
      else result[word] = old_poison[word];
    end
    return result;
  endfunction

  function automatic void reset_model();
    for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
      read_error[slot] = 0;
      for (int beat = 0; beat < BEATS; beat++) begin
        model[slot][beat].inbound = '0;
        model[slot][beat].full = 1'b0;
        model[slot][beat].poison = '0;
        model[slot][beat].known = '0;
        model[slot][beat].data = '0;
      end
    end
  endfunction

  // Apply one cycle's clear, poison, inbound writes and memory write, in the ranking order
  function automatic void apply_cycle(cha_dbuf_wr_t inbound[$]);
    for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
      if (pend_poison[slot]) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          model[slot][beat].full   = 1'b1;
          model[slot][beat].poison = '1;
        end
      end
    end
    foreach (inbound[i]) begin
      beat_state_t state;
      state = model[inbound[i].slot][inbound[i].beat];
      state.poison = poison_rule(state.poison, inbound[i].poison, inbound[i].byte_en);
      state.inbound = state.inbound | inbound[i].byte_en;
      state.known = state.known | inbound[i].byte_en;
      for (int b = 0; b < BE_W; b++) begin
        if (inbound[i].byte_en[b]) state.data[b*8+:8] = inbound[i].data[b*8+:8];
      end
      model[inbound[i].slot][inbound[i].beat] = state;
    end
    if (pend_mem_valid) begin
      if (pend_mem.byte_en == '0) begin
        read_error[pend_mem.slot] = 1;
      end else begin
        beat_state_t state;
        logic [BE_W-1:0] fill;
        state = model[pend_mem.slot][pend_mem.beat];
        fill = state.full ? '0 : ~state.inbound;
        state.poison = poison_rule(state.poison, pend_mem.poison, fill);
        state.known = state.known | fill;
        for (int b = 0; b < BE_W; b++) begin
          if (fill[b]) state.data[b*8+:8] = pend_mem.data[b*8+:8];
        end
        state.full = 1'b1;
        model[pend_mem.slot][pend_mem.beat] = state;
      end
    end
    for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
      if (pend_clear[slot]) begin
        read_error[slot] = 0;
        for (int beat = 0; beat < BEATS; beat++) begin
          model[slot][beat].inbound = '0;
          model[slot][beat].full = 1'b0;
          model[slot][beat].poison = '0;
          model[slot][beat].known = '0;
        end
      end
    end
  endfunction

  function automatic read_expect_t expect_read(cha_trk_t slot, int beat, bit with_error);
    read_expect_t result;
    beat_state_t  state;
    state = model[slot][beat];
    result.byte_valid = state.inbound | {BE_W{state.full}};
    result.poison = state.poison | {POISON_W{with_error && read_error[slot]}};
    result.known = state.known & result.byte_valid;
    result.data = state.data;
    result.slot = slot;
    result.beat = beat;
    return result;
  endfunction

  function automatic void compare_read(string reader, read_expect_t want, cha_dbuf_rd_t got);
    reads_checked++;
    check(got.byte_valid == want.byte_valid, $sformatf(
          "%s read of slot %0d beat %0d: byte_valid %h, expected %h",
          reader,
          want.slot,
          want.beat,
          got.byte_valid,
          want.byte_valid
          ));
    check(got.poison == want.poison, $sformatf(
          "%s read of slot %0d beat %0d: poison %b, expected %b",
          reader,
          want.slot,
          want.beat,
          got.poison,
          want.poison
          ));
    for (int b = 0; b < BE_W; b++) begin
      if (want.known[b])
        check(got.data[b*8+:8] === want.data[b*8+:8], $sformatf(
              "%s read of slot %0d beat %0d: byte %0d is %h, expected %h",
              reader,
              want.slot,
              want.beat,
              b,
              got.data[b*8+:8],
              want.data[b*8+:8]
              ));
    end
  endfunction

  function automatic cha_dbuf_wr_t random_beat(cha_trk_t slot, int beat, bit whole);
    cha_dbuf_wr_t result;
    result.slot = slot;
    result.beat = BEAT_W'(beat);
    result.byte_en = whole ? '1 : BE_W'({$urandom(), $urandom()});
    result.data = DATA_W'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    result.poison = '0;
    for (int word = 0; word < POISON_W; word++) begin
      if (result.byte_en[word*8+:8] != '0 && $urandom_range(7) == 0) result.poison[word] = 1'b1;
    end
    return result;
  endfunction

  function automatic cha_trk_t random_slot();
    return cha_trk_t'($urandom_range(SLOTS_USED - 1));
  endfunction

  // Drive at the falling edge, then record what the next rising edge takes
  int copy_beat;
  bit stop_stimulus;

  always @(negedge clk) begin
    if (rst_n) begin
      cha_dbuf_wr_t inbound[$];
      inbound.delete();
      cycle++;

      // Read data of the last edge
      if (dbuf_rsp_rd_data_valid) begin
        check(rsp_expect.size() != 0, "response read data without a read");
        if (rsp_expect.size() != 0)
          compare_read("response", rsp_expect.pop_front(), dbuf_rsp_rd_data);
      end
      if (dbuf_mem_rd_data_valid) begin
        check(mem_expect.size() != 0, "copy read data without a read");
        if (mem_expect.size() != 0) compare_read("copy", mem_expect.pop_front(), dbuf_mem_rd_data);
      end

      // Inbound writes of the last edge, in the order each bank was sent them
      for (int bank = 0; bank < BEATS; bank++) begin
        if (dbuf_in_beat_valid_q[bank]) begin
          check(ing_sent[bank].size() != 0, $sformatf("bank %0d reports a beat never sent", bank));
          if (ing_sent[bank].size() != 0) begin
            check(dbuf_in_beat_slot_q[bank] == ing_sent[bank][0].slot, $sformatf(
                  "bank %0d reports slot %0d, the next beat sent names slot %0d",
                  bank,
                  dbuf_in_beat_slot_q[bank],
                  ing_sent[bank][0].slot
                  ));
            inbound.push_back(ing_sent[bank].pop_front());
          end
        end
      end
      if (dbuf_in_beat_valid_q == '1)
        check(dbuf_in_beat_slot_q[0] != dbuf_in_beat_slot_q[1], "one slot reported twice");
      apply_cycle(inbound);

      // New stimulus where the last request was taken
      trk_dbuf_clear  = '0;
      trk_dbuf_poison = '0;
      if ($urandom_range(99) < 2) trk_dbuf_clear[random_slot()] = 1'b1;
      if ($urandom_range(99) < 2) trk_dbuf_poison[random_slot()] = 1'b1;
      if (!stop_stimulus && (!mem_dbuf_wr_valid || mem_wr_taken)) begin
        mem_dbuf_wr_valid = ($urandom_range(99) < 45);
        mem_dbuf_wr = random_beat(random_slot(), $urandom_range(BEATS - 1), 1'b1);
        if ($urandom_range(49) == 0) mem_dbuf_wr.byte_en = '0;
      end
      if (!stop_stimulus && ((ing_dbuf_wr_valid_q == '0) || ing_taken)) begin
        for (int bank = 0; bank < BEATS; bank++) begin
          ing_dbuf_wr_valid_q[bank] = ($urandom_range(99) < 55);
          ing_dbuf_wr_q[bank] = random_beat(random_slot(), bank, $urandom_range(3) == 0);
        end
        if ($urandom_range(4) == 0) ing_dbuf_wr_q[1].slot = ing_dbuf_wr_q[0].slot;
      end
      if (!stop_stimulus && (!rsp_dbuf_rd_valid || rsp_rd_taken)) begin
        rsp_dbuf_rd_valid = ($urandom_range(99) < 45);
        rsp_dbuf_rd_slot  = random_slot();
        rsp_dbuf_rd_beat  = BEAT_W'($urandom_range(BEATS - 1));
      end

      // Stop new requests at the end, once the held ones are taken
      if (stop_stimulus) begin
        if (mem_wr_taken) mem_dbuf_wr_valid = 1'b0;
        if (ing_taken) ing_dbuf_wr_valid_q = '0;
        if (rsp_rd_taken) rsp_dbuf_rd_valid = 1'b0;
      end

      // The copy reads beat 0 and beat 1 of a slot in consecutive cycles
      if (copy_beat == 1) begin
        mem_dbuf_rd_valid = 1'b1;
        mem_dbuf_rd_beat = BEAT_W'(1);
        copy_beat = 0;
      end else begin
        mem_dbuf_rd_valid = ($urandom_range(99) < 40);
        mem_dbuf_rd_slot = random_slot();
        mem_dbuf_rd_beat = '0;
        copy_beat = mem_dbuf_rd_valid ? 1 : 0;
      end

      // Record what the next edge takes
      #1;
      pend_clear = trk_dbuf_clear;
      pend_poison = trk_dbuf_poison;
      pend_mem_valid = mem_dbuf_wr_valid && dbuf_mem_wr_ready;
      mem_wr_taken = pend_mem_valid;
      ing_taken = (ing_dbuf_wr_valid_q != '0) && dbuf_ing_wr_ready_q;
      rsp_rd_taken = rsp_dbuf_rd_valid && dbuf_rsp_rd_ready;
      pend_mem = mem_dbuf_wr;
      if ((ing_dbuf_wr_valid_q != '0) && dbuf_ing_wr_ready_q) begin
        for (int bank = 0; bank < BEATS; bank++)
        if (ing_dbuf_wr_valid_q[bank]) ing_sent[bank].push_back(ing_dbuf_wr_q[bank]);
      end
      if (rsp_dbuf_rd_valid && dbuf_rsp_rd_ready)
        rsp_expect.push_back(expect_read(rsp_dbuf_rd_slot, int'(rsp_dbuf_rd_beat), 1'b1));
      if (mem_dbuf_rd_valid) begin
        check(dbuf_mem_rd_ready, "the copy read waits");
        mem_expect.push_back(expect_read(mem_dbuf_rd_slot, int'(mem_dbuf_rd_beat), 1'b0));
      end
    end
  end

  // Main sequence
  initial begin
    int unsigned held[BEATS];
    int unsigned contests[BEATS];
    int unsigned pairs;
    int unsigned shared;
    trk_dbuf_clear = '0;
    trk_dbuf_poison = '0;
    ing_dbuf_wr_valid_q = '0;
    ing_dbuf_wr_q = '0;
    mem_dbuf_wr_valid = 1'b0;
    mem_dbuf_wr = '0;
    rsp_dbuf_rd_valid = 1'b0;
    rsp_dbuf_rd_slot = '0;
    rsp_dbuf_rd_beat = '0;
    mem_dbuf_rd_valid = 1'b0;
    mem_dbuf_rd_slot = '0;
    mem_dbuf_rd_beat = '0;
    pend_clear = '0;
    pend_poison = '0;
    pend_mem_valid = 0;
    stop_stimulus = 0;
    copy_beat = 0;
    mem_wr_taken = 0;
    ing_taken = 0;
    rsp_rd_taken = 0;
    cycle = 0;
    reads_checked = 0;
    reset_model();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    $display("data buffer: %0d cycles of random writes and reads on %0d slots", CYCLES, SLOTS_USED);
    for (int step = 0; step < CYCLES / 5000; step++) begin
      repeat (5000) @(posedge clk);
      $display("data buffer: %0d cycles, %0d reads checked", cycle, reads_checked);
    end

    // Let every queued write land before the counts are read
    @(negedge clk);
    stop_stimulus = 1;
    repeat (8) @(posedge clk);
    check(ing_sent[0].size() == 0 && ing_sent[1].size() == 0, "every inbound beat was written");

    for (int bank = 0; bank < BEATS; bank++) begin
      held[bank] = u_dut.u_cha_data_buffer_checker.held_write_count[bank];
      contests[bank] = u_dut.u_cha_data_buffer_checker.read_contest_count[bank];
    end
    pairs  = u_dut.u_cha_data_buffer_checker.two_inbound_count;
    shared = u_dut.u_cha_data_buffer_checker.same_slot_pair_count;
    $display("data buffer: writes held by a read %0d in bank 0 and %0d in bank 1", held[0],
             held[1]);
    $display("data buffer: read contests %0d in bank 0 and %0d in bank 1", contests[0],
             contests[1]);
    $display("data buffer: %0d cycles with two inbound writes, %0d pair beats held for a slot",
             pairs, shared);
    for (int bank = 0; bank < BEATS; bank++) begin
      check(held[bank] != 0, $sformatf("a write was held by a read in bank %0d", bank));
      check(contests[bank] != 0, $sformatf("the readers met in bank %0d", bank));
    end
    check(pairs != 0, "two inbound beats were written in one cycle");
    check(shared != 0, "bank 1 of a pair waited for bank 0 of the same slot");
    check(reads_checked > CYCLES / 2, "reads were checked");

    report_verdict("cha_data_buffer_tb");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST cha_data_buffer_tb FAILED: watchdog");
  end

endmodule
