// APB4 register block

module cha_regs
  import cha_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   apb_psel_i,
    input  logic                                                   apb_penable_i,
    input  logic                                                   apb_pwrite_i,
    input  logic              [  APB_ADDR_W-1:0]                   apb_paddr_i,
    input  logic              [  APB_DATA_W-1:0]                   apb_pwdata_i,
    input  logic              [APB_DATA_W/8-1:0]                   apb_pstrb_i,
    // Protection attributes are accepted and not checked
    // verilator lint_off UNUSEDSIGNAL
    input  logic              [             2:0]                   apb_pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic              [  APB_DATA_W-1:0]                   apb_prdata_o,
    output logic                                                   apb_pready_o,
    output logic                                                   apb_pslverr_o,
    output logic                                                   irq_o,
    input  cha_region_state_e [ NUM_REGIONS-1:0]                   rcm_reg_state_i,
    input  cha_epoch_t        [ NUM_REGIONS-1:0]                   rcm_reg_epoch_i,
    input  logic              [ NUM_REGIONS-1:0]                   rcm_reg_quiesce_done_i,
    input  logic              [ NUM_REGIONS-1:0]                   rcm_reg_failed_i,
    output logic              [ NUM_REGIONS-1:0]                   reg_rcm_quiesce_o,
    output logic              [ NUM_REGIONS-1:0]                   reg_rcm_enable_o,
    output cha_window_t       [ NUM_REGIONS-1:0][             1:0] reg_rcm_window_o,
    output logic              [   TIMEOUT_W-1:0]                   reg_timeout_o,
    output logic              [WALK_LIMIT_W-1:0]                   reg_walk_limit_o,
    input  logic              [ NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_stale_drop_i,
    input  logic              [ NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_isolated_drop_i,
    input  logic              [ NUM_REGIONS-1:0]                   ing_reg_credit_drop_i,
    input  logic              [ NUM_REGIONS-1:0][    CREDIT_W-1:0] ing_reg_credit_count_i,
    input  logic                                                   mem_reg_error_i,
    input  logic              [   ERR_LANES-1:0]                   err_valid_i,
    input  cha_err_rec_t      [   ERR_LANES-1:0]                   err_rec_i
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_WALK_LIMIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_INFO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_ADDR_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_ADDR_HI = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_POP = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_DROP_UNEXPECTED = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REGION_BASE = 12'h100;
  localparam int unsigned REGION_STRIDE_W = 6;
  localparam logic [5:0] REG_STATE = 6'h00;
  localparam logic [5:0] REG_CMD = 6'h04;
  localparam logic [5:0] REG_WIN0_BASE_LO = 6'h08;
  localparam logic [5:0] REG_WIN0_BASE_HI = 6'h0c;
  localparam logic [5:0] REG_WIN0_LIMIT_LO = 6'h10;
  localparam logic [5:0] REG_WIN0_LIMIT_HI = 6'h14;
  localparam logic [5:0] REG_WIN1_BASE_LO = 6'h18;
  localparam logic [5:0] REG_WIN1_BASE_HI = 6'h1c;
  localparam logic [5:0] REG_WIN1_LIMIT_LO = 6'h20;
  localparam logic [5:0] REG_WIN1_LIMIT_HI = 6'h24;
  localparam logic [5:0] REG_WIN_ENABLE = 6'h28;
  localparam logic [5:0] REG_CREDITS = 6'h2c;
  localparam logic [5:0] REG_DROP_STALE = 6'h30;
  localparam logic [5:0] REG_DROP_ISOLATED = 6'h34;
  localparam logic [5:0] REG_DROP_CREDIT = 6'h38;
  localparam logic [5:0] REG_CREDIT_COUNT = 6'h3c;

  // Register values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4348_0001;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = TIMEOUT_W'(4096);
  localparam logic [WALK_LIMIT_W-1:0] WALK_LIMIT_RESET = WALK_LIMIT_W'(WALK_MAX);
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned OVERFLOW_W = 16;
  localparam int unsigned COUNTER_W = 32;
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;
  localparam int unsigned LINE_LO_W = 32 - OFFSET_W;
  localparam int unsigned LINE_HI_W = LINE_W - LINE_LO_W;
  localparam int unsigned LANE_COUNT_W = $clog2(ERR_LANES + 1);

  // Interrupt status bits
  localparam int unsigned IRQ_QUIESCE_LSB = 0;
  localparam int unsigned IRQ_FAILED_LSB = 4;
  localparam int unsigned IRQ_SCRUB_LSB = 8;
  localparam int unsigned IRQ_ERROR_BIT = 16;
  localparam int unsigned IRQ_OVERFLOW_BIT = 17;
  localparam int unsigned IRQ_MEMORY_BIT = 18;
  localparam int unsigned IRQ_W = 19;
  localparam logic [IRQ_W-1:0] IRQ_REGION_BITS = IRQ_W'((1 << NUM_REGIONS) - 1);
  localparam logic [IRQ_W-1:0] IRQ_DEFINED = (IRQ_REGION_BITS << IRQ_QUIESCE_LSB)
      | (IRQ_REGION_BITS << IRQ_FAILED_LSB) | (IRQ_REGION_BITS << IRQ_SCRUB_LSB)
      | (IRQ_W'(1) << IRQ_ERROR_BIT) | (IRQ_W'(1) << IRQ_OVERFLOW_BIT)
      | (IRQ_W'(1) << IRQ_MEMORY_BIT);

  logic                                           apb_setup;
  logic                                           apb_write;
  logic                                           region_hit;
  logic         [    REGION_W-1:0]                region_index;
  logic         [             5:0]                region_offset;
  logic                                           addr_mapped;
  logic                                           addr_writable;
  logic         [  APB_DATA_W-1:0]                read_value;
  logic                                           write_ok;
  logic         [  APB_DATA_W-1:0]                byte_mask;
  logic         [  APB_DATA_W-1:0]                prdata_q;
  logic                                           pslverr_q;

  logic         [   TIMEOUT_W-1:0]                timeout_q;
  logic         [WALK_LIMIT_W-1:0]                walk_limit_q;
  logic         [       IRQ_W-1:0]                irq_status_q;
  logic         [       IRQ_W-1:0]                irq_enable_q;
  logic         [       IRQ_W-1:0]                irq_set;
  logic                                           irq_q;
  cha_window_t  [ NUM_REGIONS-1:0][          1:0] window_q;
  logic         [ NUM_REGIONS-1:0]                command_quiesce;
  logic         [ NUM_REGIONS-1:0]                command_enable;
  logic         [ NUM_REGIONS-1:0][COUNTER_W-1:0] drop_stale_q;
  logic         [ NUM_REGIONS-1:0][COUNTER_W-1:0] drop_isolated_q;
  logic         [ NUM_REGIONS-1:0][COUNTER_W-1:0] drop_credit_q;
  logic         [   COUNTER_W-1:0]                drop_unexpected_q;
  logic         [   ERR_LANES-1:0]                unexpected_lane;
  logic         [LANE_COUNT_W-1:0]                unexpected_events;
  logic                                           command_refused;

  logic                                           log_pop;
  logic                                           pop_armed_q;
  logic                                           log_head_valid;
  cha_err_rec_t                                   log_head;
  logic         [ LOG_COUNT_W-1:0]                log_count;
  logic         [  OVERFLOW_W-1:0]                log_overflow_count;
  logic                                           log_logged;
  logic                                           log_overflow;

  function automatic logic [APB_DATA_W-1:0] masked_write(logic [APB_DATA_W-1:0] old_value,
                                                         logic [APB_DATA_W-1:0] new_value,
                                                         logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Write the low or high register half of a line address
  function automatic cha_line_t write_line_lo(cha_line_t line, logic [APB_DATA_W-1:0] new_value,
                                              logic [APB_DATA_W-1:0] mask);
    cha_line_t result;
    result = line;
    result[LINE_LO_W-1:0] =
        LINE_LO_W'(masked_write({line[LINE_LO_W-1:0], OFFSET_W'(0)}, new_value, mask) >> OFFSET_W);
    return result;
  endfunction

  function automatic cha_line_t write_line_hi(cha_line_t line, logic [APB_DATA_W-1:0] new_value,
                                              logic [APB_DATA_W-1:0] mask);
    cha_line_t result;
    result = line;
    result[LINE_W-1:LINE_LO_W] =
        LINE_HI_W'(masked_write(APB_DATA_W'(line[LINE_W-1:LINE_LO_W]), new_value, mask));
    return result;
  endfunction

  function automatic logic [COUNTER_W-1:0] saturating_add(logic [COUNTER_W-1:0] count,
                                                          logic [COUNTER_W-1:0] increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[COUNTER_W] ? COUNTER_MAX : sum[COUNTER_W-1:0];
  endfunction

  // Decode the APB address
  assign apb_setup = apb_psel_i && !apb_penable_i;
  assign apb_write = apb_psel_i && apb_penable_i && apb_pwrite_i;
  assign region_hit = (apb_paddr_i >= REGION_BASE)
      && (apb_paddr_i < REGION_BASE + APB_ADDR_W'(NUM_REGIONS << REGION_STRIDE_W));
  assign region_index = REGION_W'(apb_paddr_i[REGION_STRIDE_W+:REGION_W]);
  assign region_offset = apb_paddr_i[5:0];

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : g_byte_mask
    assign byte_mask[lane*8+:8] = {8{apb_pstrb_i[lane]}};
  end

  always_comb begin
    cha_window_t [1:0] windows;
    windows = window_q[region_index];
    read_value = '0;
    addr_mapped = 1'b1;
    addr_writable = 1'b0;
    if (apb_paddr_i[1:0] != 2'b00) begin
      addr_mapped = 1'b0;
    end else if (region_hit) begin
      unique case (region_offset)
        REG_STATE: begin
          read_value[1:0] = rcm_reg_state_i[region_index];
          read_value[5:4] = rcm_reg_epoch_i[region_index];
        end
        REG_CMD: addr_writable = 1'b1;
        REG_WIN0_BASE_LO: begin
          read_value[31:OFFSET_W] = windows[0].base[LINE_LO_W-1:0];
          addr_writable = 1'b1;
        end
        REG_WIN0_BASE_HI: begin
          read_value[LINE_HI_W-1:0] = windows[0].base[LINE_W-1:LINE_LO_W];
          addr_writable = 1'b1;
        end
        REG_WIN0_LIMIT_LO: begin
          read_value[31:OFFSET_W] = windows[0].limit[LINE_LO_W-1:0];
          addr_writable = 1'b1;
        end
        REG_WIN0_LIMIT_HI: begin
          read_value[LINE_HI_W-1:0] = windows[0].limit[LINE_W-1:LINE_LO_W];
          addr_writable = 1'b1;
        end
        REG_WIN1_BASE_LO: begin
          read_value[31:OFFSET_W] = windows[1].base[LINE_LO_W-1:0];
          addr_writable = 1'b1;
        end
        REG_WIN1_BASE_HI: begin
          read_value[LINE_HI_W-1:0] = windows[1].base[LINE_W-1:LINE_LO_W];
          addr_writable = 1'b1;
        end
        REG_WIN1_LIMIT_LO: begin
          read_value[31:OFFSET_W] = windows[1].limit[LINE_LO_W-1:0];
          addr_writable = 1'b1;
        end
        REG_WIN1_LIMIT_HI: begin
          read_value[LINE_HI_W-1:0] = windows[1].limit[LINE_W-1:LINE_LO_W];
          addr_writable = 1'b1;
        end
        REG_WIN_ENABLE: begin
          read_value[1:0] = {windows[1].enable, windows[0].enable};
          addr_writable   = 1'b1;
        end
        REG_CREDITS: read_value = APB_DATA_W'(REGION_CREDITS);
        REG_DROP_STALE: read_value = drop_stale_q[region_index];
        REG_DROP_ISOLATED: read_value = drop_isolated_q[region_index];
        REG_DROP_CREDIT: read_value = drop_credit_q[region_index];
        REG_CREDIT_COUNT: read_value[CREDIT_W-1:0] = ing_reg_credit_count_i[region_index];
        default: addr_mapped = 1'b0;
      endcase
    end else begin
      unique case (apb_paddr_i)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_CONFIG: begin
          read_value[3:0]   = 4'(NUM_REGIONS);
          read_value[11:4]  = 8'(NUM_TRACKERS);
          read_value[19:12] = 8'(NUM_VICTIMS);
        end
        ADDR_TIMEOUT: begin
          read_value[TIMEOUT_W-1:0] = timeout_q;
          addr_writable = 1'b1;
        end
        ADDR_WALK_LIMIT: begin
          read_value[WALK_LIMIT_W-1:0] = walk_limit_q;
          addr_writable = 1'b1;
        end
        ADDR_IRQ_STATUS: begin
          read_value[IRQ_W-1:0] = irq_status_q;
          addr_writable = 1'b1;
        end
        ADDR_IRQ_ENABLE: begin
          read_value[IRQ_W-1:0] = irq_enable_q;
          addr_writable = 1'b1;
        end
        ADDR_ERRLOG_STATUS: begin
          read_value[7:0]   = 8'(log_count);
          read_value[31:16] = log_overflow_count;
        end
        ADDR_ERRLOG_INFO: begin
          read_value[3:0] = log_head.code;
          read_value[6:4] = 3'(log_head.port);
          read_value[23:16] = log_head.txn_id;
          read_value[31] = log_head_valid;
        end
        ADDR_ERRLOG_ADDR_LO: read_value = log_head.addr[31:0];
        ADDR_ERRLOG_ADDR_HI: read_value[ADDR_W-33:0] = log_head.addr[ADDR_W-1:32];
        ADDR_ERRLOG_POP: addr_writable = 1'b1;
        ADDR_DROP_UNEXPECTED: read_value = drop_unexpected_q;
        default: addr_mapped = 1'b0;
      endcase
    end
  end

  // Refuse a command that asks for quiesce and enable at once
  assign command_refused = region_hit && (region_offset == REG_CMD) && apb_pstrb_i[0]
      && (apb_pwdata_i[1:0] == 2'b11);

  assign write_ok = apb_write && addr_mapped && addr_writable && !command_refused;

  // Capture read data and the error response in the setup phase
  // PREADY is always high, so the access phase is one cycle and reads what the setup phase saw.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (apb_setup) begin
      prdata_q  <= apb_pwrite_i ? '0 : read_value;
      pslverr_q <= !addr_mapped || (apb_pwrite_i && (!addr_writable || command_refused));
    end
  end

  assign apb_prdata_o  = prdata_q;
  assign apb_pready_o  = 1'b1;
  assign apb_pslverr_o = pslverr_q && apb_psel_i && apb_penable_i;

  // Global control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= TIMEOUT_RESET;
      walk_limit_q <= WALK_LIMIT_RESET;
      irq_enable_q <= '0;
    end else if (write_ok && !region_hit) begin
      if (apb_paddr_i == ADDR_TIMEOUT) begin
        timeout_q <= TIMEOUT_W'(masked_write(APB_DATA_W'(timeout_q), apb_pwdata_i, byte_mask));
      end
      if (apb_paddr_i == ADDR_WALK_LIMIT) begin
        walk_limit_q <=
            WALK_LIMIT_W'(masked_write(APB_DATA_W'(walk_limit_q), apb_pwdata_i, byte_mask));
      end
      if (apb_paddr_i == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= IRQ_DEFINED &
            IRQ_W'(masked_write(APB_DATA_W'(irq_enable_q), apb_pwdata_i, byte_mask));
      end
    end
  end

  assign reg_timeout_o = timeout_q;
  assign reg_walk_limit_o = walk_limit_q;

  // Interrupt status, set wins over a clear in the same cycle
  always_comb begin
    irq_set = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      irq_set[IRQ_QUIESCE_LSB+region] = rcm_reg_quiesce_done_i[region]
          && (rcm_reg_state_i[region] != REGION_FAILED);
      irq_set[IRQ_FAILED_LSB+region] = rcm_reg_failed_i[region];
      irq_set[IRQ_SCRUB_LSB+region] = rcm_reg_quiesce_done_i[region]
          && (rcm_reg_state_i[region] == REGION_FAILED);
    end
    irq_set[IRQ_ERROR_BIT] = log_logged;
    irq_set[IRQ_OVERFLOW_BIT] = log_overflow;
    irq_set[IRQ_MEMORY_BIT] = mem_reg_error_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (write_ok && !region_hit && (apb_paddr_i == ADDR_IRQ_STATUS)) begin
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

  // Region windows and commands
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    logic region_write;
    assign region_write = write_ok && region_hit && (region_index == REGION_W'(region));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q[region] <= '0;
      end else if (region_write) begin
        unique case (region_offset)
          REG_WIN0_BASE_LO: begin
            window_q[region][0].base <=
                write_line_lo(window_q[region][0].base, apb_pwdata_i, byte_mask);
          end
          REG_WIN0_BASE_HI: begin
            window_q[region][0].base <=
                write_line_hi(window_q[region][0].base, apb_pwdata_i, byte_mask);
          end
          REG_WIN0_LIMIT_LO: begin
            window_q[region][0].limit <=
                write_line_lo(window_q[region][0].limit, apb_pwdata_i, byte_mask);
          end
          REG_WIN0_LIMIT_HI: begin
            window_q[region][0].limit <=
                write_line_hi(window_q[region][0].limit, apb_pwdata_i, byte_mask);
          end
          REG_WIN1_BASE_LO: begin
            window_q[region][1].base <=
                write_line_lo(window_q[region][1].base, apb_pwdata_i, byte_mask);
          end
          REG_WIN1_BASE_HI: begin
            window_q[region][1].base <=
                write_line_hi(window_q[region][1].base, apb_pwdata_i, byte_mask);
          end
          REG_WIN1_LIMIT_LO: begin
            window_q[region][1].limit <=
                write_line_lo(window_q[region][1].limit, apb_pwdata_i, byte_mask);
          end
          REG_WIN1_LIMIT_HI: begin
            window_q[region][1].limit <=
                write_line_hi(window_q[region][1].limit, apb_pwdata_i, byte_mask);
          end
          REG_WIN_ENABLE: begin
            if (apb_pstrb_i[0]) begin
              window_q[region][0].enable <= apb_pwdata_i[0];
              window_q[region][1].enable <= apb_pwdata_i[1];
            end
          end
          default: ;
        endcase
      end
    end

    // Pulse the commands in the access cycle, so the region acts from the next cycle
    assign command_quiesce[region] = region_write && (region_offset == REG_CMD) && apb_pstrb_i[0]
        && apb_pwdata_i[0];
    assign command_enable[region] = region_write && (region_offset == REG_CMD) && apb_pstrb_i[0]
        && apb_pwdata_i[1];

    // Drop counters
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_stale_q[region] <= '0;
        drop_isolated_q[region] <= '0;
        drop_credit_q[region] <= '0;
      end else begin
        if (ing_reg_stale_drop_i[region] != '0) begin
          drop_stale_q[region] <=
              saturating_add(drop_stale_q[region], COUNTER_W'(ing_reg_stale_drop_i[region]));
        end
        if (ing_reg_isolated_drop_i[region] != '0) begin
          drop_isolated_q[region] <=
              saturating_add(drop_isolated_q[region], COUNTER_W'(ing_reg_isolated_drop_i[region]));
        end
        if (ing_reg_credit_drop_i[region]) begin
          drop_credit_q[region] <= saturating_add(drop_credit_q[region], COUNTER_W'(1));
        end
      end
    end
  end

  assign reg_rcm_quiesce_o = command_quiesce;
  assign reg_rcm_enable_o  = command_enable;
  assign reg_rcm_window_o  = window_q;

  // Unexpected responses and data, counted from the error records
  always_comb begin
    for (int unsigned lane = 0; lane < ERR_LANES; lane++) begin
      unexpected_lane[lane] = err_valid_i[lane] && ((err_rec_i[lane].code == ERR_UNEXP_RSP)
          || (err_rec_i[lane].code == ERR_UNEXP_DATA));
    end
    unexpected_events = LANE_COUNT_W'($countones(unexpected_lane));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_unexpected_q <= '0;
    end else if (unexpected_events != '0) begin
      drop_unexpected_q <= saturating_add(drop_unexpected_q, COUNTER_W'(unexpected_events));
    end
  end

  // Error log
  // Decode a pop in the setup phase, which keeps the address compare off the log's update path
  // PADDR and PWRITE hold through the access phase, so the pop acts in the access cycle as before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_armed_q <= 1'b0;
    end else if (apb_setup) begin
      pop_armed_q <= apb_pwrite_i && !region_hit && (apb_paddr_i == ADDR_ERRLOG_POP);
    end
  end

  assign log_pop = pop_armed_q && apb_psel_i && apb_penable_i;

  cha_error_log #(
      .DEPTH     (LOG_DEPTH),
      .OVERFLOW_W(OVERFLOW_W),
      .LANES     (ERR_LANES)
  ) u_error_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .err_valid_i     (err_valid_i),
      .err_rec_i       (err_rec_i),
      .pop_i           (log_pop),
      .head_valid_o    (log_head_valid),
      .head_o          (log_head),
      .count_o         (log_count),
      .overflow_count_o(log_overflow_count),
      .logged_o        (log_logged),
      .overflow_o      (log_overflow)
  );

endmodule
