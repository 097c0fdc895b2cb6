// Absolute difference of two pixels scaled by the inverse sigma, four stages.
module ant_tnr_norm (
    clk,
    tnr_a_s1,
    tnr_b_s1,
    tnr_isg_s1,
    tnr_nd_s5
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PixW = ANT_MPIX_W;
  localparam integer PairW = ANT_MPIX_W + 1;
  localparam integer ProdW = ANT_MPIX_W + TNR_ISG_W;

  input wire clk;
  input wire [PixW-1:0] tnr_a_s1;
  input wire [PixW-1:0] tnr_b_s1;
  input wire [TNR_ISG_W-1:0] tnr_isg_s1;
  output wire [TNR_NDF_W-1:0] tnr_nd_s5;

  // STAGE 2, BOTH DIFFERENCES
  reg [PairW-1:0] tnr_ab_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sign of the first difference is needed.
  reg [PairW-1:0] tnr_ba_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TNR_ISG_W-1:0] tnr_isg_s2;

  always @(posedge clk) begin
    tnr_ab_s2  <= {1'b0, tnr_a_s1} - {1'b0, tnr_b_s1};
    tnr_ba_s2  <= {1'b0, tnr_b_s1} - {1'b0, tnr_a_s1};
    tnr_isg_s2 <= tnr_isg_s1;
  end

  // STAGE 3, MAGNITUDE
  reg [PixW-1:0] tnr_d_s3;
  reg [TNR_ISG_W-1:0] tnr_isg_s3;

  always @(posedge clk) begin
    tnr_d_s3   <= tnr_ab_s2[PairW-1] ? tnr_ba_s2[PixW-1:0] : tnr_ab_s2[PixW-1:0];
    tnr_isg_s3 <= tnr_isg_s2;
  end

  // STAGES 4 AND 5, PRODUCT
  /* verilator lint_off UNUSEDSIGNAL */
  // The normalized difference drops the low bits of the product.
  wire [ProdW-1:0] tnr_prod_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  ant_tnr_mul #(
      .A_W(PixW),
      .B_W(TNR_ISG_W)
  ) u_mul (
      .clk  (clk),
      .mul_a(tnr_d_s3),
      .mul_b(tnr_isg_s3),
      .mul_p(tnr_prod_s5)
  );

  assign tnr_nd_s5 = tnr_prod_s5[ProdW-1:TNR_ND_SHIFT];

endmodule
