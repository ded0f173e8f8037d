// Formal environment around cha_rc_top

module cha_rc_formal_top
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    // The home takes every answer and data beat of the cache at once
    parameter bit PROMPT = 1'b0,
    // The home may answer a read-own with an error
    parameter bit ERRORS = 1'b1,
    // Recalls the home keeps open at once
    parameter int unsigned RECALLS = 2,
    // Cycles from taking a recall to its answer on the port, 0 for no bound
    parameter int unsigned RECALL_BOUND = 0,
    // The home enables the port in the first cycle after reset, before any request is in
    parameter bit ENABLE_FIRST = 1'b0,
    // The proof script cuts out the fabric crossing, and requests enter the pipeline directly
    parameter bit CORE = 1'b0
) (
    input logic                clk,
    // Accelerator
    input logic                acc_go_i,
    input logic                acc_store_i,
    input logic [RC_TAG_W-1:0] acc_tag_i,
    input logic [         2:0] acc_line_i,
    input logic                acc_beat_i,
    input logic [    BE_W-1:0] acc_byte_en_i,
    input logic [  DATA_W-1:0] acc_data_i,
    input logic                acc_rsp_ready_i,
    // Home
    input logic                home_enable_i,
    input logic                home_credit_go_i,
    input logic                home_snp_go_i,
    input logic [         2:0] home_snp_line_i,
    input logic [TXN_ID_W-1:0] home_snp_trk_i,
    input logic                home_rsp_go_i,
    input logic [         1:0] home_rsp_slot_i,
    input logic [TXN_ID_W-1:0] home_rsp_trk_i,
    input logic                home_dat_go_i,
    input logic [         1:0] home_dat_slot_i,
    input logic [TXN_ID_W-1:0] home_dat_trk_i,
    input logic                home_dat_error_i,
    input logic [POISON_W-1:0] home_dat_poison_i,
    input logic [  DATA_W-1:0] home_dat_data_i,
    input logic                home_rsp_ready_i,
    input logic                home_dat_ready_i
);

  localparam int unsigned LINES = 8;
  localparam int unsigned SLOTS = RC_MISS + RC_WB;
  localparam int unsigned ACKS = 2 * RC_MISS;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned PHASE_FILLED = 1;
  localparam int unsigned PHASE_STORED = 2;
  localparam int unsigned PHASE_RECALLED = 3;
  localparam int unsigned PHASE_REFILLED = 4;

  if (RC_HOMES != 1 || RC_MISS != 2 || RC_WB != 2 || RC_TAGS != 4) begin : g_size_check
    $error("the formal environment needs the formal size");
  end

  function automatic logic [ADDR_W-1:0] line_addr(logic [2:0] index);
    return ADDR_W'(index) << OFFSET_W;
  endfunction

  function automatic logic [2:0] addr_index(logic [ADDR_W-1:0] addr);
    return addr[OFFSET_W+:3];
  endfunction

  // Request slots: miss entries first, then writeback entries
  function automatic logic [1:0] txn_slot(logic [TXN_ID_W-1:0] txn);
    return txn[RC_TXN_TABLE_BIT] ? 2'(RC_MISS) + 2'(txn[RC_WB_W-1:0]) : 2'(txn[RC_MISS_W-1:0]);
  endfunction

  function automatic logic txn_known(logic [TXN_ID_W-1:0] txn);
    if (txn[RC_TXN_TABLE_BIT]) return txn[RC_TXN_TABLE_BIT-1:RC_WB_W] == '0;
    return txn[RC_TXN_TABLE_BIT-1:RC_MISS_W] == '0;
  endfunction

  // Reset for the first two cycles; the only state with an initial value
  logic [1:0] reset_count_q = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_n = reset_count_q == 2'd2;

  // Design under test, with the fabric clock tied to the home clock
  logic acc_req_valid;
  logic acc_req_ready;
  cha_rc_acc_req_t acc_req;
  logic acc_rsp_valid;
  cha_rc_acc_rsp_t acc_rsp;
  logic home_req_valid;
  cha_req_t home_req;
  logic home_credit;
  logic [EPOCH_W-1:0] home_epoch;
  logic home_snp_valid;
  logic home_snp_ready;
  cha_snp_t home_snp;
  logic home_rsp_in_valid;
  logic home_rsp_in_ready;
  cha_rsp_t home_rsp_in;
  logic home_rsp_out_valid;
  logic home_rsp_out_ready;
  cha_rsp_t home_rsp_out;
  logic home_dat_in_valid;
  logic home_dat_in_ready;
  cha_dat_t home_dat_in;
  logic home_dat_out_valid;
  logic home_dat_out_ready;
  cha_dat_t home_dat_out;
  logic apb_psel;
  logic apb_penable;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  cha_rc_top u_rc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fab_clk             (clk),
      .fab_rst_n           (rst_n),
      .acc_req_valid_i     (acc_req_valid),
      .acc_req_ready_o     (acc_req_ready),
      .acc_req_i           (acc_req),
      .acc_rsp_valid_o     (acc_rsp_valid),
      .acc_rsp_ready_i     (acc_rsp_ready_i),
      .acc_rsp_o           (acc_rsp),
      .home_req_valid_o    (home_req_valid),
      .home_req_o          (home_req),
      .home_credit_i       (home_credit),
      .home_epoch_i        (home_epoch),
      .home_snp_valid_i    (home_snp_valid),
      .home_snp_ready_o    (home_snp_ready),
      .home_snp_i          (home_snp),
      .home_rsp_in_valid_i (home_rsp_in_valid),
      .home_rsp_in_ready_o (home_rsp_in_ready),
      .home_rsp_in_i       (home_rsp_in),
      .home_rsp_out_valid_o(home_rsp_out_valid),
      .home_rsp_out_ready_i(home_rsp_out_ready),
      .home_rsp_out_o      (home_rsp_out),
      .home_dat_in_valid_i (home_dat_in_valid),
      .home_dat_in_ready_o (home_dat_in_ready),
      .home_dat_in_i       (home_dat_in),
      .home_dat_out_valid_o(home_dat_out_valid),
      .home_dat_out_ready_i(home_dat_out_ready),
      .home_dat_out_o      (home_dat_out),
      .apb_psel_i          (apb_psel),
      .apb_penable_i       (apb_penable),
      .apb_pwrite_i        (1'b1),
      .apb_paddr_i         (RC_REG_FAB_CTRL),
      .apb_pwdata_i        (APB_DATA_W'(1)),
      .apb_pstrb_i         ('1),
      .apb_pprot_i         (3'b000),
      .apb_prdata_o        (apb_prdata),
      .apb_pready_o        (apb_pready),
      .apb_pslverr_o       (apb_pslverr),
      .irq_o               (irq)
  );

  // Software: one write that opens the fabric port
  logic [1:0] apb_step_q;

  assign apb_psel = apb_step_q == 2'd1 || apb_step_q == 2'd2;
  assign apb_penable = apb_step_q == 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) apb_step_q <= 2'd1;
    else if (apb_step_q == 2'd1 || (apb_step_q == 2'd2 && apb_pready))
      apb_step_q <= apb_step_q + 1'b1;
  end

  // Events at the ports
  logic acc_req_take;
  logic acc_rsp_take;
  logic snp_take;
  logic rsp_in_take;
  logic dat_in_take;
  logic rsp_out_take;
  logic dat_out_take;
  logic recall_answer;
  logic [2:0] req_index;
  logic [1:0] req_slot;

  // Below the crossing the pipeline takes the requests and sends responses without a ready
  logic core_req_ready;
  logic core_rsp_valid;
  cha_rc_acc_rsp_t core_rsp;

  assign core_req_ready = CORE ? u_rc.pipe_cdc_req_ready : acc_req_ready;
  assign core_rsp_valid = CORE ? u_rc.pipe_cdc_rsp_valid : acc_rsp_valid && acc_rsp_ready_i;
  assign core_rsp = CORE ? u_rc.pipe_cdc_rsp : acc_rsp;

  always_comb begin
    if (CORE) begin
      a_core_request :
      assume (u_rc.cdc_pipe_req_valid == acc_req_valid && u_rc.cdc_pipe_req == acc_req);
    end
  end

  assign acc_req_take = acc_req_valid && core_req_ready;
  assign acc_rsp_take = core_rsp_valid;
  assign snp_take = home_snp_valid && home_snp_ready;
  assign rsp_in_take = home_rsp_in_valid && home_rsp_in_ready;
  assign dat_in_take = home_dat_in_valid && home_dat_in_ready;
  assign home_rsp_out_ready = PROMPT || home_rsp_ready_i;
  assign home_dat_out_ready = PROMPT || home_dat_ready_i;
  assign rsp_out_take = home_rsp_out_valid && home_rsp_out_ready;
  assign dat_out_take = home_dat_out_valid && home_dat_out_ready;
  assign recall_answer = rsp_out_take
      && (home_rsp_out.opcode == RSP_SNP_ACK || home_rsp_out.opcode == RSP_SNP_ACK_DATA);
  assign req_index = addr_index(home_req.addr);
  assign req_slot = txn_slot(home_req.txn_id);

  // Home epoch: one enable after reset, then the home's credit pulses. In a normal start
  // the accelerator sends nothing until the abort of that enable has passed.
  localparam int unsigned START_WAIT = 4;
  logic [2:0] start_count_q;
  logic started_q;
  logic enable;
  logic epoch_changed;
  logic [COUNT_W-1:0] credits_owed_q;

  assign enable = home_epoch == '0 && (ENABLE_FIRST || home_enable_i);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_epoch <= '0;
      epoch_changed <= 1'b0;
      start_count_q <= '0;
      started_q <= 1'b0;
      credits_owed_q <= '0;
    end else begin
      epoch_changed <= enable;
      if (home_epoch != '0 && !started_q) start_count_q <= start_count_q + 1'b1;
      if (start_count_q == 3'(START_WAIT - 1)) started_q <= 1'b1;
      if (enable) home_epoch <= EPOCH_W'(1);
      if (enable) credits_owed_q <= COUNT_W'(REGION_CREDITS);
      else credits_owed_q <= credits_owed_q - COUNT_W'(home_credit) + COUNT_W'(home_req_valid);
    end
  end

  // Accelerator: one request offered at a time, held until taken, tags unique
  logic [RC_TAGS-1:0] tag_open_q;
  logic [RC_TAGS-1:0] tag_store_q;
  logic [RC_TAGS-1:0][2:0] tag_line_q;
  logic [RC_TAGS-1:0] tag_writes_q;
  logic [RC_TAGS-1:0] tag_busy;
  logic acc_offer;

  always_comb begin
    tag_busy = tag_open_q;
    if (acc_req_valid) tag_busy[acc_req.tag] = 1'b1;
    if (acc_rsp_take) tag_busy[core_rsp.tag] = 1'b0;
  end

  assign acc_offer = (!acc_req_valid || core_req_ready) && acc_go_i && !tag_busy[acc_tag_i]
      && !(acc_req_take && acc_req.tag == acc_tag_i) && (!ENABLE_FIRST || started_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_req_valid <= 1'b0;
      acc_req <= '0;
    end else if (acc_offer) begin
      acc_req_valid <= 1'b1;
      acc_req.opcode <= acc_store_i ? ACC_STORE : ACC_LOAD;
      acc_req.tag <= acc_tag_i;
      acc_req.addr <= line_addr(acc_line_i) | (ADDR_W'(acc_beat_i) << (OFFSET_W - 1));
      acc_req.byte_en <= acc_store_i ? acc_byte_en_i : '0;
      acc_req.data <= acc_store_i ? acc_data_i : '0;
    end else if (acc_req_take) begin
      acc_req_valid <= 1'b0;
    end
  end

  // A pulse repays a request of an earlier cycle and never comes with the new epoch
  assign home_credit = rst_n && home_credit_go_i && credits_owed_q != '0 && !epoch_changed;

  // Credit count of the cache by the home's region rules
  logic epoch_seen_changed;
  logic [EPOCH_W-1:0] epoch_seen_q;
  logic [COUNT_W-1:0] credits_q;
  logic [COUNT_W-1:0] credits_now;

  assign epoch_seen_changed = home_epoch != epoch_seen_q;
  assign credits_now = epoch_seen_changed ? '0 : credits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen_q <= '0;
      credits_q <= '0;
    end else begin
      epoch_seen_q <= home_epoch;
      credits_q <= credits_now + COUNT_W'(home_credit)
          - COUNT_W'(home_req_valid && credits_now != '0);
    end
  end

  // Line state as the home and the cache's holding see it
  logic [LINES-1:0] owner_q;
  logic [LINES-1:0] held_q;
  logic [LINES-1:0] reading_q;
  logic [LINES-1:0] leaving_q;
  logic [LINES-1:0] recalling_q;

  // Requests of the cache, by slot
  logic [SLOTS-1:0] slot_open_q;
  logic [SLOTS-1:0] slot_read_q;
  logic [SLOTS-1:0] slot_writeback_q;
  logic [SLOTS-1:0][2:0] slot_line_q;
  logic [SLOTS-1:0][TXN_ID_W-1:0] slot_txn_q;
  logic [SLOTS-1:0] slot_granting_q;
  logic [SLOTS-1:0] slot_answered_q;
  logic [SLOTS-1:0] slot_data_owed_q;
  logic [SLOTS-1:0][TXN_ID_W-1:0] slot_trk_q;
  logic [SLOTS-1:0][BEATS-1:0] slot_beats_q;

  // Grants waiting for the acknowledge
  logic [ACKS-1:0] ack_owed_q;
  logic [ACKS-1:0][TXN_ID_W-1:0] ack_trk_q;
  logic [ACKS-1:0][2:0] ack_line_q;

  // Recalls: offered, taken, answered, data beats, cycles since taken
  logic [RECALLS-1:0] recall_open_q;
  logic [RECALLS-1:0] recall_taken_q;
  logic [RECALLS-1:0] recall_answered_q;
  logic [RECALLS-1:0] recall_data_q;
  logic [RECALLS-1:0] recall_served_q;
  logic [RECALLS-1:0][BEATS-1:0] recall_beats_q;
  logic [RECALLS-1:0][2:0] recall_line_q;
  logic [RECALLS-1:0][TXN_ID_W-1:0] recall_trk_q;
  logic [RECALLS-1:0][AGE_W-1:0] recall_age_q;
  logic [$clog2(RECALLS+1)-1:0] snp_slot_q;

  // Grant being sent: beat 1 follows beat 0 with no other beat between
  logic grant_half_q;
  logic [1:0] grant_slot_q;
  logic [1:0] dat_slot_q;

  // Trackers in use, so that a new one is free
  function automatic logic trk_busy(logic [TXN_ID_W-1:0] trk);
    logic busy;
    busy = 1'b0;
    for (int a = 0; a < ACKS; a++) if (ack_owed_q[a] && ack_trk_q[a] == trk) busy = 1'b1;
    for (int r = 0; r < RECALLS; r++) if (recall_open_q[r] && recall_trk_q[r] == trk) busy = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_open_q[s] && (slot_granting_q[s] || slot_data_owed_q[s]) && slot_trk_q[s] == trk)
        busy = 1'b1;
    end
    if (home_snp_valid && home_snp.trk_id == trk) busy = 1'b1;
    if (home_dat_in_valid && home_dat_in.trk_id == trk) busy = 1'b1;
    if (home_rsp_in_valid && home_rsp_in.opcode == RSP_COMP_DATAREQ && home_rsp_in.trk_id == trk)
      busy = 1'b1;
    return busy;
  endfunction

  // Recall offer: a line owned in the home's view, acknowledged, not being recalled
  logic recall_free;
  logic [$clog2(RECALLS+1)-1:0] recall_slot;
  logic snp_offer;

  always_comb begin
    recall_free = 1'b0;
    recall_slot = '0;
    for (int r = RECALLS - 1; r >= 0; r--) begin
      if (!recall_open_q[r]) begin
        recall_free = 1'b1;
        recall_slot = r[$bits(recall_slot)-1:0];
      end
    end
  end

  assign snp_offer = (!home_snp_valid || home_snp_ready) && home_snp_go_i && recall_free
      && owner_q[home_snp_line_i] && !recalling_q[home_snp_line_i] && !trk_busy(
      home_snp_trk_i
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_snp_valid <= 1'b0;
      home_snp <= '0;
      snp_slot_q <= '0;
    end else if (snp_offer) begin
      home_snp_valid <= 1'b1;
      home_snp.opcode <= SNP_RECALL;
      home_snp.trk_id <= home_snp_trk_i;
      home_snp.addr <= line_addr(home_snp_line_i);
      snp_slot_q <= recall_slot;
    end else if (snp_take) begin
      home_snp_valid <= 1'b0;
    end
  end

  // Completion offer: a writeback or an evict, never while its line is being recalled
  logic rsp_offer;
  logic rsp_datareq;

  assign rsp_offer = (!home_rsp_in_valid || home_rsp_in_ready) && home_rsp_go_i
      && slot_open_q[home_rsp_slot_i] && !slot_read_q[home_rsp_slot_i]
      && !slot_answered_q[home_rsp_slot_i] && !recalling_q[slot_line_q[home_rsp_slot_i]];
  assign rsp_datareq = slot_writeback_q[home_rsp_slot_i] && owner_q[slot_line_q[home_rsp_slot_i]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_rsp_in_valid <= 1'b0;
      home_rsp_in <= '0;
    end else if (rsp_offer && !(rsp_datareq && trk_busy(home_rsp_trk_i))) begin
      home_rsp_in_valid  <= 1'b1;
      home_rsp_in.opcode <= rsp_datareq ? RSP_COMP_DATAREQ : RSP_COMP;
      home_rsp_in.txn_id <= slot_txn_q[home_rsp_slot_i];
      home_rsp_in.trk_id <= home_rsp_trk_i;
      home_rsp_in.grant  <= GRANT_NONE;
      home_rsp_in.error  <= 1'b0;
      home_rsp_in.epoch  <= home_epoch;
    end else if (rsp_in_take) begin
      home_rsp_in_valid <= 1'b0;
    end
  end

  // Grant offer: beat 0 of an open read-own once any recall of its line has ended, or beat 1
  // of the grant under way
  logic dat_free;
  logic dat_first;
  logic dat_second;

  assign dat_free = !home_dat_in_valid || home_dat_in_ready;
  assign dat_first = dat_free && home_dat_go_i && !grant_half_q
      && !(dat_in_take && !home_dat_in.beat) && slot_open_q[home_dat_slot_i]
      && slot_read_q[home_dat_slot_i] && !slot_granting_q[home_dat_slot_i]
      && !recalling_q[slot_line_q[home_dat_slot_i]]
      && !trk_busy(
      home_dat_trk_i
  );
  assign dat_second = dat_free && home_dat_go_i
      && (grant_half_q || (dat_in_take && !home_dat_in.beat));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_dat_in_valid <= 1'b0;
      home_dat_in <= '0;
      dat_slot_q <= '0;
    end else if (dat_first || dat_second) begin
      home_dat_in_valid <= 1'b1;
      home_dat_in.beat <= dat_second;
      home_dat_in.grant <= GRANT_OWNED;
      home_dat_in.epoch <= home_epoch;
      home_dat_in.byte_en <= '1;
      home_dat_in.poison <= home_dat_poison_i;
      home_dat_in.data <= home_dat_data_i;
      if (dat_first) begin
        home_dat_in.txn_id <= slot_txn_q[home_dat_slot_i];
        home_dat_in.trk_id <= home_dat_trk_i;
        home_dat_in.error <= ERRORS && home_dat_error_i;
        dat_slot_q <= home_dat_slot_i;
      end
    end else if (dat_in_take) begin
      home_dat_in_valid <= 1'b0;
    end
  end

  // Recall answers and data of the cache, matched by tracker
  logic answer_match;
  logic [$clog2(RECALLS+1)-1:0] answer_slot;
  logic beat_recall;
  logic [$clog2(RECALLS+1)-1:0] beat_recall_slot;
  logic beat_writeback;
  logic [1:0] beat_slot;
  logic ack_match;
  logic [$clog2(ACKS+1)-1:0] ack_slot;
  logic ack_free;
  logic [$clog2(ACKS+1)-1:0] ack_free_slot;
  logic pipe_answer_match;
  logic [$clog2(RECALLS+1)-1:0] pipe_answer_slot;

  always_comb begin
    answer_match = 1'b0;
    answer_slot = '0;
    beat_recall = 1'b0;
    beat_recall_slot = '0;
    pipe_answer_match = 1'b0;
    pipe_answer_slot = '0;
    for (int r = 0; r < RECALLS; r++) begin
      if (recall_taken_q[r] && !recall_answered_q[r] && recall_trk_q[r] == home_rsp_out.trk_id) begin
        answer_match = 1'b1;
        answer_slot  = r[$bits(answer_slot)-1:0];
      end
      if (recall_taken_q[r] && recall_trk_q[r] == home_dat_out.trk_id
          && !recall_beats_q[r][home_dat_out.beat]) begin
        beat_recall = 1'b1;
        beat_recall_slot = r[$bits(beat_recall_slot)-1:0];
      end
      if (recall_taken_q[r] && !recall_served_q[r]
          && recall_trk_q[r] == u_rc.pipe_home_answer.trk_id) begin
        pipe_answer_match = 1'b1;
        pipe_answer_slot  = r[$bits(pipe_answer_slot)-1:0];
      end
    end
    beat_writeback = 1'b0;
    beat_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_open_q[s] && slot_data_owed_q[s] && slot_trk_q[s] == home_dat_out.trk_id
          && !slot_beats_q[s][home_dat_out.beat]) begin
        beat_writeback = 1'b1;
        beat_slot = s[1:0];
      end
    end
    ack_match = 1'b0;
    ack_slot = '0;
    ack_free = 1'b0;
    ack_free_slot = '0;
    for (int a = ACKS - 1; a >= 0; a--) begin
      if (ack_owed_q[a] && ack_trk_q[a] == home_rsp_out.trk_id) begin
        ack_match = 1'b1;
        ack_slot  = a[$bits(ack_slot)-1:0];
      end
      if (!ack_owed_q[a]) begin
        ack_free = 1'b1;
        ack_free_slot = a[$bits(ack_free_slot)-1:0];
      end
    end
  end

  // Property checks of this cycle
  logic recall_once_ok;
  logic recall_prompt_ok;
  logic response_once_ok;
  logic read_own_ok;
  logic credit_ok;
  logic port_known_ok;

  always_comb begin
    recall_once_ok = 1'b1;
    if (recall_answer && !answer_match) recall_once_ok = 1'b0;
    if (recall_answer && answer_match && home_rsp_out.opcode == RSP_SNP_ACK
        && recall_beats_q[answer_slot] != '0)
      recall_once_ok = 1'b0;
    if (dat_out_take && !beat_recall && !beat_writeback) recall_once_ok = 1'b0;
    if (dat_out_take && beat_recall && recall_answered_q[beat_recall_slot]
        && !recall_data_q[beat_recall_slot])
      recall_once_ok = 1'b0;

    recall_prompt_ok = 1'b1;
    for (int r = 0; r < RECALLS; r++) begin
      if (RECALL_BOUND != 0 && recall_taken_q[r] && !recall_answered_q[r]
          && recall_age_q[r] >= AGE_W'(RECALL_BOUND)
          && !(recall_answer && answer_match && answer_slot == r[$bits(
              answer_slot
          )-1:0]))
        recall_prompt_ok = 1'b0;
    end

    response_once_ok = !acc_rsp_take || (tag_open_q[core_rsp.tag]
        && core_rsp.opcode == (tag_store_q[core_rsp.tag] ? ACC_STORE : ACC_LOAD));

    read_own_ok = !(home_req_valid && home_req.opcode == OP_READ_OWN
        && (held_q[req_index] || reading_q[req_index] || leaving_q[req_index]));

    credit_ok = !home_req_valid || credits_now != '0;

    port_known_ok = !home_req_valid ||
        (txn_known(home_req.txn_id) && !slot_open_q[req_slot] && (home_req.opcode == OP_READ_OWN) ==
         !home_req.txn_id[RC_TXN_TABLE_BIT] && home_req.addr[ADDR_W-1:OFFSET_W+3] == '0);
    if (rsp_out_take && home_rsp_out.opcode == RSP_ACK && !ack_match) port_known_ok = 1'b0;
  end

  // Recall state after this cycle's answer and beat
  logic [RECALLS-1:0] recall_answered_next;
  logic [RECALLS-1:0] recall_data_next;
  logic [RECALLS-1:0][BEATS-1:0] recall_beats_next;
  logic [RECALLS-1:0] recall_done;

  always_comb begin
    for (int r = 0; r < RECALLS; r++) begin
      recall_answered_next[r] = recall_answered_q[r];
      recall_data_next[r] = recall_data_q[r];
      recall_beats_next[r] = recall_beats_q[r];
      if (recall_answer && answer_match && answer_slot == r[$bits(answer_slot)-1:0]) begin
        recall_answered_next[r] = 1'b1;
        recall_data_next[r] = home_rsp_out.opcode == RSP_SNP_ACK_DATA;
      end
      if (dat_out_take && beat_recall && beat_recall_slot == r[$bits(beat_recall_slot)-1:0])
        recall_beats_next[r][home_dat_out.beat] = 1'b1;
      recall_done[r] = recall_answered_next[r]
          && (!recall_data_next[r] || recall_beats_next[r] == '1);
    end
  end

  // Bookkeeping
  logic [LINES-1:0] phase_refilled;
  logic [LINES-1:0][2:0] phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_open_q <= '0;
      tag_store_q <= '0;
      tag_line_q <= '0;
      tag_writes_q <= '0;
      owner_q <= '0;
      held_q <= '0;
      reading_q <= '0;
      leaving_q <= '0;
      recalling_q <= '0;
      slot_open_q <= '0;
      slot_read_q <= '0;
      slot_writeback_q <= '0;
      slot_line_q <= '0;
      slot_txn_q <= '0;
      slot_granting_q <= '0;
      slot_answered_q <= '0;
      slot_data_owed_q <= '0;
      slot_trk_q <= '0;
      slot_beats_q <= '0;
      ack_owed_q <= '0;
      ack_trk_q <= '0;
      ack_line_q <= '0;
      recall_open_q <= '0;
      recall_taken_q <= '0;
      recall_answered_q <= '0;
      recall_data_q <= '0;
      recall_served_q <= '0;
      recall_beats_q <= '0;
      recall_line_q <= '0;
      recall_trk_q <= '0;
      recall_age_q <= '0;
      grant_half_q <= 1'b0;
      grant_slot_q <= '0;
      phase_q <= '0;
    end else begin
      // Accelerator requests and responses
      if (acc_req_take) begin
        tag_open_q[acc_req.tag]   <= 1'b1;
        tag_store_q[acc_req.tag]  <= acc_req.opcode == ACC_STORE;
        tag_line_q[acc_req.tag]   <= addr_index(acc_req.addr);
        tag_writes_q[acc_req.tag] <= acc_req.opcode == ACC_STORE && acc_req.byte_en != '0;
      end
      if (acc_rsp_take) begin
        tag_open_q[core_rsp.tag] <= 1'b0;
        if (tag_writes_q[core_rsp.tag] && !core_rsp.error
            && phase_q[tag_line_q[core_rsp.tag]] == 3'(PHASE_FILLED))
          phase_q[tag_line_q[core_rsp.tag]] <= 3'(PHASE_STORED);
      end

      // Requests of the cache
      if (home_req_valid) begin
        slot_open_q[req_slot] <= 1'b1;
        slot_read_q[req_slot] <= home_req.opcode == OP_READ_OWN;
        slot_writeback_q[req_slot] <= home_req.opcode == OP_WRITEBACK;
        slot_line_q[req_slot] <= req_index;
        slot_txn_q[req_slot] <= home_req.txn_id;
        slot_granting_q[req_slot] <= 1'b0;
        slot_answered_q[req_slot] <= 1'b0;
        slot_data_owed_q[req_slot] <= 1'b0;
        slot_beats_q[req_slot] <= '0;
        if (home_req.opcode == OP_READ_OWN) begin
          reading_q[req_index] <= 1'b1;
        end else begin
          leaving_q[req_index] <= 1'b1;
          held_q[req_index] <= 1'b0;
        end
      end

      // Completions offered: the owner leaves with the writeback or evict the home serves
      if (rsp_offer && !(rsp_datareq && trk_busy(home_rsp_trk_i))) begin
        slot_answered_q[home_rsp_slot_i] <= 1'b1;
        if (rsp_datareq) begin
          slot_data_owed_q[home_rsp_slot_i] <= 1'b1;
          slot_trk_q[home_rsp_slot_i] <= home_rsp_trk_i;
          owner_q[slot_line_q[home_rsp_slot_i]] <= 1'b0;
        end else if (!slot_writeback_q[home_rsp_slot_i]) begin
          owner_q[slot_line_q[home_rsp_slot_i]] <= 1'b0;
        end
      end
      if (rsp_in_take && home_rsp_in.opcode == RSP_COMP) begin
        slot_open_q[txn_slot(home_rsp_in.txn_id)] <= 1'b0;
        leaving_q[slot_line_q[txn_slot(home_rsp_in.txn_id)]] <= 1'b0;
      end

      // Grants
      if (dat_first) begin
        slot_granting_q[home_dat_slot_i] <= 1'b1;
        slot_trk_q[home_dat_slot_i] <= home_dat_trk_i;
      end
      if (dat_in_take && !home_dat_in.beat) begin
        grant_half_q <= 1'b1;
        grant_slot_q <= dat_slot_q;
      end
      if (dat_second) grant_half_q <= 1'b0;
      if (dat_in_take && home_dat_in.beat) begin
        slot_open_q[grant_slot_q] <= 1'b0;
        reading_q[slot_line_q[grant_slot_q]] <= 1'b0;
        if (!home_dat_in.error) begin
          held_q[slot_line_q[grant_slot_q]] <= 1'b1;
          ack_owed_q[ack_free_slot] <= 1'b1;
          ack_trk_q[ack_free_slot] <= home_dat_in.trk_id;
          ack_line_q[ack_free_slot] <= slot_line_q[grant_slot_q];
          if (phase_q[slot_line_q[grant_slot_q]] == 3'd0)
            phase_q[slot_line_q[grant_slot_q]] <= 3'(PHASE_FILLED);
          if (phase_q[slot_line_q[grant_slot_q]] == 3'(PHASE_RECALLED))
            phase_q[slot_line_q[grant_slot_q]] <= 3'(PHASE_REFILLED);
        end
      end

      // Acknowledges: the line becomes the region's in the home's view
      if (rsp_out_take && home_rsp_out.opcode == RSP_ACK && ack_match) begin
        ack_owed_q[ack_slot] <= 1'b0;
        owner_q[ack_line_q[ack_slot]] <= 1'b1;
      end

      // Recalls
      for (int r = 0; r < RECALLS; r++) begin
        if (recall_taken_q[r] && recall_age_q[r] != '1) recall_age_q[r] <= recall_age_q[r] + 1'b1;
      end
      if (snp_offer) begin
        recall_open_q[recall_slot] <= 1'b1;
        recall_taken_q[recall_slot] <= 1'b0;
        recall_answered_q[recall_slot] <= 1'b0;
        recall_data_q[recall_slot] <= 1'b0;
        recall_served_q[recall_slot] <= 1'b0;
        recall_beats_q[recall_slot] <= '0;
        recall_line_q[recall_slot] <= home_snp_line_i;
        recall_trk_q[recall_slot] <= home_snp_trk_i;
        recalling_q[home_snp_line_i] <= 1'b1;
      end
      if (snp_take) begin
        recall_taken_q[snp_slot_q] <= 1'b1;
        recall_age_q[snp_slot_q]   <= AGE_W'(1);
      end

      // The pipeline's answer ends the cache's hold on the line
      if (u_rc.pipe_home_answer_valid && pipe_answer_match) begin
        recall_served_q[pipe_answer_slot] <= 1'b1;
        held_q[recall_line_q[pipe_answer_slot]] <= 1'b0;
      end

      // Answers and data beats; a recall ends with its answer and any data
      if (recall_answer && answer_match) begin
        owner_q[recall_line_q[answer_slot]] <= 1'b0;
        if (home_rsp_out.opcode == RSP_SNP_ACK_DATA
            && phase_q[recall_line_q[answer_slot]] == 3'(PHASE_STORED))
          phase_q[recall_line_q[answer_slot]] <= 3'(PHASE_RECALLED);
      end
      for (int r = 0; r < RECALLS; r++) begin
        if (recall_taken_q[r] && recall_done[r]) begin
          recall_open_q[r] <= 1'b0;
          recall_taken_q[r] <= 1'b0;
          recalling_q[recall_line_q[r]] <= 1'b0;
        end else if (recall_taken_q[r]) begin
          recall_answered_q[r] <= recall_answered_next[r];
          recall_data_q[r] <= recall_data_next[r];
          recall_beats_q[r] <= recall_beats_next[r];
        end
      end

      // Data beats of writebacks
      if (dat_out_take && !beat_recall && beat_writeback) begin
        slot_beats_q[beat_slot][home_dat_out.beat] <= 1'b1;
        if (slot_beats_q[beat_slot] != '0) begin
          slot_open_q[beat_slot] <= 1'b0;
          leaving_q[slot_line_q[beat_slot]] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LINES; l++) phase_refilled[l] = phase_q[l] == 3'(PHASE_REFILLED);
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef CHA_RC_COVER
      c_filled : cover (phase_q != '0);
      c_recalled : cover (recall_answer && home_rsp_out.opcode == RSP_SNP_ACK_DATA);
      c_line_round_trip : cover (phase_refilled != '0);
`endif
`ifdef CHA_RC_PROVE
      a_recall_once : assert (recall_once_ok);
      a_recall_bound : assert (recall_prompt_ok);
      a_response_once : assert (response_once_ok);
      a_read_own : assert (read_own_ok);
      a_credit : assert (credit_ok);
      a_port_known : assert (port_known_ok);
`endif
    end
  end

endmodule
