// Formal environment around cha_top

module cha_formal_top
  import cha_pkg::*;
  import cha_formal_pkg::*;
#(
    // Neighbours take every message at once and memory answers without delay
    parameter bit PROMPT = 1'b0,
    // Without PROMPT, no channel stalls for more than FAIR_STALL cycles
    parameter bit FAIR = 1'b0,
    // A region may stop answering at any cycle
    parameter bit HANG = 1'b1,
    // Memory may answer with RRESP and BRESP errors and with RPOISON
    parameter bit MEMORY_ERRORS = 1'b1,
    // Software may quiesce region 0 at any cycle after the setup
    parameter bit QUIESCE = 1'b1,
    // Software may enable region 0 again once the quiesce has isolated it
    parameter bit REENABLE = 1'b1,
    // Last cycle after reset in which the quiesce may be written, 0 for no limit
    parameter int unsigned QUIESCE_WINDOW = 0,
    // Requests each requester may send, 0 for no limit
    parameter int unsigned REQUEST_BUDGET = 0,
    // Requesters that may send requests, regions first and the host last
    parameter logic [NUM_PORTS-1:0] REQUESTERS = '1,
    // Last cycle after reset in which a request may be sent, 0 for no limit
    parameter int unsigned REQUEST_WINDOW = 0,
    // Cycles from the quiesce command to the quiesce-done interrupt
    parameter int unsigned QUIESCE_BOUND = 40,
    // Cycles a line with open requests waits for its next answer when every ready stays high
    parameter int unsigned RESPONSE_BOUND = 40,
    // Cycle after reset by which every requester must be idle, 0 for no check
    parameter int unsigned SETTLE_CYCLE = 0,
    // Directed requests for a reach proof, 0 for free choices
    parameter int unsigned SCENARIO = 0
) (
    input logic                                 clk,
    input cha_agent_choice_t                    host_choice_i,
    input cha_agent_choice_t  [NUM_REGIONS-1:0] region_choice_i,
    input cha_memory_choice_t                   memory_choice_i,
    input logic                                 quiesce_choice_i
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned QUIESCE_REGION = 0;
  localparam int unsigned BUDGET_W = 4;
  localparam int unsigned SCENARIO_TRIP = 1;
  localparam int unsigned SCENARIO_FAILURE = 2;
  localparam int unsigned SCENARIO_QUIESCE = 3;
  localparam int unsigned SCENARIO_QUIESCE_FREE = 4;

  // Reset for the first two cycles; the only state with an initial value
  logic [1:0] reset_count_q = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_n = reset_count_q == 2'd2;

  // Design under test
  logic host_req_valid;
  logic host_req_ready;
  cha_req_t host_req;
  logic host_snp_valid;
  logic host_snp_ready;
  cha_snp_t host_snp;
  logic host_rsp_in_valid;
  logic host_rsp_in_ready;
  cha_rsp_t host_rsp_in;
  logic host_rsp_out_valid;
  logic host_rsp_out_ready;
  cha_rsp_t host_rsp_out;
  logic host_dat_in_valid;
  logic host_dat_in_ready;
  cha_dat_t host_dat_in;
  logic host_dat_out_valid;
  logic host_dat_out_ready;
  cha_dat_t host_dat_out;
  logic [NUM_REGIONS-1:0] region_req_valid;
  cha_req_t [NUM_REGIONS-1:0] region_req;
  logic [NUM_REGIONS-1:0] region_credit;
  logic [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch;
  logic [NUM_REGIONS-1:0] region_snp_valid;
  logic [NUM_REGIONS-1:0] region_snp_ready;
  cha_snp_t [NUM_REGIONS-1:0] region_snp;
  logic [NUM_REGIONS-1:0] region_rsp_in_valid;
  logic [NUM_REGIONS-1:0] region_rsp_in_ready;
  cha_rsp_t [NUM_REGIONS-1:0] region_rsp_in;
  logic [NUM_REGIONS-1:0] region_rsp_out_valid;
  logic [NUM_REGIONS-1:0] region_rsp_out_ready;
  cha_rsp_t [NUM_REGIONS-1:0] region_rsp_out;
  logic [NUM_REGIONS-1:0] region_dat_in_valid;
  logic [NUM_REGIONS-1:0] region_dat_in_ready;
  cha_dat_t [NUM_REGIONS-1:0] region_dat_in;
  logic [NUM_REGIONS-1:0] region_dat_out_valid;
  logic [NUM_REGIONS-1:0] region_dat_out_ready;
  cha_dat_t [NUM_REGIONS-1:0] region_dat_out;
  logic axi_ar_valid;
  logic axi_ar_ready;
  cha_axi_ax_t axi_ar;
  logic axi_r_valid;
  logic axi_r_ready;
  cha_axi_r_t axi_r;
  logic axi_aw_valid;
  logic axi_aw_ready;
  cha_axi_ax_t axi_aw;
  logic axi_w_valid;
  logic axi_w_ready;
  cha_axi_w_t axi_w;
  logic axi_b_valid;
  logic axi_b_ready;
  cha_axi_b_t axi_b;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  cha_top u_cha_top (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .instance_id_i         (FORMAL_INSTANCE),
      .host_req_valid_i      (host_req_valid),
      .host_req_ready_o      (host_req_ready),
      .host_req_i            (host_req),
      .host_snp_valid_o      (host_snp_valid),
      .host_snp_ready_i      (host_snp_ready),
      .host_snp_o            (host_snp),
      .host_rsp_in_valid_i   (host_rsp_in_valid),
      .host_rsp_in_ready_o   (host_rsp_in_ready),
      .host_rsp_in_i         (host_rsp_in),
      .host_rsp_out_valid_o  (host_rsp_out_valid),
      .host_rsp_out_ready_i  (host_rsp_out_ready),
      .host_rsp_out_o        (host_rsp_out),
      .host_dat_in_valid_i   (host_dat_in_valid),
      .host_dat_in_ready_o   (host_dat_in_ready),
      .host_dat_in_i         (host_dat_in),
      .host_dat_out_valid_o  (host_dat_out_valid),
      .host_dat_out_ready_i  (host_dat_out_ready),
      .host_dat_out_o        (host_dat_out),
      .region_req_valid_i    (region_req_valid),
      .region_req_i          (region_req),
      .region_credit_o       (region_credit),
      .region_epoch_o        (region_epoch),
      .region_snp_valid_o    (region_snp_valid),
      .region_snp_ready_i    (region_snp_ready),
      .region_snp_o          (region_snp),
      .region_rsp_in_valid_i (region_rsp_in_valid),
      .region_rsp_in_ready_o (region_rsp_in_ready),
      .region_rsp_in_i       (region_rsp_in),
      .region_rsp_out_valid_o(region_rsp_out_valid),
      .region_rsp_out_ready_i(region_rsp_out_ready),
      .region_rsp_out_o      (region_rsp_out),
      .region_dat_in_valid_i (region_dat_in_valid),
      .region_dat_in_ready_o (region_dat_in_ready),
      .region_dat_in_i       (region_dat_in),
      .region_dat_out_valid_o(region_dat_out_valid),
      .region_dat_out_ready_i(region_dat_out_ready),
      .region_dat_out_o      (region_dat_out),
      .axi_ar_valid_o        (axi_ar_valid),
      .axi_ar_ready_i        (axi_ar_ready),
      .axi_ar_o              (axi_ar),
      .axi_r_valid_i         (axi_r_valid),
      .axi_r_ready_o         (axi_r_ready),
      .axi_r_i               (axi_r),
      .axi_aw_valid_o        (axi_aw_valid),
      .axi_aw_ready_i        (axi_aw_ready),
      .axi_aw_o              (axi_aw),
      .axi_w_valid_o         (axi_w_valid),
      .axi_w_ready_i         (axi_w_ready),
      .axi_w_o               (axi_w),
      .axi_b_valid_i         (axi_b_valid),
      .axi_b_ready_o         (axi_b_ready),
      .axi_b_i               (axi_b),
      .apb_psel_i            (apb_psel),
      .apb_penable_i         (apb_penable),
      .apb_pwrite_i          (apb_pwrite),
      .apb_paddr_i           (apb_paddr),
      .apb_pwdata_i          (apb_pwdata),
      .apb_pstrb_i           (4'hf),
      .apb_pprot_i           (3'd0),
      .apb_prdata_o          (apb_prdata),
      .apb_pready_o          (apb_pready),
      .apb_pslverr_o         (apb_pslverr),
      .irq_o                 (irq)
  );

  // Region state, the only signal taken from inside the design. A region is gone once it is
  // failed, or isolated after it was enabled, because the home then ignores it.
  cha_region_state_e [NUM_REGIONS-1:0] region_state;
  logic [NUM_REGIONS-1:0] region_enabled_q;
  logic [NUM_REGIONS-1:0] region_gone;

  assign region_state = u_cha_top.rcm_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) region_enabled_q <= '0;
    else
      for (int r = 0; r < NUM_REGIONS; r++)
      if (region_state[r] != REGION_ISOLATED) region_enabled_q[r] <= 1'b1;
  end

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_gone[r] = region_state[r] == REGION_FAILED
                       || region_enabled_q[r] && region_state[r] == REGION_ISOLATED;
    end
  end

  // Cycles since reset, for the windows
  logic [AGE_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= '0;
    else if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // Software. The proof scripts preset the windows and the interrupt enables, and the timeout
  // where regions may hang, so software only enables both regions. It may then quiesce
  // region 0 and, once region 0 is isolated, clear the interrupt and enable it again.
  typedef enum logic [2:0] {
    SW_ENABLE_0,
    SW_ENABLE_1,
    SW_RUN,
    SW_QUIESCE,
    SW_DRAIN,
    SW_CLEAR,
    SW_REENABLE
  } cha_formal_sw_e;

  cha_formal_sw_e sw_q;
  logic access_q;
  logic sw_write;
  logic quiesce_choice;
  logic quiesce_start;
  logic reenable_start;
  logic quiesce_written;
  logic [AGE_W-1:0] quiesce_age_q;
  logic [APB_ADDR_W-1:0] write_addr;
  logic [APB_DATA_W-1:0] write_data;

  always_comb begin
    sw_write   = 1'b1;
    write_addr = '0;
    write_data = '0;
    case (sw_q)
      SW_ENABLE_0: {write_addr, write_data} = {12'h104, 32'h0000_0002};
      SW_ENABLE_1: {write_addr, write_data} = {12'h144, 32'h0000_0002};
      SW_QUIESCE: {write_addr, write_data} = {12'h104, 32'h0000_0001};
      SW_CLEAR: {write_addr, write_data} = {12'h020, 32'h0000_0001};
      SW_REENABLE: {write_addr, write_data} = {12'h104, 32'h0000_0002};
      default: sw_write = 1'b0;
    endcase
  end

  assign quiesce_start = sw_q == SW_RUN && QUIESCE && quiesce_choice
                         && (QUIESCE_WINDOW == 0 || int'(cycle_q) <= QUIESCE_WINDOW);
  assign reenable_start = sw_q == SW_DRAIN && REENABLE && quiesce_choice
                          && region_state[QUIESCE_REGION] == REGION_ISOLATED;
  assign quiesce_written = sw_q == SW_QUIESCE && access_q;
  assign apb_psel = sw_write;
  assign apb_penable = access_q;
  assign apb_pwrite = 1'b1;
  assign apb_paddr = write_addr;
  assign apb_pwdata = write_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_q <= SW_ENABLE_0;
      access_q <= 1'b0;
      quiesce_age_q <= '0;
    end else begin
      access_q <= sw_write && !access_q;

      // Step on after the access phase of each write
      if (sw_write && access_q) begin
        case (sw_q)
          SW_ENABLE_0: sw_q <= SW_ENABLE_1;
          SW_QUIESCE: sw_q <= SW_DRAIN;
          SW_CLEAR: sw_q <= SW_REENABLE;
          default: sw_q <= SW_RUN;
        endcase
      end
      if (quiesce_start) sw_q <= SW_QUIESCE;
      if (reenable_start) sw_q <= SW_CLEAR;

      // Age of the quiesce, from its access phase
      if (quiesce_written) quiesce_age_q <= '0;
      else if (sw_q == SW_DRAIN && quiesce_age_q != '1) quiesce_age_q <= quiesce_age_q + 1'b1;
    end
  end

  // Requests sent per requester, for the budget
  logic [NUM_PORTS-1:0][BUDGET_W-1:0] requests_q;
  logic [NUM_PORTS-1:0] requests_enabled;
  logic stores_enabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests_q <= '0;
    end else begin
      if (host_req_valid && host_req_ready && requests_q[HOST_PORT] != '1)
        requests_q[HOST_PORT] <= requests_q[HOST_PORT] + 1'b1;
      for (int r = 0; r < NUM_REGIONS; r++)
      if (region_req_valid[r] && requests_q[r] != '1) requests_q[r] <= requests_q[r] + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++)
    requests_enabled[p] = REQUESTERS[p]
                          && (REQUEST_BUDGET == 0 || int'(requests_q[p]) < REQUEST_BUDGET)
                          && (REQUEST_WINDOW == 0 || int'(cycle_q) <= REQUEST_WINDOW);
  end

  // Stores into owned lines stop with the request window, so a windowed run settles
  assign stores_enabled = REQUEST_WINDOW == 0 || int'(cycle_q) <= REQUEST_WINDOW;

  // Choices, set below the reach tracking
  cha_agent_choice_t host_choice;
  cha_agent_choice_t [NUM_REGIONS-1:0] region_choice;
  cha_memory_choice_t memory_choice;

  // Requesters
  cha_line_state_e [NUM_PORTS-1:0][NUM_LINES-1:0] line_state;
  logic [NUM_PORTS-1:0][NUM_LINES-1:0] line_grant;
  logic [NUM_PORTS-1:0][NUM_LINES-1:0] line_open;
  logic [NUM_PORTS-1:0] wrong_answer;
  logic [NUM_PORTS-1:0] agent_idle;
  logic [NUM_PORTS-1:0] port_gone;

  assign port_gone = {1'b0, region_gone};

  cha_formal_agent #(
      .IS_HOST(1'b1),
      .FAIR   (FAIR)
  ) u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .choice_i          (host_choice),
      .requests_enabled_i(requests_enabled[HOST_PORT]),
      .stores_enabled_i  (stores_enabled),
      .gone_i            (1'b0),
      .epoch_i           ('0),
      .credit_i          (1'b0),
      .req_valid_o       (host_req_valid),
      .req_ready_i       (host_req_ready),
      .req_o             (host_req),
      .snp_valid_i       (host_snp_valid),
      .snp_ready_o       (host_snp_ready),
      .snp_i             (host_snp),
      .rsp_in_valid_o    (host_rsp_in_valid),
      .rsp_in_ready_i    (host_rsp_in_ready),
      .rsp_in_o          (host_rsp_in),
      .dat_in_valid_o    (host_dat_in_valid),
      .dat_in_ready_i    (host_dat_in_ready),
      .dat_in_o          (host_dat_in),
      .rsp_out_valid_i   (host_rsp_out_valid),
      .rsp_out_ready_o   (host_rsp_out_ready),
      .rsp_out_i         (host_rsp_out),
      .dat_out_valid_i   (host_dat_out_valid),
      .dat_out_ready_o   (host_dat_out_ready),
      .dat_out_i         (host_dat_out),
      .line_state_o      (line_state[HOST_PORT]),
      .grant_o           (line_grant[HOST_PORT]),
      .open_o            (line_open[HOST_PORT]),
      .wrong_answer_o    (wrong_answer[HOST_PORT]),
      .idle_o            (agent_idle[HOST_PORT])
  );

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    cha_formal_agent #(
        .IS_HOST(1'b0),
        .FAIR   (FAIR)
    ) u_region (
        .clk               (clk),
        .rst_n             (rst_n),
        .choice_i          (region_choice[r]),
        .requests_enabled_i(requests_enabled[r]),
        .stores_enabled_i  (stores_enabled),
        .gone_i            (region_gone[r]),
        .epoch_i           (region_epoch[r]),
        .credit_i          (region_credit[r]),
        .req_valid_o       (region_req_valid[r]),
        .req_ready_i       (1'b1),
        .req_o             (region_req[r]),
        .snp_valid_i       (region_snp_valid[r]),
        .snp_ready_o       (region_snp_ready[r]),
        .snp_i             (region_snp[r]),
        .rsp_in_valid_o    (region_rsp_in_valid[r]),
        .rsp_in_ready_i    (region_rsp_in_ready[r]),
        .rsp_in_o          (region_rsp_in[r]),
        .dat_in_valid_o    (region_dat_in_valid[r]),
        .dat_in_ready_i    (region_dat_in_ready[r]),
        .dat_in_o          (region_dat_in[r]),
        .rsp_out_valid_i   (region_rsp_out_valid[r]),
        .rsp_out_ready_o   (region_rsp_out_ready[r]),
        .rsp_out_i         (region_rsp_out[r]),
        .dat_out_valid_i   (region_dat_out_valid[r]),
        .dat_out_ready_o   (region_dat_out_ready[r]),
        .dat_out_i         (region_dat_out[r]),
        .line_state_o      (line_state[r]),
        .grant_o           (line_grant[r]),
        .open_o            (line_open[r]),
        .wrong_answer_o    (wrong_answer[r]),
        .idle_o            (agent_idle[r])
    );
  end

  // Memory
  cha_formal_memory #(
      .FAIR(FAIR)
  ) u_memory (
      .clk       (clk),
      .rst_n     (rst_n),
      .choice_i  (memory_choice),
      .ar_valid_i(axi_ar_valid),
      .ar_ready_o(axi_ar_ready),
      .ar_i      (axi_ar),
      .r_valid_o (axi_r_valid),
      .r_ready_i (axi_r_ready),
      .r_o       (axi_r),
      .aw_valid_i(axi_aw_valid),
      .aw_ready_o(axi_aw_ready),
      .w_valid_i (axi_w_valid),
      .w_ready_o (axi_w_ready),
      .w_i       (axi_w),
      .b_valid_o (axi_b_valid),
      .b_ready_i (axi_b_ready),
      .b_o       (axi_b)
  );

  // Holders of each line, from the requesters' own states. A region that is gone holds
  // nothing: the home has taken its lines back, with poison where they were lost.
  logic [NUM_LINES-1:0][NUM_PORTS-1:0] holds;
  logic [NUM_LINES-1:0][NUM_PORTS-1:0] holds_exclusive;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        holds[l][p] = line_state[p][l] != LINE_INVALID && !port_gone[p];
        holds_exclusive[l][p] = line_state[p][l] inside {LINE_EXCLUSIVE, LINE_DIRTY}
                                && !port_gone[p];
      end
    end
  end

  // At most one owner per line: an exclusive holder is the only holder
  function automatic logic one_owner(logic [NUM_PORTS-1:0] holder, logic [NUM_PORTS-1:0] exclusive);
    return exclusive == '0 || (holder == exclusive && (exclusive & (exclusive - 1'b1)) == '0);
  endfunction

  // A grant or write-partial data request finds every other requester recalled or snooped
  function automatic logic grant_alone(logic [NUM_PORTS-1:0] holder, int unsigned port);
    logic [NUM_PORTS-1:0] others;
    others = holder;
    others[port] = 1'b0;
    return others == '0;
  endfunction

  // Cycles each line with open requests has waited since its last answer
  logic [NUM_PORTS-1:0][NUM_LINES-1:0] line_open_q;
  logic [NUM_LINES-1:0][AGE_W-1:0] line_wait_q;
  logic [NUM_LINES-1:0] line_waiting;
  logic [NUM_LINES-1:0] line_answered;

  always_comb begin
    line_waiting  = '0;
    line_answered = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (line_open[p][l] && !port_gone[p]) line_waiting[l] = 1'b1;
        if (line_open_q[p][l] && !line_open[p][l]) line_answered[l] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open_q <= '0;
      line_wait_q <= '0;
    end else begin
      line_open_q <= line_open;
      for (int l = 0; l < NUM_LINES; l++) begin
        if (!line_waiting[l] || line_answered[l]) line_wait_q[l] <= '0;
        else if (line_wait_q[l] != '1) line_wait_q[l] <= line_wait_q[l] + 1'b1;
      end
    end
  end

  logic [NUM_LINES-1:0] owner_ok;
  logic [NUM_LINES-1:0] inclusion_ok;
  logic response_ok;
  logic response_prompt;
  logic settled;
  int unsigned longest_wait;
  logic quiesce_live;
  logic quiesce_clean;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      owner_ok[l] = one_owner(holds[l], holds_exclusive[l]);
      inclusion_ok[l] = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (line_grant[p][l] && !port_gone[p] && !grant_alone(holds[l], p)) inclusion_ok[l] = 1'b0;
      end
    end
    response_ok  = (wrong_answer & ~port_gone) == '0;
    longest_wait = 0;
    for (int l = 0; l < NUM_LINES; l++)
    if (int'(line_wait_q[l]) > longest_wait) longest_wait = line_wait_q[l];
    response_prompt = longest_wait < RESPONSE_BOUND;
    settled = SETTLE_CYCLE == 0 || int'(cycle_q) < SETTLE_CYCLE || agent_idle == '1;
    quiesce_live = sw_q != SW_DRAIN || irq || int'(quiesce_age_q) < QUIESCE_BOUND;
    quiesce_clean = !(sw_q == SW_DRAIN && irq) || (agent_idle[QUIESCE_REGION]
                             && line_state[QUIESCE_REGION] == {NUM_LINES{LINE_INVALID}});
  end

  // Reach: line 0 passes from a region to the host and back, a failure poisons a line that
  // the host waits for, and a quiesce with region requests in flight is followed by re-enable
  logic [1:0] trip_q;
  logic [NUM_REGIONS-1:0] failed_q;
  logic [NUM_LINES-1:0] lost_wait_q;
  logic quiesce_loaded_q;
  logic quiesce_full_q;
  logic reenabled_q;
  logic scenario_owned_q;
  logic region_owns_line0;
  logic host_poisoned;
  logic recall_for_host;

  always_comb begin
    region_owns_line0 = holds_exclusive[0][NUM_REGIONS-1:0] != '0;
    host_poisoned = host_dat_out_valid && host_dat_out_ready && host_dat_out.beat == '0
                    && host_dat_out.poison != '0 && lost_wait_q[host_dat_out.txn_id[0]];

    // A recall taken by a region that owns the line while the host waits for it
    recall_for_host = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (region_snp_valid[r] && region_snp_ready[r]
            && region_snp[r].addr == (l == 0 ? LINE0_ADDR : LINE1_ADDR)
            && holds_exclusive[l][r] && line_open[HOST_PORT][l])
          recall_for_host = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_q <= '0;
      failed_q <= '0;
      lost_wait_q <= '0;
      quiesce_loaded_q <= 1'b0;
      quiesce_full_q <= 1'b0;
      reenabled_q <= 1'b0;
      scenario_owned_q <= 1'b0;
    end else begin
      case (trip_q)
        2'd0: if (region_owns_line0) trip_q <= 2'd1;
        2'd1: if (holds[0][HOST_PORT]) trip_q <= 2'd2;
        2'd2: if (region_owns_line0) trip_q <= 2'd3;
        default: trip_q <= trip_q;
      endcase

      for (int r = 0; r < NUM_REGIONS; r++) begin
        failed_q[r] <= region_state[r] == REGION_FAILED;
        for (int l = 0; l < NUM_LINES; l++) begin
          if (region_state[r] == REGION_FAILED && !failed_q[r]
              && line_state[r][l] != LINE_INVALID && line_open[HOST_PORT][l])
            lost_wait_q[l] <= 1'b1;
        end
      end

      if (quiesce_written) begin
        quiesce_loaded_q <= line_open[QUIESCE_REGION] != '0;
        quiesce_full_q <= line_open[QUIESCE_REGION] == '1
                          && line_state[QUIESCE_REGION] != {NUM_LINES{LINE_INVALID}};
      end
      if (sw_q == SW_REENABLE && access_q && quiesce_loaded_q) reenabled_q <= 1'b1;
      if (holds_exclusive[0][0]) scenario_owned_q <= 1'b1;
    end
  end

  // Choices. Prompt neighbours are always ready, and only regions may hang.
  always_comb begin
    host_choice = host_choice_i;
    region_choice = region_choice_i;
    memory_choice = memory_choice_i;
    quiesce_choice = quiesce_choice_i;
    host_choice.hang = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) region_choice[r].hang = HANG && region_choice_i[r].hang;
    {memory_choice.r_error, memory_choice.r_poison, memory_choice.b_error} &= {3{MEMORY_ERRORS}};
    if (PROMPT) begin
      {host_choice.snp_ready, host_choice.rsp_ready, host_choice.dat_ready} = '1;
      for (int r = 0; r < NUM_REGIONS; r++)
      {region_choice[r].snp_ready, region_choice[r].rsp_ready, region_choice[r].dat_ready} = '1;
      {memory_choice.ar_ready, memory_choice.r_go, memory_choice.aw_ready, memory_choice.w_ready,
       memory_choice.b_go} = '1;
    end

    // Directed scenarios pick the requests from the line states, which any free run can also do
    if (SCENARIO != 0 && SCENARIO != SCENARIO_QUIESCE_FREE) begin
      {host_choice.store_go, host_choice.beat_swap} = '0;
      for (int r = 0; r < NUM_REGIONS; r++)
      {region_choice[r].store_go, region_choice[r].beat_swap} = '0;
    end
    case (SCENARIO)
      SCENARIO_TRIP: begin
        region_choice[0].req_go = line_state[0][0] == LINE_INVALID && trip_q != 2'd1;
        {region_choice[0].req_line, region_choice[0].req_kind} = 2'b00;
        host_choice.req_go = trip_q == 2'd1 && line_state[HOST_PORT][0] == LINE_INVALID;
        {host_choice.req_line, host_choice.req_kind} = 2'b00;
      end
      SCENARIO_FAILURE: begin
        region_choice[1].req_go = line_state[1][0] == LINE_INVALID;
        {region_choice[1].req_line, region_choice[1].req_kind} = 2'b00;
        region_choice[1].hang = HANG && line_open[HOST_PORT][0];
        host_choice.req_go = holds_exclusive[0][1];
        {host_choice.req_line, host_choice.req_kind} = 2'b00;
      end
      SCENARIO_QUIESCE: begin
        region_choice[0].req_go = 1'b1;
        region_choice[0].req_line = scenario_owned_q && line_open[0][0];
        region_choice[0].req_kind = scenario_owned_q && !line_open[0][0];
        quiesce_choice = sw_q == SW_RUN ? line_open[0] == '1 : 1'b1;
      end
      SCENARIO_QUIESCE_FREE: begin
        region_choice[0].req_go   = 1'b1;
        region_choice[0].req_line = scenario_owned_q && line_open[0][0];
        region_choice[0].req_kind = scenario_owned_q && !line_open[0][0];
      end
      default: ;
    endcase
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef CHA_COVER_FREE
      c_host_holds : cover (holds[0][HOST_PORT] || holds[1][HOST_PORT]);
      c_region_open : cover (line_open[0] != '0 && line_open[1] != '0);
`endif
`ifdef CHA_COVER_TRIP
      c_trip_region : cover (trip_q == 2'd1);
      c_trip_host : cover (trip_q == 2'd2);
      c_line_round_trip : cover (trip_q == 2'd3);
`endif
`ifdef CHA_COVER_RECALL
      c_recall_for_host : cover (recall_for_host);
`endif
`ifdef CHA_COVER_FAILURE
      c_failure_poison : cover (host_poisoned);
`endif
`ifdef CHA_COVER_QUIESCE
      c_scenario_owned : cover (scenario_owned_q);
      c_scenario_first : cover (scenario_owned_q && line_open[QUIESCE_REGION][0]);
      c_scenario_both : cover (line_open[QUIESCE_REGION] == '1);
      c_scenario_command : cover (quiesce_written);
      c_quiesce_full :
      cover (quiesce_written && line_open[QUIESCE_REGION] == '1
             && line_state[QUIESCE_REGION] != {NUM_LINES{LINE_INVALID}});
      c_quiesce_full_done : cover (quiesce_full_q && irq);
      c_quiesce_reenable : cover (reenabled_q && region_state[QUIESCE_REGION] == REGION_ACTIVE);
`endif
`ifdef CHA_PROVE_ONE_OWNER
      a_one_owner : assert (owner_ok == '1);
`endif
`ifdef CHA_PROVE_INCLUSION
      a_inclusion : assert (inclusion_ok == '1);
`endif
`ifdef CHA_PROVE_ONE_RESPONSE
      a_one_response : assert (response_ok);
`endif
`ifdef CHA_PROVE_RESPONSE_BOUND
      a_response_bound : assert (response_prompt);
      a_settled : assert (settled);
`endif
`ifdef CHA_PROVE_QUIESCE
      a_quiesce_bound : assert (quiesce_live);
`endif
`ifdef CHA_PROVE_DRAINED
      a_quiesce_drained : assert (quiesce_clean);
`endif
    end
  end

endmodule
