// Register block and error log checker

module cha_regs_checker
  import cha_pkg::*;
#(
    parameter int unsigned LOG_DEPTH   = 16,
    parameter int unsigned LOG_COUNT_W = 5,
    parameter int unsigned OVERFLOW_W  = 16,
    parameter int unsigned IRQ_W       = 19
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_psel_i,
    input logic                           apb_penable_i,
    input logic                           apb_pready_o,
    input logic                           apb_pslverr_o,
    input logic                           irq_o,
    input logic         [      IRQ_W-1:0] irq_status_q,
    input logic         [      IRQ_W-1:0] irq_enable_q,
    input logic         [  ERR_LANES-1:0] err_valid_i,
    input cha_err_rec_t [  ERR_LANES-1:0] err_rec_i,
    input logic                           log_pop,
    input logic                           log_head_valid,
    input cha_err_rec_t                   log_head,
    input logic         [LOG_COUNT_W-1:0] log_count,
    input logic         [ OVERFLOW_W-1:0] log_overflow_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB4 slave
  a_pready :
  assert property (apb_pready_o);

  a_pslverr_access :
  assert property (apb_pslverr_o |-> apb_psel_i && apb_penable_i);

  // One level interrupt, registered from the enabled status bits
  a_irq_rise :
  assert property (((irq_status_q & irq_enable_q) != '0) |=> irq_o);

  a_irq_fall :
  assert property (((irq_status_q & irq_enable_q) == '0) |=> !irq_o);

  // Reference log: the records of one cycle enter in lane order a cycle later, after a pop
  cha_err_rec_t model_q[$];
  cha_err_rec_t arriving_q[$];
  longint unsigned model_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      arriving_q.delete();
      model_lost = 0;
    end else begin
      a_log_count :
      assert (int'(log_count) == model_q.size())
      else $error("error log holds %0d records, reference %0d", log_count, model_q.size());
      a_log_head :
      assert ((log_head_valid == (model_q.size() != 0))
              && ((model_q.size() == 0) || (log_head == model_q[0])))
      else $error("error log head differs from the reference");
      a_log_overflow :
      assert (longint'(log_overflow_count) == ((model_lost > longint'({OVERFLOW_W{1'b1}}))
                                               ? longint'({OVERFLOW_W{1'b1}}) : model_lost))
      else $error("error log overflow count %0d, reference %0d", log_overflow_count, model_lost);

      if (log_pop && (model_q.size() != 0)) void'(model_q.pop_front());
      foreach (arriving_q[index]) begin
        if (model_q.size() < LOG_DEPTH) model_q.push_back(arriving_q[index]);
        else model_lost++;
      end
      arriving_q.delete();
      for (int lane = 0; lane < ERR_LANES; lane++) begin
        if (err_valid_i[lane]) arriving_q.push_back(err_rec_i[lane]);
      end
    end
  end

  c_log_full :
  cover property (log_count == LOG_COUNT_W'(LOG_DEPTH));

  c_lanes_at_once :
  cover property ($countones(err_valid_i) > 1);

endmodule

bind cha_regs cha_regs_checker #(
    .LOG_DEPTH  (LOG_DEPTH),
    .LOG_COUNT_W(LOG_COUNT_W),
    .OVERFLOW_W (OVERFLOW_W),
    .IRQ_W      (IRQ_W)
) u_cha_regs_checker (.*);
