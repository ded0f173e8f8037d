// Directed case language

  function automatic longint unsigned parse_number(string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") return text.substr(2, text.len() - 1).atohex();
    return text.atoi();
  endfunction

  // Line state as the case files spell it
  function automatic string agent_state(int agent, cha_line_t line);
    if (agent == HOST_PORT) begin
      case (host.state_of(
          line
      ))
        HOST_I:  return "I";
        HOST_S:  return "S";
        HOST_E:  return "E";
        default: return "M";
      endcase
    end
    case (region[agent].state_of(
        line
    ))
      OWN_I: return "I";
      OWN_CLEAN: return "C";
      default: return "D";
    endcase
  endfunction

  // Failures inside a case are found by polling IRQ_STATUS, since a case does not say when
  bit case_running;
  bit watcher_rearm;
  logic [NUM_REGIONS-1:0] watcher_failed;

  // A failed region owes and is owed nothing; its model is reloaded empty
  task automatic handle_case_failure(int unsigned r, longint unsigned earliest);
    watcher_failed[r] = 1;
    ref_model.region_failed(r, earliest);
    ref_model.set_hung(r, 0);
    u_monitor.set_region_active(r, 0);
    region[r].fail_region();
  endtask

  task automatic failure_watcher();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] enables;
    longint unsigned seen_at;
    while (case_running && error_count == 0) begin
      // Watch the failed bits of the regions still alive through the interrupt, whose
      // rise is at most 2 cycles after the failure
      enables = '0;
      for (int r = 0; r < NUM_REGIONS; r++) if (!watcher_failed[r]) enables[4+r] = 1'b1;
      u_apb.write(12'h024, enables);
      tick(3);
      watcher_rearm = 0;
      while (case_running && !watcher_rearm && irq !== 1'b1 && error_count == 0) tick();
      if (!case_running || watcher_rearm || !rst_n) continue;
      seen_at = cycle;
      u_apb.read(12'h020, status);
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (status[4+r] && !watcher_failed[r]) begin
          note($sformatf(
               "region %0d failed by cycle %0d; its requests and holds are dropped", r, seen_at));
          handle_case_failure(r, seen_at - 3);
        end
      end
    end
  endtask

  // A request sent with its own epoch and no credit, which the home must drop
  task automatic send_stale_request(int unsigned r, cha_req_t req);
    region[r].forced_q.push_back(req);
  endtask

  // Register offsets by the names of the register map; region registers as rN.NAME
  function automatic int register_address(string name);
    int region;
    string field;
    case (name)
      "ID": return 'h000;
      "CONFIG": return 'h004;
      "TIMEOUT": return 'h010;
      "WALK_LIMIT": return 'h014;
      "IRQ_STATUS": return 'h020;
      "IRQ_ENABLE": return 'h024;
      "ERRLOG_STATUS": return 'h030;
      "ERRLOG_INFO": return 'h034;
      "ERRLOG_ADDR_LO": return 'h038;
      "ERRLOG_ADDR_HI": return 'h03c;
      "DROP_UNEXPECTED": return 'h044;
      default: ;
    endcase
    if (name.len() < 4 || name.getc(0) != "r" || name.getc(2) != ".") return -1;
    region = int'(name.getc(1)) - int'("0");
    if (region < 0 || region >= NUM_REGIONS) return -1;
    field = name.substr(3, name.len() - 1);
    case (field)
      "STATE": return 'h100 + 'h40 * region;
      "WIN_ENABLE": return 'h128 + 'h40 * region;
      "CREDITS": return 'h12c + 'h40 * region;
      "DROP_STALE": return 'h130 + 'h40 * region;
      "DROP_ISOLATED": return 'h134 + 'h40 * region;
      "DROP_CREDIT": return 'h138 + 'h40 * region;
      "CREDIT_COUNT": return 'h13c + 'h40 * region;
      default: return -1;
    endcase
  endfunction

  // Poll a region's STATE until it reads the named state; isolation or failure ends what
  // the reference model expects of the region
  task automatic wait_region_state_named(int unsigned r, string name, int line_number);
    cha_region_state_e want;
    logic [APB_DATA_W-1:0] state;
    int unsigned waited;
    case (name)
      "isolated": want = REGION_ISOLATED;
      "active": want = REGION_ACTIVE;
      "quiescing": want = REGION_QUIESCING;
      "failed": want = REGION_FAILED;
      default: begin
        fail($sformatf("case line %0d: unknown region state %s", line_number, name));
        return;
      end
    endcase
    waited = 0;
    u_apb.read(u_apb.region_reg(r, 12'h000), state);
    while (state[1:0] != want && waited < IDLE_LIMIT && error_count == 0) begin
      tick(4);
      waited += 8;
      u_apb.read(u_apb.region_reg(r, 12'h000), state);
    end
    if (state[1:0] != want) begin
      fail($sformatf(
           "case line %0d: hang, region %0d not %s after %0d cycles", line_number, r, name, waited
           ));
      return;
    end
    if (want == REGION_FAILED && !watcher_failed[r]) handle_case_failure(r, 0);
    if (want == REGION_ISOLATED || want == REGION_FAILED) u_monitor.set_region_active(r, 0);
  endtask

  // Check the poison that memory holds for a line: none, or every word after a write
  function automatic void expect_memory_line(cha_line_t line, bit poisoned, int line_number);
    line_poison_t poison;
    int unsigned  writes;
    poison = mem_read_poison(line);
    writes = mem_writes.exists(line) ? mem_writes[line] : 0;
    note($sformatf(
         "case line %0d: memory line 0x%0h poison %b, written %0d times",
         line_number,
         line,
         poison,
         writes
         ));
    if (poisoned && (poison != '1 || writes == 0))
      fail($sformatf(
           "case line %0d: memory line 0x%0h poison %b, expected written all poisoned",
           line_number,
           line,
           poison
           ));
    if (!poisoned && poison != '0)
      fail($sformatf(
           "case line %0d: memory line 0x%0h poison %b, expected clean", line_number, line, poison
           ));
  endfunction

  // Agent number of a case-file word: regions by number, the host as HOST_PORT, else -1
  function automatic int parse_agent(string word);
    int number;
    if (word == "host") return HOST_PORT;
    if (word.len() != 2 || word.getc(0) != "r") return -1;
    number = int'(word.getc(1)) - int'("0");
    if (number < 0 || number >= NUM_REGIONS) return -1;
    return number;
  endfunction

  function automatic bit agent_busy(int agent, cha_line_t line);
    if (agent == HOST_PORT) return host.busy(line);
    return region[agent].busy(line);
  endfunction

  task automatic run_case(string name);
    int unsigned commands;
    cha_req_t stray;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] mask;
    string dirs[$];
    string path;
    string text;
    string words[8];
    int count;
    int fd;
    int line_number;
    cha_line_t names[string];
    int agent;
    int unsigned waited;
    string why;
    bit ok;
    answer_kind_e kind;
    cha_opcode_e opcode;
    if ($value$plusargs("case_dir=%s", path)) dirs.push_back(path);
    dirs.push_back("dv/tests/cases");
    dirs.push_back("../dv/tests/cases");
    dirs.push_back("../../dv/tests/cases");
    dirs.push_back("../../../dv/tests/cases");
    fd = 0;
    foreach (dirs[i]) begin
      if (fd == 0) begin
        path = {dirs[i], "/", name, ".case"};
        fd   = $fopen(path, "r");
      end
    end
    if (fd == 0) begin
      fail($sformatf("case file %s.case not found", name));
      return;
    end
    note($sformatf("running case %s", path));
    start();
    quiet_knobs();
    case_running   = 1;
    watcher_failed = '0;
    fork
      failure_watcher();
    join_none
    line_number = 0;
    commands = 0;
    while (!$feof(
        fd
    ) && error_count == 0) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      line_number++;
      for (int i = 0; i < text.len(); i++) begin
        if (text.getc(i) == "#") begin
          text = text.substr(0, i - 1);
          break;
        end
      end
      foreach (words[i]) words[i] = "";
      count = $sscanf(
          text,
          "%s %s %s %s %s %s %s %s",
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7]
      );

      // Count the words found; some simulators return -1 once the line runs out of words
      count = 0;
      foreach (words[i]) if (words[i] != "") count = i + 1;
      if (count == 0) continue;
      commands++;
      why   = "";
      agent = parse_agent(words[0]);
      if (words[0] == "line") begin
        names[words[1]] = line_at(parse_number(words[2]));
      end else if (words[0] == "enable") begin
        for (int i = 1; i < count; i++) begin
          // A re-enabled region is watched again, from a cleared failed bit
          agent = words[i].atoi();
          if (agent < NUM_REGIONS && watcher_failed[agent]) begin
            u_apb.write(12'h020, 32'h1 << (4 + agent));
            watcher_failed[agent] = 0;
            watcher_rearm = 1;
          end
          // A region enabled after a failure is a new accelerator: nothing held, nothing queued
          if (agent < NUM_REGIONS && region[agent].failed) begin
            region[agent].reset();
            for (int k = 0; k < NUM_KINDS; k++) region[agent].hold[k] = 0;
          end
          enable_region(agent);
        end
      end else if (words[0] == "wait") begin
        tick(words[1].atoi());
      end else if (words[0] == "wait_idle") begin
        wait_idle($sformatf("case line %0d", line_number));
      end else if (words[0] == "reset") begin
        watcher_failed = '0;
        apply_reset(10);
        wait_filter_clear();
        watcher_rearm = 1;
      end else if (words[0] == "timeout") begin
        u_apb.write(12'h010, words[1].atoi());
      end else if (words[0] == "walk_limit") begin
        u_apb.write(12'h014, words[1].atoi());
      end else if (words[0] == "read_reg" || words[0] == "expect_reg") begin
        if (register_address(words[1]) < 0) why = $sformatf("unknown register %s", words[1]);
        else begin
          u_apb.read(12'(register_address(words[1])), value);
          note($sformatf("case line %0d: %s reads 0x%08h", line_number, words[1], value));
          mask = (count > 3) ? 32'(parse_number(words[3])) : '1;
          if (words[0] == "expect_reg" && (value & mask) != (32'(parse_number(words[2])) & mask))
            fail($sformatf(
                 "case line %0d: %s reads 0x%08h, expected 0x%08h",
                 line_number,
                 words[1],
                 value,
                 32'(parse_number(
                     words[2]
                 ))
                 ));
        end
      end else if (words[0] == "quiesce") begin
        agent = words[1].atoi();
        if (words[1].len() == 0 || agent >= NUM_REGIONS) why = "bad region";
        else u_apb.write(u_apb.region_reg(agent, 12'h004), 32'h1);
      end else if (words[0] == "wait_region") begin
        agent = words[1].atoi();
        if (words[1].len() == 0 || agent >= NUM_REGIONS) why = "bad region";
        else wait_region_state_named(agent, words[2], line_number);
      end else if (words[0] == "mem") begin
        if (words[1] == "read_latency") u_memory.read_latency = words[2].atoi();
        else if (words[1] == "write_latency") u_memory.write_latency = words[2].atoi();
        else if (words[1] == "rresp_error" && names.exists(words[2]))
          u_memory.inject_rresp_beats[names[words[2]]] = BEATS'(1) << words[3].atoi();
        else if (words[1] == "bresp_error" && names.exists(words[2]))
          u_memory.inject_bresp[names[words[2]]] = 1;
        else if ((words[1] == "stall" || words[1] == "unstall") && words[2] == "writes") begin
          u_memory.aw_ready_pct = (words[1] == "stall") ? 0 : 100;
          u_memory.w_ready_pct  = (words[1] == "stall") ? 0 : 100;
        end else if ((words[1] == "stall" || words[1] == "unstall") && words[2] == "reads")
          u_memory.ar_ready_pct = (words[1] == "stall") ? 0 : 100;
        else if (words[1] == "expect" && names.exists(words[2]) &&
                 (words[3] == "clean" || words[3] == "poisoned"))
          expect_memory_line(names[words[2]], words[3] == "poisoned", line_number);
        else why = "unknown memory knob or line";
      end else if (words[0] == "wait_snoop" || words[0] == "wait_state") begin
        agent = parse_agent(words[1]);
        if (agent < 0 || !names.exists(words[2])) why = "bad agent or line";
        else begin
          waited = 0;
          ok = 0;
          while (!ok && waited < IDLE_LIMIT && error_count == 0) begin
            if (words[0] == "wait_snoop") begin
              ok = (agent == HOST_PORT) ? host.snoops_seen.exists(names[words[2]]) :
                  region[agent].snoops_seen.exists(names[words[2]]);
            end else begin
              ok = !agent_busy(agent, names[words[2]]) &&
                  agent_state(agent, names[words[2]]) == words[3];
            end
            if (!ok) begin
              tick();
              waited++;
            end
          end
          if (!ok && error_count == 0)
            fail($sformatf(
                 "case line %0d: hang, %s not reached after %0d cycles",
                 line_number,
                 words[0],
                 waited
                 ));
        end
      end else if (agent >= 0) begin
        kind = KIND_SNOOP;
        if (words[2] == "data") kind = KIND_DATA;
        else if (words[2] == "ack") kind = KIND_ACK;
        if ((words[1] == "hold" || words[1] == "release") && words[2] == "response") begin
          if (agent == HOST_PORT) host.rsp_ready_pct = (words[1] == "hold") ? 0 : 100;
          else region[agent].rsp_ready_pct = (words[1] == "hold") ? 0 : 100;
        end else if (words[1] == "stall" || words[1] == "unstall") begin
          if (words[2] == "data") begin
            if (agent == HOST_PORT) host.dat_ready_pct = (words[1] == "stall") ? 0 : 100;
            else region[agent].dat_ready_pct = (words[1] == "stall") ? 0 : 100;
          end else if (words[2] != "snoop") why = "only snoops and data can be stalled";
          else if (agent == HOST_PORT) host.snp_ready_pct = (words[1] == "stall") ? 0 : 100;
          else region[agent].snp_ready_pct = (words[1] == "stall") ? 0 : 100;
        end else if (words[1] == "hold" || words[1] == "release") begin
          if (agent == HOST_PORT) host.set_hold(kind, words[1] == "hold");
          else begin
            // A region holding answers may time out, so a grant of its line may come lost
            region[agent].set_hold(kind, words[1] == "hold");
            ref_model.set_hung(agent,
                               region[agent].hold[KIND_SNOOP] ||
                                          region[agent].hold[KIND_DATA] ||
                                          region[agent].hold[KIND_ACK]);
          end
        end else if (words[1] == "stale") begin
          if (agent == HOST_PORT) why = "only regions carry an epoch";
          else if (words[2] == "req") begin
            if (!names.exists(words[3])) why = $sformatf("line %s not named", words[3]);
            else begin
              stray = '0;
              stray.opcode = OP_READ_OWN;
              stray.txn_id = 8'd250;
              stray.addr = addr_of(names[words[3]]);
              stray.epoch = cha_epoch_t'(words[4].atoi());
              send_stale_request(agent, stray);
            end
          end else if (words[2] == "rsp")
            region[agent].push_stale_rsp(cha_epoch_t'(words[3].atoi()));
          else if (words[2] == "dat") region[agent].push_stale_dat(cha_epoch_t'(words[3].atoi()));
          else why = "stale needs req, rsp or dat";
        end else if (words[1] == "duplicate" && words[2] == "beat") begin
          // The copy is dropped by the home, so the reference model takes it as unexpected
          if (agent == HOST_PORT) why = "only regions send a duplicate beat";
          else begin
            region[agent].duplicate_beats++;
            ref_model.unexpected_allowed++;
          end
        end else if (words[1] == "delay") begin
          if (agent == HOST_PORT) begin
            host.delay_min[kind] = words[3].atoi();
            host.delay_max[kind] = words[3].atoi();
          end else begin
            region[agent].delay_min[kind] = words[3].atoi();
            region[agent].delay_max[kind] = words[3].atoi();
          end
        end else if (!names.exists(words[2])) begin
          why = $sformatf("line %s not named", words[2]);
        end else if (words[1] == "store") begin
          ok = (agent == HOST_PORT) ? host.store(names[words[2]]) :
              region[agent].store(names[words[2]]);
          if (!ok) why = "store to a line not held Unique or Owned";
        end else begin
          opcode = OP_NONE;
          if (words[1] == "rs") opcode = OP_READ_SHARED;
          else if (words[1] == "ru") opcode = OP_READ_UNIQUE;
          else if (words[1] == "cu") opcode = OP_CLEAN_UNIQUE;
          else if (words[1] == "wb") opcode = OP_WRITEBACK;
          else if (words[1] == "ev") opcode = OP_EVICT;
          else if (words[1] == "ro") opcode = OP_READ_OWN;
          else if (words[1] == "wp") opcode = OP_WRITE_PARTIAL;
          if (opcode == OP_NONE) why = $sformatf("unknown command %s", words[1]);
          else if (agent == HOST_PORT) void'(host.issue(opcode, names[words[2]], why));
          else void'(region[agent].issue(opcode, names[words[2]], why));
        end
      end else begin
        why = $sformatf("unknown command %s", words[0]);
      end
      if (why != "") fail($sformatf("case %s line %0d: %s", name, line_number, why));
    end
    $fclose(fd);
    case_running = 0;
    tick(8);
    if (commands == 0) fail($sformatf("case file %s holds no command", path));
    note($sformatf("%0d case commands run", commands));
    flush_and_compare();
  endtask
