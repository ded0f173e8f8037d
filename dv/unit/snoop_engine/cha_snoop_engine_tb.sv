// Snoop engine unit testbench

module cha_snoop_engine_tb;
  import cha_pkg::*;
  import cha_unit_pkg::*;

  localparam int unsigned MAX_CYCLES = 20000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Snoop engine ports
  logic                                 trk_snp_cmd_valid;
  cha_snp_cmd_t                         trk_snp_cmd;
  logic              [   NUM_PORTS-1:0] snp_trk_port_ready;
  logic              [   NUM_PORTS-1:0] port_snp_valid;
  logic              [   NUM_PORTS-1:0] port_snp_ready;
  cha_snp_t          [   NUM_PORTS-1:0] port_snp;
  logic                                 ing_snp_rsp_valid_q;
  cha_ing_rsp_t                         ing_snp_rsp_q;
  logic                                 dbuf_snp_beat_valid_q;
  cha_trk_t                             dbuf_snp_beat_slot_q;
  logic              [      BEAT_W-1:0] dbuf_snp_beat_num_q;
  logic              [NUM_TRACKERS-1:0] snp_ing_dat_expect;
  cha_port_t         [NUM_TRACKERS-1:0] snp_ing_dat_port;
  logic              [NUM_TRACKERS-1:0] snp_trk_done;
  logic              [NUM_TRACKERS-1:0] snp_trk_dirty;
  logic              [NUM_TRACKERS-1:0] snp_trk_lost;
  logic              [NUM_TRACKERS-1:0] trk_snp_wait_valid;
  cha_region_t       [NUM_TRACKERS-1:0] trk_snp_wait_region;
  logic              [ NUM_REGIONS-1:0] rsp_snp_stall;
  cha_region_state_e [ NUM_REGIONS-1:0] rcm_snp_state;
  logic              [   TIMEOUT_W-1:0] reg_snp_timeout;
  logic              [NUM_TRACKERS-1:0] trk_snp_alloc;
  logic              [ NUM_REGIONS-1:0] ing_snp_held;
  logic              [ NUM_REGIONS-1:0] snp_rcm_expire;
  logic              [ NUM_REGIONS-1:0] snp_rcm_idle;
  logic                                 snp_err_valid;
  cha_err_rec_t                         snp_err;

  cha_snoop_engine dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .trk_snp_cmd_valid_i    (trk_snp_cmd_valid),
      .trk_snp_cmd_i          (trk_snp_cmd),
      .snp_trk_port_ready_o   (snp_trk_port_ready),
      .port_snp_valid_o       (port_snp_valid),
      .port_snp_ready_i       (port_snp_ready),
      .port_snp_o             (port_snp),
      .ing_snp_rsp_valid_q_i  (ing_snp_rsp_valid_q),
      .ing_snp_rsp_q_i        (ing_snp_rsp_q),
      .dbuf_snp_beat_valid_q_i(BEATS'(dbuf_snp_beat_valid_q) << dbuf_snp_beat_num_q),
      .dbuf_snp_beat_slot_q_i ({BEATS{dbuf_snp_beat_slot_q}}),
      .snp_ing_dat_expect_o   (snp_ing_dat_expect),
      .snp_ing_dat_port_o     (snp_ing_dat_port),
      .snp_trk_done_o         (snp_trk_done),
      .snp_trk_dirty_o        (snp_trk_dirty),
      .snp_trk_lost_o         (snp_trk_lost),
      .trk_snp_wait_valid_i   (trk_snp_wait_valid),
      .trk_snp_wait_region_i  (trk_snp_wait_region),
      .rsp_snp_stall_i        (rsp_snp_stall),
      .rcm_snp_state_i        (rcm_snp_state),
      .reg_snp_timeout_i      (reg_snp_timeout),
      .trk_snp_alloc_i        (trk_snp_alloc),
      .ing_snp_held_i         (ing_snp_held),
      .snp_rcm_expire_o       (snp_rcm_expire),
      .snp_rcm_idle_o         (snp_rcm_idle),
      .snp_err_valid_o        (snp_err_valid),
      .snp_err_o              (snp_err)
  );

  cha_err_rec_t records[$];
  int done_pulses[NUM_TRACKERS];
  int lost_pulses[NUM_TRACKERS];

  // Collect error records and completions
  always @(posedge clk) begin
    if (rst_n) begin
      if (snp_err_valid) records.push_back(snp_err);
      for (int trk = 0; trk < NUM_TRACKERS; trk++) begin
        if (snp_trk_done[trk]) done_pulses[trk]++;
        if (snp_trk_lost[trk]) lost_pulses[trk]++;
      end
    end
  end

  task automatic step(int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Send one snoop or recall command and let the port take it
  task automatic send_command(int trk, int port, cha_line_t line);
    trk_snp_cmd_valid = 1'b1;
    trk_snp_cmd.trk   = cha_trk_t'(trk);
    trk_snp_cmd.port  = cha_port_t'(port);
    trk_snp_cmd.line  = line;
    step(1);
    trk_snp_cmd_valid = 1'b0;
    step(3);
  endtask

  // Present one answer as the ingress does, for one cycle
  task automatic send_answer(int trk, int port);
    ing_snp_rsp_valid_q  = 1'b1;
    ing_snp_rsp_q.port   = cha_port_t'(port);
    ing_snp_rsp_q.opcode = RSP_SNP_ACK;
    ing_snp_rsp_q.trk    = cha_trk_t'(trk);
    step(1);
    ing_snp_rsp_valid_q = 1'b0;
    step(3);
  endtask

  task automatic allocate(int trk);
    trk_snp_alloc[trk] = 1'b1;
    step(1);
    trk_snp_alloc = '0;
  endtask

  task automatic expect_record(int trk, int port, logic [ADDR_W-1:0] addr, string what);
    cha_err_rec_t record;
    check(records.size() == 1, $sformatf("%s: %0d records, expected one", what, records.size()));
    if (records.size() == 0) return;
    record = records.pop_front();
    check(record.code == ERR_UNEXP_RSP, $sformatf("%s: code %s", what, record.code.name()));
    check(int'(record.port) == port, $sformatf("%s: port %0d", what, record.port));
    check(int'(record.txn_id) == trk, $sformatf("%s: txn_id %0d", what, record.txn_id));
    check(record.addr == addr, $sformatf(
          "%s: address 0x%0h, expected 0x%0h", what, record.addr, addr));
    records.delete();
  endtask

  // Unexpected answers carry the line of the tracker's last snoop
  task automatic test_records();
    cha_line_t line_a;
    cha_line_t line_b;
    int trk;
    int region;
    $display("snoop engine: unexpected answers and their lines");
    trk = NUM_TRACKERS - 1;
    region = NUM_REGIONS - 1;
    line_a = cha_line_t'(42'h123_4567_89ab);
    line_b = cha_line_t'(42'h0ab_cdef_0123);

    send_answer(trk, HOST_PORT);
    expect_record(trk, HOST_PORT, '0, "answer before any snoop");

    send_command(trk, HOST_PORT, line_a);
    send_answer(trk, region);
    expect_record(trk, region, line_addr(line_a), "answer from the wrong port");
    send_answer(trk, HOST_PORT);
    check(records.size() == 0, "the expected answer makes no record");
    check(done_pulses[trk] == 1, "the snoop completes");
    send_answer(trk, HOST_PORT);
    expect_record(trk, HOST_PORT, line_addr(line_a), "second answer to one snoop");

    allocate(trk);
    send_answer(trk, HOST_PORT);
    expect_record(trk, HOST_PORT, '0, "answer after the tracker is allocated again");

    send_command(trk, region, line_b);
    send_answer(trk, region);
    send_answer(trk, region);
    expect_record(trk, region, line_addr(line_b), "second answer to a recall");

    // A command written in the cycle its tracker's stray answer is read
    allocate(0);
    trk_snp_cmd_valid    = 1'b1;
    trk_snp_cmd.trk      = '0;
    trk_snp_cmd.port     = cha_port_t'(HOST_PORT);
    trk_snp_cmd.line     = line_b;
    ing_snp_rsp_valid_q  = 1'b1;
    ing_snp_rsp_q.port   = cha_port_t'(region);
    ing_snp_rsp_q.opcode = RSP_SNP_ACK;
    ing_snp_rsp_q.trk    = '0;
    step(1);
    trk_snp_cmd_valid   = 1'b0;
    ing_snp_rsp_valid_q = 1'b0;
    step(3);
    expect_record(0, region, line_addr(line_b), "answer in the cycle of the command");
    send_answer(0, HOST_PORT);
  endtask

  // A recall of a failed region still takes answers for 8 cycles without a held message
  task automatic test_failure_grace();
    int region;
    cha_line_t line;
    $display("snoop engine: recalls of a failed region");
    region = 0;
    line = cha_line_t'(42'h000_0000_0f4);

    // Hold the answer at the ingress for 4 cycles and present it 6 cycles later
    send_command(1, region, line);
    rcm_snp_state[region] = REGION_FAILED;
    ing_snp_held[region] = 1'b1;
    step(4);
    ing_snp_held[region] = 1'b0;
    step(6);
    send_answer(1, region);
    check(done_pulses[1] == 1, "an answer inside the grace completes the recall");
    check(lost_pulses[1] == 0, "a recall answered inside the grace is not lost");
    check(records.size() == 0, "an answer inside the grace makes no record");

    // Leave a recall unanswered until 8 cycles after the held message has gone
    rcm_snp_state[region] = REGION_ACTIVE;
    step(1);
    send_command(2, region, line);
    rcm_snp_state[region] = REGION_FAILED;
    ing_snp_held[region] = 1'b1;
    step(5);
    ing_snp_held[region] = 1'b0;
    step(7);
    check(lost_pulses[2] == 0, "no recall is lost inside the grace");
    step(3);
    check(lost_pulses[2] == 1, "the unanswered recall is lost once the grace ends");
    send_answer(2, region);
    check(done_pulses[2] == 0, "an answer after the loss does not complete the recall");
    check(records.size() == 0, "an answer from a failed region makes no record");
    rcm_snp_state[region] = REGION_ACTIVE;
    step(2);
  endtask

  // Main sequence
  initial begin
    trk_snp_cmd_valid = 1'b0;
    trk_snp_cmd = '0;
    port_snp_ready = '1;
    ing_snp_rsp_valid_q = 1'b0;
    ing_snp_rsp_q = '0;
    dbuf_snp_beat_valid_q = 1'b0;
    dbuf_snp_beat_slot_q = '0;
    dbuf_snp_beat_num_q = '0;
    trk_snp_wait_valid = '0;
    trk_snp_wait_region = '0;
    rsp_snp_stall = '0;
    rcm_snp_state = '{default: REGION_ACTIVE};
    reg_snp_timeout = TIMEOUT_W'(4096);
    trk_snp_alloc = '0;
    ing_snp_held = '0;
    foreach (done_pulses[trk]) done_pulses[trk] = 0;
    foreach (lost_pulses[trk]) lost_pulses[trk] = 0;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);

    test_records();
    test_failure_grace();

    report_verdict("cha_snoop_engine_tb");
    $finish;
  end

  // Watchdog
  initial begin
    step(MAX_CYCLES);
    $fatal(1, "TEST cha_snoop_engine_tb FAILED: watchdog");
  end

endmodule
