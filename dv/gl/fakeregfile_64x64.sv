// Register-file macro model, 64 words of 64 bits

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  localparam int unsigned WORDS = 64;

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
