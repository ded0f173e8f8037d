// Port checker for cha_top

module cha_top_checker
  import cha_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id_i,

    // Host port
    input logic     host_req_valid_i,
    input logic     host_req_ready_o,
    input cha_req_t host_req_i,
    input logic     host_snp_valid_o,
    input logic     host_snp_ready_i,
    input cha_snp_t host_snp_o,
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
    input logic     [NUM_REGIONS-1:0]              region_snp_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_snp_ready_i,
    input cha_snp_t [NUM_REGIONS-1:0]              region_snp_o,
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
    input logic        axi_ar_valid_o,
    input logic        axi_ar_ready_i,
    input cha_axi_ax_t axi_ar_o,
    input logic        axi_r_valid_i,
    input logic        axi_r_ready_o,
    // The checker takes whole structs and reads only the fields it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input cha_axi_r_t  axi_r_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        axi_aw_valid_o,
    input logic        axi_aw_ready_i,
    input cha_axi_ax_t axi_aw_o,
    input logic        axi_w_valid_o,
    input logic        axi_w_ready_i,
    input cha_axi_w_t  axi_w_o,
    input logic        axi_b_valid_i,
    input logic        axi_b_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input cha_axi_b_t  axi_b_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // APB4 registers
    input logic                    apb_psel_i,
    input logic                    apb_penable_i,
    input logic                    apb_pwrite_i,
    input logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    // PPROT is ignored by the registers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [             2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  APB_DATA_W-1:0] apb_prdata_o,
    input logic                    apb_pready_o,
    input logic                    apb_pslverr_o,
    input logic                    irq_o,

    // Region state from region control, as the registers report it
    input cha_region_state_e [NUM_REGIONS-1:0] region_state_i
);

  localparam int unsigned NUM_TXN = 2 ** TXN_ID_W;
  localparam int unsigned NUM_AXI_IDS = 2 ** AXI_ID_W;
  localparam int unsigned OPEN_W = 16;
  localparam int unsigned CLEAR_W = $clog2(SF_SETS + 1);
  localparam int unsigned WRITE_QUEUE_DEPTH = 256;
  localparam int unsigned WRITE_PTR_W = $clog2(WRITE_QUEUE_DEPTH);
  localparam int unsigned WRITE_COUNT_W = WRITE_PTR_W + 1;
  localparam int unsigned READ_COUNT_W = $clog2(NUM_AXI_IDS + 1);
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4348_0001;
  localparam int unsigned R_READY_LOW_MAX = 8;
  localparam int unsigned B_READY_LOW_MAX = 2;
  localparam logic [APB_DATA_W-1:0] TIMEOUT_RESET = 32'd4096;
