// Registered pick of the better of two search candidates.
module ant_me_pick #(
    parameter integer SAD_W = 20
) (
    clk,
    pick_a_valid,
    pick_a_sad,
    pick_a_norm,
    pick_a_dx,
    pick_a_dy,
    pick_b_valid,
    pick_b_sad,
    pick_b_norm,
    pick_b_dx,
    pick_b_dy,
    pick_out_valid,
    pick_out_sad,
    pick_out_norm,
    pick_out_dx,
    pick_out_dy
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_me_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire pick_a_valid;
  input wire [SAD_W-1:0] pick_a_sad;
  input wire [ANT_ME_NORM_W-1:0] pick_a_norm;
  input wire [ANT_MV_W-1:0] pick_a_dx;
  input wire [ANT_MV_W-1:0] pick_a_dy;
  input wire pick_b_valid;
  input wire [SAD_W-1:0] pick_b_sad;
  input wire [ANT_ME_NORM_W-1:0] pick_b_norm;
  input wire [ANT_MV_W-1:0] pick_b_dx;
  input wire [ANT_MV_W-1:0] pick_b_dy;
  output reg pick_out_valid;
  output reg [SAD_W-1:0] pick_out_sad;
  output reg [ANT_ME_NORM_W-1:0] pick_out_norm;
  output reg [ANT_MV_W-1:0] pick_out_dx;
  output reg [ANT_MV_W-1:0] pick_out_dy;

  // Candidate a comes earlier in raster order, so it keeps a full tie.
  wire take_b;

  assign take_b = pick_b_valid && (!pick_a_valid || (pick_b_sad < pick_a_sad)
      || ((pick_b_sad == pick_a_sad) && (pick_b_norm < pick_a_norm)));

  always @(posedge clk) begin
    pick_out_valid <= pick_a_valid || pick_b_valid;
    pick_out_sad   <= take_b ? pick_b_sad : pick_a_sad;
    pick_out_norm  <= take_b ? pick_b_norm : pick_a_norm;
    pick_out_dx    <= take_b ? pick_b_dx : pick_a_dx;
    pick_out_dy    <= take_b ? pick_b_dy : pick_a_dy;
  end

endmodule
