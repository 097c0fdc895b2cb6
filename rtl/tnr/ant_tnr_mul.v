// Unsigned product in two stages from 16-bit slices of the wide operand.
module ant_tnr_mul #(
    parameter integer A_W = 20,
    parameter integer B_W = 16
) (
    clk,
    mul_a,
    mul_b,
    mul_p
);

  localparam integer HighW = A_W - 16;
  localparam integer LowPW = 16 + B_W;
  localparam integer HighPW = HighW + B_W;
  localparam integer ProdW = A_W + B_W;

  input wire clk;
  input wire [A_W-1:0] mul_a;
  input wire [B_W-1:0] mul_b;
  output wire [ProdW-1:0] mul_p;

  // STAGE 1, PARTIAL PRODUCTS
  reg [ LowPW-1:0] mul_low_s1;
  reg [HighPW-1:0] mul_high_s1;

  always @(posedge clk) begin
    mul_low_s1  <= mul_a[15:0] * mul_b;
    mul_high_s1 <= mul_a[A_W-1:16] * mul_b;
  end

  // STAGE 2, ALIGNED SUM
  // The high partial product and the carry part of the low one never overflow HighPW bits.
  reg [HighPW-1:0] mul_upper_s2;
  reg [15:0] mul_lower_s2;

  always @(posedge clk) begin
    mul_upper_s2 <= mul_high_s1 + {{(HighPW - B_W) {1'b0}}, mul_low_s1[LowPW-1:16]};
    mul_lower_s2 <= mul_low_s1[15:0];
  end

  assign mul_p = {mul_upper_s2, mul_lower_s2};

endmodule