`ifndef CHA_FORMAL_SIZE
  localparam logic [APB_DATA_W-1:0] WALK_LIMIT_RESET = 32'd16;
`endif

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_WALK_LIMIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_INFO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_ADDR_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_ADDR_HI = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_POP = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_UNEXPECTED = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_REGION_BASE = 12'h100;
  localparam int unsigned REGION_STRIDE = 'h40;
  localparam logic [5:0] RREG_STATE = 6'h00;
  localparam logic [5:0] RREG_CMD = 6'h04;
  localparam logic [5:0] RREG_WIN_FIRST = 6'h08;
  localparam logic [5:0] RREG_WIN_LAST = 6'h28;
  localparam logic [5:0] RREG_CREDITS = 6'h2c;
  localparam logic [5:0] RREG_DROP_STALE = 6'h30;
  localparam logic [5:0] RREG_DROP_ISOLATED = 6'h34;
  localparam logic [5:0] RREG_DROP_CREDIT = 6'h38;
  localparam logic [5:0] RREG_CREDIT_COUNT = 6'h3c;
  localparam int unsigned NUM_WIN_REGS = 9;

  // Register decode
  typedef struct packed {
    logic mapped;
    logic read_only;
    logic in_region;
    logic [REGION_W-1:0] region;
    logic [5:0] offset;
  } apb_decode_t;

  function automatic apb_decode_t apb_decode(logic [APB_ADDR_W-3:0] paddr_word);
    apb_decode_t decode;
    logic [APB_ADDR_W-1:0] word;
    int unsigned block;
    word = {paddr_word, 2'b00};
    decode = '0;
    decode.offset = word[5:0];
    if (word < REG_REGION_BASE) begin
      case (word)
        REG_ID, REG_CONFIG, REG_ERRLOG_STATUS, REG_ERRLOG_INFO, REG_ERRLOG_ADDR_LO,
        REG_ERRLOG_ADDR_HI, REG_DROP_UNEXPECTED: begin
          decode.mapped = 1'b1;
          decode.read_only = 1'b1;
        end
        REG_TIMEOUT, REG_WALK_LIMIT, REG_IRQ_STATUS, REG_IRQ_ENABLE: decode.mapped = 1'b1;
        REG_ERRLOG_POP: decode.mapped = 1'b1;
        default: decode.mapped = 1'b0;
      endcase
    end else begin
      block = (int'(word) - int'(REG_REGION_BASE)) / REGION_STRIDE;
      if (block < NUM_REGIONS && word[5:0] <= RREG_CREDIT_COUNT) begin
        decode.mapped = 1'b1;
        decode.in_region = 1'b1;
        decode.region = REGION_W'(block);
        decode.read_only = word[5:0] == RREG_STATE || word[5:0] == RREG_CREDITS
                           || word[5:0] == RREG_DROP_STALE || word[5:0] == RREG_DROP_ISOLATED
                           || word[5:0] == RREG_DROP_CREDIT || word[5:0] == RREG_CREDIT_COUNT;
      end
    end
    return decode;
  endfunction

  // Defined IRQ bits at this size
  function automatic logic [APB_DATA_W-1:0] irq_mask();
    logic [APB_DATA_W-1:0] mask;
    mask = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      mask[r]   = 1'b1;
      mask[4+r] = 1'b1;
      mask[8+r] = 1'b1;
    end
    mask[18:16] = 3'b111;
    return mask;
  endfunction

  // Answers a request of this class may get
  function automatic logic error_as_comp(cha_opcode_e opcode);
    return opcode inside {OP_CLEAN_UNIQUE, OP_WRITEBACK, OP_EVICT, OP_WRITE_PARTIAL};
  endfunction

  function automatic logic opcode_legal(logic is_host, cha_opcode_e opcode);
    if (is_host)
      return opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE,
                                       OP_WRITEBACK, OP_EVICT};
    return opcode inside {OP_WRITEBACK, OP_EVICT, OP_READ_OWN, OP_WRITE_PARTIAL};
  endfunction

  // A data answer (is_data) or a response answer for one request
  function automatic logic answer_fits(logic is_host, cha_opcode_e opcode, logic predicted_error,
                                       logic is_data, cha_rsp_op_e rsp_opcode, cha_grant_e grant,
                                       logic error);
    if (error) begin
      if (is_host && !predicted_error) return 1'b0;
      if (error_as_comp(opcode)) return !is_data && rsp_opcode == RSP_COMP && grant == GRANT_NONE;
      return is_data && grant == GRANT_NONE;
    end
    if (predicted_error) return 1'b0;
    case (opcode)
      OP_READ_SHARED: return is_data && grant == GRANT_SHARED;
      OP_READ_UNIQUE: return is_data && grant == GRANT_UNIQUE;
      OP_CLEAN_UNIQUE: return grant == GRANT_UNIQUE && (is_data || rsp_opcode == RSP_COMP);
      OP_WRITEBACK: return !is_data && grant == GRANT_NONE;
      OP_EVICT: return !is_data && rsp_opcode == RSP_COMP && grant == GRANT_NONE;
      OP_READ_OWN: return is_data && grant == GRANT_OWNED;
      OP_WRITE_PARTIAL: return !is_data && rsp_opcode == RSP_COMP_DATAREQ && grant == GRANT_NONE;
      default: return 1'b0;
    endcase
  endfunction

  // Filter clear count
  logic [CLEAR_W-1:0] clear_count_q;
  logic clearing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_count_q <= '0;
    else if (clearing) clear_count_q <= clear_count_q + 1'b1;
  end

  assign clearing = clear_count_q < CLEAR_W'(SF_SETS);

  // Ports seen as one array, regions first and the host last
  logic [NUM_PORTS-1:0] port_req_accept;
  cha_req_t [NUM_PORTS-1:0] port_req;
  logic [NUM_PORTS-1:0] port_snp_valid;
  logic [NUM_PORTS-1:0] port_snp_ready;
  cha_snp_t [NUM_PORTS-1:0] port_snp;
  logic [NUM_PORTS-1:0] port_rsp_in_fire;
  cha_rsp_t [NUM_PORTS-1:0] port_rsp_in;
  logic [NUM_PORTS-1:0] port_rsp_out_valid;
  logic [NUM_PORTS-1:0] port_rsp_out_ready;
  cha_rsp_t [NUM_PORTS-1:0] port_rsp_out;
  logic [NUM_PORTS-1:0] port_dat_in_fire;
  cha_dat_t [NUM_PORTS-1:0] port_dat_in;
  logic [NUM_PORTS-1:0] port_dat_out_valid;
  logic [NUM_PORTS-1:0] port_dat_out_ready;
  cha_dat_t [NUM_PORTS-1:0] port_dat_out;
  logic [NUM_REGIONS-1:0] region_outputs_idle;
  logic [NUM_PORTS-1:0] port_lost;
  logic [NUM_REGIONS-1:0] region_overdue;
  logic [NUM_REGIONS-1:0] region_expired;

  // Region view: epoch, idle knowledge and credits
  logic [NUM_REGIONS-1:0][EPOCH_W-1:0] epoch_q;
  logic [NUM_REGIONS-1:0] epoch_change;
  logic [NUM_REGIONS-1:0] epoch_enable;
  logic [NUM_REGIONS-1:0] quiesce_pending_q;
  logic [NUM_REGIONS-1:0] isolated_q;
  logic [NUM_REGIONS-1:0] region_idle_q;
  logic [1:0] idle_grace_q[NUM_REGIONS];
  logic [NUM_REGIONS-1:0] region_withdraw;
  logic [NUM_REGIONS-1:0] region_read_isolated;
  logic [NUM_REGIONS-1:0] region_read_failed;
  logic [NUM_REGIONS-1:0] enable_written_q;
  logic [NUM_REGIONS-1:0] snp_stall_q;
  logic [NUM_REGIONS-1:0] rsp_stall_q;
  logic [NUM_REGIONS-1:0] dat_stall_q;
  logic signed [7:0] credit_count_q[NUM_REGIONS];

  // Home view of the credits: loaded full when an enable changes the epoch and zero when the
  // isolation that ends a quiesce changes it, one down for each request that enters the FIFO,
  // one up for each pulse after the enable's REGION_CREDITS pulses
  int unsigned home_credit_q[NUM_REGIONS];
  int unsigned refill_left_q[NUM_REGIONS];
  int unsigned home_credit_now[NUM_REGIONS];
  int unsigned refill_left_now[NUM_REGIONS];

  // APB access
  logic apb_access;
  logic apb_read;
  logic apb_write;
  apb_decode_t apb_target;

  // A CMD write with both quiesce and enable set is refused
  logic apb_cmd_refused;
  assign apb_cmd_refused = apb_write && apb_target.in_region && apb_target.offset == RREG_CMD
                           && apb_pstrb_i[0] && apb_pwdata_i[1:0] == 2'b11;

  assign apb_access = apb_psel_i && apb_penable_i;
  assign apb_read   = apb_access && !apb_pwrite_i;
  assign apb_write  = apb_access && apb_pwrite_i;
  // An offset with bits [1:0] set is unmapped
  assign apb_target = (apb_paddr_i[1:0] == 2'b00) ? apb_decode(apb_paddr_i[APB_ADDR_W-1:2]) : '0;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      epoch_change[r] = region_epoch_o[r] != epoch_q[r];
      epoch_enable[r] = epoch_change[r] && !quiesce_pending_q[r];
      region_withdraw[r] = (snp_stall_q[r] && !region_snp_valid_o[r])
                           || (rsp_stall_q[r] && !region_rsp_out_valid_o[r])
                           || (dat_stall_q[r] && !region_dat_out_valid_o[r]);
      region_read_isolated[r] = apb_read && apb_target.in_region && apb_target.region == REGION_W'(r)
                                && apb_target.offset == RREG_STATE
                                && apb_prdata_o[1:0] == REGION_ISOLATED;
      region_read_failed[r] = apb_read && apb_target.in_region && apb_target.region == REGION_W'(r)
                              && apb_target.offset == RREG_STATE
                              && apb_prdata_o[1:0] == REGION_FAILED;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      home_credit_now[r] = epoch_enable[r] ? REGION_CREDITS
                           : epoch_change[r] ? 0 : home_credit_q[r];
      refill_left_now[r] = epoch_enable[r] ? REGION_CREDITS
                           : epoch_change[r] ? 0 : refill_left_q[r];
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      port_req_accept[r] = region_req_valid_i[r] && !region_idle_q[r]
                           && region_req_i[r].epoch == region_epoch_o[r]
                           && home_credit_now[r] != 0;
      port_req[r] = region_req_i[r];
      port_snp_valid[r] = region_snp_valid_o[r];
      port_snp_ready[r] = region_snp_ready_i[r];
      port_snp[r] = region_snp_o[r];
      port_rsp_in_fire[r] = region_rsp_in_valid_i[r] && region_rsp_in_ready_o[r]
                            && !region_idle_q[r] && region_rsp_in_i[r].epoch == region_epoch_o[r];
      port_rsp_in[r] = region_rsp_in_i[r];
      port_rsp_out_valid[r] = region_rsp_out_valid_o[r];
      port_rsp_out_ready[r] = region_rsp_out_ready_i[r];
      port_rsp_out[r] = region_rsp_out_o[r];
      port_dat_in_fire[r] = region_dat_in_valid_i[r] && region_dat_in_ready_o[r]
                            && !region_idle_q[r] && region_dat_in_i[r].epoch == region_epoch_o[r];
      port_dat_in[r] = region_dat_in_i[r];
      port_dat_out_valid[r] = region_dat_out_valid_o[r];
      port_dat_out_ready[r] = region_dat_out_ready_i[r];
      port_dat_out[r] = region_dat_out_o[r];
      region_outputs_idle[r] = !region_credit_o[r] && !region_snp_valid_o[r]
                             && !region_rsp_out_valid_o[r] && !region_dat_out_valid_o[r];
      port_lost[r] = region_withdraw[r] || region_read_failed[r] || region_expired[r]
                     || epoch_enable[r];
    end
    port_req_accept[HOST_PORT] = host_req_valid_i && host_req_ready_o;
    port_req[HOST_PORT] = host_req_i;
    port_snp_valid[HOST_PORT] = host_snp_valid_o;
    port_snp_ready[HOST_PORT] = host_snp_ready_i;
    port_snp[HOST_PORT] = host_snp_o;
    port_rsp_in_fire[HOST_PORT] = host_rsp_in_valid_i && host_rsp_in_ready_o;
    port_rsp_in[HOST_PORT] = host_rsp_in_i;
    port_rsp_out_valid[HOST_PORT] = host_rsp_out_valid_o;
    port_rsp_out_ready[HOST_PORT] = host_rsp_out_ready_i;
    port_rsp_out[HOST_PORT] = host_rsp_out_o;
    port_dat_in_fire[HOST_PORT] = host_dat_in_valid_i && host_dat_in_ready_o;
    port_dat_in[HOST_PORT] = host_dat_in_i;
    port_dat_out_valid[HOST_PORT] = host_dat_out_valid_o;
    port_dat_out_ready[HOST_PORT] = host_dat_out_ready_i;
    port_dat_out[HOST_PORT] = host_dat_out_o;
    port_lost[HOST_PORT] = 1'b0;
  end

  // Track epoch, stalls, idle knowledge, enables and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      quiesce_pending_q <= '0;
      isolated_q <= '0;
      region_idle_q <= '1;
      for (int r = 0; r < NUM_REGIONS; r++) idle_grace_q[r] <= '0;
      enable_written_q <= '0;
      snp_stall_q <= '0;
      rsp_stall_q <= '0;
      dat_stall_q <= '0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        credit_count_q[r] <= '0;
        home_credit_q[r]  <= 0;
        refill_left_q[r]  <= 0;
      end
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        epoch_q[r] <= region_epoch_o[r];
        snp_stall_q[r] <= region_snp_valid_o[r] && !region_snp_ready_i[r];
        rsp_stall_q[r] <= region_rsp_out_valid_o[r] && !region_rsp_out_ready_i[r];
        dat_stall_q[r] <= region_dat_out_valid_o[r] && !region_dat_out_ready_i[r];

        // A quiesce command of a live region makes its next epoch change an isolation
        if (epoch_change[r] || region_idle_q[r] || isolated_q[r]) quiesce_pending_q[r] <= 1'b0;
        else if (apb_write && apb_target.in_region && apb_target.region == REGION_W'(r)
                 && apb_target.offset == RREG_CMD && apb_pwdata_i[0] && apb_pstrb_i[0]
                 && !apb_cmd_refused)
          quiesce_pending_q[r] <= 1'b1;
        if (epoch_change[r]) isolated_q[r] <= !epoch_enable[r];

        // Outputs may take two cycles to go idle after a failure
        if (epoch_enable[r]) begin
          region_idle_q[r] <= 1'b0;
          idle_grace_q[r]  <= '0;
        end else if (!region_idle_q[r] && (region_withdraw[r] || region_read_isolated[r]
                                           || region_read_failed[r] || region_expired[r]))
        begin
          region_idle_q[r] <= 1'b1;
          idle_grace_q[r]  <= 2'd2;
        end else if (idle_grace_q[r] != '0) begin
          idle_grace_q[r] <= idle_grace_q[r] - 1'b1;
        end

        if (epoch_change[r]) enable_written_q[r] <= 1'b0;
        else if (apb_write && apb_target.in_region && apb_target.region == REGION_W'(r)
                 && apb_target.offset == RREG_CMD && apb_pwdata_i[1] && apb_pstrb_i[0])
          enable_written_q[r] <= 1'b1;

        if (epoch_change[r]) credit_count_q[r] <= '0;
        else
          credit_count_q[r] <= credit_count_q[r] + 8'(region_credit_o[r]) - 8'(port_req_accept[r]);
        home_credit_q[r] <= home_credit_now[r] - int'(port_req_accept[r])
                            + int'(region_credit_o[r] && refill_left_now[r] == 0);
        refill_left_q[r] <= refill_left_now[r]
                            - int'(region_credit_o[r] && refill_left_now[r] != 0);
      end
    end
  end

  // Register model for read-back
  logic [APB_DATA_W-1:0] timeout_q;
`ifndef CHA_FORMAL_SIZE
  // The walk limit field is narrower at the formal size, so it is checked at product size only
  logic [APB_DATA_W-1:0] walk_limit_q;
`endif
  logic [APB_DATA_W-1:0] irq_enable_q;
  logic [1:0][APB_DATA_W-1:0] irq_enable_before_q;
  logic [APB_DATA_W-1:0] window_q[NUM_REGIONS][NUM_WIN_REGS];

  function automatic logic [APB_DATA_W-1:0] strobe_merge(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] write_value,
      logic [APB_DATA_W/8-1:0] strobe, logic [APB_DATA_W-1:0] mask);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < APB_DATA_W / 8; b++)
    merged[8*b+:8] = strobe[b] ? write_value[8*b+:8] : old_value[8*b+:8];
    return merged & mask;
  endfunction

  function automatic logic [APB_DATA_W-1:0] window_mask(int unsigned index);
    if (index == NUM_WIN_REGS - 1) return 32'h0000_0003;
    if (index % 2 == 0) return 32'hffff_ffc0;
    return 32'h0000_ffff;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= TIMEOUT_RESET;
