// Accelerator driver

module cha_sys_tb_acc
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_sys_tb_pkg::*;
(
    input  logic            fab_clk,
    input  logic            fab_rst_n,
    output logic            req_valid_o,
    input  logic            req_ready_i,
    output cha_rc_acc_req_t req_o,
    input  logic            rsp_valid_i,
    output logic            rsp_ready_o,
    input  cha_rc_acc_rsp_t rsp_i
);

  // Knobs, in percent
  int unsigned valid_pct = 90;
  int unsigned ready_pct = 85;

  bit presenting;
  acc_op_t current;
  longint unsigned fab_cycles;

  function automatic cha_rc_acc_req_t to_port(acc_op_t op);
    cha_rc_acc_req_t req;
    req.opcode = op.opcode;
    req.tag = cha_rc_tag_t'(op.tag);
    req.addr = addr_of(op.line) | (ADDR_W'(op.beat) << (OFFSET_W - 1));
    req.byte_en = op.byte_en;
    req.data = op.data;
    return req;
  endfunction

  initial begin
    presenting = 0;
    req_valid_o = 1'b0;
    req_o = '0;
    rsp_ready_o = 1'b0;
  end

  always @(posedge fab_clk or negedge fab_rst_n) begin
    if (!fab_rst_n) begin
      req_valid_o <= 1'b0;
      rsp_ready_o <= 1'b0;
    end else begin
      int tag;
      fab_cycles++;
      cha_rc_tb_pkg::fab_cycle = fab_cycles;

      // Retire what crossed at this edge
      if (req_valid_o && req_ready_i) begin
        acc_accept(current);
        presenting = 0;
      end
      if (rsp_valid_i && rsp_ready_o) acc_respond(rsp_i);

      // Present the next queued request under a free tag; it stays until taken
      if (!presenting && acc_queue.size() != 0 && chance(valid_pct)) begin
        tag = acc_free_tag();
        if (tag >= 0) begin
          current = acc_queue.pop_front();
          current.tag = tag;
          acc_tag_busy[tag] = 1;
          presenting = 1;
          req_o <= to_port(current);
        end
      end
      req_valid_o <= presenting;
      rsp_ready_o <= chance(ready_pct);
    end
  end

endmodule
