// Weighted luma of one Bayer quad in 1/256 code steps.
module ant_ltm_guide_luma (
    clk,
    luma_cfa,
    luma_cr,
    luma_cg,
    luma_cb,
    luma_top,
    luma_bot,
    luma_y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HalfW = LTM_PIX_W / 2;  // pixel halves for the 10 x 9 multiplies
  localparam integer PartW = HalfW + LTM_COEF_W;
  localparam integer TermW = LTM_PIX_W + LTM_COEF_W;

  input wire clk;
  input wire [1:0] luma_cfa;
  input wire [LTM_COEF_W-1:0] luma_cr;
  input wire [LTM_COEF_W-1:0] luma_cg;
  input wire [LTM_COEF_W-1:0] luma_cb;
  input wire [2*LTM_PIX_W-1:0] luma_top;
  input wire [2*LTM_PIX_W-1:0] luma_bot;
  output wire [LTM_Y_FIX_W-1:0] luma_y;

  // CFA SELECT
  wire [LTM_PIX_W-1:0] quad_pix[0:3];
  /* verilator lint_off UNUSEDSIGNAL */
  // The green mean truncates, so the sum's low bit is dropped.
  wire [LTM_PIX_W:0] green_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LTM_PIX_W-1:0] red_s1;
  reg [LTM_PIX_W-1:0] green_s1;
  reg [LTM_PIX_W-1:0] blue_s1;
  reg [LTM_COEF_W-1:0] cr_s1;
  reg [LTM_COEF_W-1:0] cg_s1;
  reg [LTM_COEF_W-1:0] cb_s1;

  assign quad_pix[0] = luma_top[0+:LTM_PIX_W];
  assign quad_pix[1] = luma_top[LTM_PIX_W+:LTM_PIX_W];
  assign quad_pix[2] = luma_bot[0+:LTM_PIX_W];
  assign quad_pix[3] = luma_bot[LTM_PIX_W+:LTM_PIX_W];

  // R and B sit on one diagonal, so the greens hold the other one.
  assign green_sum = (luma_cfa == 2'd0 || luma_cfa == 2'd3) ?
      {1'b0, quad_pix[1]} + {1'b0, quad_pix[2]} : {1'b0, quad_pix[0]} + {1'b0, quad_pix[3]};

  always @(posedge clk) begin
    red_s1 <= quad_pix[luma_cfa];
    blue_s1 <= quad_pix[2'd3-luma_cfa];
    green_s1 <= green_sum[LTM_PIX_W:1];
    cr_s1 <= luma_cr;
    cg_s1 <= luma_cg;
    cb_s1 <= luma_cb;
  end

  // PARTIAL PRODUCTS
  reg [PartW-1:0] red_high_s2;
  reg [PartW-1:0] red_low_s2;
  reg [PartW-1:0] green_high_s2;
  reg [PartW-1:0] green_low_s2;
  reg [PartW-1:0] blue_high_s2;
  reg [PartW-1:0] blue_low_s2;

  always @(posedge clk) begin
    red_high_s2 <= red_s1[LTM_PIX_W-1:HalfW] * cr_s1;
    red_low_s2 <= red_s1[HalfW-1:0] * cr_s1;
    green_high_s2 <= green_s1[LTM_PIX_W-1:HalfW] * cg_s1;
    green_low_s2 <= green_s1[HalfW-1:0] * cg_s1;
    blue_high_s2 <= blue_s1[LTM_PIX_W-1:HalfW] * cb_s1;
    blue_low_s2 <= blue_s1[HalfW-1:0] * cb_s1;
  end

  // TERMS
  reg [TermW-1:0] red_s3;
  reg [TermW-1:0] green_s3;
  reg [TermW-1:0] blue_s3;

  always @(posedge clk) begin
    red_s3   <= {red_high_s2, {HalfW{1'b0}}} + {{HalfW{1'b0}}, red_low_s2};
    green_s3 <= {green_high_s2, {HalfW{1'b0}}} + {{HalfW{1'b0}}, green_low_s2};
    blue_s3  <= {blue_high_s2, {HalfW{1'b0}}} + {{HalfW{1'b0}}, blue_low_s2};
  end

  // SUM
  reg [TermW:0] red_green_s4;
  reg [TermW-1:0] blue_s4;
  reg [LTM_Y_FIX_W-1:0] luma_y_s5;

  always @(posedge clk) begin
    red_green_s4 <= {1'b0, red_s3} + {1'b0, green_s3};
    blue_s4 <= blue_s3;
    luma_y_s5 <= {1'b0, red_green_s4} + {2'b00, blue_s4};
  end

  assign luma_y = luma_y_s5;

endmodule
