// Fabric crossing checker

module cha_rc_cdc_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    localparam int unsigned PTR_W = $clog2(RC_CDC_DEPTH) + 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fab_clk,
    input logic                            fab_rst_n,
    input logic                            fab_port_rst_n,
    input logic                            fab_ptr_rst_n,
    input logic                            acc_req_valid_i,
    input logic                            acc_req_ready_o,
    input cha_rc_acc_req_t                 acc_req_i,
    input logic                            acc_rsp_valid_o,
    input logic                            acc_rsp_ready_i,
    input cha_rc_acc_rsp_t                 acc_rsp_o,
    input logic                            cdc_pipe_req_valid,
    input logic                            pipe_cdc_req_ready,
    input cha_rc_acc_req_t                 cdc_pipe_req,
    input logic                            pipe_cdc_rsp_valid,
    input cha_rc_acc_rsp_t                 pipe_cdc_rsp,
    input logic                            hold_q,
    input logic                            open_q,
    input logic                            fab_open,
    input logic                            fab_reset_seen,
    input logic            [RC_REQS_W-1:0] reqs_q,
    input logic                            buffer_valid,
    input logic                            buffer_empty,
    input logic                            rsp_push_ready,
    input logic                            rsp_fifo_empty,
    input logic                            req_pop_valid,
    input logic                            queue_write,
    input logic                            queue_ready,
    input logic                            req_push_fire,
    input logic                            req_wr_held,
    input logic                            req_wr_advance,
    input logic            [    PTR_W-1:0] req_wr_gray,
    input logic            [    PTR_W-1:0] req_rd_gray,
    input logic            [    PTR_W-1:0] rsp_wr_gray,
    input logic            [    PTR_W-1:0] rsp_rd_gray
);

  function automatic logic [PTR_W-1:0] to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [PTR_W-1:0] req_wr_position;
  logic [PTR_W-1:0] req_rd_position;

  assign req_wr_position = to_binary(req_wr_gray) + PTR_W'(req_wr_held);
  assign req_rd_position = to_binary(req_rd_gray);

  // Gray pointers move by one bit at most on each edge of their own clock
  a_req_wr_gray :
  assert property (@(posedge fab_clk) disable iff (!fab_ptr_rst_n) $countones(
      req_wr_gray ^ $past(req_wr_gray)
  ) <= 1);

  a_rsp_rd_gray :
  assert property (@(posedge fab_clk) disable iff (!fab_ptr_rst_n) $countones(
      rsp_rd_gray ^ $past(rsp_rd_gray)
  ) <= 1);

  // Keep the core side's last pointers in flops that reset with them
  // A core reset one edge long ends in the time step of that edge, so the check runs there and
  // $past would still return the pointers from before the reset.
  logic [PTR_W-1:0] req_rd_gray_q;
  logic [PTR_W-1:0] rsp_wr_gray_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_rd_gray_q <= '0;
      rsp_wr_gray_q <= '0;
    end else begin
      req_rd_gray_q <= req_rd_gray;
      rsp_wr_gray_q <= rsp_wr_gray;
    end
  end

  a_req_rd_gray :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      req_rd_gray ^ req_rd_gray_q
  ) <= 1);

  a_rsp_wr_gray :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      rsp_wr_gray ^ rsp_wr_gray_q
  ) <= 1);

  // Occupancy of each FIFO stays between empty and full
  a_req_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || !fab_ptr_rst_n)
      PTR_W'(req_wr_position - req_rd_position) <= PTR_W'(RC_CDC_DEPTH));

  a_rsp_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || !fab_ptr_rst_n) PTR_W'(to_binary(
      rsp_wr_gray
  ) - to_binary(
      rsp_rd_gray
  )) <= PTR_W'(RC_CDC_DEPTH));

  // A request is written and committed on consecutive fabric edges, and never during a port reset
  a_req_commit_follows_write :
  assert property (@(posedge fab_clk) disable iff (!fab_ptr_rst_n) req_wr_advance
      |-> fab_port_rst_n && $past(
      req_push_fire
  ));

  // The write address moves past an entry only on the edge after a push
  a_req_held_follows_write :
  assert property (@(posedge fab_clk) disable iff (!fab_ptr_rst_n) req_wr_held |-> $past(
      req_push_fire
  ));

  // Mark the entry written on the last fabric edge before the port reset asserts
  // The mark holds until a request of the new fabric writes the same place.
  logic             req_written_q;
  logic [PTR_W-1:0] req_written_position_q;
  logic             doomed_q;
  logic [PTR_W-1:0] doomed_position_q;

  always @(posedge fab_clk or negedge fab_port_rst_n) begin
    if (!fab_port_rst_n) begin
      if (!rst_n) begin
        doomed_q <= 1'b0;
      end else if (req_written_q) begin
        doomed_q <= 1'b1;
        doomed_position_q <= req_written_position_q;
      end
    end else begin
      req_written_q <= req_push_fire;
      req_written_position_q <= req_wr_position;
      if (req_push_fire && (req_wr_position == doomed_position_q)) doomed_q <= 1'b0;
    end
  end

  // An entry written in the cycle in which a fabric reset asserts never reaches the core
  a_reset_entry_never_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_pipe_req_valid && pipe_cdc_req_ready
      |-> !(doomed_q && (req_rd_position == doomed_position_q)));

  // The response buffer writes the FIFO only when it has room, and its tag queue never fills
  a_rsp_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_valid |-> rsp_push_ready);

  a_tag_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_write |-> queue_ready);

  // No transfer while the logic behind the port is in reset
  a_no_accept_fab_reset :
  assert property (@(posedge fab_clk) (!fab_rst_n || !rst_n || !fab_port_rst_n)
      |-> !acc_req_ready_o && !acc_rsp_valid_o);

  a_no_take_core_reset :
  assert property (@(posedge clk) !rst_n |-> !cdc_pipe_req_valid);

  // Accelerator port handshakes
  a_rsp_stable :
  assert property (@(posedge fab_clk) disable iff (!fab_port_rst_n)
      acc_rsp_valid_o && !acc_rsp_ready_i |=> acc_rsp_valid_o && $stable(
      acc_rsp_o
  ));

  a_pipe_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdc_pipe_req_valid && !pipe_cdc_req_ready |=> cdc_pipe_req_valid && $stable(
      cdc_pipe_req
  ));

  a_acc_req_stable :
  assume property (@(posedge fab_clk) disable iff (!fab_port_rst_n)
      acc_req_valid_i && !acc_req_ready_o |=> acc_req_valid_i && $stable(
      acc_req_i
  ));

  // The port opens only after a fabric reset has been seen out and the old requests have left
  a_hold_closed :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> !open_q);

  a_open_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      open_q
  ) |-> (reqs_q == '0) && buffer_empty && rsp_fifo_empty && !req_pop_valid);

  a_held_no_new_offer :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q && !$past(
      cdc_pipe_req_valid && !pipe_cdc_req_ready
  ) |-> !cdc_pipe_req_valid);

  a_seen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) fab_reset_seen |=> hold_q);

  a_ready_open :
  assert property (@(posedge fab_clk) disable iff (!fab_port_rst_n)
      (acc_req_ready_o || acc_rsp_valid_o) |-> fab_open);

  // Exactly one response for each request tag in the core
  logic [RC_TAGS-1:0] tag_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (pipe_cdc_rsp_valid) begin
        a_rsp_tag_busy :
        assert (tag_busy_q[pipe_cdc_rsp.tag])
        else $error("response for tag %0d, which has no request in the core", pipe_cdc_rsp.tag);
        tag_busy_q[pipe_cdc_rsp.tag] <= 1'b0;
      end
      if (cdc_pipe_req_valid && pipe_cdc_req_ready) begin
        a_req_tag_free :
        assert (!tag_busy_q[cdc_pipe_req.tag]
                || (pipe_cdc_rsp_valid && (pipe_cdc_rsp.tag == cdc_pipe_req.tag)))
        else $error("request with tag %0d, which is still in the core", cdc_pipe_req.tag);
        tag_busy_q[cdc_pipe_req.tag] <= 1'b1;
      end
    end
  end

  a_reqs_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reqs_q) == $countones(tag_busy_q));

  // Reach the states the crossing is about
  c_fab_reset_with_reqs :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fab_reset_seen) && (reqs_q != '0));

  c_held_with_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) hold_q && !buffer_empty);

  c_req_fifo_full :
  cover property (@(posedge fab_clk) disable iff (!fab_port_rst_n)
      acc_req_valid_i && !acc_req_ready_o && fab_open);

