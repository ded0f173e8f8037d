// Region cache writeback table checker

module cha_rc_wb_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(RC_WB + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           wb_pipe_reserve_ok_o,
    input logic                           pipe_wb_reserve_i,
    input cha_line_t                      pipe_wb_lookup_line_i,
    input logic                           wb_pipe_lookup_hit_o,
    input cha_rc_wb_idx_t                 wb_pipe_lookup_entry_o,
    input logic                           wb_pipe_lookup_writeback_o,
    input logic                           wb_miss_free_valid_o,
    input cha_rc_wb_idx_t                 wb_miss_free_entry_o,
    input logic                           pipe_wb_victim_valid_i,
    input cha_rc_victim_t                 pipe_wb_victim_i,
    input logic                           pipe_wb_recall_valid_i,
    input cha_rc_wb_idx_t                 pipe_wb_recall_entry_i,
    input logic            [RC_HOMES-1:0] wb_home_req_valid_o,
    input logic            [RC_HOMES-1:0] home_wb_req_ready_i,
    input cha_rc_wb_req_t  [RC_HOMES-1:0] wb_home_req_o,
    input logic            [RC_HOMES-1:0] wb_home_data_valid_o,
    input logic            [RC_HOMES-1:0] home_wb_data_ready_i,
    input cha_rc_wb_data_t [RC_HOMES-1:0] wb_home_data_o,
    input logic            [RC_HOMES-1:0] home_tbl_rsp_valid_i,
    input cha_rsp_t        [RC_HOMES-1:0] home_tbl_rsp_i,
    input logic            [RC_HOMES-1:0] home_abort_i,
    input logic            [RC_HOMES-1:0] wb_regs_err_valid_o,
    input cha_rc_err_rec_t [RC_HOMES-1:0] wb_regs_err_rec_o,
    input logic            [ COUNT_W-1:0] reserved_q,
    input logic            [ COUNT_W-1:0] free_count,
    input logic            [ COUNT_W-1:0] release_total,
    input cha_rc_wb_idx_t                 alloc_entry,
    input logic            [   RC_WB-1:0] entry_valid,
    input cha_line_t       [   RC_WB-1:0] line_q,
    input logic            [RC_HOMES-1:0] out_valid_q,
    input cha_rc_wb_idx_t  [RC_HOMES-1:0] out_entry_q
);

  // Shadow of every entry, kept from the port events alone
  logic [RC_WB-1:0] busy_q;
  logic [RC_WB-1:0] holds_q;
  logic [RC_WB-1:0] unsent_q;
  logic [RC_WB-1:0] sent_q;
  logic [RC_WB-1:0] data_asked_q;
  logic [RC_WB-1:0] dirty_q;
  cha_line_t [RC_WB-1:0] shadow_line_q;
  logic [RC_WB-1:0][TXN_ID_W-1:0] shadow_trk_q;
  cha_rc_home_t [RC_WB-1:0] shadow_home;

  for (genvar e = 0; e < RC_WB; e++) begin : g_shadow
    logic alloc;
    logic dropped;
    logic sent;
    logic recalled;
    logic answered;
    logic asked;
    logic freed;

    assign shadow_home[e] = rc_line_home(shadow_line_q[e]);
    assign alloc = pipe_wb_victim_valid_i && (alloc_entry == cha_rc_wb_idx_t'(e))
        && !home_abort_i[rc_line_home(
        pipe_wb_victim_i.line
    )];
    assign dropped = busy_q[e] && home_abort_i[shadow_home[e]];
    assign recalled = pipe_wb_recall_valid_i && (pipe_wb_recall_entry_i == cha_rc_wb_idx_t'(e));
    assign freed = wb_miss_free_valid_o && (wb_miss_free_entry_o == cha_rc_wb_idx_t'(e));

    always_comb begin
      sent = 1'b0;
      answered = 1'b0;
      asked = 1'b0;
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (wb_home_req_valid_o[h] && home_wb_req_ready_i[h]
            && (wb_home_req_o[h].entry == cha_rc_wb_idx_t'(e))) begin
          sent = 1'b1;
        end
        if (home_tbl_rsp_valid_i[h] && home_tbl_rsp_i[h].txn_id == rc_wb_txn(
                cha_rc_wb_idx_t'(e)
            ) && (shadow_home[e] == cha_rc_home_t'(h)) && sent_q[e] &&
                ((home_tbl_rsp_i[h].opcode == RSP_COMP) ||
                 (home_tbl_rsp_i[h].opcode == RSP_COMP_DATAREQ))) begin
          answered = 1'b1;
          asked = !home_tbl_rsp_i[h].error && (home_tbl_rsp_i[h].opcode == RSP_COMP_DATAREQ);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[e] <= 1'b0;
        holds_q[e] <= 1'b0;
        unsent_q[e] <= 1'b0;
        sent_q[e] <= 1'b0;
        data_asked_q[e] <= 1'b0;
      end else if (dropped || freed) begin
        busy_q[e] <= 1'b0;
        holds_q[e] <= 1'b0;
        unsent_q[e] <= 1'b0;
        sent_q[e] <= 1'b0;
        data_asked_q[e] <= 1'b0;
      end else if (alloc) begin
        busy_q[e] <= 1'b1;
        holds_q[e] <= 1'b1;
        unsent_q[e] <= 1'b1;
        sent_q[e] <= 1'b0;
        data_asked_q[e] <= 1'b0;
      end else begin
        if (recalled) holds_q[e] <= 1'b0;
        if (sent || recalled) unsent_q[e] <= 1'b0;
        if (sent) sent_q[e] <= 1'b1;
        if (answered) sent_q[e] <= 1'b0;
        if (asked) data_asked_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc) begin
        shadow_line_q[e] <= pipe_wb_victim_i.line;
        dirty_q[e] <= pipe_wb_victim_i.dirty;
      end
      if (asked) shadow_trk_q[e] <= home_tbl_rsp_i[shadow_home[e]].trk_id;
    end

    // The table agrees with the shadow on which entries hold a victim
    a_entry_busy :
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[e] == busy_q[e]);

    a_entry_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      busy_q[e] |-> (line_q[e] == shadow_line_q[e]));

    // A free is reported once, and a victim goes only into a free entry
    a_free_once :
    assert property (@(posedge clk) disable iff (!rst_n) freed |-> busy_q[e]);

    a_alloc_free_entry :
    assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !busy_q[e]);

    a_recall_busy :
    assert property (@(posedge clk) disable iff (!rst_n) recalled |-> busy_q[e]);

    // One line in the table at most once
    for (genvar other = e + 1; other < RC_WB; other++) begin : g_pair
      a_line_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(busy_q[e] && busy_q[other] && (shadow_line_q[e] == shadow_line_q[other])));
    end
  end

  // A writeback or evict leaves only for a line still owned, once, toward its own home
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_home
    a_req_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_home_req_valid_o[h] && home_wb_req_ready_i[h] |->
        unsent_q[wb_home_req_o[h].entry]
        && (wb_home_req_o[h].line == shadow_line_q[wb_home_req_o[h].entry])
        && (wb_home_req_o[h].writeback == dirty_q[wb_home_req_o[h].entry])
        && (rc_line_home(
        wb_home_req_o[h].line
    ) == cha_rc_home_t'(h)));

    // An offer changes only when it leaves, a recall cancels it or its home aborts
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_home_req_valid_o[h] && !home_wb_req_ready_i[h]
      && !(pipe_wb_recall_valid_i && (pipe_wb_recall_entry_i == wb_home_req_o[h].entry)) |=>
        home_abort_i[h] || (wb_home_req_valid_o[h] && $stable(
        wb_home_req_o[h]
    )));

    // Writeback data goes only after a data request, with its tracker
    a_data_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_home_data_valid_o[h] |->
        data_asked_q[out_entry_q[h]]
        && (wb_home_data_o[h].trk_id == shadow_trk_q[out_entry_q[h]])
        && (shadow_home[out_entry_q[h]] == cha_rc_home_t'(h)));

    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_home_data_valid_o[h] && !home_wb_data_ready_i[h] && !home_abort_i[h] |=>
        home_abort_i[h] || (wb_home_data_valid_o[h] && $stable(
        wb_home_data_o[h]
    )));

    a_out_valid :
    assert property (@(posedge clk) disable iff (!rst_n) wb_home_data_valid_o[h] == (out_valid_q[h] && !home_abort_i[h]));

    a_err_home :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_regs_err_valid_o[h] |->
        (wb_regs_err_rec_o[h].home == cha_rc_home_t'(h))
        && ((wb_regs_err_rec_o[h].code == RC_ERR_ANSWER)
        || (wb_regs_err_rec_o[h].code == RC_ERR_WB_TIMEOUT)
        || (wb_regs_err_rec_o[h].code == RC_ERR_UNEXP_RSP)));
  end

  // A recall that meets a line already taken by a recall gets no data
  a_lookup_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_pipe_lookup_hit_o && !holds_q[wb_pipe_lookup_entry_o] |-> !wb_pipe_lookup_writeback_o);

  a_lookup_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_pipe_lookup_hit_o |->
      busy_q[wb_pipe_lookup_entry_o]
      && (shadow_line_q[wb_pipe_lookup_entry_o] == pipe_wb_lookup_line_i));

  // Reservations never exceed the free entries, and every victim had one
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= free_count);

  a_reserve_ok :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_wb_reserve_i |-> wb_pipe_reserve_ok_o);

  a_victim_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_wb_victim_valid_i |-> (reserved_q != '0));

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (COUNT_W + 1)'(release_total) + (COUNT_W + 1)'(pipe_wb_victim_valid_i)
      <= (COUNT_W + 1)'(reserved_q) + (COUNT_W + 1)'(pipe_wb_reserve_i));

  // Reach the cases the table is about
  c_recall_unsent :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_wb_recall_valid_i && unsent_q[pipe_wb_recall_entry_i]);

  c_recall_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_wb_recall_valid_i && sent_q[pipe_wb_recall_entry_i]);

  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);

endmodule

bind cha_rc_wb cha_rc_wb_checker u_cha_rc_wb_checker (.*);
