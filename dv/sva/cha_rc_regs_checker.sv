// Region cache register checker

module cha_rc_regs_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    parameter int unsigned IRQ_W = 8,
    parameter int unsigned LOG_COUNT_W = 4,
    parameter int unsigned LOST_W = 16,
    parameter int unsigned COUNTER_W = 32
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              apb_psel_i,
    input logic                                              apb_penable_i,
    input logic                                              apb_pwrite_i,
    input logic            [  APB_ADDR_W-1:0]                apb_paddr_i,
    input logic                                              apb_pready_o,
    input logic                                              apb_pslverr_o,
    input logic                                              irq_o,
    input logic            [       IRQ_W-1:0]                irq_status_q,
    input logic            [       IRQ_W-1:0]                irq_enable_q,
    input logic            [RC_ERR_LANES-1:0]                err_valid_i,
    input cha_rc_err_rec_t [RC_ERR_LANES-1:0]                err_rec_i,
    input logic                                              log_pop,
    input logic                                              log_head_valid,
    input cha_rc_err_rec_t                                   log_head,
    input logic            [ LOG_COUNT_W-1:0]                log_count,
    input logic            [      LOST_W-1:0]                log_lost_count,
    input logic            [RC_TIMEOUT_W-1:0]                miss_timeout_q,
    input logic                                              regs_all_timeout_tick_o,
    input logic            [    RC_HOMES-1:0]                regs_home_abort_o,
    input logic            [    RC_HOMES-1:0]                home_abort_i,
    input logic            [    RC_HOMES-1:0]                pipe_regs_abort_busy_i,
    input logic            [    RC_HOMES-1:0]                abort_busy_q,
    input logic            [    RC_HOMES-1:0]                home_regs_err_lost_i,
    input logic                                              clear_q,
    input logic            [ RC_COUNTERS-1:0][COUNTER_W-1:0] counter_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB4 subordinate
  a_pready :
  assert property (apb_pready_o);

  a_pslverr_access :
  assert property (apb_pslverr_o |-> apb_psel_i && apb_penable_i);

  // Home aborts only in the cycle after a write of HOME_CMD in its access phase
  a_abort_write :
  assert property ((regs_home_abort_o != '0)
      |-> $past(apb_psel_i && apb_penable_i && apb_pwrite_i && (apb_paddr_i == RC_REG_HOME_CMD)));

  // Abort busy from the abort until the pipeline's busy level falls
  // The reference is a flop of its own, because a core reset one edge long leaves $past with the
  // inputs of the edge in reset, where the register itself was held at 0.
  logic [RC_HOMES-1:0] abort_busy_next;
  logic [RC_HOMES-1:0] abort_busy_expected_q;

  assign abort_busy_next = home_abort_i | pipe_regs_abort_busy_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_busy_expected_q <= '0;
    end else begin
      abort_busy_expected_q <= abort_busy_next;
    end
  end

  a_abort_busy :
  assert property (abort_busy_q == abort_busy_expected_q);

  logic [RC_HOMES-1:0] abort_done;
  assign abort_done = abort_busy_q & ~abort_busy_next;

  a_abort_done_irq :
  assert property ((abort_done != '0) |=> ((irq_status_q[4+:RC_HOMES] & $past(
      abort_done
  )) == $past(
      abort_done
  )));

  // One level interrupt, registered from the enabled status bits
  a_irq_rise :
  assert property (((irq_status_q & irq_enable_q) != '0) |=> irq_o);

  a_irq_fall :
  assert property (((irq_status_q & irq_enable_q) == '0) |=> !irq_o);

  // Timeout tick, once every MISS_TIMEOUT cycles and never while it is 0
  a_tick_disabled :
  assert property ((miss_timeout_q == '0) |=> !regs_all_timeout_tick_o);

  longint unsigned since_tick;
  logic [RC_TIMEOUT_W-1:0] timeout_at_tick;
  bit steady;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick = 0;
      steady = 1'b0;
    end else begin
      since_tick++;
      if ($changed(miss_timeout_q)) steady = 1'b0;
      if (regs_all_timeout_tick_o) begin
        if (steady && (timeout_at_tick == miss_timeout_q)) begin
          a_tick_period :
          assert (since_tick == longint'(miss_timeout_q))
          else
            $error(
                "timeout tick after %0d cycles, MISS_TIMEOUT is %0d", since_tick, miss_timeout_q
            );
        end
        since_tick = 0;
        timeout_at_tick = miss_timeout_q;
        steady = 1'b1;
      end
    end
  end

  // Counters only grow, apart from a clear
  for (genvar index = 0; index < RC_COUNTERS; index++) begin : g_counter
    a_counter_grows :
    assert property (!clear_q |=> counter_q[index] >= $past(counter_q[index]));
  end

  // Reference log: the records of one cycle enter in lane order a cycle later, after a pop
  cha_rc_err_rec_t model_q[$];
  cha_rc_err_rec_t arriving_q[$];
  longint unsigned model_lost;
  longint unsigned lost_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      arriving_q.delete();
      model_lost  = 0;
      lost_before = 0;
    end else begin
      a_log_count :
      assert (int'(log_count) == model_q.size())
      else $error("error log holds %0d records, reference %0d", log_count, model_q.size());
      a_log_head :
      assert ((log_head_valid == (model_q.size() != 0))
              && ((model_q.size() == 0) || (log_head == model_q[0])))
      else $error("error log head differs from the reference");
      a_log_lost :
      assert (longint'(log_lost_count) == ((model_lost > longint'({LOST_W{1'b1}}))
                                           ? longint'({LOST_W{1'b1}}) : model_lost))
      else $error("error log lost count %0d, reference %0d", log_lost_count, model_lost);

      if (log_pop && (model_q.size() != 0)) void'(model_q.pop_front());
      foreach (arriving_q[index]) begin
        if (model_q.size() < RC_LOG_DEPTH) model_q.push_back(arriving_q[index]);
        else model_lost++;
      end
      arriving_q.delete();
      model_lost += lost_before;
      lost_before = $countones(home_regs_err_lost_i);
      for (int lane = 0; lane < RC_ERR_LANES; lane++) begin
        if (err_valid_i[lane]) arriving_q.push_back(err_rec_i[lane]);
      end
    end
  end

  c_log_full :
  cover property (log_count == LOG_COUNT_W'(RC_LOG_DEPTH));

  c_lanes_at_once :
  cover property ($countones(err_valid_i) > 1);

  c_tick :
  cover property (regs_all_timeout_tick_o);

endmodule

bind cha_rc_regs cha_rc_regs_checker #(
    .IRQ_W      (IRQ_W),
    .LOG_COUNT_W(LOG_COUNT_W),
    .LOST_W     (LOST_W),
    .COUNTER_W  (COUNTER_W)
) u_cha_rc_regs_checker (.*);
