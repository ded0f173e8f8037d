// Known control outputs after reset

module cha_gl_reset_check
  import cha_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                host_req_ready_o,
  input logic                                host_snp_valid_o,
  input logic                                host_rsp_in_ready_o,
  input logic                                host_rsp_out_valid_o,
  input logic                                host_dat_in_ready_o,
  input logic                                host_dat_out_valid_o,
  input logic [NUM_REGIONS-1:0]              region_credit_o,
  input logic [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch_o,
  input logic [NUM_REGIONS-1:0]              region_snp_valid_o,
  input logic [NUM_REGIONS-1:0]              region_rsp_in_ready_o,
  input logic [NUM_REGIONS-1:0]              region_rsp_out_valid_o,
  input logic [NUM_REGIONS-1:0]              region_dat_in_ready_o,
  input logic [NUM_REGIONS-1:0]              region_dat_out_valid_o,
  input logic                                axi_ar_valid_o,
  input logic                                axi_r_ready_o,
  input logic                                axi_aw_valid_o,
  input logic                                axi_w_valid_o,
  input logic                                axi_b_ready_o,
  input logic                                apb_pready_o,
  input logic                                apb_pslverr_o,
  input logic                                irq_o
);

  typedef struct packed {
    logic host_req_ready;
    logic host_snp_valid;
    logic host_rsp_in_ready;
    logic host_rsp_out_valid;
    logic host_dat_in_ready;
    logic host_dat_out_valid;
    logic [NUM_REGIONS-1:0] region_credit;
    logic [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch;
    logic [NUM_REGIONS-1:0] region_snp_valid;
    logic [NUM_REGIONS-1:0] region_rsp_in_ready;
    logic [NUM_REGIONS-1:0] region_rsp_out_valid;
    logic [NUM_REGIONS-1:0] region_dat_in_ready;
    logic [NUM_REGIONS-1:0] region_dat_out_valid;
    logic axi_ar_valid;
    logic axi_r_ready;
    logic axi_aw_valid;
    logic axi_w_valid;
    logic axi_b_ready;
    logic apb_pready;
    logic apb_pslverr;
    logic irq;
  } control_t;

  control_t control;
  longint unsigned cycles_checked;
  longint unsigned cycles_in_reset;
  bit reported;

  assign control = '{
          host_req_ready: host_req_ready_o,
          host_snp_valid: host_snp_valid_o,
          host_rsp_in_ready: host_rsp_in_ready_o,
          host_rsp_out_valid: host_rsp_out_valid_o,
          host_dat_in_ready: host_dat_in_ready_o,
          host_dat_out_valid: host_dat_out_valid_o,
          region_credit: region_credit_o,
          region_epoch: region_epoch_o,
          region_snp_valid: region_snp_valid_o,
          region_rsp_in_ready: region_rsp_in_ready_o,
          region_rsp_out_valid: region_rsp_out_valid_o,
          region_dat_in_ready: region_dat_in_ready_o,
          region_dat_out_valid: region_dat_out_valid_o,
          axi_ar_valid: axi_ar_valid_o,
          axi_r_ready: axi_r_ready_o,
          axi_aw_valid: axi_aw_valid_o,
          axi_w_valid: axi_w_valid_o,
          axi_b_ready: axi_b_ready_o,
          apb_pready: apb_pready_o,
          apb_pslverr: apb_pslverr_o,
          irq: irq_o
      };

  initial begin
    cycles_checked = 0;
    cycles_in_reset = 0;
    reported = 0;
  end

  // Check every control output on each clock from the first reset on
  always @(posedge clk) begin
    if (rst_n === 1'b0) cycles_in_reset++;
    if (cycles_in_reset > 0 && rst_n === 1'b1) begin
      cycles_checked++;
      if ($isunknown(control) && !reported) begin
        reported = 1;
        $display("gl: ERROR control output unknown %0d cycles after reset: %p", cycles_checked,
                 control);
        $error("control output unknown after reset");
      end
    end
  end

  // Report the result at the end of the test
  final begin
    if (cycles_in_reset == 0 || cycles_checked == 0) begin
      $display("gl: ERROR no reset seen, so no control output was checked");
      $error("no reset seen");
    end else if (!reported) begin
      $display("gl: control outputs known in all %0d cycles after reset", cycles_checked);
    end
  end

endmodule

bind cha_top cha_gl_reset_check u_cha_gl_reset_check (.*);
