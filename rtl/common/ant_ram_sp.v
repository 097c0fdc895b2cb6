// Single-port synchronous RAM wrapper with one cycle of read latency.
module ant_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

  // BEHAVIOURAL ARRAY
  // A write leaves the read data unchanged, as the platform macros do.
  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        ram_array[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= ram_array[ram_addr];
      end
    end
  end

endmodule
