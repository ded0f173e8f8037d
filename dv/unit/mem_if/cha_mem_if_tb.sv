// Memory interface unit testbench

module cha_mem_if_tb;
  import cha_pkg::*;
  import cha_mem_if_tb_pkg::*;

  localparam int unsigned HOT_LINES = 12;
  localparam int unsigned COLD_LINES = 1024;
  localparam longint unsigned MAX_CYCLES = 600000;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam int unsigned BURST_READS = (NUM_TRACKERS < 8) ? NUM_TRACKERS : 8;

  typedef enum int {
    SLOT_FREE,
    SLOT_READ,
    SLOT_WRITE
  } slot_state_e;

  typedef struct {
    cha_err_e    code;
    cha_line_t   line;
    cha_port_t   port;
    logic [TXN_ID_W-1:0] txn_id;
  } err_expect_t;

  // Requester of a write, as the error log names it
  typedef struct packed {
    cha_port_t           port;
    logic [TXN_ID_W-1:0] txn_id;
  } owner_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Memory interface ports
  logic                                               trk_mem_rd_valid_i;
  cha_mem_rd_t                                        trk_mem_rd_i;
  logic                                               mem_trk_rd_ready_o;
  logic                                               mem_trk_rd_done_valid_o;
  cha_mem_rd_done_t                                   mem_trk_rd_done_o;
  logic                                               trk_mem_wr_valid_i;
  cha_mem_wr_t                                        trk_mem_wr_i;
  logic                                               mem_trk_wr_ready_o;
  logic                                               mem_trk_wr_done_valid_o;
  cha_trk_t                                           mem_trk_wr_done_slot_o;
  logic                                               mem_dbuf_wr_valid_o;
  cha_dbuf_wr_t                                       mem_dbuf_wr_o;
  logic                                               dbuf_mem_wr_ready_i;
  logic                                               mem_dbuf_rd_valid_o;
  cha_trk_t                                           mem_dbuf_rd_slot_o;
  logic             [       BEAT_W-1:0]               mem_dbuf_rd_beat_o;
  logic                                               dbuf_mem_rd_ready_i;
  logic                                               dbuf_mem_rd_data_valid_i;
  cha_dbuf_rd_t                                       dbuf_mem_rd_data_i;
  logic                                               axi_ar_valid_o;
  logic                                               axi_ar_ready_i;
  cha_axi_ax_t                                        axi_ar_o;
  logic                                               axi_r_valid_i;
  logic                                               axi_r_ready_o;
  cha_axi_r_t                                         axi_r_i;
  logic                                               axi_aw_valid_o;
  logic                                               axi_aw_ready_i;
  cha_axi_ax_t                                        axi_aw_o;
  logic                                               axi_w_valid_o;
  logic                                               axi_w_ready_i;
  cha_axi_w_t                                         axi_w_o;
  logic                                               axi_b_valid_i;
  logic                                               axi_b_ready_o;
  cha_axi_b_t                                         axi_b_i;
  cha_port_t        [ NUM_TRACKERS-1:0]               trk_mem_port_i;
  logic             [ NUM_TRACKERS-1:0][TXN_ID_W-1:0] ing_mem_txn_id_i;
  logic                                               mem_reg_error_o;
  logic             [MEM_ERR_LANES-1:0]               mem_err_valid_o;
  cha_err_rec_t     [MEM_ERR_LANES-1:0]               mem_err_o;
  owner_t                                             write_owners             [cha_line_t][$];

  // Knobs
  int unsigned                                        ready_percent;
  int unsigned                                        r_valid_percent;
  int unsigned                                        latency_min;
  int unsigned                                        latency_max;
  int unsigned                                        rresp_error_permille;
  int unsigned                                        bresp_error_permille;
  int unsigned                                        dbuf_ready_percent;

  cha_mem_if u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .trk_mem_rd_valid_i      (trk_mem_rd_valid_i),
      .trk_mem_rd_i            (trk_mem_rd_i),
      .mem_trk_rd_ready_o      (mem_trk_rd_ready_o),
      .mem_trk_rd_done_valid_o (mem_trk_rd_done_valid_o),
      .mem_trk_rd_done_o       (mem_trk_rd_done_o),
      .trk_mem_wr_valid_i      (trk_mem_wr_valid_i),
      .trk_mem_wr_i            (trk_mem_wr_i),
      .mem_trk_wr_ready_o      (mem_trk_wr_ready_o),
      .mem_trk_wr_done_valid_o (mem_trk_wr_done_valid_o),
      .mem_trk_wr_done_slot_o  (mem_trk_wr_done_slot_o),
      .mem_dbuf_wr_valid_o     (mem_dbuf_wr_valid_o),
      .mem_dbuf_wr_o           (mem_dbuf_wr_o),
      .dbuf_mem_wr_ready_i     (dbuf_mem_wr_ready_i),
      .mem_dbuf_rd_valid_o     (mem_dbuf_rd_valid_o),
      .mem_dbuf_rd_slot_o      (mem_dbuf_rd_slot_o),
      .mem_dbuf_rd_beat_o      (mem_dbuf_rd_beat_o),
      .dbuf_mem_rd_ready_i     (dbuf_mem_rd_ready_i),
      .dbuf_mem_rd_data_valid_i(dbuf_mem_rd_data_valid_i),
      .dbuf_mem_rd_data_i      (dbuf_mem_rd_data_i),
      .axi_ar_valid_o          (axi_ar_valid_o),
      .axi_ar_ready_i          (axi_ar_ready_i),
      .axi_ar_o                (axi_ar_o),
      .axi_r_valid_i           (axi_r_valid_i),
      .axi_r_ready_o           (axi_r_ready_o),
      .axi_r_i                 (axi_r_i),
      .axi_aw_valid_o          (axi_aw_valid_o),
      .axi_aw_ready_i          (axi_aw_ready_i),
      .axi_aw_o                (axi_aw_o),
      .axi_w_valid_o           (axi_w_valid_o),
      .axi_w_ready_i           (axi_w_ready_i),
      .axi_w_o                 (axi_w_o),
      .axi_b_valid_i           (axi_b_valid_i),
      .axi_b_ready_o           (axi_b_ready_o),
      .axi_b_i                 (axi_b_i),
      .trk_mem_port_i          (trk_mem_port_i),
      .ing_mem_txn_id_i        (ing_mem_txn_id_i),
      .mem_reg_error_o         (mem_reg_error_o),
      .mem_err_valid_o         (mem_err_valid_o),
      .mem_err_o               (mem_err_o)
  );

  cha_mem_if_tb_axi_mem u_memory (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ready_percent_i       (ready_percent),
      .r_valid_percent_i     (r_valid_percent),
      .latency_min_i         (latency_min),
      .latency_max_i         (latency_max),
      .rresp_error_permille_i(rresp_error_permille),
      .bresp_error_permille_i(bresp_error_permille),
      .axi_ar_valid_i        (axi_ar_valid_o),
      .axi_ar_ready_o        (axi_ar_ready_i),
      .axi_ar_i              (axi_ar_o),
      .axi_r_valid_o         (axi_r_valid_i),
      .axi_r_ready_i         (axi_r_ready_o),
      .axi_r_o               (axi_r_i),
      .axi_aw_valid_i        (axi_aw_valid_o),
      .axi_aw_ready_o        (axi_aw_ready_i),
      .axi_aw_i              (axi_aw_o),
      .axi_w_valid_i         (axi_w_valid_o),
      .axi_w_ready_o         (axi_w_ready_i),
      .axi_w_i               (axi_w_o),
      .axi_b_valid_o         (axi_b_valid_i),
      .axi_b_ready_i         (axi_b_ready_o),
      .axi_b_o               (axi_b_i)
  );

  // Test state
  longint unsigned             cycle;
  int unsigned                 failures;
  slot_state_e                 slot_state          [NUM_TRACKERS];
  cha_line_t                   slot_line           [NUM_TRACKERS];
  bit                          slot_force_poison   [NUM_TRACKERS];
  tb_line_data_t               slot_data           [NUM_TRACKERS];
  tb_line_bytes_t              slot_valid          [NUM_TRACKERS];
  tb_line_poison_t             slot_poison         [NUM_TRACKERS];
  tb_line_data_t               expect_data         [NUM_TRACKERS];
  tb_line_poison_t             expect_poison       [NUM_TRACKERS];
  tb_line_poison_t             expect_unsure       [NUM_TRACKERS];
  longint unsigned             accept_cycle        [NUM_TRACKERS];
  longint unsigned             ar_latency          [NUM_TRACKERS];
  longint unsigned             ar_taken_cycle      [NUM_TRACKERS];
  bit                          ar_seen             [NUM_TRACKERS];
  bit                          r_error_acc         [NUM_TRACKERS];
  bit                          r_error_final       [NUM_TRACKERS];
  logic            [BEATS-1:0] r_error_beats       [NUM_TRACKERS];
  int unsigned                 r_beat_index        [NUM_TRACKERS];
  bit                          slot_read_error     [NUM_TRACKERS];
  bit                          line_busy           [  cha_line_t];
  tb_line_data_t               shadow_data         [  cha_line_t];
  tb_line_poison_t             shadow_poison       [  cha_line_t];
  tb_line_poison_t             shadow_unsure       [  cha_line_t];
  tb_line_bytes_t              shadow_run_bytes    [  cha_line_t];
  tb_line_poison_t             shadow_run_poison   [  cha_line_t];
  cha_mem_rd_t                 rd_requests         [           $];
  cha_mem_wr_t                 wr_requests         [           $];
  err_expect_t                 err_expected        [          16] [$];
  cha_line_t                   aw_monitor          [           $];
  cha_line_t                   hot_lines           [   HOT_LINES];
  cha_line_t                   cold_lines          [  COLD_LINES];
  int unsigned                 reads_done;
  int unsigned                 writes_done;
  int unsigned                 copies_taken;
  int unsigned                 aw_taken;
  int unsigned                 reg_errors;
  int unsigned                 expected_reg_errors;
  bit                          reg_error_event;
  int unsigned                 inflight;
  int unsigned                 inflight_max;
  int unsigned                 holds;
  int unsigned                 merges;
  int unsigned                 marks;
  int unsigned                 late_errors;
  int unsigned                 r_stalls;
  int unsigned                 error_records;

  function automatic void fail(string message);
    failures++;
    if (failures <= ERROR_PRINT_LIMIT) $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic tb_line_data_t shadow_line_data(cha_line_t line);
    return shadow_data.exists(line) ? shadow_data[line] : initial_data(line);
  endfunction

  function automatic tb_line_poison_t shadow_line_poison(cha_line_t line);
    return shadow_poison.exists(line) ? shadow_poison[line] : initial_poison(line);
  endfunction

  function automatic tb_line_poison_t shadow_line_unsure(cha_line_t line);
    return shadow_unsure.exists(line) ? shadow_unsure[line] : '0;
  endfunction

  // Data buffer model with byte ranking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_mem_wr_ready_i <= 1'b0;
      dbuf_mem_rd_ready_i <= 1'b0;
      dbuf_mem_rd_data_valid_i <= 1'b0;
      dbuf_mem_rd_data_i <= '0;
    end else begin
      if (mem_dbuf_wr_valid_o && dbuf_mem_wr_ready_i) begin
        cha_dbuf_wr_t    write;
        logic [BE_W-1:0] fill;
        write = mem_dbuf_wr_o;
        if (slot_state[write.slot] != SLOT_READ)
          fail($sformatf("memory data for slot %0d with no read", write.slot));
        fill = write.byte_en & ~slot_valid[write.slot][write.beat];
        // Memory poison enters only the words that memory data fills
        for (int unsigned word = 0; word < POISON_W; word++) begin
          if (fill[word*8+:8] == '0) write.poison[word] = 1'b0;
        end
        if (write.byte_en == '0) slot_read_error[write.slot] = 1;
        slot_data[write.slot][write.beat] =
            apply_bytes(slot_data[write.slot][write.beat], write.data, fill);
        slot_poison[write.slot][write.beat] =
            apply_poison(slot_poison[write.slot][write.beat], write.poison, fill);
        slot_valid[write.slot][write.beat] |= fill;
      end
      if (mem_dbuf_rd_valid_o && dbuf_mem_rd_ready_i) begin
        if (slot_state[mem_dbuf_rd_slot_o] != SLOT_WRITE)
          fail($sformatf("copy read of slot %0d with no write", mem_dbuf_rd_slot_o));
        dbuf_mem_rd_data_valid_i <= 1'b1;
        dbuf_mem_rd_data_i.data <= slot_data[mem_dbuf_rd_slot_o][mem_dbuf_rd_beat_o];
        dbuf_mem_rd_data_i.byte_valid <= slot_valid[mem_dbuf_rd_slot_o][mem_dbuf_rd_beat_o];
        dbuf_mem_rd_data_i.poison <= slot_poison[mem_dbuf_rd_slot_o][mem_dbuf_rd_beat_o];
      end else begin
        dbuf_mem_rd_data_valid_i <= 1'b0;
        dbuf_mem_rd_data_i <= 'x;
      end
      dbuf_mem_wr_ready_i <= ($urandom_range(99, 0) < dbuf_ready_percent);
      dbuf_mem_rd_ready_i <= ($urandom_range(99, 0) < dbuf_ready_percent);
    end
  end

  // Request drivers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_mem_rd_valid_i <= 1'b0;
      trk_mem_wr_valid_i <= 1'b0;
      trk_mem_rd_i <= '0;
      trk_mem_wr_i <= '0;
    end else begin
      if (trk_mem_wr_valid_i && mem_trk_wr_ready_o) begin
        copies_taken++;
        write_owners[trk_mem_wr_i.line].push_back('{port: trk_mem_port_i[trk_mem_wr_i.slot],
                                                  txn_id: ing_mem_txn_id_i[trk_mem_wr_i.slot]});
      end
      if (!trk_mem_rd_valid_i || mem_trk_rd_ready_o) begin
        if (rd_requests.size() != 0) begin
          trk_mem_rd_valid_i <= 1'b1;
          trk_mem_rd_i <= rd_requests.pop_front();
        end else begin
          trk_mem_rd_valid_i <= 1'b0;
        end
      end
      if (!trk_mem_wr_valid_i || mem_trk_wr_ready_o) begin
        if (wr_requests.size() != 0) begin
          trk_mem_wr_valid_i <= 1'b1;
          trk_mem_wr_i <= wr_requests.pop_front();
        end else begin
          trk_mem_wr_valid_i <= 1'b0;
        end
      end
    end
  end

  // Check a finished read against the shadow memory
  function automatic void finish_read(cha_mem_rd_done_t done);
    cha_trk_t slot;
    slot = done.trk;
    if (slot_state[slot] != SLOT_READ) begin
      fail($sformatf("read done for idle tracker %0d", slot));
      return;
    end
    if (done.error != r_error_final[slot]) begin
      fail($sformatf(
           "tracker %0d read error %0d, memory answered %0d", slot, done.error, r_error_final[slot]
           ));
    end
    if (slot_read_error[slot] != done.error) begin
      fail($sformatf(
           "tracker %0d read error %0d but slot marked %0d", slot, done.error, slot_read_error[slot]
           ));
    end
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      if (slot_valid[slot][beat] != '1)
        fail($sformatf("tracker %0d beat %0d not filled", slot, beat));
      if (r_error_beats[slot][beat]) begin
        if (slot_poison[slot][beat] != '1)
          fail($sformatf("tracker %0d beat %0d with RRESP error not poisoned", slot, beat));
      end else begin
        if (slot_data[slot][beat] != expect_data[slot][beat]) begin
          fail($sformatf(
               "tracker %0d line %h beat %0d data %h, expected %h",
               slot,
               slot_line[slot],
               beat,
               slot_data[slot][beat],
               expect_data[slot][beat]
               ));
        end
        if ((slot_poison[slot][beat] & ~expect_unsure[slot][beat]) !=
            (expect_poison[slot][beat] & ~expect_unsure[slot][beat])) begin
          fail($sformatf(
               "tracker %0d line %h beat %0d poison %b, expected %b",
               slot,
               slot_line[slot],
               beat,
               slot_poison[slot][beat],
               expect_poison[slot][beat]
               ));
        end
      end
    end
    line_busy.delete(slot_line[slot]);
    slot_state[slot] = SLOT_FREE;
    reads_done++;
  endfunction

  // Apply a finished copy to the shadow memory
  // Clean partial writes that together cover a poisoned word leave its poison open, because if
  // they merge in the writeback buffer the word is written whole and cleared, where one-by-one
  // writes would keep it poisoned.
  function automatic void finish_write(cha_trk_t slot);
    tb_line_data_t   data;
    tb_line_poison_t poison;
    tb_line_poison_t unsure;
    tb_line_bytes_t  run_bytes;
    tb_line_poison_t run_poison;
    cha_line_t       line;
    if (slot_state[slot] != SLOT_WRITE) begin
      fail($sformatf("write done for idle slot %0d", slot));
      return;
    end
    line = slot_line[slot];
    data = shadow_line_data(line);
    poison = shadow_line_poison(line);
    unsure = shadow_line_unsure(line);
    run_bytes = shadow_run_bytes.exists(line) ? shadow_run_bytes[line] : '0;
    run_poison = shadow_run_poison.exists(line) ? shadow_run_poison[line] : '0;
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      logic [POISON_W-1:0] new_poison;
      logic [    BE_W-1:0] mask;
      mask = slot_force_poison[slot] ? '1 : slot_valid[slot][beat];
      new_poison = slot_poison[slot][beat] | {POISON_W{slot_force_poison[slot]}};
      for (int unsigned word = 0; word < POISON_W; word++) begin
        if ((mask[word*8+:8] == '1) || ((mask[word*8+:8] != '0) && new_poison[word])) begin
          unsure[beat][word] = 1'b0;
          run_bytes[beat][word*8+:8] = '0;
        end else if (mask[word*8+:8] != '0) begin
          if (run_bytes[beat][word*8+:8] == '0) run_poison[beat][word] = poison[beat][word];
          run_bytes[beat][word*8+:8] |= mask[word*8+:8];
          if ((run_bytes[beat][word*8+:8] == '1) && run_poison[beat][word])
            unsure[beat][word] = 1'b1;
        end
      end
      data[beat]   = apply_bytes(data[beat], slot_data[slot][beat], mask);
      poison[beat] = apply_poison(poison[beat], new_poison, mask);
    end
    shadow_data[line] = data;
    shadow_poison[line] = poison;
    shadow_unsure[line] = unsure;
    shadow_run_bytes[line] = run_bytes;
    shadow_run_poison[line] = run_poison;
    line_busy.delete(line);
    slot_state[slot] = SLOT_FREE;
    writes_done++;
  endfunction

  // Monitors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      inflight = 0;
      aw_monitor.delete();
    end else begin
      cycle++;
      reg_error_event = 1'b0;
      if (cycle > MAX_CYCLES) begin
        $error("watchdog: no finish after %0d cycles", MAX_CYCLES);
        $display("TEST cha_mem_if_tb FAILED: watchdog");
        $finish;
      end

      // Closed through the filter clear
      if ((cycle <= SF_SETS) && (axi_r_ready_o || axi_b_ready_o)) begin
        fail("memory port ready during the filter clear");
      end

      // Read side
      if (trk_mem_rd_valid_i && mem_trk_rd_ready_o) begin
        accept_cycle[trk_mem_rd_i.trk] = cycle;
        ar_seen[trk_mem_rd_i.trk] = 0;
      end
      if (axi_ar_valid_o) begin
        cha_trk_t trk;
        trk = cha_trk_t'(axi_ar_o.id);
        if (!ar_seen[trk]) begin
          ar_seen[trk] = 1;
          ar_latency[trk] = cycle - accept_cycle[trk];
        end
        if (slot_line[trk] != axi_ar_o.addr[ADDR_W-1:OFFSET_W])
          fail($sformatf("AR for tracker %0d has the wrong line", trk));
      end
      if (axi_ar_valid_o && axi_ar_ready_i) begin
        ar_taken_cycle[cha_trk_t'(axi_ar_o.id)] = cycle;
        inflight++;
      end
      if (axi_r_valid_i && !axi_r_ready_o) r_stalls++;
      if (axi_r_valid_i && axi_r_ready_o) begin
        cha_trk_t trk;
        bit       beat_error;
        trk = cha_trk_t'(axi_r_i.id);
        beat_error = (axi_r_i.resp != AXI_RESP_OKAY);
        if (beat_error && !r_error_acc[trk]) begin
          err_expected[ERR_MEM_RRESP].push_back('{ERR_MEM_RRESP, slot_line[trk],
                                                trk_mem_port_i[trk], ing_mem_txn_id_i[trk]});
          reg_error_event = 1'b1;
        end
        if (axi_r_i.poison != '0)
          err_expected[ERR_MEM_POISON].push_back('{ERR_MEM_POISON, slot_line[trk],
                                                 trk_mem_port_i[trk], ing_mem_txn_id_i[trk]});
        r_error_beats[trk][r_beat_index[trk]] = beat_error;
        r_beat_index[trk]++;
        if (axi_r_i.last) begin
          r_error_final[trk] = r_error_acc[trk] || beat_error;
          r_error_acc[trk]   = 0;
          if (r_error_beats[trk] == 2'b10) late_errors++;
          inflight--;
        end else begin
          r_error_acc[trk] = r_error_acc[trk] || beat_error;
        end
      end
      if (inflight > inflight_max) inflight_max = inflight;

      // Write side
      if (axi_aw_valid_o && axi_aw_ready_i) begin
        aw_monitor.push_back(axi_aw_o.addr[ADDR_W-1:OFFSET_W]);
        aw_taken++;
      end
      if (axi_b_valid_i && axi_b_ready_o) begin
        cha_line_t line;
        line = aw_monitor.pop_front();
        if (axi_b_i.resp != AXI_RESP_OKAY) begin
          err_expected[ERR_MEM_BRESP].push_back('{ERR_MEM_BRESP, line, '0, '0});
          reg_error_event = 1'b1;
        end
      end

      // Completions
      if (mem_trk_rd_done_valid_o) finish_read(mem_trk_rd_done_o);
      if (mem_trk_wr_done_valid_o) finish_write(mem_trk_wr_done_slot_o);

      // Error records
      // One memory-error pulse for a cycle with an R error, a B error or both
      if (reg_error_event) expected_reg_errors++;
      if (mem_reg_error_o) reg_errors++;
      for (int lane = 0; lane < MEM_ERR_LANES; lane++) begin
        if (mem_err_valid_o[lane]) check_record(mem_err_o[lane]);
      end

      // White-box counts for coverage
      if (u_dut.u_read_queue.hold_push) holds++;
      if (u_dut.u_wb_buffer.copy_load && u_dut.u_wb_buffer.merge_hit) merges++;
      if (u_dut.r_write_fire && u_dut.mark_q) marks++;
    end
  end

  // Check an error record against the oldest expected one of its code
  // A B error names one of the writes to its line, whichever was merged last before the AW.
  function automatic void check_record(cha_err_rec_t record);
    err_expect_t expected;
    bit owner_ok;
    error_records++;
    if (err_expected[record.code].size() == 0) begin
      fail($sformatf("unexpected error record code %0d addr %h", record.code, record.addr));
      return;
    end
    expected = err_expected[record.code].pop_front();
    if (record.addr != line_addr(expected.line)) begin
      fail($sformatf(
           "error record code %0d addr %h, expected %h",
           record.code,
           record.addr,
           line_addr(
               expected.line
           )
           ));
    end
    if (record.code == ERR_MEM_BRESP) begin
      owner_ok = 1'b0;
      if (write_owners.exists(expected.line)) begin
        for (int index = 0; index < write_owners[expected.line].size(); index++) begin
          if (write_owners[expected.line][index] == {record.port, record.txn_id}) owner_ok = 1'b1;
        end
      end
      if (!owner_ok) begin
        fail($sformatf(
             "B error record for line %h names port %0d ID %0d, no write of the line",
             expected.line,
             record.port,
             record.txn_id
             ));
      end
    end else if ((record.port != expected.port) || (record.txn_id != expected.txn_id)) begin
      fail($sformatf(
           "error record code %0d port %0d ID %0d, expected port %0d ID %0d",
           record.code,
           record.port,
           record.txn_id,
           expected.port,
           expected.txn_id
           ));
    end
  endfunction

  // Give a slot a random requester for its error records
  function automatic void set_requester(int slot);
    trk_mem_port_i[slot]   = cha_port_t'($urandom_range(NUM_PORTS - 1, 0));
    ing_mem_txn_id_i[slot] = TXN_ID_W'($urandom_range(255, 1));
  endfunction

  // Pick a free slot, or none
  function automatic int pick_slot();
    int free_slots[$];
    for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
      if (slot_state[slot] == SLOT_FREE) free_slots.push_back(slot);
    end
    if (free_slots.size() == 0) return -1;
    return free_slots[$urandom_range(free_slots.size()-1, 0)];
  endfunction

  // Start a read of a line into a slot
  function automatic void start_read(int slot, cha_line_t line);
    slot_state[slot] = SLOT_READ;
    slot_line[slot]  = line;
    set_requester(slot);
    line_busy[line] = 1;
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      slot_data[slot][beat]   = {8{$urandom()}};
      slot_valid[slot][beat]  = '0;
      slot_poison[slot][beat] = '0;
    end
    expect_data[slot] = shadow_line_data(line);
    expect_poison[slot] = shadow_line_poison(line);
    expect_unsure[slot] = shadow_line_unsure(line);
    r_error_acc[slot] = 0;
    r_error_beats[slot] = '0;
    r_beat_index[slot] = 0;
    slot_read_error[slot] = 0;
    rd_requests.push_back('{trk: cha_trk_t'(slot), line: line});
  endfunction

  // Start a copy of random bytes from a slot
  function automatic void start_write(int slot, cha_line_t line, bit full);
    slot_state[slot] = SLOT_WRITE;
    slot_line[slot]  = line;
    set_requester(slot);
    line_busy[line] = 1;
    slot_force_poison[slot] = ($urandom_range(19, 0) == 0);
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      slot_data[slot][beat] = {8{$urandom()}};
      case (full ? 0 : $urandom_range(
          3, 0
      ))
        0: slot_valid[slot][beat] = '1;
        1: slot_valid[slot][beat] = {$urandom()};
        2: begin
          for (int unsigned word = 0; word < POISON_W; word++) begin
            slot_valid[slot][beat][word*8+:8] = $urandom_range(1, 0) ? 8'hff : 8'h00;
          end
        end
        default: slot_valid[slot][beat] = ($urandom_range(1, 0) != 0) ? '0 : 32'h0000_00f0;
      endcase
      slot_poison[slot][beat] = '0;
      if ($urandom_range(7, 0) == 0) begin
        for (int unsigned word = 0; word < POISON_W; word++) begin
          slot_poison[slot][beat][word] = (slot_valid[slot][beat][word*8+:8] != '0) &&
                                          ($urandom_range(1, 0) != 0);
        end
      end
    end
    wr_requests.push_back('{slot: cha_trk_t'(slot), line: line, poison: slot_force_poison[slot]
                          });
  endfunction

  // Run one random phase
  task automatic run_phase(string name, int unsigned operations, int unsigned write_percent,
                           int unsigned hot_percent);
    int unsigned started;
    $display("phase %s: %0d operations, %0d%% writes", name, operations, write_percent);
    started = 0;
    while (started < operations) begin
      int        slot;
      cha_line_t line;
      bit        hot;
      bit        is_write;
      @(posedge clk);
      if ((rd_requests.size() > 2) || (wr_requests.size() > 2)) continue;
      slot = pick_slot();
      if (slot < 0) continue;
      hot = ($urandom_range(99, 0) < hot_percent);
      line = hot ? hot_lines[$urandom_range(HOT_LINES-1, 0)] :
          cold_lines[$urandom_range(COLD_LINES-1, 0)];
      if (line_busy.exists(line)) continue;
      is_write = hot && ($urandom_range(99, 0) < write_percent);
      if (is_write) start_write(slot, line, 1'b0);
      else start_read(slot, line);
      started++;
    end
    wait_idle();
    $display(
        "phase %s done at cycle %0d: %0d reads, %0d writes, %0d holds, %0d merges, %0d most in flight",
        name, cycle, reads_done, writes_done, holds, merges, inflight_max);
  endtask

  task automatic wait_idle();
    bit busy;
    busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = (rd_requests.size() != 0) || (wr_requests.size() != 0) || trk_mem_rd_valid_i ||
             trk_mem_wr_valid_i;
      for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
        if (slot_state[slot] != SLOT_FREE) busy = 1;
      end
    end
  endtask

  // Test sequence
  initial begin
    int slot;

    failures = 0;
    reads_done = 0;
    writes_done = 0;
    copies_taken = 0;
    aw_taken = 0;
    reg_errors = 0;
    expected_reg_errors = 0;
    inflight_max = 0;
    holds = 0;
    merges = 0;
    marks = 0;
    late_errors = 0;
    r_stalls = 0;
    error_records = 0;
    trk_mem_port_i = '0;
    ing_mem_txn_id_i = '0;
    for (int index = 0; index < NUM_TRACKERS; index++) begin
      slot_state[index] = SLOT_FREE;
      slot_line[index] = '0;
      accept_cycle[index] = 0;
      ar_seen[index] = 1;
      r_error_acc[index] = 0;
      r_error_final[index] = 0;
    end
    for (int index = 0; index < HOT_LINES; index++) begin
      hot_lines[index] = (cha_line_t'({$urandom(), $urandom()}) & ~cha_line_t'(8'hff)) |
                         cha_line_t'(index * 17);
    end
    hot_lines[0][7:0] = 8'h3d;
    for (int index = 0; index < COLD_LINES; index++) begin
      cold_lines[index] = cha_line_t'({$urandom(), $urandom()});
    end
    ready_percent = 100;
    r_valid_percent = 100;
    latency_min = 20;
    latency_max = 20;
    rresp_error_permille = 0;
    bresp_error_permille = 0;
    dbuf_ready_percent = 100;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SF_SETS + 2) @(posedge clk);
    $display("reset done");

    // Read to an idle interface reaches AR in the next cycle
    $display("phase latency: one read on an idle interface");
    slot = NUM_TRACKERS - 1;
    start_read(slot, cold_lines[0]);
    wait_idle();
    if (ar_latency[slot] != 1)
      fail($sformatf("idle read reached AR after %0d cycles, expected 1", ar_latency[slot]));
    else $display("idle read reached AR after 1 cycle");

    // Reads on consecutive cycles each reach AR in the next cycle
    $display("phase latency: reads back to back");
    for (int index = 0; index < BURST_READS; index++) start_read(index, cold_lines[1+index]);
    wait_idle();
    for (int index = 0; index < BURST_READS; index++) begin
      if (ar_latency[index] != 1) begin
        fail($sformatf(
             "back-to-back read %0d reached AR after %0d cycles, expected 1",
             index,
             ar_latency[index]
             ));
      end
    end

    // A read that finds AR busy reaches it one cycle later through the stage
    $display("phase latency: read behind a stalled AR");
    ready_percent = 0;
    start_read(0, cold_lines[9]);
    start_read(1, cold_lines[10]);
    repeat (6) @(posedge clk);
    ready_percent = 100;
    wait_idle();
    if (accept_cycle[1] + ar_latency[1] != ar_taken_cycle[0] + 1) begin
      fail($sformatf(
           "read behind a stalled AR valid in cycle %0d, the one ahead taken in cycle %0d",
           accept_cycle[1] + ar_latency[1],
           ar_taken_cycle[0]
           ));
    end

    // Read after write waits for the write response
    $display("phase hold: read right after a write of the same line");
    latency_min = 60;
    latency_max = 60;
    start_write(0, hot_lines[1], 1'b1);
    while (slot_state[0] != SLOT_FREE) @(posedge clk);
    @(posedge clk);
    start_read(1, hot_lines[1]);
    wait_idle();
    if (holds == 0) fail("read after write was not held");

    // Mixed traffic with errors and backpressure
    ready_percent = 70;
    r_valid_percent = 80;
    latency_min = 10;
    latency_max = 60;
    rresp_error_permille = 20;
    bresp_error_permille = 20;
    dbuf_ready_percent = 80;
    run_phase("mixed", 4000, 50, 50);

    // Enough long reads to fill the in-flight limit
    ready_percent = 100;
    r_valid_percent = 100;
    latency_min = 150;
    latency_max = 200;
    rresp_error_permille = 0;
    bresp_error_permille = 0;
    dbuf_ready_percent = 100;
    run_phase("in-flight", 1500, 0, 0);
    if (inflight_max != MEM_READS)
      fail($sformatf("most reads in flight %0d, expected %0d", inflight_max, MEM_READS));

    // Slow write responses fill the issued table, so new copies merge into waiting entries
    ready_percent = 100;
    latency_min = 200;
    latency_max = 300;
    rresp_error_permille = 0;
    bresp_error_permille = 10;
    run_phase("merge", 1500, 90, 100);
    if (merges == 0) fail("no write was merged");

    // Heavy backpressure on every channel
    ready_percent = 25;
    r_valid_percent = 50;
    latency_min = 5;
    latency_max = 40;
    rresp_error_permille = 30;
    bresp_error_permille = 30;
    dbuf_ready_percent = 30;
    run_phase("backpressure", 2000, 60, 80);

    // Let the last writes drain
    repeat (2000) @(posedge clk);

    // Final counts
    for (int code = 0; code < 16; code++) begin
      if (err_expected[code].size() != 0)
        fail($sformatf("%0d error records of code %0d missing", err_expected[code].size(), code));
    end
    if (reg_errors != expected_reg_errors)
      fail($sformatf("%0d error pulses, expected %0d", reg_errors, expected_reg_errors));
    if (aw_monitor.size() != 0) fail($sformatf("%0d writes without B", aw_monitor.size()));
    if (marks == 0) fail("no slot was marked with a read error");
    if (late_errors == 0) fail("no read had an error in its last beat only");
    if (u_memory.protocol_errors != 0)
      fail($sformatf("%0d AXI rule violations", u_memory.protocol_errors));
    $display(
        "summary: %0d reads, %0d copies, %0d AW, %0d merges, %0d holds, %0d records, %0d marks, %0d late, %0d stalls",
        reads_done, copies_taken, aw_taken, merges, holds, error_records, marks, late_errors,
        r_stalls);
    if (failures == 0) begin
      $display("TEST cha_mem_if_tb PASSED");
    end else begin
      $error("%0d checks failed", failures);
      $display("TEST cha_mem_if_tb FAILED: %0d checks failed", failures);
    end
    $finish;
  end

endmodule
