// Grid build: rounded quotient of one blurred bin, nine stages.
module ant_ltm_grid_div (
    clk,
    div_sum,
    div_cnt,
    div_fallback,
    div_b
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_grid_recip.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SumW = LTM_BSUM_W;
  localparam integer CntW = LTM_BCNT_W;
  localparam integer ShiftW = 5;
  localparam integer NormW = 32;  // the shifted sum, below 2^32
  localparam integer QaW = 15;
  localparam integer RemW = 23;  // the remainder lies in [-count, 2 count)
  localparam [LTM_LOG_W-1:0] LogMax = {LTM_LOG_W{1'b1}};

  input wire clk;
  input wire [SumW-1:0] div_sum;
  input wire [CntW-1:0] div_cnt;
  input wire [LTM_LOG_W-1:0] div_fallback;
  output wire [LTM_LOG_W-1:0] div_b;

  // STAGE 1: NORMALIZE
  reg [ShiftW-1:0] lead_zeros;
  integer bit_index;

  always @(*) begin
    lead_zeros = CntW[ShiftW-1:0] - 1'b1;
    for (bit_index = 0; bit_index < CntW; bit_index = bit_index + 1) begin
      if (div_cnt[bit_index]) begin
        lead_zeros = CntW[ShiftW-1:0] - 1'b1 - bit_index[ShiftW-1:0];
      end
    end
  end

  // Products and shifts keep only the bits the next stage uses.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CntW-1:0] norm_cnt_s1;
  reg [NormW-1:0] norm_sum_s1;
  reg [SumW-1:0] sum_s1;
  reg [CntW-1:0] cnt_s1;
  reg zero_s1;
  reg [LTM_LOG_W-1:0] fallback_s1;
  wire [31:0] q0_s2;
  wire [31:0] factor_wide_s3;
  wire [31:0] q1_s4;
  wire signed [RemW:0] cnt3_s7_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    norm_cnt_s1 <= div_cnt << lead_zeros;
    norm_sum_s1 <= {{(NormW - SumW) {1'b0}}, div_sum} << lead_zeros;
    sum_s1 <= div_sum;
    cnt_s1 <= div_cnt;
    zero_s1 <= (div_cnt == {CntW{1'b0}});
    fallback_s1 <= div_fallback;
  end

  // STAGE 2: SEED
  reg [15:0] seed_s2;
  reg [15:0] cnt_hi_s2;
  reg [15:0] sum_hi_s2;
  reg [SumW-1:0] sum_s2;
  reg [CntW-1:0] cnt_s2;
  reg zero_s2;
  reg [LTM_LOG_W-1:0] fallback_s2;

  always @(posedge clk) begin
    seed_s2 <= LTM_GRID_RECIP[norm_cnt_s1[CntW-2-:7]*16+:16];
    cnt_hi_s2 <= norm_cnt_s1[CntW-1-:16];
    sum_hi_s2 <= norm_sum_s1[NormW-1-:16];
    sum_s2 <= sum_s1;
    cnt_s2 <= cnt_s1;
    zero_s2 <= zero_s1;
    fallback_s2 <= fallback_s1;
  end

  // STAGE 3: PRODUCTS WITH THE SEED
  reg [31:0] mseed_s3;
  reg [15:0] q0_hi_s3;
  reg [SumW-1:0] sum_s3;
  reg [CntW-1:0] cnt_s3;
  reg zero_s3;
  reg [LTM_LOG_W-1:0] fallback_s3;

  assign q0_s2 = sum_hi_s2 * seed_s2;

  always @(posedge clk) begin
    mseed_s3 <= cnt_hi_s2 * seed_s2;
    q0_hi_s3 <= q0_s2[31:16];
    sum_s3 <= sum_s2;
    cnt_s3 <= cnt_s2;
    zero_s3 <= zero_s2;
    fallback_s3 <= fallback_s2;
  end

  // STAGE 4: NEWTON FACTOR
  // The product is near 2^31, so 2^32 minus it keeps 16 bits after the shift.
  reg [15:0] factor_s4;
  reg [15:0] q0_hi_s4;
  reg [SumW-1:0] sum_s4;
  reg [CntW-1:0] cnt_s4;
  reg zero_s4;
  reg [LTM_LOG_W-1:0] fallback_s4;

  assign factor_wide_s3 = 32'd0 - mseed_s3;

  always @(posedge clk) begin
    factor_s4 <= factor_wide_s3[31:16];
    q0_hi_s4 <= q0_hi_s3;
    sum_s4 <= sum_s3;
    cnt_s4 <= cnt_s3;
    zero_s4 <= zero_s3;
    fallback_s4 <= fallback_s3;
  end

  // STAGE 5: QUOTIENT ESTIMATE
  reg [QaW-1:0] qa_s5;
  reg [SumW-1:0] sum_s5;
  reg [CntW-1:0] cnt_s5;
  reg [CntW+1:0] cnt3_s5;
  reg zero_s5;
  reg [LTM_LOG_W-1:0] fallback_s5;

  assign q1_s4 = q0_hi_s4 * factor_s4;

  always @(posedge clk) begin
    qa_s5 <= q1_s4[31:17];
    sum_s5 <= sum_s4;
    cnt_s5 <= cnt_s4;
    cnt3_s5 <= {2'b00, cnt_s4} + {1'b0, cnt_s4, 1'b0};
    zero_s5 <= zero_s4;
    fallback_s5 <= fallback_s4;
  end

  // STAGE 6: BACK PRODUCT
  /* verilator lint_off UNUSEDSIGNAL */
  reg [30:0] back_hi_s6;
  reg [17:0] back_lo_s6;
  reg [QaW-1:0] qa_s6;
  reg [SumW-1:0] sum_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CntW-1:0] cnt_s6;
  reg [CntW+1:0] cnt3_s6;
  reg zero_s6;
  reg [LTM_LOG_W-1:0] fallback_s6;

  always @(posedge clk) begin
    back_hi_s6 <= qa_s5 * cnt_s5[CntW-1:3];
    back_lo_s6 <= qa_s5 * cnt_s5[2:0];
    qa_s6 <= qa_s5;
    sum_s6 <= sum_s5;
    cnt_s6 <= cnt_s5;
    cnt3_s6 <= cnt3_s5;
    zero_s6 <= zero_s5;
    fallback_s6 <= fallback_s5;
  end

  // STAGE 7: REMAINDER
  // The estimate is within one of the floor, so the remainder fits RemW bits and the
  // bits above it are dropped on purpose.
  reg [RemW-1:0] rem_s7;
  reg [QaW-1:0] qa_s7;
  reg [CntW-1:0] cnt_s7;
  reg [CntW+1:0] cnt3_s7;
  reg zero_s7;
  reg [LTM_LOG_W-1:0] fallback_s7;
  wire [RemW-1:0] back_s6;

  assign back_s6 = {back_hi_s6[RemW-4:0], 3'b000} + {{(RemW - 18) {1'b0}}, back_lo_s6};

  always @(posedge clk) begin
    rem_s7 <= sum_s6[RemW-1:0] - back_s6;
    qa_s7 <= qa_s6;
    cnt_s7 <= cnt_s6;
    cnt3_s7 <= cnt3_s6;
    zero_s7 <= zero_s6;
    fallback_s7 <= fallback_s6;
  end

  // STAGE 8: ROUNDING STEPS
  reg [2:0] step_s8;
  reg [QaW-1:0] qa_s8;
  reg zero_s8;
  reg [LTM_LOG_W-1:0] fallback_s8;
  wire signed [RemW:0] twice_rem_s7;
  wire signed [RemW:0] cnt_s7_signed;

  assign twice_rem_s7   = {rem_s7, 1'b0};
  assign cnt_s7_signed  = {{(RemW + 1 - CntW) {1'b0}}, cnt_s7};
  assign cnt3_s7_signed = {{(RemW - 1 - CntW) {1'b0}}, cnt3_s7};

  always @(posedge clk) begin
    step_s8[0] <= twice_rem_s7 >= -cnt_s7_signed;
    step_s8[1] <= twice_rem_s7 >= cnt_s7_signed;
    step_s8[2] <= twice_rem_s7 >= cnt3_s7_signed;
    qa_s8 <= qa_s7;
    zero_s8 <= zero_s7;
    fallback_s8 <= fallback_s7;
  end

  // STAGE 9: RESULT
  reg [LTM_LOG_W-1:0] b_s9;
  wire [QaW+1:0] rounded_s8;

  assign rounded_s8 = {2'b00, qa_s8} - 1'b1 + step_s8[0] + step_s8[1] + step_s8[2];

  always @(posedge clk) begin
    if (zero_s8) begin
      b_s9 <= fallback_s8;
    end else if (rounded_s8[QaW+1]) begin
      b_s9 <= {LTM_LOG_W{1'b0}};
    end else if (rounded_s8[QaW:0] > {{(QaW + 1 - LTM_LOG_W) {1'b0}}, LogMax}) begin
      b_s9 <= LogMax;
    end else begin
      b_s9 <= rounded_s8[LTM_LOG_W-1:0];
    end
  end

  assign div_b = b_s9;

endmodule
