// Output code clamp(round(2^e), 0, 4095) of one pixel from a fraction table and a shift.
module ant_ltm_map_exp2 (
    clk,
    exp2_e,
    exp2_out
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "ant_ltm_exp2_table.vh"

  localparam integer ExpW = 18;  // signed Q9.8 exponent

  input wire clk;
  input wire [ExpW-1:0] exp2_e;
  output wire [LTM_OUT_PIX_W-1:0] exp2_out;

  // RANGE AND TABLE
  // Below -1 the code is 0 and from 12 up it is 4095. Inside, the shift is 14 - floor(e).
  wire        exp2_low;
  wire        exp2_high;
  wire [ 9:0] exp2_int;
  wire [ 3:0] exp2_shift;
  reg  [15:0] exp2_frac_q1;
  reg  [ 3:0] exp2_shift_q1;
  reg         exp2_low_q1;
  reg         exp2_high_q1;

  assign exp2_int   = exp2_e[ExpW-1:8];
  assign exp2_low   = $signed(exp2_int) < -10'sd1;
  assign exp2_high  = $signed(exp2_int) > 10'sd11;
  assign exp2_shift = 4'd14 - exp2_int[3:0];

  always @(posedge clk) begin
    exp2_frac_q1  <= LTM_EXP2_FRAC[16*exp2_e[7:0]+:16];
    exp2_shift_q1 <= exp2_shift;
    exp2_low_q1   <= exp2_low;
    exp2_high_q1  <= exp2_high;
  end

  // SHIFT
  // The shift is at least 3, so bits 15:13 of the result are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] exp2_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [12:0] exp2_half_q2;
  reg         exp2_low_q2;
  reg         exp2_high_q2;

  assign exp2_shifted = exp2_frac_q1 >> exp2_shift_q1;

  always @(posedge clk) begin
    exp2_half_q2 <= exp2_shifted[12:0];
    exp2_low_q2  <= exp2_low_q1;
    exp2_high_q2 <= exp2_high_q1;
  end

  // ROUND AND CLAMP
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             12:0] exp2_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [LTM_OUT_PIX_W-1:0] exp2_out_q3;

  assign exp2_round = exp2_half_q2 + 13'd1;

  always @(posedge clk) begin
    if (exp2_high_q2) begin
      exp2_out_q3 <= {LTM_OUT_PIX_W{1'b1}};
    end else if (exp2_low_q2) begin
      exp2_out_q3 <= {LTM_OUT_PIX_W{1'b0}};
    end else begin
      exp2_out_q3 <= exp2_round[12:1];
    end
  end

  assign exp2_out = exp2_out_q3;

endmodule
