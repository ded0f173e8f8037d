// Data buffer beat bank

module cha_data_buffer_bank
  import cha_pkg::*;
(
    input  logic                  clk,
    input  logic                  rd_en_i,
    input  cha_trk_t              rd_slot_i,
    input  logic     [  BE_W-1:0] rd_inbound_bytes_i,
    output logic     [DATA_W-1:0] rd_data_o,
    input  logic                  ing_wr_en_i,
    input  cha_trk_t              ing_wr_slot_i,
    input  logic     [  BE_W-1:0] ing_wr_bytes_i,
    input  logic     [DATA_W-1:0] ing_wr_data_i,
    input  logic                  mem_wr_en_i,
    input  cha_trk_t              mem_wr_slot_i,
    input  logic     [  BE_W-1:0] mem_wr_bytes_i,
    input  logic     [DATA_W-1:0] mem_wr_data_i
);

  // Keep inbound and memory data apart
  logic [DATA_W-1:0] ing_rd_data;
  logic [DATA_W-1:0] mem_rd_data;

  cha_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(DATA_W)
  ) u_inbound_ram (
      .clk      (clk),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_slot_i),
      .rd_data_o(ing_rd_data),
      .wr_en_i  (ing_wr_en_i),
      .wr_addr_i(ing_wr_slot_i),
      .wr_data_i(ing_wr_data_i),
      .wr_mask_i(expand_bytes(ing_wr_bytes_i))
  );

  cha_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(DATA_W)
  ) u_memory_ram (
      .clk      (clk),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_slot_i),
      .rd_data_o(mem_rd_data),
      .wr_en_i  (mem_wr_en_i),
      .wr_addr_i(mem_wr_slot_i),
      .wr_data_i(mem_wr_data_i),
      .wr_mask_i(expand_bytes(mem_wr_bytes_i))
  );

  // Pick each byte from the RAM that holds it
  logic [  BE_W-1:0] rd_inbound_bytes_q;
  logic [DATA_W-1:0] rd_inbound_mask;

  always_ff @(posedge clk) begin
    if (rd_en_i) rd_inbound_bytes_q <= rd_inbound_bytes_i;
  end

  assign rd_inbound_mask = expand_bytes(rd_inbound_bytes_q);
  assign rd_data_o = (ing_rd_data & rd_inbound_mask) | (mem_rd_data & ~rd_inbound_mask);

endmodule
