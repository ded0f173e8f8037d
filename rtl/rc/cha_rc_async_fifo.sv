// Asynchronous FIFO

module cha_rc_async_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               wr_clk,
    input  logic               wr_rst_n,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  T                   push_data_i,
    output logic [COUNT_W-1:0] wr_free_o,
    output logic               wr_empty_o,
    input  logic               rd_clk,
    input  logic               rd_rst_n,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output T                   pop_data_o,
    output logic [COUNT_W-1:0] rd_count_o
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;

  // Require a power-of-two depth, because the Gray pointers wrap by overflow
  if ((DEPTH < 2) || ((1 << INDEX_W) != DEPTH)) begin : g_depth_check
    $error("cha_rc_async_fifo DEPTH must be a power of two and at least 2");
  end

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  T     [DEPTH-1:0] storage_q;

  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_bin_next;
  logic [PTR_W-1:0] rd_gray_wr_sync;
  logic [PTR_W-1:0] wr_used;
  logic             push_fire;

  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_bin_next;
  logic [PTR_W-1:0] wr_gray_rd_sync;
  logic [PTR_W-1:0] rd_used;
  logic             pop_fire;

  // Write side
  cha_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk   (wr_clk),
      .rst_n (wr_rst_n),
      .data_i(rd_gray_q),
      .data_o(rd_gray_wr_sync)
  );

  assign wr_used = wr_bin_q - to_binary(rd_gray_wr_sync);
  assign push_ready_o = (wr_used != PTR_W'(DEPTH));
  assign push_fire = push_valid_i && push_ready_o;
  assign wr_bin_next = wr_bin_q + 1'b1;
  assign wr_free_o = COUNT_W'(DEPTH) - COUNT_W'(wr_used);
  assign wr_empty_o = (wr_used == '0);

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (push_fire) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= to_gray(wr_bin_next);
    end
  end

  // Keep the entries as separate registers, because the read side reads them asynchronously
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic entry_write;
    assign entry_write = push_fire && (wr_bin_q[INDEX_W-1:0] == INDEX_W'(entry));

    always_ff @(posedge wr_clk) begin
      if (entry_write) storage_q[entry] <= push_data_i;
    end
  end

  // Read side
  cha_sync #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk   (rd_clk),
      .rst_n (rd_rst_n),
      .data_i(wr_gray_q),
      .data_o(wr_gray_rd_sync)
  );

  assign rd_used = to_binary(wr_gray_rd_sync) - rd_bin_q;
  assign pop_valid_o = (rd_used != '0);
  assign pop_fire = pop_valid_o && pop_ready_i;
  assign rd_bin_next = rd_bin_q + 1'b1;
  assign rd_count_o = COUNT_W'(rd_used);
  assign pop_data_o = storage_q[rd_bin_q[INDEX_W-1:0]];

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (pop_fire) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= to_gray(rd_bin_next);
    end
  end

endmodule
