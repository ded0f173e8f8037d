// Test plan cover points

module cha_coverage
  import cha_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host port
    input logic     host_req_valid_i,
    input logic     host_req_ready_o,
    input cha_req_t host_req_i,
    input logic     host_rsp_in_valid_i,
    input logic     host_rsp_in_ready_o,
    input cha_rsp_t host_rsp_in_i,
    input logic     host_rsp_out_valid_o,
    input logic     host_rsp_out_ready_i,
    input cha_rsp_t host_rsp_out_o,
    input logic     host_dat_in_valid_i,
    input logic     host_dat_in_ready_o,
    input cha_dat_t host_dat_in_i,
    input logic     host_dat_out_valid_o,
    input logic     host_dat_out_ready_i,
    input cha_dat_t host_dat_out_o,

    // Region ports
    input logic     [NUM_REGIONS-1:0]              region_req_valid_i,
    input cha_req_t [NUM_REGIONS-1:0]              region_req_i,
    input logic     [NUM_REGIONS-1:0]              region_credit_o,
    input logic     [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch_o,
    input logic     [NUM_REGIONS-1:0]              region_rsp_in_valid_i,
    input logic     [NUM_REGIONS-1:0]              region_rsp_in_ready_o,
    input cha_rsp_t [NUM_REGIONS-1:0]              region_rsp_in_i,
    input logic     [NUM_REGIONS-1:0]              region_rsp_out_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_rsp_out_ready_i,
    input cha_rsp_t [NUM_REGIONS-1:0]              region_rsp_out_o,
    input logic     [NUM_REGIONS-1:0]              region_dat_in_valid_i,
    input logic     [NUM_REGIONS-1:0]              region_dat_in_ready_o,
    input cha_dat_t [NUM_REGIONS-1:0]              region_dat_in_i,
    input logic     [NUM_REGIONS-1:0]              region_dat_out_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_dat_out_ready_i,
    input cha_dat_t [NUM_REGIONS-1:0]              region_dat_out_o,

    // AXI5 memory manager
    input logic       axi_ar_valid_o,
    input logic       axi_ar_ready_i,
    input logic       axi_r_valid_i,
    input logic       axi_r_ready_o,
    input cha_axi_r_t axi_r_i,
    input logic       axi_b_valid_i,
    input logic       axi_b_ready_o,
    input cha_axi_b_t axi_b_i,

    // APB4
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pready_o,
    input logic apb_pslverr_o,

    // Units, between each other
    input cha_region_state_e [NUM_REGIONS-1:0] rcm_state,
    input logic              [NUM_REGIONS-1:0] rcm_walk_join,
    input logic                                sf_trk_dec_valid_c6,
    input cha_decision_t                       sf_trk_dec_c6,
    input logic                                sf_trk_vic_valid_c6,
    input logic                                trk_sf_vic_free_valid_q,
    input logic              [  ERR_LANES-1:0] err_valid,
    input cha_err_rec_t      [  ERR_LANES-1:0] err_rec
);

  localparam int unsigned ANSWER_W = 3;
  localparam int unsigned REQ_KEY_W = PORT_W + TXN_ID_W;
  localparam int unsigned SNP_KEY_W = PORT_W + TXN_ID_W;
  localparam int unsigned NEAR_CYCLES = 4;

  // Answer kinds seen at a port
  typedef enum logic [ANSWER_W-1:0] {
    ANSWER_DATA       = 3'd0,
    ANSWER_DATA_ERROR = 3'd1,
    ANSWER_COMP_GRANT = 3'd2,
    ANSWER_DATAREQ    = 3'd3,
    ANSWER_COMP_NONE  = 3'd4,
    ANSWER_COMP_ERROR = 3'd5
  } answer_e;

  // Port view, one element a port, the host last
  logic     [NUM_PORTS-1:0] req_take;
  cha_req_t [NUM_PORTS-1:0] req;
  logic     [NUM_PORTS-1:0] rsp_in_take;
  cha_rsp_t [NUM_PORTS-1:0] rsp_in;
  logic     [NUM_PORTS-1:0] rsp_out_take;
  cha_rsp_t [NUM_PORTS-1:0] rsp_out;
  logic     [NUM_PORTS-1:0] dat_in_take;
  cha_dat_t [NUM_PORTS-1:0] dat_in;
  logic     [NUM_PORTS-1:0] dat_out_take;
  cha_dat_t [NUM_PORTS-1:0] dat_out;

  assign req_take = {host_req_valid_i && host_req_ready_o, region_req_valid_i};
  assign req = {host_req_i, region_req_i};
  assign rsp_in_take = {
    host_rsp_in_valid_i && host_rsp_in_ready_o, region_rsp_in_valid_i & region_rsp_in_ready_o
  };
  assign rsp_in = {host_rsp_in_i, region_rsp_in_i};
  assign rsp_out_take = {
    host_rsp_out_valid_o && host_rsp_out_ready_i, region_rsp_out_valid_o & region_rsp_out_ready_i
  };
  assign rsp_out = {host_rsp_out_o, region_rsp_out_o};
  assign dat_in_take = {
    host_dat_in_valid_i && host_dat_in_ready_o, region_dat_in_valid_i & region_dat_in_ready_o
  };
  assign dat_in = {host_dat_in_i, region_dat_in_i};
  assign dat_out_take = {
    host_dat_out_valid_o && host_dat_out_ready_i, region_dat_out_valid_o & region_dat_out_ready_i
  };
  assign dat_out = {host_dat_out_o, region_dat_out_o};

  // Sampled values
  int unsigned       sample_answer;
  cha_grant_e        sample_grant;
  logic              sample_host;
  logic              sample_with_data;
  int unsigned       sample_position;
  int unsigned       sample_snoop;
  int unsigned       sample_bytes;
  int unsigned       sample_depth;
  int unsigned       sample_ports;
  int unsigned       sample_credits;
  int unsigned       sample_epoch_step;
  int unsigned       sample_state_step;
  int unsigned       sample_reads;
  logic              sample_interleave;
  int unsigned       sample_poison_words;
  logic        [1:0] sample_mem_error;
  int unsigned       sample_victims;
  int unsigned       sample_alloc_waits;
  cha_err_e          sample_err_code;
  logic              sample_join_mid_pass;
  logic              sample_pslverr;

  covergroup cg_host_answer;
    cp_answer: coverpoint sample_answer {
      bins read_shared_data = {OP_READ_SHARED * 8 + ANSWER_DATA};
      bins read_shared_error = {OP_READ_SHARED * 8 + ANSWER_DATA_ERROR};
      bins read_unique_data = {OP_READ_UNIQUE * 8 + ANSWER_DATA};
      bins read_unique_error = {OP_READ_UNIQUE * 8 + ANSWER_DATA_ERROR};
      bins clean_unique_comp = {OP_CLEAN_UNIQUE * 8 + ANSWER_COMP_GRANT};
      bins clean_unique_data = {OP_CLEAN_UNIQUE * 8 + ANSWER_DATA};
      bins clean_unique_error = {OP_CLEAN_UNIQUE * 8 + ANSWER_COMP_ERROR};
      bins writeback_datareq = {OP_WRITEBACK * 8 + ANSWER_DATAREQ};
      bins writeback_stale = {OP_WRITEBACK * 8 + ANSWER_COMP_NONE};
      bins writeback_error = {OP_WRITEBACK * 8 + ANSWER_COMP_ERROR};
      bins evict_comp = {OP_EVICT * 8 + ANSWER_COMP_NONE};
      bins evict_error = {OP_EVICT * 8 + ANSWER_COMP_ERROR};
      bins region_opcode_error = {
        {OP_READ_OWN, ANSWER_DATA_ERROR}, {OP_WRITE_PARTIAL, ANSWER_COMP_ERROR}
      };
    }
  endgroup

  covergroup cg_host_grant;
    cp_grant: coverpoint sample_grant {
      bins granted_shared = {GRANT_SHARED}; bins granted_unique = {GRANT_UNIQUE};
    }
  endgroup

  covergroup cg_region_answer;
    cp_answer: coverpoint sample_answer {
      bins read_own_data = {OP_READ_OWN * 8 + ANSWER_DATA};
      bins read_own_error = {OP_READ_OWN * 8 + ANSWER_DATA_ERROR};
      bins writeback_datareq = {OP_WRITEBACK * 8 + ANSWER_DATAREQ};
      bins writeback_stale = {OP_WRITEBACK * 8 + ANSWER_COMP_NONE};
      bins writeback_error = {OP_WRITEBACK * 8 + ANSWER_COMP_ERROR};
      bins evict_comp = {OP_EVICT * 8 + ANSWER_COMP_NONE};
      bins evict_error = {OP_EVICT * 8 + ANSWER_COMP_ERROR};
      bins write_partial_datareq = {OP_WRITE_PARTIAL * 8 + ANSWER_DATAREQ};
      bins write_partial_error = {OP_WRITE_PARTIAL * 8 + ANSWER_COMP_ERROR};
      bins host_opcode_error = {OP_READ_SHARED * 8 + ANSWER_DATA_ERROR, OP_READ_UNIQUE * 8 + ANSWER_DATA_ERROR};
    }
  endgroup

  covergroup cg_write_partial_bytes;
    cp_bytes: coverpoint sample_bytes {
      bins none = {0}; bins some = {[1 : BE_W - 1]}; bins all = {BE_W};
    }
  endgroup

  // Position counts the data beats of the answer that arrived before it
  covergroup cg_snoop_answer;
    cp_answer: coverpoint sample_snoop {
      bins host_no_data = {8};
      bins host_data_before_beats = {12};
      bins host_data_between_beats = {13};
      bins host_data_after_beats = {14};
      bins region_no_data = {0};
      bins region_data_before_beats = {4};
      bins region_data_between_beats = {5};
      bins region_data_after_beats = {6};
    }
  endgroup

  covergroup cg_credit;
    cp_credits: coverpoint sample_credits {
      bins last_of_all = {1}; bins first_of_all = {REGION_CREDITS};
    }
  endgroup

  covergroup cg_epoch;
    cp_step: coverpoint sample_epoch_step {
      bins zero_to_one = {1};
      bins one_to_two = {6};
      bins two_to_three = {11};
      bins three_to_zero = {12};
    }
  endgroup

  covergroup cg_region_state;
    cp_step: coverpoint sample_state_step {
      bins enable = {REGION_ISOLATED * 4 + REGION_ACTIVE};
      bins quiesce = {REGION_ACTIVE * 4 + REGION_QUIESCING};
      bins isolate = {REGION_QUIESCING * 4 + REGION_ISOLATED};
      bins fail_active = {REGION_ACTIVE * 4 + REGION_FAILED};
      bins fail_quiescing = {REGION_QUIESCING * 4 + REGION_FAILED};
      bins enable_after_failure = {REGION_FAILED * 4 + REGION_ACTIVE};
    }
  endgroup

  covergroup cg_walk_join;
    cp_join: coverpoint sample_join_mid_pass {bins alone = {1'b0}; bins mid_pass = {1'b1};}
  endgroup

  covergroup cg_line_order;
    cp_depth: coverpoint sample_depth {
      bins one = {1};
      bins two_to_four = {[2 : 4]};
      bins five_to_seven = {[5 : 7]};
      bins eight_or_more = {[8 : $]};
    }
    cp_ports_near: coverpoint sample_ports {
      bins one = {1}; bins two = {2}; bins three_or_four = {[3 : 4]}; bins five = {5};
    }
  endgroup

  covergroup cg_memory_read;
    cp_reads: coverpoint sample_reads {
      bins fewer = {[1 : MEM_READS - 1]};
      bins request_limit = {REQUEST_LIMIT};
      bins all = {MEM_READS};
    }
  endgroup

  covergroup cg_memory_beat;
    cp_interleave: coverpoint sample_interleave {bins interleaved = {1'b1};}
    cp_poison: coverpoint sample_poison_words {
      bins one_word = {1}; bins two_or_more_words = {[2 : POISON_W]};
    }
    cp_error: coverpoint sample_mem_error {
      bins rresp_beat_0 = {2'b01}; bins rresp_beat_1 = {2'b11};
    }
  endgroup

  covergroup cg_memory_write;
    cp_bresp: coverpoint sample_mem_error[0] {bins error = {1'b1};}
  endgroup

  covergroup cg_victim;
    cp_victims: coverpoint sample_victims {
      bins fewer = {[0 : NUM_VICTIMS - 1]}; bins full = {NUM_VICTIMS};
    }
    cp_alloc_waits: coverpoint sample_alloc_waits {
      bins one_to_seven = {[1 : 7]};
      bins eight_to_twenty_three = {[8 : 23]};
      bins twenty_four_or_more = {[24 : $]};
    }
  endgroup

  covergroup cg_error_log;
    cp_code: coverpoint sample_err_code {
      bins window = {ERR_WINDOW};
      bins instance_mismatch = {ERR_INSTANCE};
      bins opcode = {ERR_OPCODE};
      bins stale_epoch = {ERR_STALE_EPOCH};
      bins isolated = {ERR_ISOLATED};
      bins unexpected_response = {ERR_UNEXP_RSP};
      bins unexpected_data = {ERR_UNEXP_DATA};
      bins memory_rresp = {ERR_MEM_RRESP};
      bins memory_bresp = {ERR_MEM_BRESP};
      bins memory_poison = {ERR_MEM_POISON};
      bins timeout = {ERR_TIMEOUT};
    }
  endgroup

  covergroup cg_apb;
    cp_pslverr: coverpoint sample_pslverr {bins okay = {1'b0}; bins error = {1'b1};}
  endgroup

  cg_host_answer host_answer_cg = new();
  cg_host_grant host_grant_cg = new();
  cg_region_answer region_answer_cg = new();
  cg_write_partial_bytes write_partial_bytes_cg = new();
  cg_snoop_answer snoop_answer_cg = new();
  cg_credit credit_cg = new();
  cg_epoch epoch_cg = new();
  cg_region_state region_state_cg = new();
  cg_walk_join walk_join_cg = new();
  cg_line_order line_order_cg = new();
  cg_memory_read memory_read_cg = new();
  cg_memory_beat memory_beat_cg = new();
  cg_memory_write memory_write_cg = new();
  cg_victim victim_cg = new();
  cg_error_log error_log_cg = new();
  cg_apb apb_cg = new();

  // Testbench bookkeeping, keyed by port and transaction or tracker ID
  cha_opcode_e open_opcode[logic [REQ_KEY_W-1:0]];
  cha_line_t open_line[logic [REQ_KEY_W-1:0]];
  int unsigned line_depth[cha_line_t];
  longint unsigned line_last_cycle[cha_line_t][NUM_PORTS];
  cha_opcode_e datareq_opcode[logic [SNP_KEY_W-1:0]];
  int unsigned snoop_beats[logic [SNP_KEY_W-1:0]];
  logic snoop_answered[logic [SNP_KEY_W-1:0]];
  int unsigned credits[NUM_REGIONS];
  logic [NUM_REGIONS-1:0][EPOCH_W-1:0] epoch_q;
  cha_region_state_e [NUM_REGIONS-1:0] state_q;
  int unsigned reads_open;
  int unsigned reads_most;
  logic [AXI_ID_W-1:0] r_id_q;
  logic r_open_q;
  int unsigned victims_open;
  logic [NUM_TRACKERS-1:0] alloc_waiting;
  longint unsigned cycle;

  function automatic logic [REQ_KEY_W-1:0] key(int unsigned port, logic [TXN_ID_W-1:0] id);
    return {PORT_W'(port), id};
  endfunction

  function automatic answer_e rsp_answer(cha_rsp_t rsp);
    if (rsp.error) return ANSWER_COMP_ERROR;
    if (rsp.opcode == RSP_COMP_DATAREQ) return ANSWER_DATAREQ;
    if (rsp.grant != GRANT_NONE) return ANSWER_COMP_GRANT;
    return ANSWER_COMP_NONE;
  endfunction

  // Sample one answer and close its request
  task automatic close_request(int unsigned port, logic [TXN_ID_W-1:0] id, answer_e answer);
    logic [REQ_KEY_W-1:0] request;
    request = key(port, id);
    if (!open_opcode.exists(request)) return;
    sample_answer = open_opcode[request] * 8 + answer;
    if (port == HOST_PORT) host_answer_cg.sample();
    else region_answer_cg.sample();
    if (line_depth.exists(open_line[request]) && line_depth[open_line[request]] > 0)
      line_depth[open_line[request]]--;
    open_opcode.delete(request);
    open_line.delete(request);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_opcode.delete();
      open_line.delete();
      line_depth.delete();
      line_last_cycle.delete();
      datareq_opcode.delete();
      snoop_beats.delete();
      snoop_answered.delete();
      for (int r = 0; r < NUM_REGIONS; r++) credits[r] = 0;
      epoch_q = '0;
      state_q = '0;
      reads_open = 0;
      r_open_q = 1'b0;
      r_id_q = '0;
      victims_open = 0;
      alloc_waiting = '0;
      cycle = 0;
    end else begin
      cycle++;

      // Requests, their lines and the ports near them in time
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (req_take[port]) begin
          cha_line_t line;
          line = req[port].addr[ADDR_W-1:OFFSET_W];
          open_opcode[key(port, req[port].txn_id)] = req[port].opcode;
          open_line[key(port, req[port].txn_id)] = line;
          if (!line_depth.exists(line)) line_depth[line] = 0;
          line_depth[line]++;
          sample_depth = line_depth[line];
          line_last_cycle[line][port] = cycle;
          sample_ports = 0;
          for (int other = 0; other < NUM_PORTS; other++) begin
            if (line_last_cycle[line][other] != 0 &&
                cycle - line_last_cycle[line][other] < NEAR_CYCLES)
              sample_ports++;
          end
          line_order_cg.sample();
          if (port < NUM_REGIONS) begin
            sample_credits = credits[port];
            credit_cg.sample();
          end
        end
      end

      // Answers
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rsp_out_take[port]) begin
          if (rsp_out[port].opcode == RSP_COMP_DATAREQ && open_opcode.exists(
                  key(port, rsp_out[port].txn_id)
              ))
            datareq_opcode[key(
              port, rsp_out[port].trk_id
            )] = open_opcode[key(
              port, rsp_out[port].txn_id
            )];
          close_request(port, rsp_out[port].txn_id, rsp_answer(rsp_out[port]));
        end
        if (dat_out_take[port] && dat_out[port].beat == '0) begin
          if (port == HOST_PORT && !dat_out[port].error) begin
            sample_grant = dat_out[port].grant;
            host_grant_cg.sample();
          end
          close_request(port, dat_out[port].txn_id,
                        dat_out[port].error ? ANSWER_DATA_ERROR : ANSWER_DATA);
        end
      end

      // Snoop answers and the data beats around them
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [SNP_KEY_W-1:0] exchange;
        if (dat_in_take[port]) begin
          exchange = key(port, dat_in[port].trk_id);
          if (datareq_opcode.exists(exchange) && datareq_opcode[exchange] == OP_WRITE_PARTIAL) begin
            sample_bytes = $countones(dat_in[port].byte_en);
            write_partial_bytes_cg.sample();
          end
          if (!snoop_beats.exists(exchange)) snoop_beats[exchange] = 0;
          snoop_beats[exchange]++;
          if (snoop_answered.exists(exchange) && snoop_beats[exchange] >= BEATS) begin
            snoop_beats.delete(exchange);
            snoop_answered.delete(exchange);
          end
        end
        if (rsp_in_take[port] &&
            (rsp_in[port].opcode == RSP_SNP_ACK || rsp_in[port].opcode == RSP_SNP_ACK_DATA)) begin
          exchange = key(port, rsp_in[port].trk_id);
          sample_host = (port == HOST_PORT);
          sample_with_data = (rsp_in[port].opcode == RSP_SNP_ACK_DATA);
          sample_position = sample_with_data && snoop_beats.exists(exchange) ?
              snoop_beats[exchange] : 0;
          sample_snoop = sample_host * 8 + sample_with_data * 4 + sample_position;
          snoop_answer_cg.sample();
          if (!sample_with_data || sample_position >= BEATS) begin
            snoop_beats.delete(exchange);
            snoop_answered.delete(exchange);
          end else begin
            snoop_answered[exchange] = 1'b1;
          end
        end
      end

      // Credits and epochs of every region
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_epoch_o[r] != epoch_q[r]) begin
          credits[r] = 0;
          sample_epoch_step = epoch_q[r] * 4 + region_epoch_o[r];
          epoch_cg.sample();
        end else begin
          if (region_req_valid_i[r] && credits[r] > 0) credits[r]--;
          if (region_credit_o[r]) credits[r]++;
        end
        epoch_q[r] = region_epoch_o[r];
      end

      // Region states and walk joins
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (rcm_state[r] != state_q[r]) begin
          sample_state_step = state_q[r] * 4 + rcm_state[r];
          region_state_cg.sample();
        end
        if (rcm_walk_join[r]) begin
          sample_join_mid_pass = 1'b0;
          for (int other = 0; other < NUM_REGIONS; other++) begin
            if (other != r && (rcm_state[other] == REGION_QUIESCING ||
                               rcm_state[other] == REGION_FAILED))
              sample_join_mid_pass = 1'b1;
          end
          walk_join_cg.sample();
        end
      end
      state_q = rcm_state;

      // Memory reads in flight, R beats and B responses
      if (axi_ar_valid_o && axi_ar_ready_i) begin
        reads_open++;
        if (reads_open > reads_most) reads_most = reads_open;
        sample_reads = reads_open;
        memory_read_cg.sample();
      end
      if (axi_r_valid_i && axi_r_ready_o) begin
        sample_interleave = r_open_q && (axi_r_i.id != r_id_q);
        sample_poison_words = $countones(axi_r_i.poison);
        sample_mem_error = {axi_r_i.last, axi_r_i.resp != AXI_RESP_OKAY};
        memory_beat_cg.sample();
        r_open_q = !axi_r_i.last;
        r_id_q   = axi_r_i.id;
        if (axi_r_i.last && reads_open > 0) reads_open--;
      end
      if (axi_b_valid_i && axi_b_ready_o) begin
        sample_mem_error = {1'b0, axi_b_i.resp != AXI_RESP_OKAY};
        memory_write_cg.sample();
      end

      // Victim slots and allocations waiting for one
      if (sf_trk_dec_valid_c6) begin
        alloc_waiting[sf_trk_dec_c6.trk] = sf_trk_dec_c6.alloc_wait;
      end
      if (sf_trk_vic_valid_c6) victims_open++;
      if (trk_sf_vic_free_valid_q && victims_open > 0) victims_open--;
      if (sf_trk_vic_valid_c6 || (sf_trk_dec_valid_c6 && sf_trk_dec_c6.alloc_wait)) begin
        sample_victims = victims_open;
        sample_alloc_waits = $countones(alloc_waiting);
        victim_cg.sample();
      end

      // Error log records
      for (int lane = 0; lane < ERR_LANES; lane++) begin
        if (err_valid[lane]) begin
          sample_err_code = err_rec[lane].code;
          error_log_cg.sample();
        end
      end

      // Register accesses
      if (apb_psel_i && apb_penable_i && apb_pready_o) begin
        sample_pslverr = apb_pslverr_o;
        apb_cg.sample();
      end
    end
  end

  final $display("coverage: at most %0d memory reads in flight", reads_most);

endmodule

bind cha_top cha_coverage u_cha_coverage (.*);
