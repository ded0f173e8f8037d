// One-read one-write RAM wrapper

module cha_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  input  logic [WIDTH-1:0]  wr_mask_i
);

`ifdef CHA_RAM_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Tile with register-file macros, 64 bits a column
    localparam int unsigned TILE_DEPTH = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + 63) / 64;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * 64;

    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;

    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] wr_mask_pad;
    logic [FULL_ADDR_W-1:0] rd_addr_full;
    logic [FULL_ADDR_W-1:0] wr_addr_full;
    logic [ROWS-1:0][PAD_W-1:0] tile_rd_data;
    logic [ROW_W-1:0] rd_row_q;

    assign wr_data_pad = PAD_W'(wr_data_i);
    assign wr_mask_pad = PAD_W'(wr_mask_i);
    assign rd_addr_full = FULL_ADDR_W'(rd_addr_i);
    assign wr_addr_full = FULL_ADDR_W'(wr_addr_i);

    // Row of the last read selects the output
    always_ff @(posedge clk) begin
      if (rd_en_i) rd_row_q <= rd_addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
    end

    if (ROWS == 1) begin : g_one_row
      assign rd_data_o = tile_rd_data[0][WIDTH-1:0];
    end else begin : g_rows
      assign rd_data_o = tile_rd_data[rd_row_q][WIDTH-1:0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;
      assign row_rd_en = rd_en_i && (rd_addr_full[FULL_ADDR_W-1:TILE_ADDR_W] == ROW_W'(row));
      assign row_wr_en = wr_en_i && (wr_addr_full[FULL_ADDR_W-1:TILE_ADDR_W] == ROW_W'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (TILE_DEPTH == 64) begin : g_small
          fakeregfile_64x64 u_tile (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
            .rdata_out(tile_rd_data[row][col*64+:64]),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data_pad[col*64+:64]),
            .wmask_in (wr_mask_pad[col*64+:64])
          );
        end else begin : g_large
          fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
            .rdata_out(tile_rd_data[row][col*64+:64]),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data_pad[col*64+:64]),
            .wmask_in (wr_mask_pad[col*64+:64])
          );
        end
      end
    end
  end else begin : g_model
    // Behavioural array; a read of the address written in the same cycle returns X
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en_i) mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
`ifndef SYNTHESIS
        if (wr_en_i && (wr_addr_i == rd_addr_i)) rd_data_q <= 'x;
        else rd_data_q <= mem_q[rd_addr_i];
`else
        rd_data_q <= mem_q[rd_addr_i];
`endif
      end
    end

    assign rd_data_o = rd_data_q;
  end

endmodule