`ifndef CHA_FORMAL_SIZE
      walk_limit_q <= WALK_LIMIT_RESET;
`endif
      irq_enable_q <= '0;
      irq_enable_before_q <= '0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        for (int w = 0; w < NUM_WIN_REGS; w++) window_q[r][w] <= '0;
      end
    end else begin
      irq_enable_before_q <= {irq_enable_before_q[0], irq_enable_q};
      if (apb_write && !apb_target.in_region) begin
        if (apb_target.offset == REG_TIMEOUT[5:0] && apb_paddr_i[11:6] == '0)
          timeout_q <= strobe_merge(timeout_q, apb_pwdata_i, apb_pstrb_i, 32'h00ff_ffff);
`ifndef CHA_FORMAL_SIZE
        if (apb_target.offset == REG_WALK_LIMIT[5:0] && apb_paddr_i[11:6] == '0)
          walk_limit_q <= strobe_merge(walk_limit_q, apb_pwdata_i, apb_pstrb_i, 32'h0000_001f);
`endif
        if (apb_target.offset == REG_IRQ_ENABLE[5:0] && apb_paddr_i[11:6] == '0)
          irq_enable_q <= strobe_merge(irq_enable_q, apb_pwdata_i, apb_pstrb_i, irq_mask());
      end
      if (apb_write && apb_target.in_region && apb_target.offset >= RREG_WIN_FIRST
          && apb_target.offset <= RREG_WIN_LAST) begin
        for (int w = 0; w < NUM_WIN_REGS; w++) begin
          if (apb_target.offset == RREG_WIN_FIRST + 6'(4 * w)) begin
            window_q[apb_target.region][w] <= strobe_merge(
                window_q[apb_target.region][w], apb_pwdata_i, apb_pstrb_i, window_mask(w));
          end
        end
      end
    end
  end

  // Expected read data, where the checker knows it
  logic read_known;
  logic [APB_DATA_W-1:0] read_expected;
  logic [APB_DATA_W-1:0] read_mask;

  always_comb begin
    read_known = 1'b0;
    read_expected = '0;
    read_mask = '1;
    if (apb_read && apb_target.mapped && !apb_target.in_region) begin
      case ({
        apb_paddr_i[APB_ADDR_W-1:2], 2'b00
      })
        REG_ID: begin
          read_known = 1'b1;
          read_expected = ID_VALUE;
        end
        REG_CONFIG: begin
          read_known = 1'b1;
          read_expected = {12'd0, 8'(NUM_VICTIMS), 8'(NUM_TRACKERS), 4'(NUM_REGIONS)};
        end
        REG_TIMEOUT: begin
          read_known = 1'b1;
          read_expected = timeout_q;
        end
`ifndef CHA_FORMAL_SIZE
        REG_WALK_LIMIT: begin
          read_known = 1'b1;
          read_expected = walk_limit_q;
        end
`endif
        REG_IRQ_ENABLE: begin
          read_known = 1'b1;
          read_expected = irq_enable_q;
        end
        REG_ERRLOG_POP: read_known = 1'b1;
        default: read_known = 1'b0;
      endcase
    end
    if (apb_read && apb_target.in_region) begin
      if (apb_target.offset == RREG_CMD) read_known = 1'b1;
      if (apb_target.offset == RREG_CREDITS) begin
        read_known = 1'b1;
        read_expected = APB_DATA_W'(REGION_CREDITS);
      end
      if (apb_target.offset == RREG_STATE) begin
        read_known = 1'b1;
        read_mask = 32'h0000_0030;
        // A read returns the epoch of its setup cycle, which an isolation can change
        read_expected = {26'd0, epoch_q[apb_target.region], 4'd0};
      end
      for (int w = 0; w < NUM_WIN_REGS; w++) begin
        if (apb_target.offset == RREG_WIN_FIRST + 6'(4 * w)) begin
          read_known = 1'b1;
          read_expected = window_q[apb_target.region][w];
        end
      end
    end
  end

  // Request bookkeeping per port and transaction ID. A requester may have several requests
  // open with one ID, so each port keeps a table of its open requests in arrival order, and an
  // answer belongs to the oldest request with its ID that it can answer. Its line is known only
  // when no other open request with that ID could take the same answer.
  localparam int unsigned OPEN_SLOTS = 64;
  localparam int unsigned ORDER_W = 32;

  typedef struct packed {
    logic valid;
    logic [TXN_ID_W-1:0] txn_id;
    cha_opcode_e opcode;
    logic error;
    cha_line_t line;
    logic [ORDER_W-1:0] order;
  } open_request_t;

  logic [OPEN_W-1:0] txn_open_q[NUM_PORTS][NUM_TXN];
  open_request_t open_request_q[NUM_PORTS][OPEN_SLOTS];
  logic [ORDER_W-1:0] request_order_q[NUM_PORTS];
  logic [OPEN_W-1:0] port_open_q[NUM_PORTS];

  logic [NUM_PORTS-1:0] rsp_answer;
  logic [NUM_PORTS-1:0] dat_answer;
  logic [NUM_PORTS-1:0] req_predicted_error;
  logic [NUM_PORTS-1:0][TXN_ID_W-1:0] rsp_answer_id;
  logic [NUM_PORTS-1:0][TXN_ID_W-1:0] dat_answer_id;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_answer[p] = port_rsp_out_valid[p] && port_rsp_out_ready[p]
                      && port_rsp_out[p].opcode inside {RSP_COMP, RSP_COMP_DATAREQ};
      dat_answer[p] = port_dat_out_valid[p] && port_dat_out_ready[p] && port_dat_out[p].beat == '0;
      rsp_answer_id[p] = port_rsp_out[p].txn_id;
      dat_answer_id[p] = port_dat_out[p].txn_id;
      req_predicted_error[p] = !opcode_legal(p == HOST_PORT, port_req[p].opcode) ||
          port_req[p].addr[SET_LSB-1:OFFSET_W] != instance_id_i;
    end
  end

  // Open request an answer belongs to: the oldest with its ID that it fits, else the oldest
  // with its ID, -1 if none is open
  int rsp_slot[NUM_PORTS];
  int dat_slot[NUM_PORTS];
  int free_slot[NUM_PORTS];
  logic [NUM_PORTS-1:0] rsp_fits;
  logic [NUM_PORTS-1:0] dat_fits;
  logic [NUM_PORTS-1:0] rsp_alone;
  logic [NUM_PORTS-1:0] dat_alone;
  open_request_t [NUM_PORTS-1:0] rsp_request;
  open_request_t [NUM_PORTS-1:0] dat_request;

  function automatic void match_answer(int unsigned port, logic [TXN_ID_W-1:0] txn_id,
                                       logic is_data, cha_rsp_op_e rsp_opcode, cha_grant_e grant,
                                       logic error, int skip, output int slot, output logic fits,
                                       output logic alone);
    int oldest;
    int fitting;
    int unsigned fit_count;
    oldest = -1;
    fitting = -1;
    fit_count = 0;
    for (int i = 0; i < OPEN_SLOTS; i++) begin
      if (open_request_q[port][i].valid && open_request_q[port][i].txn_id == txn_id && i != skip)
      begin
        if (oldest < 0 || open_request_q[port][i].order < open_request_q[port][oldest].order)
          oldest = i;
        if (answer_fits(
                port == HOST_PORT,
                open_request_q[port][i].opcode,
                open_request_q[port][i].error,
                is_data,
                rsp_opcode,
                grant,
                error
            )) begin
          fit_count++;
          if (fitting < 0 || open_request_q[port][i].order < open_request_q[port][fitting].order)
            fitting = i;
        end
      end
    end
    fits  = fitting >= 0;
    alone = fit_count == 1;
    slot  = fits ? fitting : oldest;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      match_answer(p, dat_answer_id[p], 1'b1, RSP_NONE, port_dat_out[p].grant,
                   port_dat_out[p].error, -1, dat_slot[p], dat_fits[p], dat_alone[p]);
      match_answer(p, rsp_answer_id[p], 1'b0, port_rsp_out[p].opcode, port_rsp_out[p].grant,
                   port_rsp_out[p].error, dat_answer[p] ? dat_slot[p] : -1, rsp_slot[p],
                   rsp_fits[p], rsp_alone[p]);
      rsp_request[p] = rsp_slot[p] >= 0 ? open_request_q[p][rsp_slot[p]] : '0;
      dat_request[p] = dat_slot[p] >= 0 ? open_request_q[p][dat_slot[p]] : '0;
      free_slot[p]   = -1;
      for (int i = OPEN_SLOTS - 1; i >= 0; i--) if (!open_request_q[p][i].valid) free_slot[p] = i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_open_q[p] <= '0;
        request_order_q[p] <= '0;
        for (int i = 0; i < NUM_TXN; i++) txn_open_q[p][i] <= '0;
        for (int i = 0; i < OPEN_SLOTS; i++) open_request_q[p][i] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_lost[p]) begin
          port_open_q[p] <= '0;
          for (int i = 0; i < NUM_TXN; i++) txn_open_q[p][i] <= '0;
          for (int i = 0; i < OPEN_SLOTS; i++) open_request_q[p][i].valid <= 1'b0;
        end else begin
          port_open_q[p] <= port_open_q[p] + OPEN_W'(port_req_accept[p])
                            - OPEN_W'(rsp_answer[p]) - OPEN_W'(dat_answer[p]);
          for (int i = 0; i < NUM_TXN; i++) begin
            txn_open_q[p][i] <= txn_open_q[p][i]
                                + OPEN_W'(port_req_accept[p] && port_req[p].txn_id == TXN_ID_W'(i))
                                - OPEN_W'(rsp_answer[p] && rsp_answer_id[p] == TXN_ID_W'(i))
                                - OPEN_W'(dat_answer[p] && dat_answer_id[p] == TXN_ID_W'(i));
          end
          if (rsp_answer[p] && rsp_slot[p] >= 0) open_request_q[p][rsp_slot[p]].valid <= 1'b0;
          if (dat_answer[p] && dat_slot[p] >= 0) open_request_q[p][dat_slot[p]].valid <= 1'b0;
          if (port_req_accept[p] && free_slot[p] >= 0) begin
            open_request_q[p][free_slot[p]] <= '{
                valid: 1'b1,
                txn_id: port_req[p].txn_id,
                opcode: port_req[p].opcode,
                error: req_predicted_error[p],
                line: port_req[p].addr[ADDR_W-1:OFFSET_W],
                order: request_order_q[p]
            };
            request_order_q[p] <= request_order_q[p] + 1'b1;
          end
        end
      end
    end
  end

  // Acknowledge owed per tracker
  logic [NUM_TRACKERS-1:0] ack_owed_q;
  logic [NUM_TRACKERS-1:0] ack_line_known_q;
  cha_port_t ack_port_q[NUM_TRACKERS];
  cha_line_t ack_line_q[NUM_TRACKERS];
  logic [NUM_PORTS-1:0] rsp_wants_ack;
  logic [NUM_PORTS-1:0] dat_wants_ack;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_wants_ack[p] = rsp_answer[p] && port_rsp_out[p].opcode == RSP_COMP
                         && port_rsp_out[p].grant == GRANT_UNIQUE && !port_rsp_out[p].error;
      dat_wants_ack[p] = dat_answer[p] && !port_dat_out[p].error;
    end
  end

  // Answers that keep their tracker until an acknowledge or write data comes back
  logic [NUM_PORTS-1:0] rsp_holds_trk;
  logic [NUM_PORTS-1:0] dat_holds_trk;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_holds_trk[p] = rsp_wants_ack[p] || (rsp_answer[p]
                                              && port_rsp_out[p].opcode == RSP_COMP_DATAREQ
                                              && !port_rsp_out[p].error);
      dat_holds_trk[p] = dat_wants_ack[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_owed_q <= '0;
      ack_line_known_q <= '0;
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        ack_port_q[t] <= '0;
        ack_line_q[t] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int t = 0; t < NUM_TRACKERS; t++) begin
          if (ack_owed_q[t] && ack_port_q[t] == cha_port_t'(p)
              && (port_lost[p]
                  || (port_rsp_in_fire[p] && port_rsp_in[p].opcode == RSP_ACK
                      && port_rsp_in[p].trk_id == TXN_ID_W'(t))))
            ack_owed_q[t] <= 1'b0;
        end
        if (rsp_wants_ack[p] && !port_lost[p]) begin
          ack_owed_q[TRK_W'(port_rsp_out[p].trk_id)] <= 1'b1;
          ack_port_q[TRK_W'(port_rsp_out[p].trk_id)] <= cha_port_t'(p);
          ack_line_known_q[TRK_W'(port_rsp_out[p].trk_id)] <= rsp_alone[p];
          ack_line_q[TRK_W'(port_rsp_out[p].trk_id)] <= rsp_request[p].line;
        end
        if (dat_wants_ack[p] && !port_lost[p]) begin
          ack_owed_q[TRK_W'(port_dat_out[p].trk_id)] <= 1'b1;
          ack_port_q[TRK_W'(port_dat_out[p].trk_id)] <= cha_port_t'(p);
          ack_line_known_q[TRK_W'(port_dat_out[p].trk_id)] <= dat_alone[p];
          ack_line_q[TRK_W'(port_dat_out[p].trk_id)] <= dat_request[p].line;
        end
      end
    end
  end

  // Snoops outstanding per port and tracker, until answer and data are in
  logic [NUM_TRACKERS-1:0] snp_open_q[NUM_PORTS];
  logic [NUM_TRACKERS-1:0] snp_answered_q[NUM_PORTS];
  logic [NUM_TRACKERS-1:0] snp_with_data_q[NUM_PORTS];
  logic [1:0] snp_beats_q[NUM_PORTS][NUM_TRACKERS];
  cha_line_t snp_line_q[NUM_PORTS][NUM_TRACKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        snp_open_q[p] <= '0;
        snp_answered_q[p] <= '0;
        snp_with_data_q[p] <= '0;
        for (int t = 0; t < NUM_TRACKERS; t++) begin
          snp_beats_q[p][t] <= '0;
          snp_line_q[p][t]  <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int t = 0; t < NUM_TRACKERS; t++) begin
          logic answered;
          logic with_data;
          logic [1:0] beats;
          answered = snp_answered_q[p][t];
          with_data = snp_with_data_q[p][t];
          beats = snp_beats_q[p][t];
          if (snp_open_q[p][t]) begin
            if (port_rsp_in_fire[p] && port_rsp_in[p].trk_id == TXN_ID_W'(t) && !answered
                && port_rsp_in[p].opcode inside {RSP_SNP_ACK, RSP_SNP_ACK_DATA}) begin
              answered  = 1'b1;
              with_data = port_rsp_in[p].opcode == RSP_SNP_ACK_DATA;
            end
            if (port_dat_in_fire[p] && port_dat_in[p].trk_id == TXN_ID_W'(t))
              beats[port_dat_in[p].beat] = 1'b1;
          end
          if (port_lost[p] || (answered && (!with_data || beats == 2'b11))) begin
            snp_open_q[p][t] <= 1'b0;
            snp_answered_q[p][t] <= 1'b0;
            snp_with_data_q[p][t] <= 1'b0;
            snp_beats_q[p][t] <= '0;
          end else begin
            snp_answered_q[p][t] <= answered;
            snp_with_data_q[p][t] <= with_data;
            snp_beats_q[p][t] <= beats;
          end
        end
        if (port_snp_valid[p] && port_snp_ready[p] && !port_lost[p]) begin
          snp_open_q[p][TRK_W'(port_snp[p].trk_id)] <= 1'b1;
          snp_answered_q[p][TRK_W'(port_snp[p].trk_id)] <= 1'b0;
          snp_with_data_q[p][TRK_W'(port_snp[p].trk_id)] <= 1'b0;
          snp_beats_q[p][TRK_W'(port_snp[p].trk_id)] <= '0;
          snp_line_q[p][TRK_W'(port_snp[p].trk_id)] <= port_snp[p].addr[ADDR_W-1:OFFSET_W];
        end
      end
    end
  end

  // Region waits and failures. The ports show nothing in the cycle a region fails (its outputs
  // go idle and the interrupt rises up to 2 cycles later), and an answer taken just before the
  // expiry does not stop the home's timer, so the checker takes the failure from the region
  // state that region control reports to the registers. A wait open past the timeout at the
  // ports also counts as a failure, and a region with some wait open for a whole timeout may
  // have failed already, so its lines are then not held against other requesters.
  localparam int unsigned TIMEOUT_SLACK = 8;

  logic [NUM_REGIONS-1:0] region_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_failed_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++)
      region_failed_q[r] <= region_state_i[r] == REGION_FAILED;
    end
  end

  int unsigned busy_age_q[NUM_REGIONS];
  logic [NUM_REGIONS-1:0] region_busy;

  int unsigned snoop_age_q[NUM_REGIONS][NUM_TRACKERS];
  int unsigned ack_age_q[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] data_owed_q[NUM_REGIONS];
  logic [BEATS-1:0] data_beats_q[NUM_REGIONS][NUM_TRACKERS];
  int unsigned data_age_q[NUM_REGIONS][NUM_TRACKERS];
  int unsigned stall_age_q[NUM_REGIONS];

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      int unsigned oldest;
      oldest = stall_age_q[r];
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (snp_open_q[r][t] && snoop_age_q[r][t] > oldest) oldest = snoop_age_q[r][t];
        if (data_owed_q[r][t] && data_age_q[r][t] > oldest) oldest = data_age_q[r][t];
        if (ack_owed_q[t] && ack_port_q[t] == cha_port_t'(r) && ack_age_q[t] > oldest)
          oldest = ack_age_q[t];
      end
      region_busy[r] = stall_age_q[r] != 0 || region_snp_valid_o[r] || snp_open_q[r] != '0
                       || data_owed_q[r] != '0;
      for (int t = 0; t < NUM_TRACKERS; t++)
      if (ack_owed_q[t] && ack_port_q[t] == cha_port_t'(r)) region_busy[r] = 1'b1;
      region_overdue[r] = busy_age_q[r] >= timeout_q;
      region_expired[r] = oldest > timeout_q + TIMEOUT_SLACK
                          || (region_state_i[r] == REGION_FAILED && !region_failed_q[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) ack_age_q[t] <= 0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        data_owed_q[r] <= '0;
        stall_age_q[r] <= 0;
        busy_age_q[r]  <= 0;
        for (int t = 0; t < NUM_TRACKERS; t++) begin
          snoop_age_q[r][t]  <= 0;
          data_beats_q[r][t] <= '0;
          data_age_q[r][t]   <= 0;
        end
      end
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) ack_age_q[t] <= ack_owed_q[t] ? ack_age_q[t] + 1 : 0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        stall_age_q[r] <= (region_snp_valid_o[r] && !region_snp_ready_i[r]
                           || region_rsp_out_valid_o[r] && !region_rsp_out_ready_i[r]
                           || region_dat_out_valid_o[r] && !region_dat_out_ready_i[r])
                          ? stall_age_q[r] + 1 : 0;
        busy_age_q[r] <= region_busy[r] ? busy_age_q[r] + 1 : 0;
        for (int t = 0; t < NUM_TRACKERS; t++) begin
          logic [BEATS-1:0] beats;
          snoop_age_q[r][t] <= snp_open_q[r][t] ? snoop_age_q[r][t] + 1 : 0;
          data_age_q[r][t]  <= data_owed_q[r][t] ? data_age_q[r][t] + 1 : 0;
          beats = data_beats_q[r][t];
          if (port_dat_in_fire[r] && port_dat_in[r].trk_id == TXN_ID_W'(t))
            beats[port_dat_in[r].beat] = 1'b1;
          if (port_lost[r] || beats == '1) begin
            data_owed_q[r][t]  <= 1'b0;
            data_beats_q[r][t] <= '0;
          end else begin
            data_beats_q[r][t] <= beats;
          end
        end
        if (rsp_answer[r] && port_rsp_out[r].opcode == RSP_COMP_DATAREQ && !port_lost[r]) begin
          data_owed_q[r][TRK_W'(port_rsp_out[r].trk_id)]  <= 1'b1;
          data_beats_q[r][TRK_W'(port_rsp_out[r].trk_id)] <= '0;
          data_age_q[r][TRK_W'(port_rsp_out[r].trk_id)]   <= 0;
        end
      end
    end
  end

  // Line conflicts of a snoop on the way out
  logic [NUM_PORTS-1:0] snp_line_acked;
  logic [NUM_PORTS-1:0] snp_line_single;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      snp_line_acked[p]  = 1'b1;
      snp_line_single[p] = 1'b1;
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (ack_owed_q[t] && ack_line_known_q[t]
            && ack_line_q[t] == port_snp[p].addr[ADDR_W-1:OFFSET_W])
          snp_line_acked[p] = 1'b0;
        if (snp_open_q[p][t] && snp_line_q[p][t] == port_snp[p].addr[ADDR_W-1:OFFSET_W])
          snp_line_single[p] = 1'b0;
      end
    end
  end

  // Outbound data beat pairs
  logic [NUM_PORTS-1:0] beat1_due_q;
  cha_dat_t [NUM_PORTS-1:0] beat0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_due_q <= '0;
      beat0_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_lost[p]) beat1_due_q[p] <= 1'b0;
        else if (port_dat_out_valid[p] && port_dat_out_ready[p]) begin
          beat1_due_q[p] <= port_dat_out[p].beat == '0;
          beat0_q[p] <= port_dat_out[p];
        end
      end
    end
  end

  // AXI reads outstanding by ID
  logic [NUM_AXI_IDS-1:0] read_open_q;
  logic [READ_COUNT_W-1:0] read_count_q;
  logic ar_fire;
  logic r_last_fire;
  logic ar_stall_q;
  logic ar_first;

  assign ar_fire = axi_ar_valid_o && axi_ar_ready_i;
  assign r_last_fire = axi_r_valid_i && axi_r_ready_o && axi_r_i.last;
  assign ar_first = axi_ar_valid_o && !ar_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q  <= '0;
      read_count_q <= '0;
      ar_stall_q   <= 1'b0;
    end else begin
      ar_stall_q <= axi_ar_valid_o && !axi_ar_ready_i;
      read_count_q <= read_count_q + READ_COUNT_W'(ar_fire)
                      - READ_COUNT_W'(r_last_fire && read_open_q[axi_r_i.id]);
      if (r_last_fire) read_open_q[axi_r_i.id] <= 1'b0;
      if (ar_fire) read_open_q[axi_ar_o.id] <= 1'b1;
    end
  end

  // AXI writes: W beat count and the lines issued without B
  logic w_beat_q;
  cha_line_t write_line_q[WRITE_QUEUE_DEPTH];
  logic [WRITE_PTR_W-1:0] write_head_q;
  logic [WRITE_PTR_W-1:0] write_tail_q;
  logic [WRITE_COUNT_W-1:0] write_count_q;
  logic aw_fire;
  logic b_fire;
  logic ar_hits_write;

  assign aw_fire = axi_aw_valid_o && axi_aw_ready_i;
  assign b_fire  = axi_b_valid_i && axi_b_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
      write_head_q <= '0;
      write_tail_q <= '0;
      write_count_q <= '0;
      for (int i = 0; i < WRITE_QUEUE_DEPTH; i++) write_line_q[i] <= '0;
    end else begin
      if (axi_w_valid_o && axi_w_ready_i) w_beat_q <= !w_beat_q;
      if (aw_fire) begin
        write_line_q[write_tail_q] <= axi_aw_o.addr[ADDR_W-1:OFFSET_W];
        write_tail_q <= write_tail_q + 1'b1;
      end
      if (b_fire && write_count_q != '0) write_head_q <= write_head_q + 1'b1;
      write_count_q <= write_count_q + WRITE_COUNT_W'(aw_fire)
                       - WRITE_COUNT_W'(b_fire && write_count_q != '0);
    end
  end

  // A write counts as issued from AW valid until its B; the entry leaving this cycle is done
  always_comb begin
    ar_hits_write = axi_aw_valid_o
                    && axi_aw_o.addr[ADDR_W-1:OFFSET_W] == axi_ar_o.addr[ADDR_W-1:OFFSET_W];
    for (int k = 0; k < WRITE_QUEUE_DEPTH; k++) begin
      if (WRITE_COUNT_W'(k) < write_count_q && !(b_fire && k == 0)
          && write_line_q[WRITE_PTR_W'(write_head_q + WRITE_PTR_W'(k))]
             == axi_ar_o.addr[ADDR_W-1:OFFSET_W])
        ar_hits_write = 1'b1;
    end
  end

  // Memory readies: consecutive low cycles after the filter clear
  logic [3:0] r_ready_low_q;
  logic [3:0] b_ready_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_low_q <= '0;
      b_ready_low_q <= '0;
    end else begin
      r_ready_low_q <= (clearing || axi_r_ready_o) ? '0 : r_ready_low_q + 4'(r_ready_low_q != '1);
      b_ready_low_q <= (clearing || axi_b_ready_o) ? '0 : b_ready_low_q + 4'(b_ready_low_q != '1);
    end
  end

  // Reset and filter clear: nothing accepted, nothing offered
  logic ports_quiet;

  assign ports_quiet = !host_req_ready_o && !host_snp_valid_o && !host_rsp_in_ready_o
                       && !host_rsp_out_valid_o && !host_dat_in_ready_o && !host_dat_out_valid_o
                       && region_credit_o == '0 && region_snp_valid_o == '0
                       && region_rsp_in_ready_o == '0 && region_rsp_out_valid_o == '0
                       && region_dat_in_ready_o == '0 && region_dat_out_valid_o == '0
                       && !axi_ar_valid_o && !axi_r_ready_o && !axi_aw_valid_o && !axi_w_valid_o
                       && !axi_b_ready_o;

  // Check reset at the falling edge after a rising edge in reset, because a reset that is low
  // from time zero has no edge to act on before the first rising edge
  logic reset_clocked_q;

  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) reset_clocked_q <= !rst_n;

  a_reset_quiet :
  assert property (@(negedge clk) !rst_n && reset_clocked_q
                                  |-> ports_quiet && region_epoch_o == '0 && !irq_o)
  else $error("port active during reset");
  /* verilator lint_on SYNCASYNCNET */

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> ports_quiet)
  else $error("port active during the filter clear (cycle %0d)", $sampled(clear_count_q));

  a_r_ready_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
                                    !clearing |-> int'(r_ready_low_q) <= R_READY_LOW_MAX)
  else $error("R ready low for %0d cycles", $sampled(r_ready_low_q));

  a_b_ready_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
                                    !clearing |-> int'(b_ready_low_q) <= B_READY_LOW_MAX)
  else $error("B ready low for %0d cycles", $sampled(b_ready_low_q));

  // Host channels: valid held with a stable payload until ready
  a_host_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                                    host_snp_valid_o && !host_snp_ready_i
                                    |=> host_snp_valid_o && $stable(
      host_snp_o
  ))
  else $error("host snoop dropped or changed before ready");

  a_host_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                                    host_rsp_out_valid_o && !host_rsp_out_ready_i
                                    |=> host_rsp_out_valid_o && $stable(
      host_rsp_out_o
  ))
  else $error("host response dropped or changed before ready");

  a_host_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                                    host_dat_out_valid_o && !host_dat_out_ready_i
                                    |=> host_dat_out_valid_o && $stable(
      host_dat_out_o
  ))
  else $error("host data dropped or changed before ready");

  // AXI channels: valid held with a stable payload until ready
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                              axi_ar_valid_o && !axi_ar_ready_i
                              |=> axi_ar_valid_o && $stable(
      axi_ar_o
  ))
  else $error("AR dropped or changed before ready");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                              axi_aw_valid_o && !axi_aw_ready_i
                              |=> axi_aw_valid_o && $stable(
      axi_aw_o
  ))
  else $error("AW dropped or changed before ready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                             axi_w_valid_o && !axi_w_ready_i
                             |=> axi_w_valid_o && $stable(
      axi_w_o
  ))
  else $error("W dropped or changed before ready");

  // AXI read address
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                               axi_ar_valid_o |-> axi_ar_o.len == AXI_LINE_LEN
                                                  && axi_ar_o.size == AXI_BEAT_SIZE
                                                  && axi_ar_o.burst == AXI_BURST_INCR
                                                  && axi_ar_o.addr[OFFSET_W-1:0] == '0
                                                  && axi_ar_o.addr[SET_LSB-1:OFFSET_W]
                                                     == instance_id_i)
  else $error("AR burst shape or address wrong: %p", $sampled(axi_ar_o));

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 axi_ar_valid_o |-> !read_open_q[axi_ar_o.id]
                                                    || (r_last_fire && axi_r_i.id == axi_ar_o.id))
  else $error("ARID %0d reissued while its read is outstanding", $sampled(axi_ar_o.id));

  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  axi_ar_valid_o |-> int'(axi_ar_o.id) < NUM_TRACKERS)
  else $error("ARID %0d is not a tracker number", $sampled(axi_ar_o.id));

  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(read_count_q) <= MEM_READS)
  else $error("more than %0d reads outstanding", $sampled(MEM_READS));

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ar_first |-> !ar_hits_write)
  else $error("AR for line %h while its write has no B", $sampled(axi_ar_o.addr));

  // AXI writes
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                               axi_aw_valid_o |-> axi_aw_o.id == AXI_WRITE_ID
                                                  && axi_aw_o.len == AXI_LINE_LEN
                                                  && axi_aw_o.size == AXI_BEAT_SIZE
                                                  && axi_aw_o.burst == AXI_BURST_INCR
                                                  && axi_aw_o.addr[OFFSET_W-1:0] == '0
                                                  && axi_aw_o.addr[SET_LSB-1:OFFSET_W]
                                                     == instance_id_i)
  else $error("AW burst shape, ID or address wrong: %p", $sampled(axi_aw_o));

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) axi_w_valid_o |-> axi_w_o.last == w_beat_q)
  else $error("WLAST not on the second beat");

  a_write_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(write_count_q) < WRITE_QUEUE_DEPTH)
  else $error("checker write queue full");

  // Memory obligations
  a_env_r_id :
  assert property (@(posedge clk) disable iff (!rst_n) axi_r_valid_i |-> read_open_q[axi_r_i.id])
  else $error("memory: R beat for ARID %0d with no read outstanding", $sampled(axi_r_i.id));

  a_env_b_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  axi_b_valid_i |-> write_count_q != '0
                                                    && axi_b_i.id == AXI_WRITE_ID)
  else $error("memory: B with no write outstanding or with BID %0d", $sampled(axi_b_i.id));

  // APB4
  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready_o)
  else $error("PREADY low");

  a_apb_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                                apb_access
                                |-> apb_pslverr_o
                                    == (!apb_target.mapped || (apb_write && apb_target.read_only)
                                        || apb_cmd_refused))
  else
    $error(
        "PSLVERR wrong for %s at %h",
        $sampled(
            apb_pwrite_i ? "write" : "read"
        ),
        $sampled(
            apb_paddr_i
        )
    );

  a_apb_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                               read_known |-> (apb_prdata_o & read_mask)
                                              == (read_expected & read_mask))
  else
    $error(
        "PRDATA %h at %h, expected %h under %h",
        $sampled(
            apb_prdata_o
        ),
        $sampled(
            apb_paddr_i
        ),
        $sampled(
            read_expected
        ),
        $sampled(
            read_mask
        )
    );

  a_irq_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  irq_o |-> irq_enable_q != '0 || irq_enable_before_q != '0)
  else $error("interrupt with every source disabled");

  generate
    for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
      // Region channels: payload stable while valid waits, unless the region is being fenced
      a_snp_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     region_snp_valid_o[r] && !region_snp_ready_i[r]
                                     |=> !region_snp_valid_o[r] || $stable(
          region_snp_o[r]
      ) || region_idle_q[r])
      else $error("region %0d recall changed before ready", r);

      a_rsp_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     region_rsp_out_valid_o[r] && !region_rsp_out_ready_i[r]
                                     |=> !region_rsp_out_valid_o[r]
                                         || $stable(
          region_rsp_out_o[r]
      ) || region_idle_q[r])
      else $error("region %0d response changed before ready", r);

      a_dat_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     region_dat_out_valid_o[r] && !region_dat_out_ready_i[r]
                                     |=> !region_dat_out_valid_o[r]
                                         || $stable(
          region_dat_out_o[r]
      ) || region_idle_q[r])
      else $error("region %0d data changed before ready", r);

      // Isolated, failed or fenced regions stay idle until the next enable
      a_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
                               region_idle_q[r] && idle_grace_q[r] == '0 && !epoch_change[r]
                               |-> region_outputs_idle[r])
      else
        $error(
            "region %0d output active while isolated, failed or fenced: credit %0d snoop %0d response %0d data %0d",
            r,
            $sampled(
                region_credit_o[r]
            ),
            $sampled(
                region_snp_valid_o[r]
            ),
            $sampled(
                region_rsp_out_valid_o[r]
            ),
            $sampled(
                region_dat_out_valid_o[r]
            )
        );

      // Epoch moves only on an enable or at the isolation that ends a quiesce, by one
      a_epoch_step :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     epoch_change[r]
                                     |-> region_epoch_o[r] == epoch_q[r] + 1'b1
                                         && (enable_written_q[r] || quiesce_pending_q[r])
                                         && !region_credit_o[r])
      else
        $error(
            "region %0d epoch changed from %0d to %0d",
            r,
            $sampled(
                epoch_q[r]
            ),
            $sampled(
                region_epoch_o[r]
            )
        );

      // An isolated region gets no credit, and the home counts none for it
      a_isolated_no_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
                                             isolated_q[r] && !epoch_change[r]
                                             |-> !region_credit_o[r])
      else $error("region %0d got a credit while isolated", r);

      a_isolated_count :
      assert property (@(posedge clk) disable iff (!rst_n)
                                         isolated_q[r] && apb_read && apb_target.in_region
                                         && apb_target.region == REGION_W'(r)
                                         && apb_target.offset == RREG_CREDIT_COUNT
                                         |-> apb_prdata_o == '0)
      else $error("region %0d CREDIT_COUNT reads %0d while isolated", r, $sampled(apb_prdata_o));

      // Credits held by the region never exceed the FIFO
      a_credit_limit :
      assert property (@(posedge clk) disable iff (!rst_n) credit_count_q[r] <= 8'(REGION_CREDITS))
      else $error("region %0d holds %0d credits", r, $sampled(credit_count_q[r]));

      // The home never counts more credits than its FIFO holds
      a_home_credit_limit :
      assert property (@(posedge clk) disable iff (!rst_n) home_credit_q[r] <= REGION_CREDITS)
      else $error("region %0d: the home counts %0d credits", r, $sampled(home_credit_q[r]));

      a_env_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     port_req_accept[r] && !epoch_change[r]
                                     |-> credit_count_q[r] > 0)
      else $error("region %0d model: request sent without a credit", r);

      // A quiesced region owes and is owed nothing
      a_isolated_drained :
      assert property (@(posedge clk) disable iff (!rst_n)
                                           region_read_isolated[r] && !region_idle_q[r]
                                           |=> port_open_q[r] == '0 && snp_open_q[r] == '0)
      else $error("region %0d isolated with requests or recalls open", r);
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      localparam bit IS_HOST = p == HOST_PORT;

      // Snoop format and order on one line
      a_snp_format :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     port_snp_valid[p]
                                     |-> port_snp[p].opcode
                                         == (IS_HOST ? SNP_INVALIDATE : SNP_RECALL)
                                         && port_snp[p].addr[OFFSET_W-1:0] == '0
                                         && port_snp[p].addr[SET_LSB-1:OFFSET_W] == instance_id_i
                                         && int'(port_snp[p].trk_id) < NUM_TRACKERS)
      else $error("port %0d snoop format wrong: %p", p, $sampled(port_snp[p]));

      a_snp_after_ack :
      assert property (@(posedge clk) disable iff (!rst_n) port_snp_valid[p] |-> snp_line_acked[p])
      else
        $error(
            "port %0d snoop of line %h before its read was acknowledged",
            p,
            $sampled(
                port_snp[p].addr
            )
        );

      a_snp_one_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
                                           port_snp_valid[p]
                                           |-> snp_line_single[p]
                                               && !snp_open_q[p][TRK_W'(port_snp[p].trk_id)])
      else
        $error(
            "port %0d second snoop of line %h before the first was answered",
            p,
            $sampled(
                port_snp[p].addr
            )
        );

      // Response format
      a_rsp_format :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     port_rsp_out_valid[p]
                                     |-> int'(port_rsp_out[p].trk_id) < NUM_TRACKERS
                                         && (port_rsp_out[p].opcode == RSP_COMP
                                             && (port_rsp_out[p].grant == GRANT_NONE
                                                 || (IS_HOST && !port_rsp_out[p].error
                                                     && port_rsp_out[p].grant == GRANT_UNIQUE))
                                             || port_rsp_out[p].opcode == RSP_COMP_DATAREQ
                                                && port_rsp_out[p].grant == GRANT_NONE
                                                && !port_rsp_out[p].error))
      else $error("port %0d response format wrong: %p", p, $sampled(port_rsp_out[p]));

      // Data format
      a_dat_format :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     port_dat_out_valid[p]
                                     |-> int'(port_dat_out[p].trk_id) < NUM_TRACKERS
                                         && port_dat_out[p].byte_en == '1
                                         && port_dat_out[p].error
                                            == (port_dat_out[p].grant == GRANT_NONE)
                                         && (IS_HOST ? port_dat_out[p].grant != GRANT_OWNED
                                                     : port_dat_out[p].grant inside {GRANT_NONE,
                                                                                     GRANT_OWNED}))
      else
        $error(
            "port %0d data format wrong: grant %0d error %0d",
            p,
            $sampled(
                port_dat_out[p].grant
            ),
            $sampled(
                port_dat_out[p].error
            )
        );

      a_dat_error_beat :
      assert property (@(posedge clk) disable iff (!rst_n)
                                         port_dat_out_valid[p] && port_dat_out[p].error
                                         |-> port_dat_out[p].poison == '1
                                             && port_dat_out[p].data == '0)
      else $error("port %0d error data not poisoned and zero", p);

      // Beat 0 then beat 1 of one line, nothing between
      a_beat_order :
      assert property (@(posedge clk) disable iff (!rst_n)
                                     port_dat_out_valid[p]
                                     |-> port_dat_out[p].beat == BEAT_W'(beat1_due_q[p]))
      else $error("port %0d data beat %0d out of order", p, $sampled(port_dat_out[p].beat));

      a_beat_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
                                    port_dat_out_valid[p] && beat1_due_q[p]
                                    |-> port_dat_out[p].txn_id == beat0_q[p].txn_id
                                        && port_dat_out[p].trk_id == beat0_q[p].trk_id
                                        && port_dat_out[p].grant == beat0_q[p].grant
                                        && port_dat_out[p].error == beat0_q[p].error)
      else $error("port %0d beat 1 does not match its beat 0", p);

      // Exactly one answer per request
      a_rsp_requested :
      assert property (@(posedge clk) disable iff (!rst_n)
                                        rsp_answer[p]
                                        |-> txn_open_q[p][rsp_answer_id[p]] != '0)
      else
        $error(
            "port %0d response for txn_id %0d with no request open", p, $sampled(rsp_answer_id[p])
        );

      a_dat_requested :
      assert property (@(posedge clk) disable iff (!rst_n)
                                        dat_answer[p]
                                        |-> txn_open_q[p][dat_answer_id[p]]
                                            > OPEN_W'(rsp_answer[p]
                                                      && rsp_answer_id[p] == dat_answer_id[p]))
      else
        $error("port %0d data for txn_id %0d with no request open", p, $sampled(dat_answer_id[p]));

      a_rsp_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
                                   rsp_answer[p] && txn_open_q[p][rsp_answer_id[p]] != '0
                                   |-> rsp_fits[p])
      else
        $error(
            "port %0d response %p answers no open request with its txn_id (oldest opcode %0d)",
            p,
            $sampled(
                port_rsp_out[p]
            ),
            $sampled(
                rsp_request[p].opcode
            )
        );

      a_dat_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
                                   dat_answer[p] && txn_open_q[p][dat_answer_id[p]] != '0
                                   |-> dat_fits[p])
      else
        $error(
            "port %0d data grant %0d error %0d answers no open request with its txn_id (oldest opcode %0d)",
            p,
            $sampled(
                port_dat_out[p].grant
            ),
            $sampled(
                port_dat_out[p].error
            ),
            $sampled(
                dat_request[p].opcode
            )
        );

      // The checker's table of open requests has room
      a_open_room :
      assert property (@(posedge clk) disable iff (!rst_n)
                                    port_req_accept[p] && !port_lost[p] |-> free_slot[p] >= 0)
      else $error("port %0d: more than %0d requests open for the checker", p, OPEN_SLOTS);

      // A tracker owed an acknowledge answers nothing else. An answer that asks for nothing
      // back ended its transaction when it was queued, so it may leave after its tracker was
      // reused, and is not checked.
      a_ack_before_reuse :
      assert property (@(posedge clk) disable iff (!rst_n)
                                           (!rsp_holds_trk[p]
                                            || !ack_owed_q[TRK_W'(port_rsp_out[p].trk_id)])
                                           && (!dat_holds_trk[p]
                                               || !ack_owed_q[TRK_W'(port_dat_out[p].trk_id)]))
      else $error("port %0d answer from a tracker still owed an acknowledge", p);
    end
  endgenerate

  // Proof properties as seen at the ports, for simulation
  //
  // Holders of each line follow the grants, evicts, snoop answers and writeback completions
  // at the ports. A requester is a holder from the first data beat or completion that grants
  // the line until it sends an evict, answers a snoop or recall of the line, or receives the
  // completion of its writeback. Lines of a failed region are dropped with the region.
  localparam int unsigned QUIESCE_LIMIT = 6000;
  localparam int unsigned QUIESCE_LINES = 2048;
  localparam int unsigned RECALL_PROMPT = 16;
  localparam int unsigned AGE_W = 16;

  typedef logic [NUM_PORTS-1:0] port_mask_t;

  logic [NUM_REGIONS-1:0] quiesce_open_q;
  logic [NUM_REGIONS-1:0] quiesce_written;

  port_mask_t line_holders[cha_line_t];
  port_mask_t line_exclusive[cha_line_t];
  int unsigned holder_count[NUM_PORTS];
  int unsigned quiesce_lines[NUM_REGIONS];

  logic [NUM_PORTS-1:0] grant_event;
  logic [NUM_PORTS-1:0] grant_exclusive;
  cha_line_t grant_line[NUM_PORTS];
  logic [NUM_PORTS-1:0] owner_alone;
  logic [NUM_PORTS-1:0] filter_inclusive;

  // Grants and write-partial data requests whose line is known
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      open_request_t request;
      port_mask_t others;
      others = '0;
      request = dat_answer[p] ? dat_request[p] : rsp_request[p];
      grant_line[p] = request.line;
      grant_event[p] = 1'b0;
      grant_exclusive[p] = 1'b0;
      if (dat_answer[p] && !port_dat_out[p].error && port_dat_out[p].grant != GRANT_NONE) begin
        grant_event[p] = 1'b1;
        grant_exclusive[p] = port_dat_out[p].grant != GRANT_SHARED;
      end
      if (rsp_answer[p] && !port_rsp_out[p].error
          && (port_rsp_out[p].grant == GRANT_UNIQUE
              || port_rsp_out[p].opcode == RSP_COMP_DATAREQ
                 && request.opcode == OP_WRITE_PARTIAL)) begin
        grant_event[p] = 1'b1;
        grant_exclusive[p] = port_rsp_out[p].grant == GRANT_UNIQUE;
      end
      if (!(dat_answer[p] ? dat_alone[p] : rsp_alone[p]) || port_lost[p]) grant_event[p] = 1'b0;

      owner_alone[p] = 1'b1;
      filter_inclusive[p] = 1'b1;
      if (grant_event[p] && line_holders.exists(grant_line[p])) begin
        others = line_holders[grant_line[p]];
        others[p] = 1'b0;
        // A region past its timeout may already be failed and its lines lost
        for (int r = 0; r < NUM_REGIONS; r++) if (region_overdue[r]) others[r] = 1'b0;
        filter_inclusive[p] = (others & ~port_mask_t'(1 << HOST_PORT)) == '0
                              && (p == HOST_PORT || !others[HOST_PORT]);
        owner_alone[p] = (others & line_exclusive[grant_line[p]]) == '0
                         && (!grant_exclusive[p] || others == '0);
      end
    end
  end

  // Follow holders at the ports. The line tables are associative, so this model updates
  // them with blocking assignments and nothing outside this block reads them at the edge.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_holders.delete();
      line_exclusive.delete();
      for (int p = 0; p < NUM_PORTS; p++) holder_count[p] = 0;
      for (int r = 0; r < NUM_REGIONS; r++) quiesce_lines[r] = 0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++)
      if (quiesce_written[r] && !quiesce_open_q[r]) quiesce_lines[r] = holder_count[r];

      for (int p = 0; p < NUM_PORTS; p++) begin
        cha_line_t line;
        if (port_lost[p]) begin
          foreach (line_holders[key]) begin
            line_holders[key][p]   = 1'b0;
            line_exclusive[key][p] = 1'b0;
          end
        end

        // Evicts leave with the request, snoop answers with the response
        if (port_req_accept[p] && port_req[p].opcode == OP_EVICT) begin
          line = port_req[p].addr[ADDR_W-1:OFFSET_W];
          if (line_holders.exists(line)) begin
            line_holders[line][p]   = 1'b0;
            line_exclusive[line][p] = 1'b0;
          end
        end
        if (port_rsp_in_fire[p] && port_rsp_in[p].opcode inside {RSP_SNP_ACK, RSP_SNP_ACK_DATA}
            && snp_open_q[p][TRK_W'(port_rsp_in[p].trk_id)]) begin
          line = snp_line_q[p][TRK_W'(port_rsp_in[p].trk_id)];
          if (line_holders.exists(line)) begin
            line_holders[line][p]   = 1'b0;
            line_exclusive[line][p] = 1'b0;
          end
        end

        // A writeback completion of either kind ends the holding
        if (rsp_answer[p] && rsp_alone[p] && rsp_request[p].opcode == OP_WRITEBACK) begin
          line = rsp_request[p].line;
          if (line_holders.exists(line)) begin
            line_holders[line][p]   = 1'b0;
            line_exclusive[line][p] = 1'b0;
          end
        end

        // Grants add the holder
        if (grant_event[p] && (grant_exclusive[p] || dat_answer[p])) begin
          line = grant_line[p];
          if (!line_holders.exists(line)) begin
            line_holders[line]   = '0;
            line_exclusive[line] = '0;
          end
          line_holders[line][p]   = 1'b1;
          line_exclusive[line][p] = grant_exclusive[p];
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) holder_count[p] = 0;
      foreach (line_holders[key]) begin
        for (int p = 0; p < NUM_PORTS; p++)
        if (line_holders[key][p]) holder_count[p] = holder_count[p] + 1;
        if (line_holders[key] == '0) line_holders.delete(key);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Quiesce progress per region
  logic [NUM_REGIONS-1:0] quiesce_slow_q;
  logic [AGE_W-1:0] quiesce_age_q[NUM_REGIONS];
  logic [AGE_W-1:0] recall_age_q[NUM_REGIONS][NUM_TRACKERS];

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      quiesce_written[r] = apb_write && apb_target.in_region && apb_target.region == REGION_W'(r)
                           && apb_target.offset == RREG_CMD && apb_pwdata_i[0]
                           && apb_pstrb_i[0] && !region_idle_q[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_open_q <= '0;
      quiesce_slow_q <= '0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        quiesce_age_q[r] <= '0;
        for (int t = 0; t < NUM_TRACKERS; t++) recall_age_q[r][t] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        for (int t = 0; t < NUM_TRACKERS; t++) begin
          if (snp_open_q[r][t] && !snp_answered_q[r][t]) begin
            if (recall_age_q[r][t] != '1) recall_age_q[r][t] <= recall_age_q[r][t] + 1'b1;
          end else begin
            recall_age_q[r][t] <= '0;
          end
          if (quiesce_open_q[r] && int'(recall_age_q[r][t]) > RECALL_PROMPT)
            quiesce_slow_q[r] <= 1'b1;
        end
        if (quiesce_open_q[r] && region_snp_valid_o[r] && !region_snp_ready_i[r])
          quiesce_slow_q[r] <= 1'b1;
        if (quiesce_open_q[r] && quiesce_age_q[r] != '1)
          quiesce_age_q[r] <= quiesce_age_q[r] + 1'b1;
        if (port_lost[r] || region_read_isolated[r]) quiesce_open_q[r] <= 1'b0;
        if (quiesce_written[r] && !quiesce_open_q[r]) begin
          quiesce_open_q[r] <= 1'b1;
          quiesce_slow_q[r] <= 1'b0;
          quiesce_age_q[r]  <= '0;
        end
      end
    end
  end

  // At most one owner per line
  generate
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_proof
      a_one_owner :
      assert property (@(posedge clk) disable iff (!rst_n) grant_event[p] |-> owner_alone[p])
      else
        $error(
            "port %0d granted line %h while another requester holds it", p, $sampled(grant_line[p])
        );

      // The filter includes every owned line: a region holding the line is recalled first
      a_inclusion :
      assert property (@(posedge clk) disable iff (!rst_n) grant_event[p] |-> filter_inclusive[p])
      else
        $error(
            "port %0d granted line %h before its owner was recalled", p, $sampled(grant_line[p])
        );
    end

    for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_quiesce
      // A quiesce within its limit, measured as the spec's drain figure
      a_quiesce_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
                                        quiesce_open_q[r] && !quiesce_slow_q[r]
                                        && quiesce_lines[r] <= QUIESCE_LINES
                                        && int'(quiesce_age_q[r]) > QUIESCE_LIMIT
                                        && apb_read && apb_target.in_region
                                        && apb_target.region == REGION_W'(r)
                                        && apb_target.offset == RREG_STATE
                                        |-> apb_prdata_o[1:0] != REGION_QUIESCING)
      else
        $error(
            "region %0d still quiescing %0d cycles after the command", r, $sampled(quiesce_age_q[r])
        );

      // A quiesced region holds no line
      a_quiesce_drained :
      assert property (@(posedge clk) disable iff (!rst_n)
                                          region_read_isolated[r] && quiesce_open_q[r]
                                          |-> holder_count[r] == 0)
      else $error("region %0d isolated while holding %0d lines", r, $sampled(holder_count[r]));
    end
  endgenerate

  // Requests left without an answer at the end of the run
  final begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_open_q[p] != '0 && !(p != HOST_PORT && region_idle_q[p]))
        $error("port %0d ends with %0d requests unanswered", p, port_open_q[p]);
    end
  end

endmodule

bind cha_top cha_top_checker u_cha_top_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .instance_id_i         (instance_id_i),
    .host_req_valid_i      (host_req_valid_i),
    .host_req_ready_o      (host_req_ready_o),
    .host_req_i            (host_req_i),
    .host_snp_valid_o      (host_snp_valid_o),
    .host_snp_ready_i      (host_snp_ready_i),
    .host_snp_o            (host_snp_o),
    .host_rsp_in_valid_i   (host_rsp_in_valid_i),
    .host_rsp_in_ready_o   (host_rsp_in_ready_o),
    .host_rsp_in_i         (host_rsp_in_i),
    .host_rsp_out_valid_o  (host_rsp_out_valid_o),
    .host_rsp_out_ready_i  (host_rsp_out_ready_i),
    .host_rsp_out_o        (host_rsp_out_o),
    .host_dat_in_valid_i   (host_dat_in_valid_i),
    .host_dat_in_ready_o   (host_dat_in_ready_o),
    .host_dat_in_i         (host_dat_in_i),
    .host_dat_out_valid_o  (host_dat_out_valid_o),
    .host_dat_out_ready_i  (host_dat_out_ready_i),
    .host_dat_out_o        (host_dat_out_o),
    .region_req_valid_i    (region_req_valid_i),
    .region_req_i          (region_req_i),
    .region_credit_o       (region_credit_o),
    .region_epoch_o        (region_epoch_o),
    .region_snp_valid_o    (region_snp_valid_o),
    .region_snp_ready_i    (region_snp_ready_i),
    .region_snp_o          (region_snp_o),
    .region_rsp_in_valid_i (region_rsp_in_valid_i),
    .region_rsp_in_ready_o (region_rsp_in_ready_o),
    .region_rsp_in_i       (region_rsp_in_i),
    .region_rsp_out_valid_o(region_rsp_out_valid_o),
    .region_rsp_out_ready_i(region_rsp_out_ready_i),
    .region_rsp_out_o      (region_rsp_out_o),
    .region_dat_in_valid_i (region_dat_in_valid_i),
    .region_dat_in_ready_o (region_dat_in_ready_o),
    .region_dat_in_i       (region_dat_in_i),
    .region_dat_out_valid_o(region_dat_out_valid_o),
    .region_dat_out_ready_i(region_dat_out_ready_i),
    .region_dat_out_o      (region_dat_out_o),
    .axi_ar_valid_o        (axi_ar_valid_o),
    .axi_ar_ready_i        (axi_ar_ready_i),
    .axi_ar_o              (axi_ar_o),
    .axi_r_valid_i         (axi_r_valid_i),
    .axi_r_ready_o         (axi_r_ready_o),
    .axi_r_i               (axi_r_i),
    .axi_aw_valid_o        (axi_aw_valid_o),
    .axi_aw_ready_i        (axi_aw_ready_i),
    .axi_aw_o              (axi_aw_o),
    .axi_w_valid_o         (axi_w_valid_o),
    .axi_w_ready_i         (axi_w_ready_i),
    .axi_w_o               (axi_w_o),
    .axi_b_valid_i         (axi_b_valid_i),
    .axi_b_ready_o         (axi_b_ready_o),
    .axi_b_i               (axi_b_i),
    .apb_psel_i            (apb_psel_i),
    .apb_penable_i         (apb_penable_i),
    .apb_pwrite_i          (apb_pwrite_i),
    .apb_paddr_i           (apb_paddr_i),
    .apb_pwdata_i          (apb_pwdata_i),
    .apb_pstrb_i           (apb_pstrb_i),
    .apb_pprot_i           (apb_pprot_i),
    .apb_prdata_o          (apb_prdata_o),
    .apb_pready_o          (apb_pready_o),
    .apb_pslverr_o         (apb_pslverr_o),
    .irq_o                 (irq_o),
    .region_state_i        (rcm_state)
);
