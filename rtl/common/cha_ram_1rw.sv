// Single-port RAM wrapper

module cha_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

`ifdef CHA_RAM_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096) && (DEPTH % 256 == 0) && (WIDTH % 256 == 0);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Tile with 256 x 256 single-port macros
    localparam int unsigned ROWS = DEPTH / 256;
    localparam int unsigned COLS = WIDTH / 256;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = 8 + ROW_W;

    logic [FULL_ADDR_W-1:0] addr_full;
    logic [ROWS-1:0][WIDTH-1:0] tile_rd_data;

    assign addr_full = FULL_ADDR_W'(addr_i);

    if (ROWS == 1) begin : g_one_row
      assign rd_data_o = tile_rd_data[0];
    end else begin : g_rows
      // Remember the row of the last read
      logic [ROW_W-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (en_i && !we_i) rd_row_q <= addr_full[FULL_ADDR_W-1:8];
      end

      assign rd_data_o = tile_rd_data[rd_row_q];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = en_i && (addr_full[FULL_ADDR_W-1:8] == ROW_W'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x256 u_tile (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(addr_full[7:0]),
            .wd_in  (wr_data_i[col*256+:256]),
            .rd_out (tile_rd_data[row][col*256+:256])
        );
      end
    end
  end else begin : g_model
    // Behavioural array; the read data holds until the next read
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (en_i && we_i) mem_q[addr_i] <= wr_data_i;
    end

    always_ff @(posedge clk) begin
      if (en_i && !we_i) rd_data_q <= mem_q[addr_i];
    end

    assign rd_data_o = rd_data_q;
  end

endmodule
