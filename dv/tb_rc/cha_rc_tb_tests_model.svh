// Region cache protocol model cases

  typedef enum int {
    PORT_REQ,
    PORT_GRANT,
    PORT_COMP,
    PORT_RECALL,
    PORT_ANSWER,
    PORT_ACK,
    PORT_DATA_OUT,
    PORT_EPOCH,
    PIPE_ENTER,
    PIPE_RESPONSE,
    ACC_ACCEPT,
    ACC_RESPONSE
  } port_event_e;

  typedef struct {
    longint unsigned cycle;
    port_event_e kind;
    cha_line_t line;
    int unsigned code;
    int unsigned id;
  } port_event_t;

  localparam int ANY = -1;

  bit watching;
  port_event_t port_events[$];
  cha_line_t txn_line[int unsigned];
  cha_line_t trk_line[int unsigned];
  cha_line_t tag_line[int unsigned];
  string line_names[cha_line_t];
  int unsigned model_run;
  int unsigned run_first_event;
  int unsigned run_records;

  function automatic void record(port_event_e kind, cha_line_t line, int unsigned code,
                                 int unsigned id);
    port_event_t entry;
    entry.cycle = cycle;
    entry.kind = kind;
    entry.line = line;
    entry.code = code;
    entry.id = id;
    port_events.push_back(entry);
  endfunction

  function automatic cha_line_t line_of(cha_line_t lines[int unsigned], int unsigned id);
    return lines.exists(id) ? lines[id] : '1;
  endfunction

  logic [RC_HOMES-1:0][EPOCH_W-1:0] epoch_seen;

  // Record the home port, the pipeline's side of the crossing and the accelerator port
  always @(posedge clk) begin
    if (watching && rst_n) begin
      for (int h = 0; h < RC_HOMES; h++) begin
        if (home_epoch[h] != epoch_seen[h]) record(PORT_EPOCH, '0, int'(home_epoch[h]), h);
        epoch_seen[h] = home_epoch[h];
        if (home_req_valid[h]) begin
          txn_line[int'(home_req[h].txn_id)] = home_req[h].addr[ADDR_W-1:OFFSET_W];
          record(PORT_REQ, home_req[h].addr[ADDR_W-1:OFFSET_W], int'(home_req[h].opcode),
                 int'(home_req[h].txn_id));
        end
        if (home_dat_in_valid[h] && home_dat_in_ready[h]) begin
          trk_line[int'(home_dat_in[h].trk_id)] = line_of(txn_line, int'(home_dat_in[h].txn_id));
          record(PORT_GRANT, line_of(txn_line, int'(home_dat_in[h].txn_id)),
                 int'(home_dat_in[h].beat) + (home_dat_in[h].error ? 2 : 0),
                 int'(home_dat_in[h].txn_id));
        end
        if (home_rsp_in_valid[h] && home_rsp_in_ready[h]) begin
          trk_line[int'(home_rsp_in[h].trk_id)] = line_of(txn_line, int'(home_rsp_in[h].txn_id));
          record(PORT_COMP, line_of(txn_line, int'(home_rsp_in[h].txn_id)),
                 int'(home_rsp_in[h].opcode), int'(home_rsp_in[h].txn_id));
        end
        if (home_snp_valid[h] && home_snp_ready[h]) begin
          trk_line[int'(home_snp[h].trk_id)] = home_snp[h].addr[ADDR_W-1:OFFSET_W];
          record(PORT_RECALL, home_snp[h].addr[ADDR_W-1:OFFSET_W], 0, int'(home_snp[h].trk_id));
        end
        if (home_rsp_out_valid[h] && home_rsp_out_ready[h])
          record((home_rsp_out[h].opcode == RSP_ACK) ? PORT_ACK : PORT_ANSWER, line_of(
                 trk_line, int'(home_rsp_out[h].trk_id)), int'(home_rsp_out[h].opcode),
                 int'(home_rsp_out[h].trk_id));
        if (home_dat_out_valid[h] && home_dat_out_ready[h])
          record(PORT_DATA_OUT, line_of(trk_line, int'(home_dat_out[h].trk_id)),
                 int'(home_dat_out[h].beat), int'(home_dat_out[h].trk_id));
      end
      if (u_dut.u_cha_rc_tb_probe.pipe_req_valid_i && u_dut.u_cha_rc_tb_probe.pipe_req_ready_i) begin
        tag_line[int'(u_dut.u_cha_rc_tb_probe.pipe_req_i.tag)] =
            rc_addr_line(u_dut.u_cha_rc_tb_probe.pipe_req_i.addr);
        record(PIPE_ENTER, rc_addr_line(u_dut.u_cha_rc_tb_probe.pipe_req_i.addr),
               int'(u_dut.u_cha_rc_tb_probe.pipe_req_i.opcode),
               int'(u_dut.u_cha_rc_tb_probe.pipe_req_i.tag));
      end
      if (u_dut.u_cha_rc_tb_probe.pipe_rsp_valid_i)
        record(PIPE_RESPONSE, line_of(tag_line, int'(u_dut.u_cha_rc_tb_probe.pipe_rsp_i.tag)),
               int'(u_dut.u_cha_rc_tb_probe.pipe_rsp_i.error),
               int'(u_dut.u_cha_rc_tb_probe.pipe_rsp_i.tag));
    end
  end

  always @(posedge fab_clk) begin
    if (watching && fab_rst_n) begin
      if (u_acc_if.req_valid && u_acc_if.req_ready)
        record(ACC_ACCEPT, rc_addr_line(u_acc_if.req.addr), int'(u_acc_if.req.opcode),
               int'(u_acc_if.req.tag));
      if (u_acc_if.rsp_valid && u_acc_if.rsp_ready)
        record(ACC_RESPONSE, line_of(tag_line, int'(u_acc_if.rsp.tag)), int'(u_acc_if.rsp.error),
               int'(u_acc_if.rsp.tag));
    end
  end

  function automatic string pick(bit condition, string when_set, string when_clear);
    return condition ? when_set : when_clear;
  endfunction

  function automatic string line_name(cha_line_t line);
    return line_names.exists(line) ? line_names[line] : $sformatf("0x%0h", line);
  endfunction

  function automatic string request_name(int unsigned code);
    cha_opcode_e opcode;
    opcode = cha_opcode_e'(code);
    return opcode.name();
  endfunction

  function automatic string response_name(int unsigned code);
    cha_rsp_op_e opcode;
    opcode = cha_rsp_op_e'(code);
    return opcode.name();
  endfunction

  function automatic string access_name(int unsigned code);
    return pick(code, "store", "load");
  endfunction

  function automatic string describe_event(port_event_t entry);
    string name;
    name = line_name(entry.line);
    case (entry.kind)
      PORT_REQ: begin
        return
            $sformatf("home port: %s %s txn_id 0x%02h", request_name(entry.code), name, entry.id);
      end
      PORT_GRANT: begin
        return $sformatf(
            "home port: %s beat %0d %s",
            pick(
                entry.code > 1, "error", "grant"
            ),
            entry.code % 2,
            name
        );
      end
      PORT_COMP: return $sformatf("home port: %s %s", response_name(entry.code), name);
      PORT_RECALL: return $sformatf("home port: recall %s taken", name);
      PORT_EPOCH: return $sformatf("home port: epoch %0d", entry.code);
      PORT_ANSWER, PORT_ACK: begin
        return $sformatf("home port: cache sends %s %s", response_name(entry.code), name);
      end
      PORT_DATA_OUT: return $sformatf("home port: cache sends data beat %0d %s", entry.code, name);
      PIPE_ENTER: begin
        return $sformatf("pipeline: takes %s %s tag %0d", access_name(entry.code), name, entry.id);
      end
      PIPE_RESPONSE: begin
        return $sformatf("pipeline: response tag %0d %s%s", entry.id, name,
                         pick(entry.code, " error", ""));
      end
      ACC_ACCEPT: begin
        return $sformatf("accelerator port: takes %s %s tag %0d", access_name(entry.code), name,
                         entry.id);
      end
      default: begin
        return $sformatf(
            "accelerator port: response tag %0d %s%s",
            entry.id,
            name,
            pick(
                entry.code, " error", ""
            )
        );
      end
    endcase
  endfunction

  // Search the events of the run from an index on
  function automatic int find_event(port_event_e kind, cha_line_t line, int code, int from);
    for (int i = from; i < port_events.size(); i++) begin
      if (port_events[i].kind == kind && port_events[i].line == line
          && (code == ANY || port_events[i].code == code))
        return i;
    end
    return -1;
  endfunction

  function automatic int unsigned count_events(port_event_e kind, cha_line_t line, int code,
                                               int from);
    int unsigned count = 0;
    for (int i = from; i < port_events.size(); i++) begin
      if (port_events[i].kind == kind && port_events[i].line == line
          && (code == ANY || port_events[i].code == code))
        count++;
    end
    return count;
  endfunction

  function automatic longint event_cycle(int index);
    return (index < 0) ? -1 : longint'(port_events[index].cycle);
  endfunction

  task automatic wait_event(port_event_e kind, cha_line_t line, int code, int from,
                            output int index, input string what);
    for (int i = 0; i < 5000; i++) begin
      index = find_event(kind, line, code, from);
      if (index >= 0) return;
      @(negedge clk);
    end
    fail($sformatf("run %0d: %s did not happen", model_run, what));
  endtask

  task automatic wait_grant_queued(int unsigned beats);
    for (int i = 0; i < 5000 && homes[0].dat_q.size() < beats; i++) @(negedge clk);
    if (homes[0].dat_q.size() < beats) fail($sformatf("run %0d: grants not queued", model_run));
  endtask

  task automatic wait_accepted(longint unsigned count);
    for (int i = 0; i < 5000 && scoreboard.accepted < count; i++) @(negedge clk);
    if (scoreboard.accepted < count) fail($sformatf("run %0d: request not taken", model_run));
  endtask

  // One home, fixed latencies, every message taken at once
  task automatic model_start();
    if (RC_HOMES != 1 || RC_WAYS != 2 || REGION_CREDITS != 2)
      $fatal(1, "test %s is written for the formal size (+define+CHA_FORMAL_SIZE)", test_name);
    start(1.0);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 12;
      homes[h].grant_max = 12;
      homes[h].comp_min  = 6;
      homes[h].comp_max  = 6;
    end
    agent.ready_per_mille = 1000;
    watching = 1;
  endtask

  // Lines A, B and C share set 0 and D and E set 1, new lines in every run
  function automatic cha_line_t case_line(int unsigned index);
    cha_line_t line;
    string names = "ABCDE";
    line = make_line(0, (index < 3) ? 0 : 1, 64'h100 + 16 * model_run + index);
    line_names[line] = names.substr(index, index);
    return line;
  endfunction

  task automatic begin_run(string what, int delay);
    model_run++;
    run_first_event = port_events.size();
    run_records = 0;
    line_names.delete();
    note($sformatf("run %0d: %s, delay %0d", model_run, what, delay));
  endtask

  task automatic wait_response(string what);
    drain(5000, what);
  endtask

  // Every request answered, the port events shown, the lines read back and recalled, and
  // nothing left in the cache or its error log
  task automatic end_run(cha_line_t lines[$]);
    logic [APB_DATA_W-1:0] value;
    drain(5000, $sformatf("run %0d", model_run));
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].credit_hold = 0;
      homes[h].fifo_hold = 0;
      homes[h].dat_hold = 0;
      homes[h].in_ready_per_mille = 1000;
    end
    settle_homes(5000);
    wait_cycles(10);
    for (int i = run_first_event; i < port_events.size(); i++)
      note($sformatf("  %0d %s", port_events[i].cycle, describe_event(port_events[i])));

    foreach (lines[i]) begin
      if (is_error_line(lines[i])) continue;
      send(ACC_LOAD, lines[i], 0);
      send(ACC_LOAD, lines[i], 1);
    end
    drain(5000, $sformatf("run %0d read back", model_run));
    recall_everything(5000);
    read_status(value);
    if ((value & STATUS_REQS) != 0)
      fail($sformatf("run %0d: FAB_STATUS 0x%08h, requests left in the cache", model_run, value));
    for (int h = 0; h < RC_HOMES; h++) begin
      apb.read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * h), value);
      if (value != 0)
        fail($sformatf(
             "run %0d: %0d lines of home %0d valid after recalling all", model_run, value, h));
    end
    apb.read(RC_REG_ERRLOG_STATUS, value);
    if (value[3:0] != run_records)
      fail($sformatf(
           "run %0d: %0d error log records, expected %0d", model_run, value[3:0], run_records));
    for (int i = 0; i < value[3:0]; i++) begin
      logic [APB_DATA_W-1:0] info;
      apb.read(RC_REG_ERRLOG_INFO, info);
      note($sformatf("  error log record code %0d id 0x%02h", info[27:24], info[7:0]));
      apb.write(RC_REG_ERRLOG_POP, 0);
    end
  endtask

  // The sweep must place its last stimulus on both sides of the reference event
  function automatic void check_straddle(string what, int offsets[$]);
    int low;
    int high;
    string shown;
    low   = offsets[0];
    high  = offsets[0];
    shown = "";
    foreach (offsets[i]) begin
      if (offsets[i] < low) low = offsets[i];
      if (offsets[i] > high) high = offsets[i];
      shown = {shown, $sformatf(" %0d", offsets[i])};
    end
    note($sformatf("race: %s, offsets in cycles:%s", what, shown));
    if (low >= 0 || high < 0)
      fail($sformatf(
           "the sweep did not cross the race: %s ranges from %0d to %0d cycles", what, low, high));
  endfunction

  function automatic int offset(int stimulus, int reference);
    if (stimulus < 0 || reference < 0) begin
      fail($sformatf("run %0d: an event of the race is missing", model_run));
      return 0;
    end
    return int'(port_events[stimulus].cycle) - int'(port_events[reference].cycle);
  endfunction

  // Present the last stimulus of a run delay cycles after the second beat of a grant. For a
  // negative delay the grant is held and released, and the stimulus placed around the release,
  // since the second beat follows the release by about two cycles.
  task automatic stimulus_around_grant(cha_line_t granted, int delay, int mark, bit by_recall,
                                       acc_txn_t txn, bit hold_fifo, output int stimulus);
    int index;
    int lead;
    if (delay < 0) begin
      wait_grant_queued(BEATS);
      if (hold_fifo) homes[0].fifo_hold = 1;
      lead = delay + 2;
      if (lead >= 0) begin
        homes[0].dat_hold = 0;
        wait_cycles(lead);
      end
      stimulus = port_events.size();
      if (by_recall) void'(homes[0].recall(txn.line));
      else agent.directed.push_back(txn);
      if (lead < 0) begin
        wait_cycles(-lead);
        homes[0].dat_hold = 0;
      end
    end else begin
      wait_event(PORT_GRANT, granted, 1, mark, index, "second grant beat");
      if (hold_fifo) homes[0].fifo_hold = 1;
      wait_cycles(delay);
      stimulus = port_events.size();
      if (by_recall) void'(homes[0].recall(txn.line));
      else agent.directed.push_back(txn);
    end
  endtask

  // A victim that is still in the cache cannot be fetched again: no read-own of A until A's
  // writeback or evict has completed, and then exactly one
  task automatic test_model_victim_wait();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    int mark;
    int stimulus;
    int index;
    int victim;
    int done;
    int offsets[$];
    int unsigned kept[2];
    model_start();
    for (int dirty = 0; dirty < 2; dirty++) begin
      for (int by_recall = 0; by_recall < 2; by_recall++) begin
        offsets.delete();
        kept = '{0, 0};
        for (int delay = by_recall ? -4 : -6; delay <= 8; delay++) begin
          begin_run(
              $sformatf(
              "%s A, %s", pick(dirty, "dirty", "clean"), pick(by_recall, "recall of A", "load of A")
              ), delay);
          a = case_line(0);
          b = case_line(1);
          c = case_line(2);
          send(dirty ? ACC_STORE : ACC_LOAD, a, 0, 32'hf0f0_ffff);
          wait_response("A");
          send(ACC_LOAD, b, 0);
          wait_response("B");
          settle_homes(2000);
          homes[0].dat_hold = delay < 0;
          mark = port_events.size();
          send(ACC_LOAD, c, 0);
          stimulus_around_grant(c, delay, mark, by_recall, request(ACC_LOAD, a, 0), by_recall,
                                stimulus);
          if (by_recall) begin
            wait_event(PORT_ANSWER, a, ANY, stimulus, index, "recall answer for A");
            homes[0].fifo_hold = 0;
          end
          wait_response("A after C");
          settle_homes(2000);

          // Outcome
          victim = find_event(PORT_REQ, a, dirty ? OP_WRITEBACK : OP_EVICT, mark);
          if (by_recall) begin
            index = find_event(PORT_ANSWER, a, ANY, stimulus);
            if (index >= 0 && port_events[index].code != (dirty ? RSP_SNP_ACK_DATA : RSP_SNP_ACK))
              fail($sformatf(
                   "run %0d: recall of %s A answered %s",
                   model_run,
                   pick(
                       dirty, "dirty", "clean"
                   ),
                   response_name(
                       port_events[index].code
                   )
                   ));
            if (count_events(PORT_ANSWER, a, ANY, stimulus) != 1)
              fail($sformatf(
                   "run %0d: recall of A answered %0d times",
                   model_run,
                   count_events(
                       PORT_ANSWER, a, ANY, stimulus
                   )
                   ));
            if (count_events(PORT_REQ, a, OP_READ_OWN, mark) != 0)
              fail($sformatf("run %0d: read-own of A without a request for it", model_run));
            kept[victim>=0]++;
            offsets.push_back(
                offset(
                find_event(PORT_RECALL, a, ANY, stimulus), find_event(PIPE_RESPONSE, c, ANY, mark)
                ));
          end else begin
            index = find_event(PORT_REQ, a, OP_READ_OWN, mark);
            if (victim < 0 && index >= 0)
              fail($sformatf("run %0d: read-own of A, which was never displaced", model_run));
            if (victim >= 0) begin
              done = dirty ? find_event(PORT_DATA_OUT, a, 1, victim) :
                  find_event(PORT_COMP, a, RSP_COMP, victim);
              if (count_events(PORT_REQ, a, OP_READ_OWN, mark) != 1)
                fail($sformatf(
                     "run %0d: %0d read-owns of A after it was displaced, expected 1",
                     model_run,
                     count_events(
                         PORT_REQ, a, OP_READ_OWN, mark
                     )
                     ));
              else if (done < 0 || index < done)
                fail($sformatf(
                     "run %0d: read-own of A at %0d while A's %s was still in the cache",
                     model_run,
                     event_cycle(
                         index
                     ),
                     pick(
                         dirty, "writeback", "evict"
                     )
                     ));
            end
            kept[victim>=0]++;
            offsets.push_back(
                offset(
                find_event(PIPE_ENTER, a, ANY, stimulus), find_event(PIPE_RESPONSE, c, ANY, mark)));
          end
          end_run('{a, b, c});
        end
        note($sformatf(
             "%s A, %s: A displaced in %0d runs, kept or taken first in %0d",
             pick(
                 dirty, "dirty", "clean"
             ),
             pick(
                 by_recall, "recall", "load"
             ),
             kept[1],
             kept[0]
             ));
        check_straddle($sformatf(
                       "%s against C's fill response, %s A",
                       pick(
                           by_recall, "recall of A taken", "load of A entering the pipeline"
                       ),
                       pick(
                           dirty, "dirty", "clean"
                       )
                       ), offsets);
        if (!by_recall && (kept[0] == 0 || kept[1] == 0))
          fail("the load of A did not meet both sides of C's fill");
      end
    end
  endtask

  // A load one cycle behind the fill of its line sees the new tag
  task automatic test_model_fill_tag_bypass();
    cha_line_t a;
    int mark;
    int stimulus;
    int index;
    int offsets[$];
    model_start();
    for (int delay = -6; delay <= 6; delay++) begin
      begin_run("second load of A after A's grant", delay);
      a = case_line(0);
      homes[0].dat_hold = delay < 0;
      mark = port_events.size();
      send(ACC_LOAD, a, 0);
      stimulus_around_grant(a, delay, mark, 0, request(ACC_LOAD, a, 1), 0, stimulus);
      wait_response("both loads of A");
      settle_homes(2000);
      if (count_events(PORT_REQ, a, OP_READ_OWN, mark) != 1)
        fail($sformatf(
             "run %0d: %0d read-owns of A, expected 1",
             model_run,
             count_events(
                 PORT_REQ, a, OP_READ_OWN, mark
             )
             ));
      offsets.push_back(
          offset(find_event(PIPE_ENTER, a, ANY, stimulus), find_event(PIPE_RESPONSE, a, ANY, mark)
          ));
      end_run('{a});
    end
    check_straddle("second load entering the pipeline against the first load's response", offsets);
  endtask

  // A partial store's merge followed at once by a load, a recall or a victim read of its line
  task automatic test_model_merge_then_load();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    int mark;
    int store;
    int stimulus;
    int index;
    int gaps[$];
    int offsets[$];
    model_start();

    // Load behind the store
    for (int gap = 0; gap <= 3; gap++) begin
      begin_run("partial store to A, then a load of A", gap);
      a = case_line(0);
      send(ACC_LOAD, a, 0);
      wait_response("A");
      mark = port_events.size();
      send(ACC_STORE, a, 0, 32'h0ff0_f00f);
      if (gap != 0) begin
        wait_accepted(scoreboard.accepted + 1);
        wait_fab_cycles(gap - 1);
      end
      send(ACC_LOAD, a, 0);
      wait_response("store and load of A");
      store = find_event(PIPE_ENTER, a, ACC_STORE, mark);
      gaps.push_back(offset(find_event(PIPE_ENTER, a, ACC_LOAD, mark), store));
      end_run('{a});
    end
    index = -1;
    foreach (gaps[i]) if (gaps[i] == 1) index = i;
    note($sformatf(
         "race: the load entered the pipeline right behind the store in run %0d of %0d",
         index + 1,
         gaps.size()
         ));
    if (index < 0) fail("the load never entered the pipeline right behind the store");

    // Recall behind the store
    for (int delay = -4; delay <= 6; delay++) begin
      begin_run("partial store to A, then a recall of A", delay);
      a = case_line(0);
      send(ACC_STORE, a, 1, 32'hffff_0000);
      wait_response("A");
      settle_homes(2000);
      mark = port_events.size();
      stimulus = mark;
      if (delay < 0) begin
        void'(homes[0].recall(a));
        wait_cycles(-delay);
        send(ACC_STORE, a, 0, 32'h00ff_f0f0);
      end else begin
        send(ACC_STORE, a, 0, 32'h00ff_f0f0);
        wait_event(ACC_ACCEPT, a, ANY, mark, index, "store to A taken");
        wait_cycles(delay);
        stimulus = port_events.size();
        void'(homes[0].recall(a));
      end
      wait_response("store to A");
      settle_homes(2000);
      index = find_event(PORT_ANSWER, a, ANY, stimulus);
      if (index < 0 || port_events[index].code != RSP_SNP_ACK_DATA)
        fail($sformatf("run %0d: recall of the stored A not answered with data", model_run));
      offsets.push_back(
          offset(
          find_event(PORT_RECALL, a, ANY, stimulus), find_event(PIPE_ENTER, a, ACC_STORE, mark)));
      end_run('{a});
    end
    check_straddle("recall taken against the store entering the pipeline", offsets);

    // Victim read behind the store. With two ways the stored line is the most recently used,
    // so a load of B runs between the store and the fill of C that displaces A.
    offsets.delete();
    for (int delay = 0; delay <= 6; delay++) begin
      begin_run("partial store to A and a load of B, then the fill of C", delay);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      send(ACC_LOAD, a, 0);
      wait_response("A");
      send(ACC_LOAD, b, 0);
      wait_response("B");
      homes[0].dat_hold = 1;
      mark = port_events.size();
      send(ACC_LOAD, c, 0);
      wait_grant_queued(BEATS);
      send(ACC_STORE, a, 0, 32'hf00f_0ff0);
      send(ACC_LOAD, b, 1);
      wait_event(ACC_ACCEPT, a, ANY, mark, index, "store to A taken");
      wait_cycles(delay);
      homes[0].dat_hold = 0;
      wait_response("C");
      settle_homes(2000);
      index =
          offset(find_event(PIPE_RESPONSE, c, ANY, mark), find_event(PIPE_RESPONSE, a, ANY, mark));
      if (find_event(PORT_REQ, a, OP_WRITEBACK, mark) >= 0) offsets.push_back(index);
      end_run('{a, b, c});
    end
    gaps.delete();
    foreach (offsets[i]) if (offsets[i] <= 2) gaps.push_back(offsets[i]);
    note($sformatf(
         "race: C's fill responded %0d cycles after the store in the closest of %0d runs that wrote A back",
         gaps.size() ? gaps[0] : -1,
         offsets.size()
         ));
    if (gaps.size() == 0)
      fail("the fill that displaced A never ran right behind the store and the load of B");
  endtask

  // Waiters of a miss entry replay in order ahead of a newer request to the line
  task automatic test_model_replay_ahead_of_new();
    cha_line_t a;
    int mark;
    int stimulus;
    int index;
    int offsets[$];
    int store;
    int waiters;
    model_start();
    for (int sweep = 0; sweep < 4; sweep++) begin
      store = sweep % 2;
      waiters = (sweep < 2) ? 2 : 3;
      offsets.delete();
      for (int delay = -6; delay <= 6; delay++) begin
        begin_run($sformatf("%0d loads of A waiting, then a %s of A", waiters,
                            pick(store, "store", "load")), delay);
        a = case_line(0);
        homes[0].dat_hold = delay < 0;
        mark = port_events.size();
        send(ACC_LOAD, a, 0);
        send(ACC_LOAD, a, 1);
        if (waiters > 2) send(ACC_LOAD, a, 0);
        stimulus_around_grant(a, delay, mark, 0, request(
                              store ? ACC_STORE : ACC_LOAD, a, 1, 32'hffff_ffff), 0, stimulus);
        wait_response("requests of A");
        if (count_events(PORT_REQ, a, OP_READ_OWN, mark) != 1)
          fail($sformatf(
               "run %0d: %0d read-owns of A, expected 1",
               model_run,
               count_events(
                   PORT_REQ, a, OP_READ_OWN, mark
               )
               ));
        offsets.push_back(
            offset(find_event(PIPE_ENTER, a, ANY, stimulus), find_event(PIPE_RESPONSE, a, ANY, mark)
            ));
        end_run('{a});
      end
      check_straddle(
          $sformatf(
          "%s entering the pipeline against the fill's response, %0d loads waiting",
          pick(store, "store", pick(waiters > 2, "fourth load", "third load")), waiters
          ), offsets);
    end
  endtask

  // Fill the set with A and B, take both credits with C and D, so A's victim cannot be sent
  task automatic displace_without_credits(cha_line_t a, cha_line_t b, cha_line_t c, cha_line_t d,
                                          bit dirty, output int mark);
    send(dirty ? ACC_STORE : ACC_LOAD, a, 0, 32'h0000_ffff);
    wait_response("A");
    send(ACC_LOAD, b, 0);
    wait_response("B");
    settle_homes(2000);
    wait_cycles(REGION_CREDITS + 4);
    homes[0].credit_hold = 1;
    mark = port_events.size();
    send(ACC_LOAD, c, 0);
    send(ACC_LOAD, d, 0);
    wait_response("C and D");
    wait_cycles(20);
  endtask

  // A recall of a victim whose writeback or evict is still in the cache
  task automatic test_model_recall_unsent_writeback();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t d;
    int mark;
    int stimulus;
    int index;
    int victim;
    int offsets[$];
    int unsigned sent[2];
    model_start();

    // Credits stopped, dirty then clean
    for (int dirty = 1; dirty >= 0; dirty--) begin
      begin_run($sformatf(
                "%s A displaced with the credits stopped, then a recall of A",
                pick(
                    dirty, "dirty", "clean"
                )
                ), 0);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      d = case_line(3);
      displace_without_credits(a, b, c, d, dirty, mark);
      if (find_event(PORT_REQ, a, ANY, mark) >= 0)
        fail($sformatf("run %0d: A's victim was sent without a credit", model_run));
      stimulus = port_events.size();
      void'(homes[0].recall(a));
      wait_event(PORT_ANSWER, a, ANY, stimulus, index, "recall answer for A");
      if (port_events[index].code != (dirty ? RSP_SNP_ACK_DATA : RSP_SNP_ACK))
        fail($sformatf(
             "run %0d: recall of %s A answered %s",
             model_run,
             pick(
                 dirty, "dirty", "clean"
             ),
             response_name(
                 port_events[index].code
             )
             ));
      wait_cycles(20);
      homes[0].credit_hold = 0;
      wait_cycles(100);
      settle_homes(2000);
      if (find_event(PORT_REQ, a, ANY, mark) >= 0)
        fail($sformatf(
             "run %0d: %s of A sent after the recall took it",
             model_run,
             request_name(
                 port_events[find_event(PORT_REQ, a, ANY, mark)].code
             )
             ));
      end_run('{a, b, c, d});
    end

    // Credits running and the recall swept after C's grant. The home takes the recall ahead of
    // a writeback it has not yet read from its FIFO.
    sent = '{0, 0};
    for (int delay = -4; delay <= 6; delay++) begin
      begin_run("dirty A displaced with credits, then a recall of A", delay);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      send(ACC_STORE, a, 1, 32'hff00_ff00);
      wait_response("A");
      send(ACC_LOAD, b, 0);
      wait_response("B");
      settle_homes(2000);
      homes[0].dat_hold = delay < 0;
      mark = port_events.size();
      send(ACC_LOAD, c, 0);
      stimulus_around_grant(c, delay, mark, 1, request(ACC_LOAD, a, 0), 1, stimulus);
      wait_event(PORT_ANSWER, a, ANY, stimulus, index, "recall answer for A");
      if (port_events[index].code != RSP_SNP_ACK_DATA)
        fail($sformatf(
             "run %0d: recall of dirty A answered %s",
             model_run,
             response_name(
                 port_events[index].code
             )
             ));
      homes[0].fifo_hold = 0;
      wait_response("C");
      settle_homes(2000);
      victim = find_event(PORT_REQ, a, OP_WRITEBACK, mark);
      if (victim >= 0 && find_event(PORT_COMP, a, RSP_COMP_DATAREQ, victim) >= 0)
        fail($sformatf(
             "run %0d: A's writeback was answered with a data request after the recall", model_run
             ));
      sent[victim>=0]++;
      offsets.push_back(
          offset(find_event(PORT_RECALL, a, ANY, stimulus), find_event(PIPE_RESPONSE, c, ANY, mark)
          ));
      end_run('{a, b, c});
    end
    note($sformatf(
         "A's writeback sent before the recall in %0d runs, never sent in %0d", sent[1], sent[0]));
    check_straddle("recall taken against C's fill response", offsets);
  endtask

  // A writeback entry that frees in the cycle a new miss of its line looks it up
  task automatic test_model_free_in_allocation_cycle();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t d;
    int mark;
    int stimulus;
    int index;
    int answer;
    int offsets[$];
    model_start();

    // The recall cancels the unsent evict
    for (int delay = -3; delay <= 8; delay++) begin
      begin_run("clean A held as an unsent evict, recall of A, then a load of A", delay);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      d = case_line(3);
      displace_without_credits(a, b, c, d, 0, mark);
      stimulus = port_events.size();
      if (delay < 0) begin
        send(ACC_LOAD, a, 0);
        wait_cycles(-delay);
        void'(homes[0].recall(a));
      end else begin
        void'(homes[0].recall(a));
        wait_cycles(delay);
        send(ACC_LOAD, a, 0);
      end
      wait_event(PORT_ANSWER, a, ANY, stimulus, answer, "recall answer for A");
      if (port_events[answer].code != RSP_SNP_ACK)
        fail($sformatf(
             "run %0d: recall of clean A answered %s",
             model_run,
             response_name(
                 port_events[answer].code
             )
             ));
      wait_cycles(40);
      homes[0].credit_hold = 0;
      wait_response("load of A");
      settle_homes(2000);
      if (find_event(PORT_REQ, a, OP_EVICT, mark) >= 0)
        fail($sformatf("run %0d: evict of A sent after the recall took it", model_run));
      if (count_events(PORT_REQ, a, OP_READ_OWN, stimulus) != 1)
        fail($sformatf(
             "run %0d: %0d read-owns of A after the recall, expected 1",
             model_run,
             count_events(
                 PORT_REQ, a, OP_READ_OWN, stimulus
             )
             ));
      offsets.push_back(offset(find_event(PIPE_ENTER, a, ANY, stimulus), answer));
      end_run('{a, b, c, d});
    end
    check_straddle("load of A entering the pipeline against the recall answer", offsets);

    // The evict is sent and its completion is timed around the load
    offsets.delete();
    for (int delay = -3; delay <= 6; delay++) begin
      begin_run("clean A evicted, its completion timed around a load of A", delay);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      homes[0].comp_min = 1;
      homes[0].comp_max = 1;
      send(ACC_LOAD, a, 0);
      wait_response("A");
      send(ACC_LOAD, b, 0);
      wait_response("B");
      settle_homes(2000);
      mark = port_events.size();
      send(ACC_LOAD, c, 0);
      wait_event(PORT_GRANT, c, 1, mark, index, "second grant beat of C");
      homes[0].fifo_hold = 1;
      wait_event(PORT_REQ, a, OP_EVICT, mark, index, "evict of A");
      wait_response("C");
      stimulus = port_events.size();
      if (delay < 0) begin
        homes[0].fifo_hold = 0;
        wait_cycles(-delay);
        send(ACC_LOAD, a, 0);
      end else begin
        send(ACC_LOAD, a, 0);
        wait_event(ACC_ACCEPT, a, ANY, stimulus, index, "load of A taken");
        wait_cycles(delay);
        homes[0].fifo_hold = 0;
      end
      wait_response("load of A");
      settle_homes(2000);
      index = find_event(PORT_COMP, a, RSP_COMP, mark);
      if (count_events(PORT_REQ, a, OP_READ_OWN, stimulus) != 1)
        fail($sformatf(
             "run %0d: %0d read-owns of A after the evict, expected 1",
             model_run,
             count_events(
                 PORT_REQ, a, OP_READ_OWN, stimulus
             )
             ));
      else if (index < 0 || find_event(PORT_REQ, a, OP_READ_OWN, stimulus) < index)
        fail($sformatf("run %0d: read-own of A before its evict completed", model_run));
      offsets.push_back(offset(find_event(PIPE_ENTER, a, ANY, stimulus), index));
      homes[0].comp_min = 6;
      homes[0].comp_max = 6;
      end_run('{a, b, c});
    end
    check_straddle("load of A entering the pipeline against the evict's completion", offsets);
  endtask

  // Recall answers hold the outbound port while a fill's acknowledge waits behind them
  task automatic test_model_ack_behind_recall_answers();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t d;
    cha_line_t e;
    int mark;
    int index;
    int ack;
    int request;
    int fill;
    int unsigned fill_first;
    model_start();
    fill_first = 0;
    for (int hold = 4; hold <= 12; hold++) begin
      begin_run("recalls of A and B answered while C's acknowledge waits", hold);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      d = case_line(3);
      e = case_line(4);
      send(ACC_STORE, a, 0, 32'hffff_ffff);
      wait_response("A");
      send(ACC_LOAD, b, 0);
      wait_response("B");
      settle_homes(2000);
      homes[0].dat_hold = 1;
      mark = port_events.size();
      send(ACC_LOAD, c, 0);
      wait_grant_queued(BEATS);
      homes[0].in_ready_per_mille = 0;
      void'(homes[0].recall(a));
      void'(homes[0].recall(b));
      wait_event(PORT_RECALL, b, ANY, mark, index, "recall of B taken");
      homes[0].dat_hold = 0;
      wait_event(PORT_GRANT, c, 1, mark, index, "second grant beat of C");
      send(ACC_LOAD, d, 0);
      send(ACC_LOAD, e, 0);
      wait_cycles(hold);
      homes[0].in_ready_per_mille = 1000;
      wait_response("C, D and E");
      settle_homes(2000);

      request = find_event(PORT_REQ, c, OP_READ_OWN, mark);
      ack = find_event(PORT_ACK, c, ANY, mark);
      fill = find_event(PIPE_RESPONSE, c, ANY, mark);
      if (count_events(PORT_ACK, c, ANY, mark) != 1)
        fail($sformatf(
             "run %0d: %0d acknowledges of C, expected 1",
             model_run,
             count_events(
                 PORT_ACK, c, ANY, mark
             )
             ));
      if (count_events(
              PORT_ANSWER, a, ANY, mark
          ) != 1 || count_events(
              PORT_ANSWER, b, ANY, mark
          ) != 1)
        fail($sformatf("run %0d: recalls of A and B not answered once each", model_run));
      else if (ack < find_event(
              PORT_ANSWER, a, ANY, mark
          ) || ack < find_event(
              PORT_ANSWER, b, ANY, mark
          ))
        fail($sformatf("run %0d: C's acknowledge left ahead of a recall answer", model_run));
      for (int i = request + 1; i < ack && request >= 0; i++)
      if (port_events[i].kind == PORT_REQ && port_events[i].code == OP_READ_OWN
            && port_events[i].id == port_events[request].id)
        fail($sformatf(
             "run %0d: C's miss entry sent a read-own for %s before C's acknowledge",
             model_run,
             line_name(
                 port_events[i].line
             )
             ));
      if (fill >= 0 && fill < ack) fill_first++;
      end_run('{a, b, c, d, e});
    end
    note($sformatf(
         "race: C's fill finished before its acknowledge left in %0d of 9 runs", fill_first));
    if (fill_first == 0) fail("the fill never finished ahead of its acknowledge");
  endtask

  // Fills and recalls take turns, so a recall waits behind at most one fill
  task automatic test_model_recall_between_fills();
    cha_line_t a;
    cha_line_t b;
    int mark;
    int stimulus;
    int index;
    int unsigned before_fill;
    model_start();
    before_fill = 0;
    for (int delay = 0; delay <= 4; delay++) begin
      begin_run("grants of A and B together, recall of A after A's acknowledge", delay);
      a = case_line(0);
      b = case_line(1);
      homes[0].dat_hold = 1;
      mark = port_events.size();
      send(ACC_LOAD, a, 0);
      send(ACC_LOAD, b, 0);
      wait_grant_queued(2 * BEATS);
      homes[0].dat_hold = 0;
      wait_event(PORT_ACK, a, ANY, mark, index, "acknowledge of A");
      wait_cycles(delay);
      stimulus = port_events.size();
      homes[0].recall_latency_max = 0;
      void'(homes[0].recall(a));
      wait_response("A and B");
      settle_homes(2000);
      if (homes[0].recall_latency_max > 12)
        fail($sformatf(
             "run %0d: recall answered %0d cycles after it was taken, target 12",
             model_run,
             homes[0].recall_latency_max
             ));
      note($sformatf("  recall answered %0d cycles after it was taken", homes[0].recall_latency_max
           ));
      if (find_event(
              PORT_RECALL, a, ANY, stimulus
          ) >= 0 && find_event(
              PORT_RECALL, a, ANY, stimulus
          ) < find_event(
              PIPE_RESPONSE, b, ANY, mark
          ))
        before_fill++;
      end_run('{a, b});
    end
    note($sformatf("race: recall taken before B's fill finished in %0d of 5 runs", before_fill));
    if (before_fill == 0) fail("the recall never waited on B's fill");
  endtask

  // A recall that finds a filled miss entry is served after its fill
  task automatic test_model_recall_meets_fill();
    cha_line_t a;
    cha_line_t b;
    int mark;
    int stimulus;
    int index;
    int answer;
    int store;
    int closest;
    int unsigned before_fill;
    model_start();
    closest = 1000;
    before_fill = 0;
    for (int delay = 0; delay <= 6; delay++) begin
      begin_run("store to A waiting on its fill, recall of A and B after their acknowledges",
                delay);
      a = case_line(0);
      b = case_line(1);
      homes[0].dat_hold = 1;
      mark = port_events.size();
      stimulus = mark;
      send(ACC_LOAD, b, 0);
      send(ACC_STORE, a, 0, 32'h0f0f_0f0f);
      wait_grant_queued(2 * BEATS);
      homes[0].recall_after_ack = delay;
      homes[0].dat_hold = 0;
      wait_response("A and B");
      settle_homes(2000);
      homes[0].recall_after_ack = -1;
      answer = find_event(PORT_ANSWER, a, ANY, stimulus);
      store = find_event(PIPE_RESPONSE, a, ANY, mark);
      if (answer < 0 || port_events[answer].code != RSP_SNP_ACK_DATA)
        fail($sformatf("run %0d: recall of A not answered with data", model_run));
      else if (store < 0 || store > answer)
        fail($sformatf("run %0d: recall of A answered before the store completed", model_run));
      index = offset(find_event(PORT_RECALL, a, ANY, stimulus), store);
      if (index < closest) closest = index;
      if (index < 0) before_fill++;
      end_run('{a, b});
    end
    note($sformatf(
         "race: recall taken before A's fill finished in %0d of 7 runs, closest %0d cycles after the fill's response",
         before_fill,
         closest
         ));
  endtask

  // A recall answered by a writeback entry while a miss of its line waits for that entry
  task automatic test_model_recall_writeback_with_miss();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t d;
    int mark;
    int stimulus;
    int index;
    int answer;
    int completion;
    model_start();
    for (int sent = 0; sent < 2; sent++) begin
      begin_run($sformatf(
                "dirty A in a writeback entry %s, a load of A waiting, recall of A",
                pick(
                    sent, "sent", "unsent"
                )
                ), 0);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      d = case_line(3);
      if (sent) begin
        send(ACC_STORE, a, 0, 32'hffff_f00f);
        wait_response("A");
        send(ACC_LOAD, b, 0);
        wait_response("B");
        settle_homes(2000);
        mark = port_events.size();
        send(ACC_LOAD, c, 0);
        wait_event(PORT_GRANT, c, 1, mark, index, "second grant beat of C");
        homes[0].fifo_hold = 1;
        wait_event(PORT_REQ, a, OP_WRITEBACK, mark, index, "writeback of A");
        wait_response("C");
      end else begin
        displace_without_credits(a, b, c, d, 1, mark);
      end
      send(ACC_LOAD, a, 0);
      wait_cycles(30);
      stimulus = port_events.size();
      void'(homes[0].recall(a));
      wait_event(PORT_ANSWER, a, ANY, stimulus, answer, "recall answer for A");
      if (port_events[answer].code != RSP_SNP_ACK_DATA)
        fail($sformatf(
             "run %0d: recall of dirty A answered %s",
             model_run,
             response_name(
                 port_events[answer].code
             )
             ));
      wait_cycles(20);
      homes[0].fifo_hold   = 0;
      homes[0].credit_hold = 0;
      wait_response("load of A");
      settle_homes(2000);
      index = find_event(PORT_REQ, a, OP_READ_OWN, stimulus);
      completion = find_event(PORT_COMP, a, ANY, answer);
      if (count_events(PORT_REQ, a, OP_READ_OWN, mark) != 1 || index < answer)
        fail($sformatf(
             "run %0d: %0d read-owns of A, expected 1 after the recall answer",
             model_run,
             count_events(
                 PORT_REQ, a, OP_READ_OWN, mark
             )
             ));
      if (!sent && find_event(PORT_REQ, a, OP_WRITEBACK, mark) >= 0)
        fail($sformatf("run %0d: writeback of A sent after the recall took it", model_run));
      if (sent && (completion < 0 || port_events[completion].code != RSP_COMP || index < completion))
        fail($sformatf(
             "run %0d: expected A's stale completion after the answer and before the read-own",
             model_run
             ));
      end_run('{a, b, c, d});
    end
  endtask

  // An error answer ends every request waiting on the miss entry
  task automatic test_model_error_answer_waiters();
    cha_line_t a;
    int mark;
    longint unsigned errors_before;
    logic [APB_DATA_W-1:0] value;
    model_start();
    begin_run("load, store and load of a line the home refuses", 0);
    a = error_line(0, 3);
    line_names[a] = "A";
    errors_before = scoreboard.error_responses;
    mark = port_events.size();
    send(ACC_LOAD, a, 0);
    send(ACC_STORE, a, 1, 32'hffff_ffff);
    send(ACC_LOAD, a, 1);
    wait_response("requests of A");
    settle_homes(2000);
    if (scoreboard.error_responses - errors_before != 3)
      fail($sformatf("%0d error responses, expected 3", scoreboard.error_responses - errors_before
           ));
    if (count_events(PORT_ACK, a, ANY, mark) != 0) fail("acknowledge sent for an error answer");
    apb.read(RC_REG_LINES_VALID, value);
    if (value != 0) fail($sformatf("%0d lines valid after an error answer", value));
    send(ACC_LOAD, a, 0);
    wait_response("later load of A");
    settle_homes(2000);
    if (count_events(PORT_REQ, a, OP_READ_OWN, mark) != 2)
      fail($sformatf("%0d read-owns of A, expected 2", count_events(PORT_REQ, a, OP_READ_OWN, mark)
           ));
    if (scoreboard.error_responses - errors_before != 4)
      fail("the later load of A did not get its error response");
    wait_cycles(8);
    apb.read(RC_REG_ERRLOG_INFO, value);
    if (value[27:24] != RC_ERR_ANSWER)
      fail($sformatf("ERRLOG_INFO 0x%08h, expected an error answer", value));
    run_records = 2;
    end_run('{a});
  endtask

  function automatic void expect_error(cha_line_t line);
    cha_rc_line record;
    record = ref_model.get(line);
    foreach (record.pending[i]) begin
      record.pending[i].lenient = 1;
      scoreboard.outstanding[record.pending[i].tag].lenient = 1;
    end
  endfunction

  // Every read-own sent from an index on has its acknowledge
  function automatic void check_acks(cha_line_t lines[$], int from);
    int unsigned requests;
    int unsigned acks;
    foreach (lines[i]) begin
      requests = count_events(PORT_REQ, lines[i], OP_READ_OWN, from);
      acks = count_events(PORT_ACK, lines[i], ANY, from);
      if (requests != acks)
        fail($sformatf(
             "run %0d: %0d read-owns of %s after the abort, %0d acknowledged",
             model_run,
             requests,
             line_name(
                 lines[i]
             ),
             acks
             ));
    end
  endfunction

  // Abort of a failed home while both miss entries wait on it and two more requests wait for a
  // free entry. By a new epoch, the two in the entries end with errors and the others are served
  // in the new epoch. By HOME_CMD, the others take the entries and wait without a credit, and
  // the new epoch that follows ends them too.
  task automatic test_abort_waiting_for_entry();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t d;
    int mark;
    longint unsigned errors_before;
    logic [APB_DATA_W-1:0] status;
    string what;
    model_start();
    for (int by_epoch = 1; by_epoch >= 0; by_epoch--) begin
      what = pick(by_epoch, "a new epoch", "HOME_CMD");
      begin_run($sformatf("abort by %s with two requests waiting for a miss entry", what), 0);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      d = case_line(3);
      homes[0].fail_now();
      wait_cycles(4);
      send(ACC_LOAD, a, 0);
      send(ACC_STORE, b, 0, 32'h00ff_00ff);
      send(ACC_LOAD, c, 0);
      send(ACC_STORE, d, 1, 32'hffff_0000);
      wait_cycles(200);
      if (scoreboard.outstanding.size() != 4)
        fail($sformatf(
             "%0d requests wait on the failed home, expected 4", scoreboard.outstanding.size()));
      errors_before = scoreboard.error_responses;
      expect_error(a);
      expect_error(b);
      if (by_epoch) begin
        mark = port_events.size();
        homes[0].enable();
      end else begin
        apb.write(RC_REG_HOME_CMD, 32'h1);
        wait_cycles(20);
        apb.read(RC_REG_ERRLOG_STATUS, status);
        note($sformatf("  %0d error log records after HOME_CMD", status[3:0]));
        expect_error(c);
        expect_error(d);
        mark = port_events.size();
        homes[0].enable();
      end
      drain(3000, "requests after the abort");
      settle_homes(3000);
      if (scoreboard.error_responses - errors_before != (by_epoch ? 2 : 4))
        fail($sformatf(
             "run %0d: %0d error responses, expected %0d",
             model_run,
             scoreboard.error_responses - errors_before,
             by_epoch ? 2 : 4
             ));
      check_acks('{a, b, c, d}, mark);
      run_records = by_epoch ? 1 : 2;
      end_run('{a, b, c, d});
    end
  endtask

  // Two fills picked back to back, each completing a second load of its line. With four tags
  // the hit variant drops the second load of B, so that D has a tag while the fills run.
  task automatic test_model_two_fills_two_loads();
    cha_line_t a;
    cha_line_t b;
    cha_line_t d;
    int mark;
    int index;
    int stimulus;
    int loads_of_b;
    int offsets[$];
    model_start();
    for (int delay = -1; delay <= 6; delay++) begin
      begin_run(pick(delay < 0, "loads of A, B, A and B, grants together",
                     "loads of A, B and A, grants together, then a hit to D"), delay);
      a = case_line(0);
      b = case_line(1);
      d = case_line(3);
      loads_of_b = (delay < 0) ? 2 : 1;
      if (delay >= 0) begin
        send(ACC_LOAD, d, 0);
        wait_response("D");
        settle_homes(2000);
      end
      homes[0].dat_hold = 1;
      mark = port_events.size();
      send(ACC_LOAD, a, 0);
      send(ACC_LOAD, b, 0);
      send(ACC_LOAD, a, 0);
      if (delay < 0) send(ACC_LOAD, b, 0);
      wait_grant_queued(2 * BEATS);
      wait_cycles(20);
      homes[0].dat_hold = 0;
      stimulus = mark;
      if (delay >= 0) begin
        wait_event(PORT_GRANT, a, 1, mark, index, "second grant beat of A");
        wait_cycles(delay);
        stimulus = port_events.size();
        send(ACC_LOAD, d, 0);
      end
      wait_response("loads of A and B");
      settle_homes(2000);

      // One read-own per line and every load answered
      for (int i = 0; i < 2; i++) begin
        cha_line_t line;
        line = i ? b : a;
        if (count_events(PORT_REQ, line, OP_READ_OWN, mark) != 1)
          fail($sformatf("run %0d: %0d read-owns of %s, expected 1", model_run,
                         count_events(PORT_REQ, line, OP_READ_OWN, mark), line_name(line)));
        if (count_events(ACC_RESPONSE, line, ANY, mark) != (i ? loads_of_b : 2))
          fail($sformatf("run %0d: %0d responses for %s, expected %0d", model_run,
                         count_events(ACC_RESPONSE, line, ANY, mark), line_name(line),
                         i ? loads_of_b : 2));
      end
      if (delay >= 0)
        offsets.push_back(offset(find_event(PIPE_ENTER, d, ANY, stimulus),
                                 find_event(PIPE_RESPONSE, b, ANY, mark)));
      end_run('{a, b, d});
    end
    check_straddle("hit to D entering the pipeline against B's fill response", offsets);
  endtask

  // A fill finds a writeback entry reserved for its victim
  task automatic test_model_reservation_wait();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t x;
    cha_line_t y;
    int mark;
    int index;
    int completion;
    int request_y;
    model_start();
    begin_run("dirty A written back and held, then loads of X and Y in the same set", 0);
    a = case_line(0);
    b = case_line(1);
    c = case_line(2);
    x = make_line(0, 0, 64'h100 + 16 * model_run + 5);
    y = make_line(0, 0, 64'h100 + 16 * model_run + 6);
    line_names[x] = "X";
    line_names[y] = "Y";
    send(ACC_STORE, a, 0, 32'hff0f_f0ff);
    wait_response("A");
    send(ACC_LOAD, b, 0);
    wait_response("B");
    settle_homes(2000);

    // Hold A's writeback in the home, so its entry stays taken
    mark = port_events.size();
    send(ACC_LOAD, c, 0);
    wait_event(PORT_GRANT, c, 1, mark, index, "second grant beat of C");
    homes[0].fifo_hold = 1;
    wait_event(PORT_REQ, a, OP_WRITEBACK, mark, index, "writeback of A");
    wait_response("C");
    send(ACC_LOAD, x, 0);
    send(ACC_LOAD, y, 0);
    wait_cycles(60);
    note($sformatf("  with A's writeback held: %0d read-owns of X, %0d of Y",
                   count_events(PORT_REQ, x, OP_READ_OWN, mark),
                   count_events(PORT_REQ, y, OP_READ_OWN, mark)));
    if (count_events(PORT_REQ, x, OP_READ_OWN, mark) + count_events(PORT_REQ, y, OP_READ_OWN, mark)
        > 1)
      fail($sformatf("run %0d: both X and Y sent a read-own with one writeback entry free",
                     model_run));
    homes[0].fifo_hold = 0;
    wait_response("X and Y");
    settle_homes(2000);

    // The second read-own follows A's completion
    completion = find_event(PORT_COMP, a, ANY, mark);
    request_y = find_event(PORT_REQ, x, OP_READ_OWN, mark);
    if (find_event(PORT_REQ, y, OP_READ_OWN, mark) > request_y)
      request_y = find_event(PORT_REQ, y, OP_READ_OWN, mark);
    if (count_events(PORT_REQ, x, OP_READ_OWN, mark) != 1
        || count_events(PORT_REQ, y, OP_READ_OWN, mark) != 1)
      fail($sformatf("run %0d: expected one read-own each of X and Y", model_run));
    else if (completion < 0 || request_y < completion)
      fail($sformatf("run %0d: second read-own at %0d, before A's writeback completed at %0d",
                     model_run, event_cycle(request_y), event_cycle(completion)));
    note($sformatf("race: second read-own %0d cycles after A's writeback completion",
                   offset(request_y, completion)));
    end_run('{a, b, c, x, y});
  endtask

  // A waiting load that finds its line recalled misses again from the same entry. The recall
  // can only follow the acknowledge, so the test checks the outcome at every delay and reports
  // how close the recall came to the last replay.
  task automatic test_model_replay_misses_again();
    cha_line_t a;
    int mark;
    int index;
    int first;
    int second;
    int ack;
    int answer;
    int unsigned before_replay;
    int waiters;
    int last;
    int closest;
    model_start();
    before_replay = 0;
    closest = 1000;
    for (int delay = 0; delay <= 13; delay++) begin
      waiters = (delay > 6) ? 3 : 2;
      begin_run($sformatf(
                "store and %0d loads of A before the grant, recall of A after the acknowledge",
                waiters), delay % 7);
      a = case_line(0);
      homes[0].dat_hold = 1;
      mark = port_events.size();
      send(ACC_STORE, a, 0, 32'h00ff_ff00);
      send(ACC_LOAD, a, 0);
      send(ACC_LOAD, a, 1);
      if (waiters > 2) send(ACC_LOAD, a, 0);
      wait_grant_queued(BEATS);
      homes[0].recall_after_ack = delay % 7;
      homes[0].dat_hold = 0;
      wait_response("requests of A");
      settle_homes(2000);
      homes[0].recall_after_ack = -1;

      // Answer with data, then at most one new read-own from the same entry
      answer = find_event(PORT_ANSWER, a, ANY, mark);
      ack = find_event(PORT_ACK, a, ANY, mark);
      first = find_event(PORT_REQ, a, OP_READ_OWN, mark);
      second = (first < 0) ? -1 : find_event(PORT_REQ, a, OP_READ_OWN, first + 1);
      if (answer < 0 || port_events[answer].code != RSP_SNP_ACK_DATA)
        fail($sformatf("run %0d: recall of A not answered with data", model_run));
      if (count_events(PORT_REQ, a, OP_READ_OWN, mark) > 2)
        fail($sformatf("run %0d: %0d read-owns of A, expected at most 2", model_run,
                       count_events(PORT_REQ, a, OP_READ_OWN, mark)));
      if (second >= 0) begin
        if (second < ack)
          fail($sformatf("run %0d: second read-own of A before A's acknowledge", model_run));
        if (port_events[second].id != port_events[first].id)
          note($sformatf("  second read-own of A with txn_id 0x%02h, first 0x%02h",
                         port_events[second].id, port_events[first].id));
        before_replay++;
      end
      last = -1;
      for (int i = mark; i < answer && answer >= 0; i++)
        if (port_events[i].kind == PIPE_RESPONSE && port_events[i].line == a) last = i;
      index = offset(find_event(PORT_RECALL, a, ANY, mark), last);
      if (index < closest) closest = index;
      note($sformatf("  recall taken %0d cycles from the last response of A ahead of its answer, %s",
                     index, pick(second >= 0, "a second read-own", "no second read-own")));
      end_run('{a});
    end
    note($sformatf(
         "race: the recall came before a waiting load replayed in %0d of 14 runs, closest %0d cycles from the last replay",
         before_replay, closest));
  endtask

  // Requests that find both miss entries busy park and retry in order. The four tags leave no
  // room for the case's load of A that joins A's entry.
  task automatic test_model_parked_retry();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    int mark;
    model_start();
    for (int hold = 0; hold <= 4; hold++) begin
      begin_run("grants of A and B held, loads of C and C, then the grants", hold);
      a = case_line(0);
      b = case_line(1);
      c = case_line(2);
      homes[0].dat_hold = 1;
      mark = port_events.size();
      send(ACC_LOAD, a, 0);
      send(ACC_LOAD, b, 0);
      wait_grant_queued(2 * BEATS);
      send(ACC_LOAD, c, 0);
      send(ACC_LOAD, c, 1);
      wait_accepted(scoreboard.accepted + 2);
      wait_cycles(20 + hold);
      homes[0].dat_hold = 0;
      wait_response("loads of A, B and C");
      settle_homes(2000);
      for (int i = 0; i < 3; i++) begin
        cha_line_t line;
        line = (i == 0) ? a : ((i == 1) ? b : c);
        if (count_events(PORT_REQ, line, OP_READ_OWN, mark) != 1)
          fail($sformatf("run %0d: %0d read-owns of %s, expected 1", model_run,
                         count_events(PORT_REQ, line, OP_READ_OWN, mark), line_name(line)));
      end
      if (count_events(ACC_RESPONSE, c, ANY, mark) != 2)
        fail($sformatf("run %0d: %0d responses for C, expected 2", model_run,
                       count_events(ACC_RESPONSE, c, ANY, mark)));
      end_run('{a, b, c});
    end
  endtask

  task automatic run_model_test(string name, output bit found);
    found = 1;
    case (name)
      "rc_model_victim_wait": test_model_victim_wait();
      "rc_model_two_fills_two_loads": test_model_two_fills_two_loads();
      "rc_model_reservation_wait": test_model_reservation_wait();
      "rc_model_replay_misses_again": test_model_replay_misses_again();
      "rc_model_parked_retry": test_model_parked_retry();
      "rc_model_fill_tag_bypass": test_model_fill_tag_bypass();
      "rc_model_merge_then_load": test_model_merge_then_load();
      "rc_model_replay_ahead_of_new": test_model_replay_ahead_of_new();
      "rc_model_recall_unsent_writeback": test_model_recall_unsent_writeback();
      "rc_model_free_in_allocation_cycle": test_model_free_in_allocation_cycle();
      "rc_model_ack_behind_recall_answers": test_model_ack_behind_recall_answers();
      "rc_model_recall_between_fills": test_model_recall_between_fills();
      "rc_model_recall_meets_fill": test_model_recall_meets_fill();
      "rc_model_recall_writeback_with_miss": test_model_recall_writeback_with_miss();
      "rc_model_error_answer_waiters": test_model_error_answer_waiters();
      "rc_abort_waiting_for_entry": test_abort_waiting_for_entry();
      default: found = 0;
    endcase
  endtask
