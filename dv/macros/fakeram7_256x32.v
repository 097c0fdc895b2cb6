// Behavioural model of the PDK's one-port fakeram7_256x32 macro, which has no write mask.
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  reg [31:0] mem[0:255];

  // A read shows its word after the next rising edge, as the liberty's clk to rd_out arc does,
  // and the word then holds until the next read. A write leaves rd_out as it was, which the
  // RAM wrapper's row select relies on.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
