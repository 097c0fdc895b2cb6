// Four-stage pick of the best of nine candidates given in raster order.
module ant_me_pick9 #(
    parameter integer SAD_W = 20
) (
    clk,
    pk_in_valid,
    pk_in_sad,
    pk_in_norm,
    pk_in_dx,
    pk_in_dy,
    pk_out_valid,
    pk_out_sad,
    pk_out_norm,
    pk_out_dx,
    pk_out_dy
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_me_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [ANT_ME_CAND-1:0] pk_in_valid;
  input wire [ANT_ME_CAND*SAD_W-1:0] pk_in_sad;
  input wire [ANT_ME_CAND*ANT_ME_NORM_W-1:0] pk_in_norm;
  input wire [ANT_ME_CAND*ANT_MV_W-1:0] pk_in_dx;
  input wire [ANT_ME_CAND*ANT_MV_W-1:0] pk_in_dy;
  output wire pk_out_valid;
  output wire [SAD_W-1:0] pk_out_sad;
  output wire [ANT_ME_NORM_W-1:0] pk_out_norm;
  output wire [ANT_MV_W-1:0] pk_out_dx;
  output wire [ANT_MV_W-1:0] pk_out_dy;

  // NODES
  // Node n of the tree: 0-8 inputs, 9-13 level one, 14-16 level two,
  // 17-18 level three, 19 the winner. Each level keeps raster order.
  wire node_valid[0:19];
  wire [SAD_W-1:0] node_sad[0:19];
  wire [ANT_ME_NORM_W-1:0] node_norm[0:19];
  wire [ANT_MV_W-1:0] node_dx[0:19];
  wire [ANT_MV_W-1:0] node_dy[0:19];

  genvar leaf;
  generate
    for (leaf = 0; leaf < ANT_ME_CAND; leaf = leaf + 1) begin : g_leaf
      assign node_valid[leaf] = pk_in_valid[leaf];
      assign node_sad[leaf]   = pk_in_sad[leaf*SAD_W+:SAD_W];
      assign node_norm[leaf]  = pk_in_norm[leaf*ANT_ME_NORM_W+:ANT_ME_NORM_W];
      assign node_dx[leaf]    = pk_in_dx[leaf*ANT_MV_W+:ANT_MV_W];
      assign node_dy[leaf]    = pk_in_dy[leaf*ANT_MV_W+:ANT_MV_W];
    end
  endgenerate

  // TREE
  // {out, a, b, b used}; an unused b passes a through one stage.
  localparam [20*16-1:0] LINKS = {
    16'h0000,
    16'h0000,
    16'h0000,
    16'h0000,
    16'h0000,
    16'h0000,
    16'h0000,
    16'h0000,
    16'h0000,
    {5'd19, 5'd17, 5'd18, 1'b1},
    {5'd18, 5'd16, 5'd0, 1'b0},
    {5'd17, 5'd14, 5'd15, 1'b1},
    {5'd16, 5'd13, 5'd0, 1'b0},
    {5'd15, 5'd11, 5'd12, 1'b1},
    {5'd14, 5'd9, 5'd10, 1'b1},
    {5'd13, 5'd8, 5'd0, 1'b0},
    {5'd12, 5'd6, 5'd7, 1'b1},
    {5'd11, 5'd4, 5'd5, 1'b1},
    {5'd10, 5'd2, 5'd3, 1'b1},
    {5'd9, 5'd0, 5'd1, 1'b1}
  };

  genvar link;
  generate
    for (link = 0; link < 11; link = link + 1) begin : g_link
      localparam [15:0] E = LINKS[link*16+:16];
      localparam integer OUT = {27'd0, E[15:11]};
      localparam integer A = {27'd0, E[10:6]};
      localparam integer B = {27'd0, E[5:1]};
      localparam integer USE_B = {31'd0, E[0]};

      ant_me_pick #(
          .SAD_W(SAD_W)
      ) u_pick (
          .clk           (clk),
          .pick_a_valid  (node_valid[A]),
          .pick_a_sad    (node_sad[A]),
          .pick_a_norm   (node_norm[A]),
          .pick_a_dx     (node_dx[A]),
          .pick_a_dy     (node_dy[A]),
          .pick_b_valid  (node_valid[B] && (USE_B != 0)),
          .pick_b_sad    (node_sad[B]),
          .pick_b_norm   (node_norm[B]),
          .pick_b_dx     (node_dx[B]),
          .pick_b_dy     (node_dy[B]),
          .pick_out_valid(node_valid[OUT]),
          .pick_out_sad  (node_sad[OUT]),
          .pick_out_norm (node_norm[OUT]),
          .pick_out_dx   (node_dx[OUT]),
          .pick_out_dy   (node_dy[OUT])
      );
    end
  endgenerate

  assign pk_out_valid = node_valid[19];
  assign pk_out_sad   = node_sad[19];
  assign pk_out_norm  = node_norm[19];
  assign pk_out_dx    = node_dx[19];
  assign pk_out_dy    = node_dy[19];

endmodule