endmodule

bind cha_rc_cdc cha_rc_cdc_checker u_cha_rc_cdc_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .fab_clk           (fab_clk),
    .fab_rst_n         (fab_rst_n),
    .fab_port_rst_n    (fab_port_rst_n),
    .fab_ptr_rst_n     (fab_ptr_rst_n),
    .acc_req_valid_i   (acc_req_valid_i),
    .acc_req_ready_o   (acc_req_ready_o),
    .acc_req_i         (acc_req_i),
    .acc_rsp_valid_o   (acc_rsp_valid_o),
    .acc_rsp_ready_i   (acc_rsp_ready_i),
    .acc_rsp_o         (acc_rsp_o),
    .cdc_pipe_req_valid(cdc_pipe_req_valid_o),
    .pipe_cdc_req_ready(pipe_cdc_req_ready_i),
    .cdc_pipe_req      (cdc_pipe_req_o),
    .pipe_cdc_rsp_valid(pipe_cdc_rsp_valid_i),
    .pipe_cdc_rsp      (pipe_cdc_rsp_i),
    .hold_q            (hold_q),
    .open_q            (open_q),
    .fab_open          (fab_open),
    .fab_reset_seen    (fab_reset_seen),
    .reqs_q            (reqs_q),
    .buffer_valid      (buffer_valid),
    .buffer_empty      (buffer_empty),
    .rsp_push_ready    (rsp_push_ready),
    .rsp_fifo_empty    (rsp_fifo_empty),
    .req_pop_valid     (req_pop_valid),
    .queue_write       (u_rsp_buffer.write),
    .queue_ready       (u_rsp_buffer.queue_ready),
    .req_push_fire     (u_req_fifo.push_fire),
    .req_wr_held       (u_req_fifo.wr_held),
    .req_wr_advance    (u_req_fifo.wr_advance),
    .req_wr_gray       (u_req_fifo.wr_gray_q),
    .req_rd_gray       (u_req_fifo.rd_gray_q),
    .rsp_wr_gray       (u_rsp_fifo.wr_gray_q),
    .rsp_rd_gray       (u_rsp_fifo.rd_gray_q)
);
