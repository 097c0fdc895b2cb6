// Grid build: [1 2 1] blur along y, intensity and x of one vertex column per cycle.
module ant_ltm_grid_blur (
    clk,
    rst_n,
    blur_in_valid,
    blur_in_left_edge,
    blur_in_has_up,
    blur_in_has_down,
    blur_in_dummy,
    blur_in_data,
    blur_out_sum,
    blur_out_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Rows = LTM_GRID_SPLAT_ROWS;
  localparam integer WordW = LTM_BINS * LTM_ACC_W;
  localparam integer SumYW = LTM_BLUR_SUM_Y_W;
  localparam integer CntYW = LTM_BLUR_CNT_Y_W;
  localparam integer SumIW = LTM_BLUR_SUM_I_W;
  localparam integer CntIW = LTM_BLUR_CNT_I_W;

  input wire clk;
  input wire rst_n;
  input wire blur_in_valid;  // one column of three rows
  input wire blur_in_left_edge;  // that vertex is column 0
  input wire blur_in_has_up;
  input wire blur_in_has_down;
  input wire blur_in_dummy;  // column nx, outside the grid
  input wire [Rows*WordW-1:0] blur_in_data;
  output wire [LTM_BINS*LTM_BSUM_W-1:0] blur_out_sum;
  output wire [LTM_BINS*LTM_BCNT_W-1:0] blur_out_cnt;

  // STAGE 1: MASKED INPUT
  // Rows outside the grid and the column past its right edge read as zero.
  reg [Rows-1:0] valid_q;
  reg [Rows-1:0] left_edge_q;
  reg [Rows*WordW-1:0] data_s1;
  wire [Rows-1:0] row_keep;

  assign row_keep = {blur_in_has_down, 1'b1, blur_in_has_up} & {Rows{!blur_in_dummy}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {Rows{1'b0}};
    end else begin
      valid_q <= {valid_q[Rows-2:0], blur_in_valid};
    end
  end

  always @(posedge clk) begin
    left_edge_q <= {left_edge_q[Rows-2:0], blur_in_left_edge};
    data_s1[0+:WordW] <= blur_in_data[0+:WordW] & {WordW{row_keep[0]}};
    data_s1[WordW+:WordW] <= blur_in_data[WordW+:WordW] & {WordW{row_keep[1]}};
    data_s1[2*WordW+:WordW] <= blur_in_data[2*WordW+:WordW] & {WordW{row_keep[2]}};
  end

  // STAGE 2: ALONG Y
  reg [SumYW-1:0] sum_y_s2[0:LTM_BINS-1];
  reg [CntYW-1:0] cnt_y_s2[0:LTM_BINS-1];

  genvar bin;
  generate
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin : g_y
      wire [LTM_ACC_W-1:0] up;
      wire [LTM_ACC_W-1:0] mid;
      wire [LTM_ACC_W-1:0] down;

      assign up   = data_s1[bin*LTM_ACC_W+:LTM_ACC_W];
      assign mid  = data_s1[WordW+bin*LTM_ACC_W+:LTM_ACC_W];
      assign down = data_s1[2*WordW+bin*LTM_ACC_W+:LTM_ACC_W];

      always @(posedge clk) begin
        sum_y_s2[bin] <= {2'b00, up[LTM_SUM_W-1:0]} +
            {1'b0, mid[LTM_SUM_W-1:0], 1'b0} + {2'b00, down[LTM_SUM_W-1:0]};
        cnt_y_s2[bin] <= {2'b00, up[LTM_ACC_W-1-:LTM_CNT_W]} + {1'b0, mid[LTM_ACC_W-1-:LTM_CNT_W], 1'b0} +
            {2'b00, down[LTM_ACC_W-1-:LTM_CNT_W]};
      end
    end
  endgenerate

  // STAGE 3: ALONG INTENSITY
  reg [SumIW-1:0] sum_i_s3[0:LTM_BINS-1];
  reg [CntIW-1:0] cnt_i_s3[0:LTM_BINS-1];

  generate
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin : g_i
      wire [SumYW-1:0] sum_below;
      wire [SumYW-1:0] sum_above;
      wire [CntYW-1:0] cnt_below;
      wire [CntYW-1:0] cnt_above;

      if (bin == 0) begin : g_low
        assign sum_below = {SumYW{1'b0}};
        assign cnt_below = {CntYW{1'b0}};
      end else begin : g_inner_low
        assign sum_below = sum_y_s2[bin-1];
        assign cnt_below = cnt_y_s2[bin-1];
      end

      if (bin == LTM_BINS - 1) begin : g_high
        assign sum_above = {SumYW{1'b0}};
        assign cnt_above = {CntYW{1'b0}};
      end else begin : g_inner_high
        assign sum_above = sum_y_s2[bin+1];
        assign cnt_above = cnt_y_s2[bin+1];
      end

      always @(posedge clk) begin
        sum_i_s3[bin] <= {2'b00, sum_below} + {1'b0, sum_y_s2[bin], 1'b0} + {2'b00, sum_above};
        cnt_i_s3[bin] <= {2'b00, cnt_below} + {1'b0, cnt_y_s2[bin], 1'b0} + {2'b00, cnt_above};
      end
    end
  endgenerate

  // STAGE 4: ALONG X
  // Two earlier columns wait in a window. The column of stage 3 is the right neighbour of the
  // vertex that leaves, whose left neighbour is zero at the left edge.
  reg [SumIW-1:0] sum_left_q[0:LTM_BINS-1];
  reg [SumIW-1:0] sum_mid_q[0:LTM_BINS-1];
  reg [CntIW-1:0] cnt_left_q[0:LTM_BINS-1];
  reg [CntIW-1:0] cnt_mid_q[0:LTM_BINS-1];
  reg [LTM_BINS*LTM_BSUM_W-1:0] sum_s4;
  reg [LTM_BINS*LTM_BCNT_W-1:0] cnt_s4;

  generate
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin : g_x
      wire [SumIW-1:0] sum_left;
      wire [CntIW-1:0] cnt_left;

      assign sum_left = left_edge_q[2] ? {SumIW{1'b0}} : sum_left_q[bin];
      assign cnt_left = left_edge_q[2] ? {CntIW{1'b0}} : cnt_left_q[bin];

      always @(posedge clk) begin
        if (valid_q[2]) begin
          sum_left_q[bin] <= sum_mid_q[bin];
          sum_mid_q[bin]  <= sum_i_s3[bin];
          cnt_left_q[bin] <= cnt_mid_q[bin];
          cnt_mid_q[bin]  <= cnt_i_s3[bin];
        end
        sum_s4[bin*LTM_BSUM_W+:LTM_BSUM_W] <= {2'b00, sum_left} + {1'b0, sum_mid_q[bin], 1'b0} +
            {2'b00, sum_i_s3[bin]};
        cnt_s4[bin*LTM_BCNT_W+:LTM_BCNT_W] <= {2'b00, cnt_left} + {1'b0, cnt_mid_q[bin], 1'b0} +
            {2'b00, cnt_i_s3[bin]};
      end
    end
  endgenerate

  assign blur_out_sum = sum_s4;
  assign blur_out_cnt = cnt_s4;

endmodule
