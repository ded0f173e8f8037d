// Snoop filter decision table

module cha_sf_decide
  import cha_pkg::*;
(
  // The line and the tag are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input  cha_lookup_t                     lkp_i,
  input  logic                            hit_i,
  input  cha_sf_entry_t                   entry_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          [NUM_REGIONS-1:0] failed_i,
  output cha_decision_t                   action_o,
  output logic                            track_o,
  output logic                            owner_valid_o,
  output cha_region_t                     owner_o,
  output logic                            host_present_o,
  output logic                            touch_o
);

  logic        from_host;
  cha_region_t requester;
  logic        owned;
  logic        present;
  logic        owner_failed;
  logic        owner_live;
  logic        owned_by_requester;
  logic        owned_by_walked;

  assign from_host = (lkp_i.port == cha_port_t'(HOST_PORT));
  assign requester = lkp_i.port[REGION_W-1:0];
  assign owned = hit_i && entry_i.owner_valid;
  assign present = hit_i && entry_i.host_present;
  assign owner_failed = owned && failed_i[entry_i.owner];
  assign owner_live = owned && !owner_failed;
  assign owned_by_requester = owned && !from_host && (entry_i.owner == requester);
  assign owned_by_walked = owned && (entry_i.owner == lkp_i.walk_region);

  always_comb begin
    logic new_owner_valid;
    cha_region_t new_owner;

    action_o = '0;
    action_o.trk = lkp_i.trk;
    action_o.recall_region = entry_i.owner;
    action_o.grant = GRANT_NONE;
    track_o = 1'b0;
    touch_o = hit_i;
    new_owner_valid = owned;
    new_owner = entry_i.owner;
    host_present_o = present;

    // Lose a line owned by a failed region, unless the owner itself says it is clean
    if (owner_failed && (lkp_i.opcode != OP_WALK)
        && !((lkp_i.opcode == OP_EVICT) && owned_by_requester)) begin
      action_o.poison = 1'b1;
      action_o.write_mem = 1'b1;
      new_owner_valid = 1'b0;
    end

    unique case (lkp_i.opcode)
      OP_READ_SHARED, OP_READ_UNIQUE: begin
        if (from_host) begin
          action_o.recall = owner_live;
          action_o.read_mem = 1'b1;
          action_o.send_data = 1'b1;
          action_o.grant = (lkp_i.opcode == OP_READ_SHARED) ? GRANT_SHARED : GRANT_UNIQUE;
          action_o.wait_ack = 1'b1;
          new_owner_valid = 1'b0;
          host_present_o = 1'b1;
          track_o = 1'b1;
        end
      end

      OP_CLEAN_UNIQUE: begin
        if (from_host && present) begin
          action_o.send_comp = 1'b1;
          action_o.grant = GRANT_UNIQUE;
          action_o.wait_ack = 1'b1;
        end else if (from_host) begin
          action_o.recall = owner_live;
          action_o.read_mem = 1'b1;
          action_o.send_data = 1'b1;
          action_o.grant = GRANT_UNIQUE;
          action_o.wait_ack = 1'b1;
          new_owner_valid = 1'b0;
          host_present_o = 1'b1;
          track_o = 1'b1;
        end
      end

      OP_WRITEBACK: begin
        if (from_host && present) begin
          action_o.data_request = 1'b1;
          action_o.write_mem = 1'b1;
          host_present_o = 1'b0;
        end else if (owned_by_requester && owner_live) begin
          action_o.data_request = 1'b1;
          action_o.write_mem = 1'b1;
          new_owner_valid = 1'b0;
        end else begin
          action_o.send_comp = 1'b1;
        end
      end

      OP_EVICT: begin
        action_o.send_comp = 1'b1;
        if (from_host) host_present_o = 1'b0;
        else if (owned_by_requester) new_owner_valid = 1'b0;
      end

      OP_READ_OWN: begin
        if (!from_host) begin
          action_o.snoop_host = present;
          action_o.recall = owner_live;
          action_o.read_mem = 1'b1;
          action_o.send_data = 1'b1;
          action_o.grant = GRANT_OWNED;
          action_o.wait_ack = 1'b1;
          new_owner_valid = 1'b1;
          new_owner = requester;
          host_present_o = 1'b0;
          track_o = 1'b1;
        end
      end

      OP_WRITE_PARTIAL: begin
        if (!from_host) begin
          action_o.snoop_host = present;
          action_o.recall = owner_live;
          action_o.data_request = 1'b1;
          action_o.write_mem = 1'b1;
          new_owner_valid = 1'b0;
          host_present_o = 1'b0;
        end
      end

      // A walk acts only on a line its region still owns
      OP_WALK: begin
        touch_o = 1'b0;
        if (owned_by_walked && failed_i[lkp_i.walk_region]) begin
          action_o.poison = 1'b1;
          action_o.write_mem = 1'b1;
          new_owner_valid = 1'b0;
        end else if (owned_by_walked) begin
          action_o.recall = 1'b1;
          new_owner_valid = 1'b0;
        end
      end

      default: begin
        touch_o = 1'b0;
        action_o.poison = 1'b0;
        action_o.write_mem = 1'b0;
        new_owner_valid = owned;
      end
    endcase

    if (!action_o.recall) action_o.recall_region = '0;
    owner_valid_o = new_owner_valid;
    owner_o = new_owner_valid ? new_owner : '0;
  end

endmodule
