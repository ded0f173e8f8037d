// Synchronous FIFO

module cha_fifo #(
  parameter type T = logic,
  parameter int unsigned DEPTH = 2,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               flush_i,
  input  logic               push_valid_i,
  output logic               push_ready_o,
  input  T                   push_data_i,
  output logic               pop_valid_o,
  input  logic               pop_ready_i,
  output T                   pop_data_o,
  output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push_fire;
  logic pop_fire;

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign pop_valid_o  = (count_q != '0);

  // Read the head as an AND-OR over the entries, so that a pointer value past the last
  // entry of a depth that is not a power of two reads zero
  logic [$bits(T)-1:0] head_bits;

  always_comb begin
    head_bits = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      head_bits = head_bits | ({$bits(T) {read_ptr_q == PTR_W'(entry)}} & storage_q[entry]);
    end
  end

  assign pop_data_o = T'(head_bits);
  assign count_o = count_q;
  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire = pop_valid_o && pop_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_fire) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop_fire) read_ptr_q <= next_ptr(read_ptr_q);
      if (push_fire != pop_fire) count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_fire && !flush_i) storage_q[write_ptr_q] <= push_data_i;
  end

endmodule
