// Region cache registers

module cha_rc_regs
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               apb_psel_i,
    input  logic                                               apb_penable_i,
    input  logic                                               apb_pwrite_i,
    input  logic            [  APB_ADDR_W-1:0]                 apb_paddr_i,
    input  logic            [  APB_DATA_W-1:0]                 apb_pwdata_i,
    input  logic            [APB_DATA_W/8-1:0]                 apb_pstrb_i,
    // Protection attributes are accepted and not checked
    // verilator lint_off UNUSEDSIGNAL
    input  logic            [             2:0]                 apb_pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic            [  APB_DATA_W-1:0]                 apb_prdata_o,
    output logic                                               apb_pready_o,
    output logic                                               apb_pslverr_o,
    output logic                                               irq_o,
    output logic                                               regs_cdc_fab_enable_o,
    input  logic                                               cdc_regs_port_ready_i,
    input  logic                                               cdc_regs_reset_hold_i,
    input  logic                                               cdc_regs_fab_in_reset_i,
    input  logic            [   RC_REQS_W-1:0]                 cdc_regs_reqs_i,
    output logic                                               regs_all_timeout_tick_o,
    output logic            [    RC_HOMES-1:0]                 regs_home_abort_o,
    input  logic            [    RC_HOMES-1:0]                 home_abort_i,
    input  logic            [    RC_HOMES-1:0]                 pipe_regs_abort_busy_i,
    input  logic            [    RC_HOMES-1:0][   EPOCH_W-1:0] home_regs_epoch_i,
    input  logic            [    RC_HOMES-1:0][RC_LINES_W-1:0] pipe_regs_lines_valid_i,
    input  cha_rc_events_t                                     pipe_regs_events_i,
    input  cha_rc_events_t                                     wb_regs_events_i,
    input  logic            [RC_ERR_LANES-1:0]                 err_valid_i,
    input  cha_rc_err_rec_t [RC_ERR_LANES-1:0]                 err_rec_i,
    input  logic            [    RC_HOMES-1:0]                 home_regs_err_lost_i
);

  localparam int unsigned LOG_COUNT_W = $clog2(RC_LOG_DEPTH + 1);
  localparam int unsigned LOST_W = 16;
  localparam int unsigned COUNTER_W = 32;
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;
  localparam int unsigned INCREMENT_W = RC_EVENT_W + 2;

  // Interrupt status bits
  localparam int unsigned IRQ_RECORD_BIT = 0;
  localparam int unsigned IRQ_LOST_BIT = 1;
  localparam int unsigned IRQ_TIMEOUT_BIT = 2;
  localparam int unsigned IRQ_ABORT_LSB = 4;
  localparam int unsigned IRQ_W = IRQ_ABORT_LSB + RC_HOMES;

  // Status fields
  localparam int unsigned REQS_LSB = 8;
  localparam int unsigned EPOCH_LSB = 8;

  // Counters, in the order of the event fields
  localparam int unsigned COUNTER_HITS = 0;
  localparam int unsigned COUNTER_MISSES = 1;
  localparam int unsigned COUNTER_RECALLS = 2;
  localparam int unsigned COUNTER_RECALL_DATA = 3;
  localparam int unsigned COUNTER_WRITEBACKS = 4;
  localparam int unsigned COUNTER_EVICTS = 5;
  localparam int unsigned COUNTER_ERROR_ANSWERS = 6;
  localparam int unsigned COUNTER_TIMEOUTS = 7;

  logic                                                apb_setup;
  logic                                                apb_write;
  logic                                                lines_hit;
  logic                                                counter_hit;
  cha_rc_home_t                                        lines_index;
  logic            [             2:0]                  counter_index;
  logic                                                addr_mapped;
  logic                                                addr_writable;
  logic            [  APB_DATA_W-1:0]                  read_value;
  logic                                                write_ok;
  logic            [  APB_DATA_W-1:0]                  byte_mask;
  logic            [  APB_DATA_W-1:0]                  prdata_q;
  logic                                                pslverr_q;

  logic                                                fab_enable_q;
  logic            [RC_TIMEOUT_W-1:0]                  miss_timeout_q;
  logic            [RC_TIMEOUT_W-1:0]                  tick_count_q;
  logic            [RC_TIMEOUT_W-1:0]                  tick_count_next;
  logic                                                tick_q;
  logic            [    RC_HOMES-1:0]                  abort_busy;
  logic            [    RC_HOMES-1:0]                  abort_busy_q;
  logic            [    RC_HOMES-1:0]                  abort_done;
  logic            [       IRQ_W-1:0]                  irq_status_q;
  logic            [       IRQ_W-1:0]                  irq_enable_q;
  logic            [       IRQ_W-1:0]                  irq_set;
  logic            [       IRQ_W-1:0]                  irq_defined;
  logic                                                irq_q;
  logic                                                counter_clear;
  logic            [ RC_COUNTERS-1:0][INCREMENT_W-1:0] increment_d;
  logic            [ RC_COUNTERS-1:0][INCREMENT_W-1:0] increment_q;
  logic                                                clear_q;
  logic            [ RC_COUNTERS-1:0][  COUNTER_W-1:0] counter_q;

  logic                                                log_pop;
  logic                                                pop_armed_q;
  logic                                                log_head_valid;
  cha_rc_err_rec_t                                     log_head;
  logic            [ LOG_COUNT_W-1:0]                  log_count;
  logic            [      LOST_W-1:0]                  log_lost_count;
  logic                                                log_logged;
  logic                                                log_lost;
  logic            [      ADDR_W-1:0]                  log_addr;

  function automatic logic [APB_DATA_W-1:0] masked_write(logic [APB_DATA_W-1:0] old_value,
                                                         logic [APB_DATA_W-1:0] new_value,
                                                         logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic [COUNTER_W-1:0] saturating_add(logic [COUNTER_W-1:0] count,
                                                          logic [INCREMENT_W-1:0] increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + (COUNTER_W + 1)'(increment);
    return sum[COUNTER_W] ? COUNTER_MAX : sum[COUNTER_W-1:0];
  endfunction

  // Decode the APB address
  assign apb_setup = apb_psel_i && !apb_penable_i;
  assign apb_write = apb_psel_i && apb_penable_i && apb_pwrite_i;
  assign lines_hit = (apb_paddr_i >= RC_REG_LINES_VALID)
      && (apb_paddr_i < RC_REG_LINES_VALID + APB_ADDR_W'(4 * RC_HOMES));
  assign lines_index = cha_rc_home_t'((apb_paddr_i - RC_REG_LINES_VALID) >> 2);
  assign counter_hit = (apb_paddr_i >= RC_REG_COUNTER)
      && (apb_paddr_i < RC_REG_COUNTER + APB_ADDR_W'(4 * RC_COUNTERS));
  assign counter_index = apb_paddr_i[4:2];

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : g_byte_mask
    assign byte_mask[lane*8+:8] = {8{apb_pstrb_i[lane]}};
  end

  assign log_addr = {log_head.line, OFFSET_W'(0)};

  always_comb begin
    read_value = '0;
    addr_mapped = 1'b1;
    addr_writable = 1'b0;
    if (apb_paddr_i[1:0] != 2'b00) begin
      addr_mapped = 1'b0;
    end else if (lines_hit) begin
      read_value[RC_LINES_W-1:0] = pipe_regs_lines_valid_i[lines_index];
    end else if (counter_hit) begin
      read_value = counter_q[counter_index];
    end else begin
      unique case (apb_paddr_i)
        RC_REG_FAB_CTRL: begin
          read_value[0] = fab_enable_q;
          addr_writable = 1'b1;
        end
        RC_REG_FAB_STATUS: begin
          read_value[0] = cdc_regs_port_ready_i;
          read_value[1] = cdc_regs_reset_hold_i;
          read_value[2] = cdc_regs_fab_in_reset_i;
          read_value[REQS_LSB+:RC_REQS_W] = cdc_regs_reqs_i;
        end
        RC_REG_MISS_TIMEOUT: begin
          read_value[RC_TIMEOUT_W-1:0] = miss_timeout_q;
          addr_writable = 1'b1;
        end
        RC_REG_HOME_CMD: addr_writable = 1'b1;
        RC_REG_HOME_STATUS: begin
          read_value[RC_HOMES-1:0] = abort_busy_q;
          read_value[EPOCH_LSB+:RC_HOMES*EPOCH_W] = home_regs_epoch_i;
        end
        RC_REG_IRQ_STATUS: begin
          read_value[IRQ_W-1:0] = irq_status_q;
          addr_writable = 1'b1;
        end
        RC_REG_IRQ_ENABLE: begin
          read_value[IRQ_W-1:0] = irq_enable_q;
          addr_writable = 1'b1;
        end
        RC_REG_ERRLOG_INFO: begin
          read_value[31] = log_head_valid;
          read_value[27:24] = log_head.code;
          read_value[16+:RC_HOME_W] = log_head.home;
          read_value[7:0] = log_head.id;
        end
        RC_REG_ERRLOG_ADDR_LO: read_value = log_addr[31:0];
        RC_REG_ERRLOG_ADDR_HI: read_value[ADDR_W-33:0] = log_addr[ADDR_W-1:32];
        RC_REG_ERRLOG_POP: addr_writable = 1'b1;
        RC_REG_ERRLOG_STATUS: begin
          read_value[LOG_COUNT_W-1:0] = log_count;
          read_value[31:16] = log_lost_count;
        end
        RC_REG_COUNTER_CLEAR: addr_writable = 1'b1;
        default: addr_mapped = 1'b0;
      endcase
    end
  end

  assign write_ok = apb_write && addr_mapped && addr_writable;

  // Capture read data and the error response in the setup phase
  // PREADY is always high, so the access phase is one cycle and returns what the setup saw.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (apb_setup) begin
      prdata_q  <= apb_pwrite_i ? '0 : read_value;
      pslverr_q <= !addr_mapped || (apb_pwrite_i && !addr_writable);
    end
  end

  assign apb_prdata_o  = prdata_q;
  assign apb_pready_o  = 1'b1;
  assign apb_pslverr_o = pslverr_q && apb_psel_i && apb_penable_i;

  // Control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_enable_q   <= 1'b0;
      miss_timeout_q <= RC_MISS_TIMEOUT_RESET;
      irq_enable_q   <= '0;
    end else if (write_ok) begin
      if ((apb_paddr_i == RC_REG_FAB_CTRL) && apb_pstrb_i[0]) fab_enable_q <= apb_pwdata_i[0];
      if (apb_paddr_i == RC_REG_MISS_TIMEOUT) begin
        miss_timeout_q <=
            RC_TIMEOUT_W'(masked_write(APB_DATA_W'(miss_timeout_q), apb_pwdata_i, byte_mask));
      end
      if (apb_paddr_i == RC_REG_IRQ_ENABLE) begin
        irq_enable_q <= irq_defined &
            IRQ_W'(masked_write(APB_DATA_W'(irq_enable_q), apb_pwdata_i, byte_mask));
      end
    end
  end

  assign regs_cdc_fab_enable_o = fab_enable_q;

  // Timeout tick every MISS_TIMEOUT cycles, none while it is 0
  assign tick_count_next = tick_count_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      tick_q <= 1'b0;
    end else if ((miss_timeout_q == '0) || (tick_count_next >= miss_timeout_q)) begin
      tick_count_q <= '0;
      tick_q <= (miss_timeout_q != '0);
    end else begin
      tick_count_q <= tick_count_next;
      tick_q <= 1'b0;
    end
  end

  assign regs_all_timeout_tick_o = tick_q;

  // Home aborts, pulsed in the cycle after the access
  // The pulse is registered, because the abort reaches deep into the pipeline and the register
  // port's input budget leaves no room for the write decode in front of it.
  logic [RC_HOMES-1:0] home_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_abort_q <= '0;
    end else begin
      home_abort_q <= (write_ok && (apb_paddr_i == RC_REG_HOME_CMD) && apb_pstrb_i[0])
          ? apb_pwdata_i[RC_HOMES-1:0] : '0;
    end
  end

  assign regs_home_abort_o = home_abort_q;

  // Abort busy from the abort until the pipeline has ended the home's last entry
  // The pipeline's busy level starts a cycle after the abort, so the abort itself is included.
  assign abort_busy = home_abort_i | pipe_regs_abort_busy_i;
  assign abort_done = abort_busy_q & ~abort_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_busy_q <= '0;
    end else begin
      abort_busy_q <= abort_busy;
    end
  end

  // Interrupt status, set wins over a clear in the same cycle
  always_comb begin
    irq_defined = '0;
    irq_defined[IRQ_RECORD_BIT] = 1'b1;
    irq_defined[IRQ_LOST_BIT] = 1'b1;
    irq_defined[IRQ_TIMEOUT_BIT] = 1'b1;
    irq_defined[IRQ_ABORT_LSB+:RC_HOMES] = '1;
    irq_set = '0;
    irq_set[IRQ_RECORD_BIT] = log_logged;
    irq_set[IRQ_LOST_BIT] = log_lost;
    irq_set[IRQ_TIMEOUT_BIT] = (increment_d[COUNTER_TIMEOUTS] != '0);
    irq_set[IRQ_ABORT_LSB+:RC_HOMES] = abort_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (write_ok && (apb_paddr_i == RC_REG_IRQ_STATUS)) begin
      irq_status_q <= (irq_status_q & ~IRQ_W'(apb_pwdata_i & byte_mask)) | irq_set;
    end else if (irq_set != '0) begin
      irq_status_q <= irq_status_q | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= ((irq_status_q & irq_enable_q) != '0);
    end
  end

  assign irq_o = irq_q;

  // Add the events of the pipeline and the writeback table, a register ahead of the counters
  always_comb begin
    increment_d[COUNTER_HITS] = INCREMENT_W'(pipe_regs_events_i.hit)
        + INCREMENT_W'(wb_regs_events_i.hit);
    increment_d[COUNTER_MISSES] = INCREMENT_W'(pipe_regs_events_i.miss)
        + INCREMENT_W'(wb_regs_events_i.miss);
    increment_d[COUNTER_RECALLS] = INCREMENT_W'(pipe_regs_events_i.recall)
        + INCREMENT_W'(wb_regs_events_i.recall);
    increment_d[COUNTER_RECALL_DATA] = INCREMENT_W'(pipe_regs_events_i.recall_data)
        + INCREMENT_W'(wb_regs_events_i.recall_data);
    increment_d[COUNTER_WRITEBACKS] = INCREMENT_W'(pipe_regs_events_i.writebacks)
        + INCREMENT_W'(wb_regs_events_i.writebacks);
    increment_d[COUNTER_EVICTS] = INCREMENT_W'(pipe_regs_events_i.evicts)
        + INCREMENT_W'(wb_regs_events_i.evicts);
    increment_d[COUNTER_ERROR_ANSWERS] = INCREMENT_W'(pipe_regs_events_i.error_answers)
        + INCREMENT_W'(wb_regs_events_i.error_answers);
    increment_d[COUNTER_TIMEOUTS] = INCREMENT_W'(pipe_regs_events_i.timeouts)
        + INCREMENT_W'(wb_regs_events_i.timeouts);
  end

  assign counter_clear = write_ok && (apb_paddr_i == RC_REG_COUNTER_CLEAR) && apb_pstrb_i[0]
      && apb_pwdata_i[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
      clear_q <= 1'b0;
    end else begin
      increment_q <= increment_d;
      clear_q <= counter_clear;
    end
  end

  // Counters, saturating
  // Events reach the counters a cycle late, so a clear keeps the events of its own cycle and
  // drops every earlier one.
  for (genvar index = 0; index < RC_COUNTERS; index++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[index] <= '0;
      end else if (clear_q) begin
        counter_q[index] <= COUNTER_W'(increment_q[index]);
      end else if (increment_q[index] != '0) begin
        counter_q[index] <= saturating_add(counter_q[index], increment_q[index]);
      end
    end
  end

  // Error log
  // Decode a pop in the setup phase, which keeps the address compare off the log's update path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_armed_q <= 1'b0;
    end else if (apb_setup) begin
      pop_armed_q <= apb_pwrite_i && (apb_paddr_i == RC_REG_ERRLOG_POP);
    end
  end

  assign log_pop = pop_armed_q && apb_psel_i && apb_penable_i;

  cha_rc_error_log #(
      .DEPTH       (RC_LOG_DEPTH),
      .LOST_W      (LOST_W),
      .LANES       (RC_ERR_LANES),
      .LOST_SOURCES(RC_HOMES)
  ) u_error_log (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_valid_i (err_valid_i),
      .err_rec_i   (err_rec_i),
      .lost_i      (home_regs_err_lost_i),
      .pop_i       (log_pop),
      .head_valid_o(log_head_valid),
      .head_o      (log_head),
      .count_o     (log_count),
      .lost_count_o(log_lost_count),
      .logged_o    (log_logged),
      .lost_o      (log_lost)
  );

endmodule
