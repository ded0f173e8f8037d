// Port monitor feeding the reference model

module cha_tb_monitor
  import cha_pkg::*;
  import cha_tb_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       host_req_valid,
    input logic                                       host_req_ready,
    input cha_req_t                                   host_req,
    input logic                                       host_snp_valid,
    input logic                                       host_snp_ready,
    input cha_snp_t                                   host_snp,
    input logic                                       host_rsp_in_valid,
    input logic                                       host_rsp_in_ready,
    input cha_rsp_t                                   host_rsp_in,
    input logic                                       host_rsp_out_valid,
    input logic                                       host_rsp_out_ready,
    input cha_rsp_t                                   host_rsp_out,
    input logic                                       host_dat_in_valid,
    input logic                                       host_dat_in_ready,
    input cha_dat_t                                   host_dat_in,
    input logic                                       host_dat_out_valid,
    input logic                                       host_dat_out_ready,
    input cha_dat_t                                   host_dat_out,
    input logic        [NUM_REGIONS-1:0]              region_req_valid,
    input cha_req_t    [NUM_REGIONS-1:0]              region_req,
    input logic        [NUM_REGIONS-1:0]              region_credit,
    input logic        [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch,
    input logic        [NUM_REGIONS-1:0]              region_snp_valid,
    input logic        [NUM_REGIONS-1:0]              region_snp_ready,
    input cha_snp_t    [NUM_REGIONS-1:0]              region_snp,
    input logic        [NUM_REGIONS-1:0]              region_rsp_in_valid,
    input logic        [NUM_REGIONS-1:0]              region_rsp_in_ready,
    input cha_rsp_t    [NUM_REGIONS-1:0]              region_rsp_in,
    input logic        [NUM_REGIONS-1:0]              region_rsp_out_valid,
    input logic        [NUM_REGIONS-1:0]              region_rsp_out_ready,
    input cha_rsp_t    [NUM_REGIONS-1:0]              region_rsp_out,
    input logic        [NUM_REGIONS-1:0]              region_dat_in_valid,
    input logic        [NUM_REGIONS-1:0]              region_dat_in_ready,
    input cha_dat_t    [NUM_REGIONS-1:0]              region_dat_in,
    input logic        [NUM_REGIONS-1:0]              region_dat_out_valid,
    input logic        [NUM_REGIONS-1:0]              region_dat_out_ready,
    input cha_dat_t    [NUM_REGIONS-1:0]              region_dat_out,
    input logic                                       axi_ar_valid,
    input cha_axi_ax_t                                axi_ar,
    input logic                                       axi_ar_ready,
    input logic                                       axi_r_valid,
    input logic                                       axi_r_ready,
    input logic                                       axi_aw_valid,
    input logic                                       axi_w_valid,
    input logic                                       axi_b_ready
);

  // Cycles since reset ended; the home must stay closed for the filter clear
  longint unsigned since_reset;
  longint unsigned first_open;
  bit opened;
  longint unsigned first_host_accept_edge;
  logic [EPOCH_W-1:0] epoch_q[NUM_REGIONS];
  bit region_active[NUM_REGIONS];
  bit trace;

  initial trace = $test$plusargs("trace");

  initial begin
    since_reset = 0;
    opened = 0;
    first_open = 0;
  end

  function automatic bit any_open();
    return host_req_ready || host_snp_valid || host_rsp_in_ready || host_rsp_out_valid ||
        host_dat_in_ready || host_dat_out_valid || (|region_credit) || (|region_snp_valid) ||
        (|region_rsp_in_ready) || (|region_rsp_out_valid) || (|region_dat_in_ready) ||
        (|region_dat_out_valid) || axi_ar_valid || axi_r_ready || axi_aw_valid ||
        axi_w_valid || axi_b_ready;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      opened <= 0;
      first_host_accept_edge <= 0;
    end else begin
      since_reset <= since_reset + 1;

      // Closed through the filter clear: cycles 0 to SF_SETS-1 after reset
      if (since_reset < SF_SETS && any_open() !== 1'b0)
        fail($sformatf(
             "a port opened %0d cycles after reset, before the %0d-cycle filter clear ended",
             since_reset,
             SF_SETS
             ));
      if (!opened && any_open() === 1'b1) begin
        opened <= 1;
        first_open <= since_reset;
      end

      if (trace) print_trace();

      // Outbound first: a grant in the cycle of a release must not count the release
      if (host_snp_valid && host_snp_ready) ref_model.on_snoop(HOST_PORT, host_snp);
      if (host_rsp_out_valid && host_rsp_out_ready) ref_model.on_rsp_out(HOST_PORT, host_rsp_out);
      if (host_dat_out_valid && host_dat_out_ready) ref_model.on_dat_out(HOST_PORT, host_dat_out);
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_snp_valid[r] && region_snp_ready[r]) ref_model.on_snoop(r, region_snp[r]);
        if (region_rsp_out_valid[r] && region_rsp_out_ready[r])
          ref_model.on_rsp_out(r, region_rsp_out[r]);
        if (region_dat_out_valid[r] && region_dat_out_ready[r])
          ref_model.on_dat_out(r, region_dat_out[r]);
      end

      // Inbound answers and data
      if (host_rsp_in_valid && host_rsp_in_ready) ref_model.on_rsp_in(HOST_PORT, host_rsp_in);
      if (host_dat_in_valid && host_dat_in_ready) ref_model.on_dat_in(HOST_PORT, host_dat_in);
      // The home drops what an isolated or failed region sends, and stale epochs
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_rsp_in_valid[r] && region_rsp_in_ready[r] && region_active[r] &&
            region_rsp_in[r].epoch == region_epoch[r])
          ref_model.on_rsp_in(r, region_rsp_in[r]);
        if (region_dat_in_valid[r] && region_dat_in_ready[r] && region_active[r] &&
            region_dat_in[r].epoch == region_epoch[r])
          ref_model.on_dat_in(r, region_dat_in[r]);
      end

      // Region messages the home drops are counted and logged
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_rsp_in_valid[r] && region_rsp_in_ready[r] &&
            !(region_active[r] && region_rsp_in[r].epoch == region_epoch[r]))
          ref_model.on_region_drop(r, !region_active[r], 0, '0, region_rsp_in[r].trk_id);
        if (region_dat_in_valid[r] && region_dat_in_ready[r] &&
            !(region_active[r] && region_dat_in[r].epoch == region_epoch[r]))
          ref_model.on_region_drop(r, !region_active[r], 0, '0, region_dat_in[r].trk_id);
        if (region_req_valid[r] && !(region_active[r] && region_req[r].epoch == region_epoch[r]))
          ref_model.on_region_drop(r, !region_active[r], 1, region_req[r].addr,
                                   region_req[r].txn_id);
      end

      // Requests last
      if (host_req_valid && host_req_ready) begin
        ref_model.on_request(HOST_PORT, host_req);
        host_accepts++;
        host_accept_log.push_back(cycle);
        if (first_host_accept_edge == 0) first_host_accept_edge <= since_reset + 1;
        if (!host_accept_cycle.exists(line_of(host_req.addr)))
          host_accept_cycle[line_of(host_req.addr)] = cycle;
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        // Only requests the home keeps count: current epoch, region active
        if (region_req_valid[r] && region_active[r] && region_req[r].epoch == region_epoch[r])
          ref_model.on_request(r, region_req[r]);
        if (region_credit[r]) credit_pulses++;
      end
      if (axi_r_valid && axi_r_ready) begin
        if (r_first_beat == 0) r_first_beat = cycle;
        r_last_beat = cycle;
      end
    end
  end

  function automatic void print_trace();
    if (host_req_valid && host_req_ready)
      note($sformatf(
           "host req %s txn %0d line 0x%0h",
           host_req.opcode.name(),
           host_req.txn_id,
           line_of(
               host_req.addr
           )
           ));
    if (host_snp_valid && host_snp_ready)
      note($sformatf("host snp trk %0d line 0x%0h", host_snp.trk_id, line_of(host_snp.addr)));
    if (host_rsp_out_valid && host_rsp_out_ready)
      note($sformatf(
           "host rsp_out %s txn %0d trk %0d grant %s err %0d",
           host_rsp_out.opcode.name(),
           host_rsp_out.txn_id,
           host_rsp_out.trk_id,
           host_rsp_out.grant.name(),
           host_rsp_out.error
           ));
    if (host_dat_out_valid && host_dat_out_ready)
      note($sformatf(
           "host dat_out txn %0d trk %0d beat %0d grant %s err %0d",
           host_dat_out.txn_id,
           host_dat_out.trk_id,
           host_dat_out.beat,
           host_dat_out.grant.name(),
           host_dat_out.error
           ));
    if (host_rsp_in_valid && host_rsp_in_ready)
      note($sformatf("host rsp_in %s trk %0d", host_rsp_in.opcode.name(), host_rsp_in.trk_id));
    if (host_dat_in_valid && host_dat_in_ready)
      note($sformatf("host dat_in trk %0d beat %0d", host_dat_in.trk_id, host_dat_in.beat));
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (region_req_valid[r])
        note($sformatf(
             "r%0d req %s txn %0d line 0x%0h epoch %0d",
             r,
             region_req[r].opcode.name(),
             region_req[r].txn_id,
             line_of(
                 region_req[r].addr
             ),
             region_req[r].epoch
             ));
      if (region_snp_valid[r] && region_snp_ready[r])
        note($sformatf(
             "r%0d snp trk %0d line 0x%0h", r, region_snp[r].trk_id, line_of(region_snp[r].addr)));
      if (region_rsp_out_valid[r] && region_rsp_out_ready[r])
        note($sformatf(
             "r%0d rsp_out %s txn %0d trk %0d grant %s err %0d",
             r,
             region_rsp_out[r].opcode.name(),
             region_rsp_out[r].txn_id,
             region_rsp_out[r].trk_id,
             region_rsp_out[r].grant.name(),
             region_rsp_out[r].error
             ));
      if (region_dat_out_valid[r] && region_dat_out_ready[r])
        note($sformatf(
             "r%0d dat_out txn %0d trk %0d beat %0d grant %s err %0d",
             r,
             region_dat_out[r].txn_id,
             region_dat_out[r].trk_id,
             region_dat_out[r].beat,
             region_dat_out[r].grant.name(),
             region_dat_out[r].error
             ));
      if (region_rsp_in_valid[r] && region_rsp_in_ready[r])
        note($sformatf(
             "r%0d rsp_in %s trk %0d", r, region_rsp_in[r].opcode.name(), region_rsp_in[r].trk_id));
      if (region_dat_in_valid[r] && region_dat_in_ready[r])
        note($sformatf(
             "r%0d dat_in trk %0d beat %0d be %h",
             r,
             region_dat_in[r].trk_id,
             region_dat_in[r].beat,
             region_dat_in[r].byte_en
             ));
    end
    if (axi_ar_valid && axi_ar_ready)
      note($sformatf("AR id %0d line 0x%0h", axi_ar.id, line_of(axi_ar.addr)));
  endfunction

  // Region activity as software set it
  function automatic void set_region_active(int unsigned region, bit active);
    region_active[region] = active;
  endfunction

  initial for (int r = 0; r < NUM_REGIONS; r++) region_active[r] = 0;

endmodule
