// Fabric clock crossing

module cha_rc_cdc
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            fab_clk,
    input  logic                            fab_rst_n,
    input  logic                            acc_req_valid_i,
    output logic                            acc_req_ready_o,
    input  cha_rc_acc_req_t                 acc_req_i,
    output logic                            acc_rsp_valid_o,
    input  logic                            acc_rsp_ready_i,
    output cha_rc_acc_rsp_t                 acc_rsp_o,
    output logic                            cdc_pipe_req_valid_o,
    input  logic                            pipe_cdc_req_ready_i,
    output cha_rc_acc_req_t                 cdc_pipe_req_o,
    input  logic                            pipe_cdc_rsp_valid_i,
    input  cha_rc_acc_rsp_t                 pipe_cdc_rsp_i,
    input  logic                            regs_cdc_fab_enable_i,
    output logic                            cdc_regs_port_ready_o,
    output logic                            cdc_regs_reset_hold_o,
    output logic                            cdc_regs_fab_in_reset_o,
    output logic            [RC_REQS_W-1:0] cdc_regs_reqs_o
);

  localparam int unsigned COUNT_W = $clog2(RC_CDC_DEPTH + 1);

  // Core side
  logic                            fab_rst_core_n;
  logic                            fab_up_core;
  logic                            fab_reset_seen;
  logic                            fab_alive_core;
  logic                            fab_ready_core;
  logic                            fab_ready_core_q;
  logic                            hold_q;
  logic                            open_q;
  logic                            release_hold;
  logic                            req_pop_valid;
  logic                            req_pop_ready;
  logic                            offered_q;
  logic                            req_take;
  logic            [RC_REQS_W-1:0] reqs_q;
  logic                            buffer_valid;
  cha_rc_acc_rsp_t                 buffer_rsp;
  logic                            buffer_empty;
  logic            [  COUNT_W-1:0] rsp_free;
  logic                            rsp_fifo_empty;
  // The FIFOs' other status outputs are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                            rsp_push_ready;
  logic            [  COUNT_W-1:0] req_core_count;
  logic            [  COUNT_W-1:0] req_fab_free;
  logic            [  COUNT_W-1:0] rsp_fab_count;
  // verilator lint_on UNUSEDSIGNAL

  // Fabric side
  logic                            fab_ptr_rst_n;
  logic                            fab_port_rst_n;
  logic                            fab_alive_q;
  logic                            fab_open;
  logic                            fab_enable;
  logic                            fab_port_ready_q;
  logic                            req_fab_empty;
  logic                            req_push_ready;
  logic                            rsp_pop_valid;
  logic                            rsp_pop_ready;

  // Reset views of the fabric
  // The core's view of a fabric reset asserts with fab_rst_n at once, so a reset pulse of any
  // width is seen. Its three stages hold open_q in reset until fab_reset_seen is certain to be
  // high, so open_q never sets from a view of the fabric taken before the reset.
  cha_reset_sync #(
      .STAGES(3)
  ) u_fab_reset_core (
      .clk    (clk),
      .rst_n_i(rst_n && fab_rst_n),
      .rst_n_o(fab_rst_core_n)
  );

  cha_sync u_fab_up_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(fab_rst_core_n),
      .data_o(fab_up_core)
  );

  assign fab_reset_seen = !fab_up_core;

  cha_sync u_fab_alive_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(fab_alive_q),
      .data_o(fab_alive_core)
  );

  cha_sync u_fab_ready_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(fab_port_ready_q),
      .data_o(fab_ready_core)
  );

  cha_reset_sync u_ptr_reset_fab (
      .clk    (fab_clk),
      .rst_n_i(rst_n),
      .rst_n_o(fab_ptr_rst_n)
  );

  cha_reset_sync u_port_reset_fab (
      .clk    (fab_clk),
      .rst_n_i(rst_n && fab_rst_n),
      .rst_n_o(fab_port_rst_n)
  );

  // Hold the port closed from a fabric reset until the old fabric has left the core
  // Release needs the fabric out of reset, no request of the old fabric in the core, the
  // response buffer and both FIFOs empty.
  assign release_hold = !fab_reset_seen && fab_alive_core && (reqs_q == '0) && buffer_empty
      && rsp_fifo_empty && !req_pop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b1;
    end else begin
      hold_q <= fab_reset_seen || (hold_q && !release_hold);
    end
  end

  always_ff @(posedge clk or negedge fab_rst_core_n) begin
    if (!fab_rst_core_n) begin
      open_q <= 1'b0;
    end else if (hold_q && release_hold) begin
      open_q <= 1'b1;
    end
  end

  // Request FIFO, fabric to core
  // Its entries commit a fabric cycle after the write, so a fabric reset drops the entry of the
  // edge it meets.
  cha_rc_async_fifo #(
      .T           (cha_rc_acc_req_t),
      .DEPTH       (RC_CDC_DEPTH),
      .COMMIT_STAGE(1'b1)
  ) u_req_fifo (
      .wr_clk       (fab_clk),
      .wr_rst_n     (fab_ptr_rst_n),
      .wr_port_rst_n(fab_port_rst_n),
      .push_valid_i (acc_req_valid_i && fab_open && fab_enable),
      .push_ready_o (req_push_ready),
      .push_data_i  (acc_req_i),
      .wr_free_o    (req_fab_free),
      .wr_empty_o   (req_fab_empty),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .pop_valid_o  (req_pop_valid),
      .pop_ready_i  (req_pop_ready),
      .pop_data_o   (cdc_pipe_req_o),
      .rd_count_o   (req_core_count)
  );

  // Discard the old fabric's requests while held
  // A request already offered to the pipeline stays offered until taken, which keeps the
  // valid and ready rules, and its response is dropped like that of any old request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= cdc_pipe_req_valid_o && !pipe_cdc_req_ready_i;
    end
  end

  assign cdc_pipe_req_valid_o = req_pop_valid && (!hold_q || offered_q);
  assign req_pop_ready = cdc_pipe_req_valid_o ? pipe_cdc_req_ready_i : hold_q;
  assign req_take = cdc_pipe_req_valid_o && pipe_cdc_req_ready_i;

  // Count requests in the core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reqs_q <= '0;
    end else if (req_take != pipe_cdc_rsp_valid_i) begin
      reqs_q <= req_take ? reqs_q + 1'b1 : reqs_q - 1'b1;
    end
  end

  // Response buffer, emptied and bypassed while held
  cha_rc_rsp_buffer u_rsp_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (hold_q),
      .rsp_valid_i(pipe_cdc_rsp_valid_i),
      .rsp_i      (pipe_cdc_rsp_i),
      .out_valid_o(buffer_valid),
      .out_o      (buffer_rsp),
      .out_free_i (rsp_free),
      .empty_o    (buffer_empty)
  );

  // Response FIFO, core to fabric
  cha_rc_async_fifo #(
      .T           (cha_rc_acc_rsp_t),
      .DEPTH       (RC_CDC_DEPTH),
      .COMMIT_STAGE(1'b0)
  ) u_rsp_fifo (
      .wr_clk       (clk),
      .wr_rst_n     (rst_n),
      .wr_port_rst_n(rst_n),
      .push_valid_i (buffer_valid),
      .push_ready_o (rsp_push_ready),
      .push_data_i  (buffer_rsp),
      .wr_free_o    (rsp_free),
      .wr_empty_o   (rsp_fifo_empty),
      .rd_clk       (fab_clk),
      .rd_rst_n     (fab_ptr_rst_n),
      .pop_valid_o  (rsp_pop_valid),
      .pop_ready_i  (rsp_pop_ready),
      .pop_data_o   (acc_rsp_o),
      .rd_count_o   (rsp_fab_count)
  );

  // Fabric port
  always_ff @(posedge fab_clk or negedge fab_port_rst_n) begin
    if (!fab_port_rst_n) begin
      fab_alive_q <= 1'b0;
    end else begin
      fab_alive_q <= 1'b1;
    end
  end

  cha_sync u_open_sync (
      .clk   (fab_clk),
      .rst_n (fab_port_rst_n),
      .data_i(open_q),
      .data_o(fab_open)
  );

  cha_sync u_enable_sync (
      .clk   (fab_clk),
      .rst_n (fab_port_rst_n),
      .data_i(regs_cdc_fab_enable_i),
      .data_o(fab_enable)
  );

  always_ff @(posedge fab_clk or negedge fab_port_rst_n) begin
    if (!fab_port_rst_n) begin
      fab_port_ready_q <= 1'b0;
    end else begin
      fab_port_ready_q <= (fab_open && fab_enable) || !req_fab_empty;
    end
  end

  // Gate the port with the reset level itself, so that it is closed through the whole reset even
  // where a flop behind it has not yet seen a clock edge
  assign acc_req_ready_o = fab_port_rst_n && fab_open && fab_enable && req_push_ready;

  // Drop responses that reach the fabric side before the port opens
  // They can only be the old fabric's, because no request enters before the port opens.
  assign acc_rsp_valid_o = fab_port_rst_n && rsp_pop_valid && fab_open;
  assign rsp_pop_ready   = !fab_open || acc_rsp_ready_i;

  // Status
  // Port ready reads 1 one cycle longer than the fabric's view, and while a request it took
  // waits in the FIFO, so that software never sees the port closed and the count at 0 while
  // an accepted request is still on its way. The fabric's view also holds while its FIFO is
  // not empty, which covers the fabric cycle before a request commits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_ready_core_q <= 1'b0;
    end else begin
      fab_ready_core_q <= fab_ready_core;
    end
  end

  assign cdc_regs_port_ready_o = fab_ready_core || fab_ready_core_q || req_pop_valid;
  assign cdc_regs_reset_hold_o = hold_q;
  assign cdc_regs_fab_in_reset_o = fab_reset_seen;
  assign cdc_regs_reqs_o = reqs_q;

endmodule
