// Trilinear interpolation of one quad's base level over eight grid vertices, ten stages.
module ant_ltm_slice_quad (
    clk,
    quad_upper_lo,
    quad_lower_lo,
    quad_upper_hi,
    quad_lower_hi,
    quad_z0,
    quad_z1,
    quad_wz,
    quad_wx,
    quad_wy,
    quad_b
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [LTM_GRID_WORD_W-1:0] quad_upper_lo;  // column vx0, row vy0
  input wire [LTM_GRID_WORD_W-1:0] quad_lower_lo;  // column vx0, row vy0 + 1
  input wire [LTM_GRID_WORD_W-1:0] quad_upper_hi;  // column vx0 + 1, row vy0
  input wire [LTM_GRID_WORD_W-1:0] quad_lower_hi;  // column vx0 + 1, row vy0 + 1
  input wire [LTM_BIN_W-1:0] quad_z0;
  input wire [LTM_BIN_W-1:0] quad_z1;
  input wire [8:0] quad_wz;  // 1/512
  input wire [7:0] quad_wx;  // 1/256
  input wire [7:0] quad_wy;  // 1/256
  output wire [LTM_LOGF_W-1:0] quad_b;

  // Q5.12 intermediate values
  localparam integer FineW = LTM_LOG_W + 4;
  localparam integer Corners = 4;

  wire [LTM_GRID_WORD_W-1:0] quad_word[0:Corners-1];

  assign quad_word[0] = quad_upper_lo;
  assign quad_word[1] = quad_lower_lo;
  assign quad_word[2] = quad_upper_hi;
  assign quad_word[3] = quad_lower_hi;

  // BIN SELECT
  reg [LTM_LOG_W-1:0] quad_a_q1  [0:Corners-1];
  reg [LTM_LOG_W-1:0] quad_c_q1  [0:Corners-1];
  reg [          8:0] quad_wz_q1;
  reg [          7:0] quad_wx_q1;
  reg [          7:0] quad_wy_q1;

  always @(posedge clk) begin : bin_select
    integer corner;

    for (corner = 0; corner < Corners; corner = corner + 1) begin
      quad_a_q1[corner] <= quad_word[corner][quad_z0*LTM_LOG_W+:LTM_LOG_W];
      quad_c_q1[corner] <= quad_word[corner][quad_z1*LTM_LOG_W+:LTM_LOG_W];
    end
    quad_wz_q1 <= quad_wz;
    quad_wx_q1 <= quad_wx;
    quad_wy_q1 <= quad_wy;
  end

  // Z DIFFERENCE
  reg [LTM_LOG_W-1:0] quad_a_q2  [0:Corners-1];
  reg [  LTM_LOG_W:0] quad_dz_q2 [0:Corners-1];
  reg [          8:0] quad_wz_q2;
  reg [          7:0] quad_wx_q2;
  reg [          7:0] quad_wy_q2;

  always @(posedge clk) begin : z_difference
    integer corner;

    for (corner = 0; corner < Corners; corner = corner + 1) begin
      quad_a_q2[corner]  <= quad_a_q1[corner];
      quad_dz_q2[corner] <= {1'b0, quad_c_q1[corner]} - {1'b0, quad_a_q1[corner]};
    end
    quad_wz_q2 <= quad_wz_q1;
    quad_wx_q2 <= quad_wx_q1;
    quad_wy_q2 <= quad_wy_q1;
  end

  // Z PRODUCT
  reg [LTM_LOG_W-1:0] quad_a_q3  [0:Corners-1];
  reg [         23:0] quad_pz_q3 [0:Corners-1];
  reg [          7:0] quad_wx_q3;
  reg [          7:0] quad_wy_q3;

  always @(posedge clk) begin : z_product
    integer corner;

    for (corner = 0; corner < Corners; corner = corner + 1) begin
      quad_a_q3[corner]  <= quad_a_q2[corner];
      quad_pz_q3[corner] <= $signed({1'b0, quad_wz_q2}) * $signed(quad_dz_q2[corner]);
    end
    quad_wx_q3 <= quad_wx_q2;
    quad_wy_q3 <= quad_wy_q2;
  end

  // Z RESULT
  // The rounding constant fills the zero bits below a, so one adder does the sum.
  reg [23:0] quad_sz[0:Corners-1];
  reg [FineW-1:0] quad_vz_q4[0:Corners-1];
  reg [7:0] quad_wx_q4;
  reg [7:0] quad_wy_q4;

  always @(*) begin : z_sum
    integer corner;

    for (corner = 0; corner < Corners; corner = corner + 1) begin
      quad_sz[corner] = {2'b00, quad_a_q3[corner], 9'd16} + quad_pz_q3[corner];
    end
  end

  always @(posedge clk) begin : z_register
    integer corner;

    for (corner = 0; corner < Corners; corner = corner + 1) begin
      quad_vz_q4[corner] <= quad_sz[corner][FineW+4:5];
    end
    quad_wx_q4 <= quad_wx_q3;
    quad_wy_q4 <= quad_wy_q3;
  end

  // X DIFFERENCE
  reg [FineW-1:0] quad_vl_q5 [0:1];
  reg [  FineW:0] quad_dx_q5 [0:1];
  reg [      7:0] quad_wx_q5;
  reg [      7:0] quad_wy_q5;

  always @(posedge clk) begin : x_difference
    integer row;

    for (row = 0; row < 2; row = row + 1) begin
      quad_vl_q5[row] <= quad_vz_q4[row];
      quad_dx_q5[row] <= {1'b0, quad_vz_q4[row+2]} - {1'b0, quad_vz_q4[row]};
    end
    quad_wx_q5 <= quad_wx_q4;
    quad_wy_q5 <= quad_wy_q4;
  end

  // X PRODUCT
  reg [FineW-1:0] quad_vl_q6 [0:1];
  reg [     26:0] quad_px_q6 [0:1];
  reg [      7:0] quad_wy_q6;

  always @(posedge clk) begin : x_product
    integer row;

    for (row = 0; row < 2; row = row + 1) begin
      quad_vl_q6[row] <= quad_vl_q5[row];
      quad_px_q6[row] <= $signed({1'b0, quad_wx_q5}) * $signed(quad_dx_q5[row]);
    end
    quad_wy_q6 <= quad_wy_q5;
  end

  // X RESULT
  reg [26:0] quad_sx[0:1];
  reg [FineW-1:0] quad_vx_q7[0:1];
  reg [7:0] quad_wy_q7;

  always @(*) begin : x_sum
    integer row;

    for (row = 0; row < 2; row = row + 1) begin
      quad_sx[row] = {2'b00, quad_vl_q6[row], 8'd128} + quad_px_q6[row];
    end
  end

  always @(posedge clk) begin : x_register
    integer row;

    for (row = 0; row < 2; row = row + 1) begin
      quad_vx_q7[row] <= quad_sx[row][FineW+7:8];
    end
    quad_wy_q7 <= quad_wy_q6;
  end

  // Y DIFFERENCE
  // The final rounding constant is added to the base here, beside the difference.
  reg [FineW-1:0] quad_base_q8;
  reg [  FineW:0] quad_dy_q8;
  reg [      7:0] quad_wy_q8;

  always @(posedge clk) begin
    quad_base_q8 <= quad_vx_q7[0] + {{(FineW - 4) {1'b0}}, 4'd2};
    quad_dy_q8   <= {1'b0, quad_vx_q7[1]} - {1'b0, quad_vx_q7[0]};
    quad_wy_q8   <= quad_wy_q7;
  end

  // Y PRODUCT
  reg [FineW-1:0] quad_base_q9;
  reg [     26:0] quad_py_q9;

  always @(posedge clk) begin
    quad_base_q9 <= quad_base_q8;
    quad_py_q9   <= $signed({1'b0, quad_wy_q8}) * $signed(quad_dy_q8);
  end

  // Y RESULT
  // The sum lies in 0 to 8191.125 times 4096 and the result keeps bits 24:10.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [26:0] quad_sy;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LTM_LOGF_W-1:0] quad_b_q10;

  assign quad_sy = {2'b00, quad_base_q9, 8'd0} + quad_py_q9;

  always @(posedge clk) begin
    quad_b_q10 <= quad_sy[FineW+7:10];
  end

  assign quad_b = quad_b_q10;

endmodule
