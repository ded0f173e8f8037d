// Writeback buffer and issued-write table

module cha_mem_wb_buffer
  import cha_pkg::*;
#(
  parameter int unsigned REQ_DEPTH = 2,
  parameter int unsigned WPEND_DEPTH = 4,
  parameter int unsigned PROBES = 2
) (
  input logic clk,
  input logic rst_n,

  // Copy requests from the tracker
  input  logic                      wr_valid_i,
  input  cha_mem_wr_t               wr_i,
  input  cha_port_t                 wr_port_i,
  input  logic       [TXN_ID_W-1:0] wr_txn_id_i,
  output logic                      wr_ready_o,
  output logic        wr_done_valid_o,
  output cha_trk_t    wr_done_slot_o,

  // Data buffer reads
  output logic                      dbuf_rd_valid_o,
  output cha_trk_t                  dbuf_rd_slot_o,
  output logic         [BEAT_W-1:0] dbuf_rd_beat_o,
  input  logic                      dbuf_rd_ready_i,
  input  logic                      dbuf_rd_data_valid_i,
  input  cha_dbuf_rd_t              dbuf_rd_data_i,

  // AW, W and B channels
  output logic        aw_valid_o,
  input  logic        aw_ready_i,
  output cha_axi_ax_t aw_o,
  output logic        w_valid_o,
  input  logic        w_ready_i,
  output cha_axi_w_t  w_o,
  input  logic        b_valid_i,
  output logic        b_ready_o,
  // BID goes unused because every write uses the one write ID
  // verilator lint_off UNUSEDSIGNAL
  input  cha_axi_b_t  b_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        b_allow_i,
  output logic                      b_error_valid_o,
  output cha_line_t                 b_error_line_o,
  output cha_port_t                 b_error_port_o,
  output logic       [TXN_ID_W-1:0] b_error_txn_id_o,

  // Line probes for read-after-write
  input  cha_line_t [PROBES-1:0] probe_line_i,
  output logic      [PROBES-1:0] probe_hit_o
);

  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(WB_LINES + 1);
  localparam int unsigned WPEND_COUNT_W = $clog2(WPEND_DEPTH + 1);
  localparam int unsigned ENTRY_W = (WB_LINES > 1) ? $clog2(WB_LINES) : 1;
  localparam int unsigned ISSUED_W = (WB_ISSUED > 1) ? $clog2(WB_ISSUED) : 1;
  localparam int unsigned ISSUED_COUNT_W = $clog2(WB_ISSUED + 1);
  localparam int unsigned RAM_DEPTH = WB_LINES * BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [ENTRY_W-1:0] entry_t;

  // A copy request with the requester of its transaction, for the error log
  typedef struct packed {
    cha_mem_wr_t         wr;
    cha_port_t           port;
    logic [TXN_ID_W-1:0] txn_id;
  } request_t;

  // Entry state
  logic        [   WB_LINES-1:0]                          entry_valid_q;
  logic        [   WB_LINES-1:0]                          entry_issued_q;
  cha_line_t   [   WB_LINES-1:0]                          entry_line_q;
  logic        [   WB_LINES-1:0][BEATS-1:0][    BE_W-1:0] entry_strb_q;
  logic        [   WB_LINES-1:0][BEATS-1:0][POISON_W-1:0] entry_poison_q;
  logic        [   WB_LINES-1:0]                          entry_busy;
  cha_port_t   [   WB_LINES-1:0]                          entry_port_q;
  logic        [   WB_LINES-1:0][TXN_ID_W-1:0]            entry_txn_id_q;

  // Queue copy requests
  logic                                                   req_pop_valid;
  logic                                                   req_pop;
  cha_mem_wr_t                                            req_head;
  request_t                                               req_push;
  request_t                                               req_pop_data;

  logic        [REQ_COUNT_W-1:0]                          unused_request_count;

  assign req_push.wr = wr_i;
  assign req_push.port = wr_port_i;
  assign req_push.txn_id = wr_txn_id_i;

  cha_fifo #(
    .T    (request_t),
    .DEPTH(REQ_DEPTH)
  ) u_request (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_i     (1'b0),
    .push_valid_i(wr_valid_i),
    .push_ready_o(wr_ready_o),
    .push_data_i (req_push),
    .pop_valid_o (req_pop_valid),
    .pop_ready_i (req_pop),
    .pop_data_o  (req_pop_data),
    .count_o     (unused_request_count)
  );

  assign req_head = req_pop_data.wr;

  // Find a merge target or a free entry
  logic                  order_pop_valid;
  entry_t                order_head;
  logic   [WB_LINES-1:0] merge_match;
  logic                  merge_hit;
  entry_t                merge_entry;
  logic                  free_hit;
  entry_t                free_entry;

  always_comb begin
    merge_hit = 1'b0;
    merge_entry = '0;
    free_hit = 1'b0;
    free_entry = '0;
    for (int unsigned entry = 0; entry < WB_LINES; entry++) begin
      // The issue head is never a merge target, so it can be picked for AW in the same cycle
      merge_match[entry] = entry_valid_q[entry] && !entry_issued_q[entry] &&
                           (entry_line_q[entry] == req_head.line) &&
                           !(order_pop_valid && (order_head == entry_t'(entry)));
    end
    for (int entry = WB_LINES - 1; entry >= 0; entry--) begin
      if (merge_match[entry]) begin
        merge_hit   = 1'b1;
        merge_entry = entry_t'(entry);
      end
      if (!entry_valid_q[entry]) begin
        free_hit   = 1'b1;
        free_entry = entry_t'(entry);
      end
    end
  end

  // Read the slot one beat a cycle
  logic                  copy_valid_q;
  cha_trk_t              copy_slot_q;
  logic                  copy_poison_q;
  entry_t                copy_entry_q;
  logic     [BEAT_W-1:0] copy_beat_q;
  logic                  copy_fire;
  logic                  copy_last;
  logic                  copy_load;
  logic                  copy_alloc;
  entry_t                copy_target;

  assign dbuf_rd_valid_o = copy_valid_q;
  assign dbuf_rd_slot_o = copy_slot_q;
  assign dbuf_rd_beat_o = copy_beat_q;
  assign copy_fire = copy_valid_q && dbuf_rd_ready_i;
  assign copy_last = (copy_beat_q == BEAT_W'(BEATS - 1));
  assign copy_load = req_pop_valid && (merge_hit || free_hit) &&
                     (!copy_valid_q || (copy_fire && copy_last));
  assign copy_alloc = copy_load && !merge_hit;
  assign copy_target = merge_hit ? merge_entry : free_entry;
  assign req_pop = copy_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
      copy_beat_q  <= '0;
    end else if (copy_load || copy_fire) begin
      copy_valid_q <= copy_load || (copy_fire && !copy_last) || (!copy_fire && copy_valid_q);
      copy_beat_q  <= copy_load ? '0 : copy_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_load) begin
      copy_slot_q   <= req_head.slot;
      copy_poison_q <= req_head.poison;
      copy_entry_q  <= copy_target;
    end
  end

  // Track the beat in the data buffer read
  logic                  pend_valid_q;
  entry_t                pend_entry_q;
  logic     [BEAT_W-1:0] pend_beat_q;
  logic                  pend_last_q;
  logic                  pend_force_q;
  cha_trk_t              pend_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= copy_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_fire) begin
      pend_entry_q <= copy_entry_q;
      pend_beat_q  <= copy_beat_q;
      pend_last_q  <= copy_last;
      pend_force_q <= copy_poison_q;
      pend_slot_q  <= copy_slot_q;
    end
  end

  // An entry is busy while a copy into it is in progress
  always_comb begin
    for (int unsigned entry = 0; entry < WB_LINES; entry++) begin
      entry_busy[entry] = (copy_valid_q && (copy_entry_q == entry_t'(entry))) ||
                          (pend_valid_q && (pend_entry_q == entry_t'(entry)));
    end
  end

  // Merge returned data into the entry
  logic                  fill_valid;
  logic [      BE_W-1:0] fill_strb;
  logic [  POISON_W-1:0] fill_poison;
  logic [RAM_ADDR_W-1:0] fill_addr;

  assign fill_valid  = pend_valid_q && dbuf_rd_data_valid_i;
  // Write a poisoned copy whole, so that no stale byte of the line stays readable in memory
  assign fill_strb   = dbuf_rd_data_i.byte_valid | {BE_W{pend_force_q}};
  assign fill_poison = dbuf_rd_data_i.poison | {POISON_W{pend_force_q}};
  assign fill_addr   = {pend_entry_q, pend_beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_valid_o <= 1'b0;
    end else begin
      wr_done_valid_o <= fill_valid && pend_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid && pend_last_q) wr_done_slot_o <= pend_slot_q;
  end

  // Issue entries in allocation order
  logic                     order_pop;
  logic                     issue_select;
  logic                     aw_valid_q;
  logic                     aw_free;
  logic                     issued_full;
  logic                     wpend_push_ready;

  logic                     unused_order_push_ready;
  logic [ORDER_COUNT_W-1:0] unused_order_count;

  cha_fifo #(
    .T    (entry_t),
    .DEPTH(WB_LINES)
  ) u_order (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_i     (1'b0),
    .push_valid_i(copy_alloc),
    .push_ready_o(unused_order_push_ready),
    .push_data_i (copy_target),
    .pop_valid_o (order_pop_valid),
    .pop_ready_i (order_pop),
    .pop_data_o  (order_head),
    .count_o     (unused_order_count)
  );

  assign aw_free = !aw_valid_q || aw_ready_i;
  assign issue_select = order_pop_valid && !entry_busy[order_head] && aw_free && !issued_full &&
                        wpend_push_ready;
  assign order_pop = issue_select;

  // Update entry state
  logic   w_free_valid;
  entry_t w_free_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= '0;
      entry_issued_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WB_LINES; entry++) begin
        if (copy_alloc && (copy_target == entry_t'(entry))) begin
          entry_valid_q[entry]  <= 1'b1;
          entry_issued_q[entry] <= 1'b0;
        end else if (w_free_valid && (w_free_entry == entry_t'(entry))) begin
          entry_valid_q[entry]  <= 1'b0;
          entry_issued_q[entry] <= 1'b0;
        end else if (issue_select && (order_head == entry_t'(entry))) begin
          entry_issued_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < WB_LINES; entry++) begin
      if (copy_alloc && (copy_target == entry_t'(entry))) begin
        entry_line_q[entry] <= req_head.line;
      end
      // Name the last write merged into the line in its error record
      if (copy_load && (copy_target == entry_t'(entry))) begin
        entry_port_q[entry]   <= req_pop_data.port;
        entry_txn_id_q[entry] <= req_pop_data.txn_id;
      end
    end
  end

  // Clear strobes and poison as the entry frees, which keeps them off the allocation path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_strb_q   <= '0;
      entry_poison_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WB_LINES; entry++) begin
        for (int unsigned beat = 0; beat < BEATS; beat++) begin
          if (w_free_valid && (w_free_entry == entry_t'(entry))) begin
            entry_strb_q[entry][beat]   <= '0;
            entry_poison_q[entry][beat] <= '0;
          end else if (fill_valid && (pend_entry_q == entry_t'(entry)) &&
                       (pend_beat_q == BEAT_W'(beat))) begin
            entry_strb_q[entry][beat] <= entry_strb_q[entry][beat] | fill_strb;
            entry_poison_q[entry][beat] <= merge_poison(
              entry_poison_q[entry][beat], fill_poison, fill_strb
            );
          end
        end
      end
    end
  end

  // Drive AW from a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= issue_select;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_select) begin
      aw_o.id <= AXI_WRITE_ID;
      aw_o.addr <= line_addr(entry_line_q[order_head]);
      aw_o.len <= AXI_LINE_LEN;
      aw_o.size <= AXI_BEAT_SIZE;
      aw_o.burst <= AXI_BURST_INCR;
    end
  end

  assign aw_valid_o = aw_valid_q;

  // Send the W beats of issued entries
  logic                       wpend_valid;
  logic                       wpend_pop;
  entry_t                     wpend_head;
  logic   [       BEAT_W-1:0] w_beat_q;
  logic                       w_valid_q;
  logic                       w_read;
  logic                       w_fire;
  entry_t                     w_entry_q;
  logic                       w_last_q;
  logic   [         BE_W-1:0] w_strb_q;
  logic   [     POISON_W-1:0] w_poison_q;
  logic   [       DATA_W-1:0] ram_rd_data;

  logic   [WPEND_COUNT_W-1:0] unused_wpend_count;

  cha_fifo #(
    .T    (entry_t),
    .DEPTH(WPEND_DEPTH)
  ) u_wpend (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_i     (1'b0),
    .push_valid_i(issue_select),
    .push_ready_o(wpend_push_ready),
    .push_data_i (order_head),
    .pop_valid_o (wpend_valid),
    .pop_ready_i (wpend_pop),
    .pop_data_o  (wpend_head),
    .count_o     (unused_wpend_count)
  );

  assign w_fire = w_valid_q && w_ready_i;
  assign w_read = wpend_valid && (!w_valid_q || w_ready_i);
  assign wpend_pop = w_read && (w_beat_q == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_read || w_fire) w_valid_q <= w_read;
      if (w_read) w_beat_q <= (w_beat_q == BEAT_W'(BEATS - 1)) ? '0 : w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_read) begin
      w_entry_q  <= wpend_head;
      w_last_q   <= (w_beat_q == BEAT_W'(BEATS - 1));
      w_strb_q   <= entry_strb_q[wpend_head][w_beat_q];
      w_poison_q <= entry_poison_q[wpend_head][w_beat_q];
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_o.data = ram_rd_data;
  assign w_o.strb = w_strb_q;
  assign w_o.last = w_last_q;
  assign w_o.poison = w_poison_q;
  assign w_free_valid = w_fire && w_last_q;
  assign w_free_entry = w_entry_q;

  // Store line data
  cha_ram_1r1w #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(DATA_W)
  ) u_data (
    .clk      (clk),
    .rd_en_i  (w_read),
    .rd_addr_i({wpend_head, w_beat_q}),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (fill_valid),
    .wr_addr_i(fill_addr),
    .wr_data_i(dbuf_rd_data_i.data),
    .wr_mask_i(expand_bytes(fill_strb))
  );

  // Keep issued lines in AW order until their B
  cha_line_t [     WB_ISSUED-1:0] issued_line_q;
  cha_port_t [     WB_ISSUED-1:0] issued_port_q;
  logic      [     WB_ISSUED-1:0][TXN_ID_W-1:0] issued_txn_id_q;
  logic      [     WB_ISSUED-1:0] issued_valid_q;
  logic      [      ISSUED_W-1:0] issued_head_q;
  logic      [      ISSUED_W-1:0] issued_tail_q;
  logic      [ISSUED_COUNT_W-1:0] issued_count_q;
  logic                           b_fire;

  function automatic logic [ISSUED_W-1:0] next_issued(logic [ISSUED_W-1:0] index);
    return (index == ISSUED_W'(WB_ISSUED - 1)) ? '0 : index + 1'b1;
  endfunction

  assign issued_full = (issued_count_q == ISSUED_COUNT_W'(WB_ISSUED));
  // Take a B with no write outstanding without effect, to keep the table whole
  assign b_ready_o = b_allow_i;
  assign b_fire = b_valid_i && b_ready_o && (issued_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q <= '0;
      issued_head_q  <= '0;
      issued_tail_q  <= '0;
      issued_count_q <= '0;
    end else begin
      if (issue_select) begin
        issued_valid_q[issued_tail_q] <= 1'b1;
        issued_tail_q <= next_issued(issued_tail_q);
      end
      if (b_fire) begin
        issued_valid_q[issued_head_q] <= 1'b0;
        issued_head_q <= next_issued(issued_head_q);
      end
      if (issue_select != b_fire) begin
        issued_count_q <= issue_select ? issued_count_q + 1'b1 : issued_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_select) issued_line_q[issued_tail_q] <= entry_line_q[order_head];
    if (issue_select) issued_port_q[issued_tail_q] <= entry_port_q[order_head];
    if (issue_select) issued_txn_id_q[issued_tail_q] <= entry_txn_id_q[order_head];
  end

  assign b_error_valid_o = b_fire && (b_i.resp != AXI_RESP_OKAY);
  assign b_error_line_o  = issued_line_q[issued_head_q];
  assign b_error_port_o  = issued_port_q[issued_head_q];
  assign b_error_txn_id_o = issued_txn_id_q[issued_head_q];

  // Probe every pending write of a line
  always_comb begin
    for (int unsigned probe = 0; probe < PROBES; probe++) begin
      probe_hit_o[probe] = req_pop_valid && (req_head.line == probe_line_i[probe]);
      for (int unsigned entry = 0; entry < WB_LINES; entry++) begin
        if (entry_valid_q[entry] && (entry_line_q[entry] == probe_line_i[probe])) begin
          probe_hit_o[probe] = 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < WB_ISSUED; slot++) begin
        if (issued_valid_q[slot] && (issued_line_q[slot] == probe_line_i[probe])) begin
          probe_hit_o[probe] = 1'b1;
        end
      end
    end
  end

endmodule
