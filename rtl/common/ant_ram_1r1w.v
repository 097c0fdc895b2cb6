// Two-port RAM wrapper, one write port and one read port, one cycle of read latency.
module ant_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire              ram_re,
    input  wire [ADDR_W-1:0] ram_raddr,
    output reg  [ WIDTH-1:0] ram_rdata
);

  // BEHAVIOURAL ARRAY
  // A read of the address written in the same cycle returns the old word.
  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_we) begin
      ram_array[ram_waddr] <= ram_wdata;
    end
    if (ram_re) begin
      ram_rdata <= ram_array[ram_raddr];
    end
  end

endmodule
