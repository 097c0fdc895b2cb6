// Behavioural model of the PDK's fakeregfile_128x64 macro, one write and one read port.
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:127];

  // WRITE PORT
  // A set wmask_in bit writes that bit.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  // A read shows its word after the next rising edge of rclk and holds it until the next read.
  // A read of the word written on the same edge returns the old word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
