// Fabric crossing unit testbench

module cha_rc_cdc_tb #(
    // Run only the cases that place a rewritten entry, under the name of their own testbench
    parameter bit ENTRY_CASES = 1'b0,
    parameter string NAME = "cha_rc_cdc_tb"
);
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_unit_pkg::*;

  // Home clock period 180 time units, so every fabric ratio below has a whole half period
  localparam int unsigned HOME_HALF = 90;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RATE_WINDOW = 2000;
  // An old request may still reach the pipeline until the core has seen the fabric reset
  localparam int unsigned OLD_TAKE_LIMIT = 8;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic fab_clk;
  logic fab_rst_n;
  int unsigned fab_half = HOME_HALF;
  bit fab_running = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned fab_cycle = 0;

  initial begin
    clk = 1'b0;
    forever #(HOME_HALF) clk = ~clk;
  end

  // Start the fabric clock out of phase with the home clock
  initial begin
    fab_clk = 1'b0;
    #37;
    forever begin
      if (!fab_running && !fab_clk) wait (fab_running);
      #(fab_half) fab_clk = ~fab_clk;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d home cycles", cycle);
  end

  always @(posedge fab_clk) fab_cycle <= fab_cycle + 1;

  // Crossing ports
  logic                            acc_req_valid;
  logic                            acc_req_ready;
  cha_rc_acc_req_t                 acc_req;
  logic                            acc_rsp_valid;
  logic                            acc_rsp_ready;
  cha_rc_acc_rsp_t                 acc_rsp;
  logic                            cdc_pipe_req_valid;
  logic                            pipe_cdc_req_ready;
  cha_rc_acc_req_t                 cdc_pipe_req;
  logic                            pipe_cdc_rsp_valid;
  cha_rc_acc_rsp_t                 pipe_cdc_rsp;
  logic                            regs_cdc_fab_enable;
  logic                            cdc_regs_port_ready;
  logic                            cdc_regs_reset_hold;
  logic                            cdc_regs_fab_in_reset;
  logic            [RC_REQS_W-1:0] cdc_regs_reqs;

  cha_rc_cdc dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fab_clk                (fab_clk),
      .fab_rst_n              (fab_rst_n),
      .acc_req_valid_i        (acc_req_valid),
      .acc_req_ready_o        (acc_req_ready),
      .acc_req_i              (acc_req),
      .acc_rsp_valid_o        (acc_rsp_valid),
      .acc_rsp_ready_i        (acc_rsp_ready),
      .acc_rsp_o              (acc_rsp),
      .cdc_pipe_req_valid_o   (cdc_pipe_req_valid),
      .pipe_cdc_req_ready_i   (pipe_cdc_req_ready),
      .cdc_pipe_req_o         (cdc_pipe_req),
      .pipe_cdc_rsp_valid_i   (pipe_cdc_rsp_valid),
      .pipe_cdc_rsp_i         (pipe_cdc_rsp),
      .regs_cdc_fab_enable_i  (regs_cdc_fab_enable),
      .cdc_regs_port_ready_o  (cdc_regs_port_ready),
      .cdc_regs_reset_hold_o  (cdc_regs_reset_hold),
      .cdc_regs_fab_in_reset_o(cdc_regs_fab_in_reset),
      .cdc_regs_reqs_o        (cdc_regs_reqs)
  );

  // The pipeline's answer to a request, a function of every request field
  function automatic cha_rc_acc_rsp_t answer(cha_rc_acc_req_t req);
    cha_rc_acc_rsp_t rsp;
    rsp.opcode = req.opcode;
    rsp.tag = req.tag;
    rsp.error = req.addr[6];
    rsp.poison = req.addr[10:7] ^ req.byte_en[3:0];
    rsp.data = req.data ^ {(DATA_W / ADDR_W + 1) {req.addr}} ^ DATA_W'(req.byte_en);
    return rsp;
  endfunction

  // Requests on their way, in the order the accelerator sent them
  typedef struct {
    cha_rc_acc_req_t req;
    int unsigned     generation;
  } sent_t;

  sent_t sent_q[$];
  // Each fabric or core reset starts a new generation of the accelerator
  int unsigned generation = 0;
  longint unsigned reset_cycle = 0;

  // Accelerator model, fabric clock
  bit acc_send = 1'b0;
  int unsigned acc_valid_pct = 100;
  int unsigned acc_ready_pct = 100;
  bit acc_busy[RC_TAGS];
  cha_rc_acc_req_t acc_expected[RC_TAGS];
  int unsigned acc_outstanding = 0;
  int unsigned acc_seq = 0;
  longint unsigned accepted = 0;
  longint unsigned delivered = 0;
  bit count_rate = 1'b0;
  longint unsigned rate_accepts = 0;
  longint unsigned rate_responses = 0;
  longint unsigned first_accept_cycle = 0;
  time accept_time;
  time take_time;
  time answer_time;
  time deliver_time;
  bit wait_first_accept = 1'b0;
  // Offer no request past this count of accepted requests, 0 for no limit
  longint unsigned acc_stop_at = 0;
  cha_rc_acc_req_t last_accepted_req;
  cha_rc_acc_req_t previous_accepted_req;
  // The request written on the edge that a placed fabric reset meets
  cha_rc_acc_req_t racing_req;
  bit racing_req_set = 1'b0;

  // Drop every request of the accelerator, as its own reset does
  function automatic void acc_forget();
    for (int tag = 0; tag < RC_TAGS; tag++) acc_busy[tag] = 1'b0;
    acc_outstanding = 0;
  endfunction

  function automatic bit free_tag(output cha_rc_tag_t tag);
    int unsigned start;
    start = $urandom_range(RC_TAGS - 1);
    for (int step = 0; step < RC_TAGS; step++) begin
      tag = cha_rc_tag_t'((start + step) % RC_TAGS);
      if (!acc_busy[tag] && !(acc_req_valid && (acc_req.tag == tag))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic cha_rc_acc_req_t new_request(cha_rc_tag_t tag);
    cha_rc_acc_req_t req;
    req.opcode = cha_rc_acc_op_e'($urandom_range(1));
    req.tag = tag;
    req.addr = {$urandom(), $urandom()};
    req.addr[4:0] = '0;
    req.byte_en = {$urandom(), $urandom()};
    for (int word = 0; word < DATA_W / 32; word++) req.data[word*32+:32] = $urandom();
    req.data[31:0]  = acc_seq;
    req.data[63:32] = generation;
    acc_seq++;
    return req;
  endfunction

  // Offer a new request if traffic is on and a tag is free
  task automatic acc_offer();
    cha_rc_tag_t tag;
    if (acc_send && ((acc_stop_at == 0) || (accepted < acc_stop_at)) && ($urandom_range(
            99
        ) < acc_valid_pct) && free_tag(
            tag
        )) begin
      acc_req_valid <= 1'b1;
      acc_req <= new_request(tag);
    end else begin
      acc_req_valid <= 1'b0;
    end
  endtask

  always @(posedge fab_clk) begin
    // Responses
    if (acc_rsp_valid && acc_rsp_ready) begin
      deliver_time = $time;
      check(fab_rst_n === 1'b1, "response delivered while the fabric is in reset");
      if (!acc_busy[acc_rsp.tag]) begin
        check(1'b0, $sformatf("response for tag %0d, which has no request", acc_rsp.tag));
      end else begin
        check(acc_rsp == answer(acc_expected[acc_rsp.tag]), $sformatf(
              "response for tag %0d differs from its request's answer (seq %0d)",
              acc_rsp.tag,
              acc_expected[acc_rsp.tag].data[31:0]
              ));
        acc_busy[acc_rsp.tag] = 1'b0;
        acc_outstanding--;
      end
      delivered++;
      if (count_rate) rate_responses++;
    end

    // Requests
    if (acc_req_valid && acc_req_ready) begin
      check(fab_rst_n === 1'b1 && rst_n === 1'b1, "request accepted while in reset");
      check(old_pending() == 0, "request accepted while an old request is still in the core");
      accept_time = $time;
      if (wait_first_accept) begin
        first_accept_cycle = fab_cycle;
        wait_first_accept  = 1'b0;
      end
      acc_busy[acc_req.tag] = 1'b1;
      acc_expected[acc_req.tag] = acc_req;
      previous_accepted_req = last_accepted_req;
      last_accepted_req = acc_req;
      acc_outstanding++;
      sent_q.push_back('{req: acc_req, generation: generation});
      accepted++;
      if (count_rate) rate_accepts++;
      acc_offer();
    end else if (!acc_req_valid) begin
      acc_offer();
    end

    acc_rsp_ready <= ($urandom_range(99) < acc_ready_pct);
  end

  // A reset of the fabric drops its requests and offers a new one at once
  always @(negedge fab_rst_n) begin
    generation++;
    reset_cycle = cycle;
    acc_forget();
    acc_req_valid <= 1'b1;
    acc_req <= new_request(cha_rc_tag_t'($urandom_range(RC_TAGS - 1)));
  end

  // Pipeline model, home clock
  typedef struct {
    cha_rc_acc_req_t req;
    int unsigned     generation;
    longint unsigned due;
  } pending_t;

  pending_t pending_q[$];
  int unsigned pipe_ready_pct = 100;
  int unsigned pipe_delay_max = 0;
  int unsigned pipe_slow_pct = 0;
  int unsigned pipe_slow_delay = 0;
  longint unsigned old_taken = 0;
  longint unsigned old_answered = 0;
  longint unsigned pipe_takes = 0;
  longint unsigned new_takes = 0;
  longint unsigned late_takes = 0;

  function automatic int unsigned old_pending();
    int unsigned count = 0;
    foreach (pending_q[index]) if (pending_q[index].generation != generation) count++;
    return count;
  endfunction

  // Match a request at the pipeline with the oldest one sent, skipping old discarded ones
  task automatic pipe_take(cha_rc_acc_req_t req);
    int unsigned delay;
    while ((sent_q.size() != 0) && (sent_q[0].req != req) && (sent_q[0].generation != generation))
      void'(sent_q.pop_front());
    if (sent_q.size() == 0) begin
      check(1'b0, $sformatf("request with tag %0d reached the pipeline but was never sent", req.tag
            ));
      // Answer it as an old request, so that the hold can still end
      pending_q.push_back('{req: req, generation: generation - 1, due: cycle});
      return;
    end
    check(sent_q[0].req == req, $sformatf(
          "request with tag %0d reached the pipeline out of order", req.tag));
    if (sent_q[0].generation != generation) begin
      old_taken++;
      check(cycle - reset_cycle <= OLD_TAKE_LIMIT, $sformatf(
            "an old request reached the pipeline %0d cycles after the fabric reset",
            cycle - reset_cycle
            ));
    end
    delay = $urandom_range(pipe_delay_max);
    if ($urandom_range(99) < pipe_slow_pct) delay = pipe_slow_delay;
    pending_q.push_back('{req: req, generation: sent_q[0].generation, due: cycle + delay});
    void'(sent_q.pop_front());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_q.delete();
      pipe_cdc_rsp_valid <= 1'b0;
      pipe_cdc_req_ready <= 1'b0;
    end else begin
      if (cdc_pipe_req_valid && pipe_cdc_req_ready) begin
        take_time = $time;
        pipe_takes++;
        if (cycle - reset_cycle > OLD_TAKE_LIMIT) late_takes++;
        if (cdc_pipe_req.data[63:32] == generation) new_takes++;
        check(!racing_req_set || (cdc_pipe_req != racing_req), $sformatf(
              "the request written on the edge of the fabric reset reached the pipeline (seq %0d)",
              racing_req.data[31:0]
              ));
        pipe_take(cdc_pipe_req);
      end
      if (pipe_cdc_rsp_valid) answer_time = $time;

      // Answer one request a cycle, a random one of those that are due
      begin
        int due[$];
        due = pending_q.find_index() with (item.due <= cycle);
        pipe_cdc_rsp_valid <= 1'b0;
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1)];
          pipe_cdc_rsp_valid <= 1'b1;
          pipe_cdc_rsp <= answer(pending_q[pick].req);
          if (pending_q[pick].generation != generation) old_answered++;
          pending_q.delete(pick);
        end
      end

      pipe_cdc_req_ready <= ($urandom_range(99) < pipe_ready_pct);
    end
  end

  // Traffic and checks
  task automatic set_ratio(int unsigned half, string name);
    wait (!fab_clk);
    fab_half = half;
    $display("cdc: fabric clock at %s times the home clock", name);
  endtask

  task automatic home_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic fab_cycles(int unsigned count);
    repeat (count) @(posedge fab_clk);
  endtask

  // Stop sending and wait until every request of this generation has its response
  task automatic drain(string name);
    longint unsigned start;
    acc_send = 1'b0;
    acc_ready_pct = 100;
    start = cycle;
    while (((acc_outstanding != 0) || acc_req_valid || (pending_q.size() != 0))
           && (cycle - start < 50000)) begin
      @(posedge clk);
    end
    check(acc_outstanding == 0, $sformatf("%s: %0d requests never answered", name, acc_outstanding
          ));
    check(pending_q.size() == 0, $sformatf(
          "%s: pipeline model still holds %0d", name, pending_q.size()));
    home_cycles(20);
    check(cdc_regs_reqs == '0, $sformatf(
          "%s: %0d requests counted in the core after the drain", name, cdc_regs_reqs));
    check(!cdc_regs_reset_hold, $sformatf("%s: port held after the drain", name));
  endtask

  task automatic traffic(string name, int unsigned requests, int unsigned valid_pct,
                         int unsigned ready_pct, int unsigned pipe_pct, int unsigned delay_max);
    longint unsigned start;
    acc_valid_pct = valid_pct;
    acc_ready_pct = ready_pct;
    pipe_ready_pct = pipe_pct;
    pipe_delay_max = delay_max;
    start = accepted;
    acc_send = 1'b1;
    while (accepted - start < requests) @(posedge clk);
    drain(name);
    $display("cdc: %s: %0d requests answered", name, requests);
  endtask

  // Fabric reset with requests in the core, responses in the buffer and the FIFO
  task automatic fabric_reset_in_traffic(string name, int unsigned reset_time, bit stop_clock);
    longint unsigned old_before;
    longint unsigned answered_before;
    longint unsigned delivered_before;
    int unsigned held_cycles;
    int unsigned waited;
    acc_valid_pct = 100;
    acc_ready_pct = 100;
    pipe_ready_pct = 80;
    pipe_delay_max = 20;
    pipe_slow_pct = 20;
    pipe_slow_delay = 300;
    acc_send = 1'b1;
    fab_cycles(200);

    // Let responses pile up behind a stalled accelerator
    acc_ready_pct = 0;
    fab_cycles(60);
    check(pending_q.size() != 0, $sformatf("%s: requests in the core at the reset", name));
    check(!dut.buffer_empty, $sformatf("%s: responses in the buffer at the reset", name));
    if (stop_clock) begin
      fab_running = 1'b0;
      wait (!fab_clk);
      home_cycles(50);
    end

    old_before = old_taken;
    answered_before = old_answered;
    delivered_before = delivered;
    $display("cdc: %s: fabric reset with %0d requests in the core, %0d in the model's queue", name,
             cdc_regs_reqs, pending_q.size());
    #(reset_time) fab_rst_n = 1'b0;
    #(reset_time) fab_rst_n = 1'b1;

    if (stop_clock) begin
      home_cycles(400);
      check(cdc_regs_reset_hold, $sformatf("%s: port not held with the fabric clock stopped", name
            ));
      check(old_pending() == 0, $sformatf("%s: old requests still in the core", name));
      fab_running = 1'b1;
    end

    // The request offered during the reset waits for the old requests to leave the core
    // The new accelerator takes no response before its first request is accepted, so the old
    // responses in the FIFO must go without its help.
    wait_first_accept = 1'b1;
    held_cycles = 0;
    waited = 0;
    while (wait_first_accept && (waited < 20000)) begin
      @(posedge clk);
      waited++;
      if (old_pending() != 0) held_cycles++;
    end
    check(!wait_first_accept, $sformatf("%s: no request accepted after the reset", name));
    acc_ready_pct = 100;
    check(cdc_regs_fab_in_reset == 1'b0, $sformatf("%s: fabric still seen in reset", name));
    $display("cdc: %s: first request accepted after %0d home cycles of old requests in the core",
             name, held_cycles);
    check(old_answered - answered_before > 0, $sformatf(
          "%s: no old response was dropped at the crossing", name));

    pipe_slow_pct = 0;
    traffic({name, ", after the reset"}, 300, 90, 80, 80, 10);
    $display("cdc: %s: %0d old requests taken after the reset, %0d old responses dropped", name,
             old_taken - old_before, old_answered - answered_before);
  endtask

  // Reset of the core alone, in traffic
  task automatic core_reset_in_traffic(string name);
    acc_valid_pct = 100;
    acc_ready_pct = 50;
    pipe_ready_pct = 80;
    pipe_delay_max = 30;
    acc_send = 1'b1;
    fab_cycles(300);
    $display("cdc: %s: core reset with %0d requests in the core", name, cdc_regs_reqs);
    #(53) rst_n = 1'b0;
    // The requests in flight are lost with the core, so the accelerator drops them
    generation++;
    reset_cycle = cycle;
    acc_forget();
    sent_q.delete();
    home_cycles(10);
    check(!acc_req_ready && !acc_rsp_valid, $sformatf("%s: port open during the core reset", name));
    @(negedge clk) rst_n = 1'b1;
    wait_first_accept = 1'b1;
    while (wait_first_accept) @(posedge clk);
    traffic({name, ", after the reset"}, 300, 90, 80, 80, 10);
  endtask

  // Measure the accepted requests and delivered responses a cycle at equal clocks
  // Measure the latency of one request and its response, alone at equal clocks
  task automatic measure_latency();
    longint unsigned start;
    acc_valid_pct = 100;
    acc_ready_pct = 100;
    pipe_ready_pct = 100;
    pipe_delay_max = 0;
    start = accepted;
    acc_send = 1'b1;
    while (accepted == start) @(posedge fab_clk);
    acc_send = 1'b0;
    drain("latency");
    $display("cdc: latency at equal clocks: request %0d home cycles from the port to the pipeline",
             (take_time - accept_time + 2 * HOME_HALF - 1) / (2 * HOME_HALF));
    $display(
        "cdc: latency at equal clocks: response %0d fabric cycles from the pipeline to the port",
        (deliver_time - answer_time + 2 * fab_half - 1) / (2 * fab_half));
  endtask

  // Measure how long a fabric reset keeps the port closed with nothing in the core
  task automatic measure_reset_release();
    longint unsigned released;
    acc_send = 1'b1;
    acc_valid_pct = 100;
    fab_cycles(20);
    drain("reset release");
    acc_send = 1'b1;
    @(negedge fab_clk) fab_rst_n = 1'b0;
    fab_cycles(3);
    @(negedge fab_clk) fab_rst_n = 1'b1;
    released = fab_cycle;
    wait_first_accept = 1'b1;
    while (wait_first_accept) @(posedge clk);
    $display(
        "cdc: fabric reset at equal clocks: first request accepted %0d fabric cycles after the reset ends",
        first_accept_cycle - released);
    drain("reset release");
  endtask

  task automatic measure_rate();
    acc_valid_pct = 100;
    acc_ready_pct = 100;
    pipe_ready_pct = 100;
    pipe_delay_max = 0;
    acc_send = 1'b1;
    fab_cycles(200);
    count_rate = 1'b1;
    fab_cycles(RATE_WINDOW);
    count_rate = 1'b0;
    $display("cdc: rate at equal clocks: %0d requests and %0d responses in %0d fabric cycles",
             rate_accepts, rate_responses, RATE_WINDOW);
    check(rate_accepts == RATE_WINDOW, "one request a cycle at equal clocks");
    check(rate_responses == RATE_WINDOW, "one response a cycle at equal clocks");
    drain("rate");
  endtask

  // Pointer registers a fabric reset can leave when it meets a push or pop edge
  // Define CHA_RC_FIFO_BINARY_POINTER to place them in a FIFO that keeps a binary and a Gray
  // register for each pointer, where the binary register can split. A FIFO with one Gray
  // register per pointer can only be left at the old or the new pointer.
  function automatic logic [4:0] gray_of(int unsigned position);
    return 5'(position) ^ (5'(position) >> 1);
  endfunction

`ifdef CHA_RC_FIFO_BINARY_POINTER
  localparam int unsigned PUSHES_BEFORE_RESET = 1;
`else
  localparam int unsigned PUSHES_BEFORE_RESET = 2;
`endif

  logic [4:0] placed_binary;
  logic [4:0] placed_gray;

  task automatic place_pointer(bit rsp_side, int unsigned old_position, bit take_new);
`ifdef CHA_RC_FIFO_BINARY_POINTER
    // The write pointer keeps bits [2:0] of the new value beside bit 3 of the old one, the read
    // pointer the whole new binary value beside the old Gray value
    placed_binary = rsp_side ? 5'(old_position + 1) : 5'(old_position + 1) & 5'b10111;
    placed_gray   = gray_of(old_position);
    if (rsp_side) begin
      force dut.u_rsp_fifo.rd_bin_q = placed_binary;
      force dut.u_rsp_fifo.rd_gray_q = placed_gray;
    end else begin
      force dut.u_req_fifo.wr_bin_q = placed_binary;
      force dut.u_req_fifo.wr_gray_q = placed_gray;
    end
    #1;
    release dut.u_rsp_fifo.rd_bin_q;
    release dut.u_rsp_fifo.rd_gray_q;
    release dut.u_req_fifo.wr_bin_q;
    release dut.u_req_fifo.wr_gray_q;
`else
    placed_gray = gray_of(old_position + take_new);
    if (rsp_side) force dut.u_rsp_fifo.rd_gray_q = placed_gray;
    else force dut.u_req_fifo.wr_gray_q = placed_gray;
    #1;
    release dut.u_rsp_fifo.rd_gray_q;
    release dut.u_req_fifo.wr_gray_q;
`endif
  endtask

  // Restart the crossing with both pointers at 0, then pass a number of requests through it
  task automatic pointers_to(int unsigned position, string name);
    drain(name);
    @(negedge clk) rst_n = 1'b0;
    generation++;
    reset_cycle = cycle;
    acc_forget();
    sent_q.delete();
    home_cycles(5);
    @(negedge clk) rst_n = 1'b1;
    acc_valid_pct = 90;
    acc_ready_pct = 80;
    pipe_ready_pct = 80;
    pipe_delay_max = 10;
    acc_stop_at = accepted + position;
    acc_send = 1'b1;
    while (accepted < acc_stop_at) @(posedge clk);
    drain(name);
    acc_stop_at = 0;
    check(dut.u_req_fifo.rd_gray_q == gray_of(position), $sformatf(
          "%s: request FIFO read pointer not at %0d", name, position));
  endtask

  // Pass requests at full rate and stop on the edge that accepts the last
  task automatic push_and_stop(int unsigned count);
    acc_valid_pct = 100;
    acc_stop_at = accepted + count;
    acc_send = 1'b1;
    do begin
      @(posedge fab_clk);
      #1;
    end while (accepted < acc_stop_at);
    acc_send = 1'b0;
    acc_stop_at = 0;
  endtask

  // End a fabric reset whose register values were placed, and let the new accelerator through
  // The request offered during the reset must be accepted once the hold ends.
  task automatic release_placed_reset(string name);
    int unsigned waited;
    fab_cycles(4);
    @(negedge fab_clk) fab_rst_n = 1'b1;
    acc_ready_pct = 100;
    wait_first_accept = 1'b1;
    waited = 0;
    while (wait_first_accept && (waited < 5000)) begin
      @(posedge clk);
      waited++;
    end
    check(!wait_first_accept, $sformatf("%s: the port stays closed after the reset", name));
    drain(name);
    home_cycles(100);
    racing_req_set = 1'b0;
  endtask

  // A fabric reset that meets the edge moving a pointer from 23 to 24, placed as the registers
  // it can leave, then one request of the new accelerator
  // With rsp_side clear the reset meets the push of the request written at 23 (at 24 with a
  // commit stage); set, it meets the pop of one old response waiting at 23.
  task automatic placed_reset_race(bit rsp_side, bit take_new, string name);
    longint unsigned takes_before;
    longint unsigned new_before;
    longint unsigned late_before;
    longint unsigned delivered_before;
    $display("cdc: %s", name);
    pointers_to(23, name);
    pipe_ready_pct = 100;
    pipe_delay_max = 0;
    if (rsp_side) begin
      // Leave one response in the response FIFO behind a stalled accelerator
      acc_ready_pct = 0;
      push_and_stop(1);
      while (!dut.rsp_pop_valid) @(posedge fab_clk);
      #1;
    end else begin
      push_and_stop(PUSHES_BEFORE_RESET);
      racing_req = last_accepted_req;
      racing_req_set = 1'b1;
    end
    // Fabric edges fall at least 2 time units from home edges, so the placed values are in the
    // registers before the core samples them
    takes_before = pipe_takes;
    new_before = new_takes;
    late_before = late_takes;
    delivered_before = delivered;

    fab_rst_n = 1'b0;
    place_pointer(rsp_side, 23, take_new);
    release_placed_reset(name);
    $display(
        "cdc: %s: %0d requests taken after the reset, %0d of the new accelerator, %0d after the hold began, %0d responses delivered",
        name, pipe_takes - takes_before, new_takes - new_before, late_takes - late_before,
        delivered - delivered_before);
    check(new_takes - new_before == 1, $sformatf(
          "%s: %0d requests of the new accelerator taken, expected exactly 1",
          name,
          new_takes - new_before
          ));
    check(late_takes - late_before == 1, $sformatf(
          "%s: %0d requests taken after the hold began, expected the new one alone",
          name,
          late_takes - late_before
          ));
    check(delivered - delivered_before == 1, $sformatf(
          "%s: %0d responses delivered to the new accelerator, expected 1",
          name,
          delivered - delivered_before
          ));
  endtask

  // Entry registers a fabric reset can leave when it meets the edge that commits entry 23
  // The write address follows the held flag, which the port reset leaves alone, so the racing
  // push lands in entry 24 only, in full or in part, while the pointer moves to 24 and entry 23
  // keeps the committed request.
  cha_rc_acc_req_t [RC_CDC_DEPTH-1:0] placed_storage;

  function automatic cha_rc_acc_req_t mix_requests(cha_rc_acc_req_t even_bits,
                                                   cha_rc_acc_req_t odd_bits);
    logic [$bits(cha_rc_acc_req_t)-1:0] mixed;
    for (int index = 0; index < $bits(cha_rc_acc_req_t); index++) begin
      mixed[index] = (index % 2) ? odd_bits[index] : even_bits[index];
    end
    return cha_rc_acc_req_t'(mixed);
  endfunction

  task automatic place_entry(cha_rc_acc_req_t racing, cha_rc_acc_req_t value, string name);
    int found;
    found = -1;
    placed_storage = dut.u_req_fifo.storage_q;
    for (int entry = 0; entry < RC_CDC_DEPTH; entry++)
      if (placed_storage[entry] == racing) found = entry;
    check(found >= 0, $sformatf("%s: the racing request is in no FIFO entry", name));
    if (found < 0) return;
    placed_storage[found] = value;
    force dut.u_req_fifo.storage_q = placed_storage;
    force dut.u_req_fifo.wr_gray_q = gray_of(24);
    #1;
    release dut.u_req_fifo.storage_q;
    release dut.u_req_fifo.wr_gray_q;
  endtask

  // A fabric reset on the edge that commits the request at 23 and writes the next at 24, placed
  // as the pointer at 24 with entry 24 holding the racing request or a bitwise mix of the two.
  // The committed entry reaches the pipeline before the hold, so the case runs only if the
  // pipeline takes exactly one old request and then the new accelerator's.
  task automatic placed_entry_race(bit mixed, string name);
    cha_rc_acc_req_t committed;
    longint unsigned takes_before;
    longint unsigned new_before;
    $display("cdc: %s", name);
    pointers_to(23, name);
    pipe_ready_pct = 100;
    pipe_delay_max = 0;
    push_and_stop(2);
    committed = previous_accepted_req;
    racing_req = last_accepted_req;
    racing_req_set = 1'b1;
    check(dut.u_req_fifo.g_commit.held_q && (dut.u_req_fifo.wr_gray_q == gray_of(24)), $sformatf(
          "%s: the edge before the reset did not commit 23 and write 24", name));
    takes_before = pipe_takes;
    new_before = new_takes;

    fab_rst_n = 1'b0;
    place_entry(racing_req, mixed ? mix_requests(committed, racing_req) : racing_req, name);
    release_placed_reset(name);
    $display("cdc: %s: %0d requests taken after the reset, %0d of the new accelerator", name,
             pipe_takes - takes_before, new_takes - new_before);
    check(pipe_takes - takes_before == 2, $sformatf(
          "%s: %0d requests taken after the reset, expected the committed one and the new one",
          name,
          pipe_takes - takes_before
          ));
    check(new_takes - new_before == 1, $sformatf(
          "%s: %0d requests of the new accelerator taken, expected exactly 1",
          name,
          new_takes - new_before
          ));
  endtask

  initial begin
    rst_n = 1'b0;
    fab_rst_n = 1'b0;
    regs_cdc_fab_enable = 1'b0;
    acc_rsp_ready = 1'b0;
    pipe_cdc_req_ready = 1'b0;
    pipe_cdc_rsp_valid = 1'b0;
    acc_req_valid = 1'b1;
    acc_req = new_request(cha_rc_tag_t'($urandom_range(RC_TAGS - 1)));

    // Both resets, the fabric's released first, with a request offered throughout
    $display("cdc: reset");
    home_cycles(5);
    #(31) fab_rst_n = 1'b1;
    home_cycles(5);
    @(negedge clk) rst_n = 1'b1;
    wait_first_accept = 1'b1;
    home_cycles(40);
    check(wait_first_accept, "request accepted while the port is disabled");
    check(!cdc_regs_reset_hold && cdc_regs_reqs == '0, "port out of the hold after reset");
    regs_cdc_fab_enable = 1'b1;
    while (wait_first_accept) @(posedge clk);
    $display("cdc: first request accepted in fabric cycle %0d", first_accept_cycle);

    // Entry registers placed on a committing edge
    if (ENTRY_CASES) begin
      set_ratio(90, "1.0");
      placed_entry_race(0, "reset on a commit edge, pointer at 24, entry 24 written");
      placed_entry_race(1, "reset on a commit edge, pointer at 24, entry 24 half written");
      $display("cdc: %0d requests accepted and %0d responses delivered in all", accepted,
               delivered);
      report_verdict(NAME);
      $finish;
    end

    // Random traffic at every ratio
    set_ratio(360, "0.25");
    traffic("ratio 0.25", 300, 80, 70, 70, 30);
    set_ratio(180, "0.5");
    traffic("ratio 0.5", 400, 80, 70, 70, 30);
    set_ratio(100, "0.9");
    traffic("ratio 0.9", 600, 80, 70, 70, 30);
    set_ratio(90, "1.0");
    traffic("ratio 1.0", 600, 90, 80, 80, 30);
    set_ratio(75, "1.2");
    traffic("ratio 1.2", 600, 90, 80, 80, 30);

    // Full rate at equal clocks
    set_ratio(90, "1.0");
    measure_rate();
    measure_latency();
    measure_reset_release();

    // Stopped fabric clock with requests in the core
    set_ratio(100, "0.9");
    $display("cdc: fabric clock stopped");
    acc_valid_pct = 100;
    acc_ready_pct = 100;
    pipe_ready_pct = 100;
    pipe_delay_max = 50;
    acc_send = 1'b1;
    fab_cycles(100);
    fab_running = 1'b0;
    wait (!fab_clk);
    home_cycles(500);
    check(pending_q.size() == 0, "core finished its requests with the fabric clock stopped");
    fab_running = 1'b1;
    drain("stopped clock");
    $display("cdc: stopped clock: every request answered after the clock restarted");

    // Fabric resets
    set_ratio(180, "0.5");
    fabric_reset_in_traffic("fabric reset at ratio 0.5", 700, 1'b0);
    set_ratio(75, "1.2");
    fabric_reset_in_traffic("short fabric reset at ratio 1.2", 20, 1'b0);
    set_ratio(360, "0.25");
    fabric_reset_in_traffic("fabric reset at ratio 0.25", 2000, 1'b0);
    set_ratio(100, "0.9");
    fabric_reset_in_traffic("fabric reset with the clock stopped", 900, 1'b1);

    // Core reset alone
    set_ratio(90, "1.0");
    core_reset_in_traffic("core reset at ratio 1.0");

    // Port disabled in traffic
    $display("cdc: port disabled");
    acc_valid_pct = 100;
    acc_ready_pct = 100;
    acc_send = 1'b1;
    fab_cycles(100);
    regs_cdc_fab_enable = 1'b0;
    fab_cycles(6);
    begin
      longint unsigned accepted_before;
      accepted_before = accepted;
      fab_cycles(200);
      check(accepted == accepted_before, "request accepted while the port is disabled");
    end
    home_cycles(60);
    check(!cdc_regs_port_ready && (cdc_regs_reqs == '0), "disabled port reads idle");
    regs_cdc_fab_enable = 1'b1;
    drain("disabled port");

    // Fabric resets placed on a pointer's moving edge
    set_ratio(90, "1.0");
`ifdef CHA_RC_FIFO_BINARY_POINTER
    placed_reset_race(0, 0, "reset on a push edge, binary pointer split at 16 beside Gray 23");
    placed_reset_race(1, 0, "reset on a pop edge, binary pointer at 24 beside Gray 23");
`else
    placed_reset_race(0, 0, "reset on a push edge, write pointer left at 23");
    placed_reset_race(0, 1, "reset on a push edge, write pointer left at 24");
    placed_reset_race(1, 0, "reset on a pop edge, read pointer left at 23");
    placed_reset_race(1, 1, "reset on a pop edge, read pointer left at 24");
`endif

    $display("cdc: %0d requests accepted and %0d responses delivered in all", accepted, delivered);
    report_verdict(NAME);
    $finish;
  end

endmodule
