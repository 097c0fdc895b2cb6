// Same-color mirroring of one coordinate into the frame, applied twice when needed.
module ant_ref_mirror (
    mir_coord,
    mir_size,
    mir_out
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_ref_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire signed [REF_COORD_W-1:0] mir_coord;
  input wire [ ANT_X_W-1:0] mir_size;
  output reg [ ANT_X_W-1:0] mir_out;

  // CANDIDATES
  // Every candidate is the coordinate plus a constant, so all compare in parallel.
  wire signed [REF_COORD_W+1:0] mir_v = {{2{mir_coord[REF_COORD_W-1]}}, mir_coord};
  wire signed [REF_COORD_W+1:0] mir_n = {{(REF_COORD_W + 2 - ANT_X_W) {1'b0}}, mir_size};
  wire signed [REF_COORD_W+1:0] mir_edge = (mir_n <<< 1) - 16'sd2;
  wire signed [REF_COORD_W+1:0] mir_neg = -mir_v;
  wire signed [REF_COORD_W+1:0] mir_high = mir_edge - mir_v;
  wire signed [REF_COORD_W+1:0] mir_neg_twice = mir_edge + mir_v;
  wire signed [REF_COORD_W+1:0] mir_high_twice = mir_v - mir_edge;
  reg signed  [REF_COORD_W+1:0] mir_pick;

  always @(*) begin
    if (mir_v < 0) begin
      mir_pick = (mir_neg < mir_n) ? mir_neg : mir_neg_twice;
    end else if (mir_v < mir_n) begin
      mir_pick = mir_v;
    end else begin
      mir_pick = (mir_high >= 0) ? mir_high : mir_high_twice;
    end
    mir_out = mir_pick[ANT_X_W-1:0];
  end

  // UNUSED BITS
  /* verilator lint_off UNUSEDSIGNAL */
  // The picked value always lies inside the frame, so its upper bits are zero.
  wire mir_unused = |mir_pick[REF_COORD_W+1:ANT_X_W];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
