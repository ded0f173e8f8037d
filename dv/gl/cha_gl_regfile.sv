// Register-file macro model

module cha_gl_regfile #(
    parameter  int unsigned WORDS  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [      63:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [      63:0] wdata_in,
    input  logic [      63:0] wmask_in
);

  logic [63:0] mem_q[WORDS];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read one cycle after the address; a read of the word being written is undefined
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) rdata_out <= 'x;
      else rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
