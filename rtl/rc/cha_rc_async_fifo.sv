// Asynchronous FIFO

module cha_rc_async_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 16,
    parameter bit COMMIT_STAGE = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               wr_clk,
    input  logic               wr_rst_n,
    // The write port reset is read only with COMMIT_STAGE
    // verilator lint_off UNUSEDSIGNAL
    input  logic               wr_port_rst_n,
    // verilator lint_on UNUSEDSIGNAL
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
  localparam logic [PTR_W-1:0] GRAY_LAP = PTR_W'(3) << (PTR_W - 2);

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

  function automatic logic [PTR_W-1:0] gray_step(logic [PTR_W-1:0] gray);
    return to_gray(to_binary(gray) + 1'b1);
  endfunction

  // Entries are addressed by the Gray pointer itself. Its low bits with the top two folded into
  // one are a permutation of the binary index, which keeps the binary chain off the read path.
  function automatic logic [INDEX_W-1:0] slot(logic [PTR_W-1:0] gray);
    logic [INDEX_W-1:0] index;
    index = gray[INDEX_W-1:0];
    index[INDEX_W-1] = gray[PTR_W-1] ^ gray[PTR_W-2];
    return index;
  endfunction

  T     [DEPTH-1:0] storage_q;

  // Each pointer is one Gray register, so an enable that changes at its clock edge can only
  // leave the old or the new value
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_gray_next;
  logic [PTR_W-1:0] wr_write_gray;
  logic [PTR_W-1:0] rd_gray_wr_sync;
  logic [PTR_W-1:0] wr_used;
  logic             wr_held;
  logic             wr_advance;
  logic             push_fire;

  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] wr_gray_rd_sync;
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

  assign wr_gray_next = gray_step(wr_gray_q);
  assign wr_write_gray = wr_held ? wr_gray_next : wr_gray_q;
  assign wr_used = to_binary(wr_write_gray) - to_binary(rd_gray_wr_sync);
  assign push_ready_o = (wr_write_gray != (rd_gray_wr_sync ^ GRAY_LAP));
  assign push_fire = push_valid_i && push_ready_o;
  assign wr_free_o = COUNT_W'(DEPTH) - COUNT_W'(wr_used);
  assign wr_empty_o = (wr_write_gray == rd_gray_wr_sync);

  // Commit each entry on the write clock edge after the one that wrote it
  // The commit flag clears at once with the write port's reset, so an entry written on an edge
  // that the reset meets is never committed, whatever its flops settled to. The write address
  // follows a copy of the flag under the FIFO's own reset instead, because an address that moved
  // with the port reset could point a racing push at the entry that the same edge commits.
  if (COMMIT_STAGE) begin : g_commit
    logic commit_q;
    logic held_q;

    always_ff @(posedge wr_clk or negedge wr_port_rst_n) begin
      if (!wr_port_rst_n) begin
        commit_q <= 1'b0;
      end else begin
        commit_q <= push_fire;
      end
    end

    always_ff @(posedge wr_clk or negedge wr_rst_n) begin
      if (!wr_rst_n) begin
        held_q <= 1'b0;
      end else begin
        held_q <= push_fire;
      end
    end

    assign wr_held = held_q;
    assign wr_advance = commit_q;
  end else begin : g_no_commit
    assign wr_held = 1'b0;
    assign wr_advance = push_fire;
  end

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_gray_q <= '0;
    end else if (wr_advance) begin
      wr_gray_q <= wr_gray_next;
    end
  end

  // Keep the entries as separate registers, because the read side reads them asynchronously
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic entry_write;
    assign entry_write = push_fire && (slot(wr_write_gray) == INDEX_W'(entry));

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

  assign pop_valid_o = (wr_gray_rd_sync != rd_gray_q);
  assign pop_fire = pop_valid_o && pop_ready_i;
  assign rd_count_o = COUNT_W'(to_binary(wr_gray_rd_sync) - to_binary(rd_gray_q));
  assign pop_data_o = storage_q[slot(rd_gray_q)];

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_gray_q <= '0;
    end else if (pop_fire) begin
      rd_gray_q <= gray_step(rd_gray_q);
    end
  end

endmodule
