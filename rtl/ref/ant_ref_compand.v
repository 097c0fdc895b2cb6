// Companding of four 20-bit pixels to 16-bit codes in two stages.
module ant_ref_compand (
    clk,
    cmp_in_data,
    cmp_out_data
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [ANT_MDATA_W-1:0] cmp_in_data;
  output wire [ANT_CDATA_W-1:0] cmp_out_data;

  // OCTAVE AND MANTISSA
  reg [ANT_LANES-1:0] cmp_big_s1;
  reg [2:0] cmp_octave_s1[0:ANT_LANES-1];
  reg [12:0] cmp_mant_s1[0:ANT_LANES-1];
  reg [ANT_LANES-1:0] cmp_round_s1;
  reg [13:0] cmp_small_s1[0:ANT_LANES-1];
  reg [ANT_CDATA_W-1:0] cmp_code_s2;

  reg [2:0] cmp_oct[0:ANT_LANES-1];
  reg [ANT_MPIX_W-1:0] cmp_shifted[0:ANT_LANES-1];

  always @(*) begin : b_octave
    integer lane;
    for (lane = 0; lane < ANT_LANES; lane = lane + 1) begin
      if (cmp_in_data[lane*ANT_MPIX_W+19]) cmp_oct[lane] = 3'd5;
      else if (cmp_in_data[lane*ANT_MPIX_W+18]) cmp_oct[lane] = 3'd4;
      else if (cmp_in_data[lane*ANT_MPIX_W+17]) cmp_oct[lane] = 3'd3;
      else if (cmp_in_data[lane*ANT_MPIX_W+16]) cmp_oct[lane] = 3'd2;
      else if (cmp_in_data[lane*ANT_MPIX_W+15]) cmp_oct[lane] = 3'd1;
      else cmp_oct[lane] = 3'd0;
      cmp_shifted[lane] = cmp_in_data[lane*ANT_MPIX_W+:ANT_MPIX_W] >> cmp_oct[lane];
    end
  end

  always @(posedge clk) begin : b_stage1
    integer lane;
    for (lane = 0; lane < ANT_LANES; lane = lane + 1) begin
      cmp_big_s1[lane]    <= |cmp_in_data[lane*ANT_MPIX_W+14+:6];
      cmp_octave_s1[lane] <= cmp_oct[lane];
      cmp_mant_s1[lane]   <= cmp_shifted[lane][13:1];
      cmp_round_s1[lane]  <= cmp_shifted[lane][0];
      cmp_small_s1[lane]  <= cmp_in_data[lane*ANT_MPIX_W+:14];
    end
  end

  // CODE AND SATURATION
  reg [16:0] cmp_sum[0:ANT_LANES-1];

  always @(*) begin : b_sum
    integer lane;
    for (lane = 0; lane < ANT_LANES; lane = lane + 1) begin
      cmp_sum[lane] = {1'b0, cmp_octave_s1[lane] + 3'd2, cmp_mant_s1[lane]} + {16'd0, cmp_round_s1[lane]};
    end
  end

  always @(posedge clk) begin : b_stage2
    integer lane;
    for (lane = 0; lane < ANT_LANES; lane = lane + 1) begin
      if (!cmp_big_s1[lane]) begin
        cmp_code_s2[lane*ANT_CPIX_W+:ANT_CPIX_W] <= {2'b00, cmp_small_s1[lane]};
      end else if (cmp_sum[lane][16]) begin
        cmp_code_s2[lane*ANT_CPIX_W+:ANT_CPIX_W] <= 16'hFFFF;
      end else begin
        cmp_code_s2[lane*ANT_CPIX_W+:ANT_CPIX_W] <= cmp_sum[lane][15:0];
      end
    end
  end

  // UNUSED BITS
  /* verilator lint_off UNUSEDSIGNAL */
  // The shifted pixel keeps at most 14 significant bits.
  wire cmp_unused = |cmp_shifted[0][19:14] || |cmp_shifted[1][19:14] || |cmp_shifted[2][19:14] || |cmp_shifted[3][19:14];
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmp_out_data = cmp_code_s2;

endmodule
