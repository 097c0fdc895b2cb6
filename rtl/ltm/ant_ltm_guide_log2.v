// Log2 of a luma in 1/256 code steps, as unsigned Q5.8 and Q5.10 stops above one code.
module ant_ltm_guide_log2 (
    clk,
    log_y,
    log_l,
    log_lf
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SegW = 5;  // table segments, 32
  localparam integer FracW = 12;  // interpolation fraction
  localparam integer TableW = 13;  // entries in 1/4096 stop, 0 to 4096
  localparam integer DiffW = 8;  // largest step T[1] - T[0] is 182
  localparam integer ExpW = 5;
  localparam integer MantW = LTM_Y_FIX_W - 1;
  localparam integer BaseW = ExpW + FracW + 1;
  localparam integer SumW = BaseW + FracW;
  localparam [ExpW-1:0] ExpTop = MantW[ExpW-1:0];

  input wire clk;
  input wire [LTM_Y_FIX_W-1:0] log_y;
  output wire [LTM_LOG_W-1:0] log_l;
  output wire [LTM_LOGF_W-1:0] log_lf;

  function [TableW-1:0] log_table;
    input [SegW:0] index;
    begin
      case (index)
        6'd0: log_table = 13'd0;
        6'd1: log_table = 13'd182;
        6'd2: log_table = 13'd358;
        6'd3: log_table = 13'd530;
        6'd4: log_table = 13'd696;
        6'd5: log_table = 13'd858;
        6'd6: log_table = 13'd1016;
        6'd7: log_table = 13'd1169;
        6'd8: log_table = 13'd1319;
        6'd9: log_table = 13'd1465;
        6'd10: log_table = 13'd1607;
        6'd11: log_table = 13'd1746;
        6'd12: log_table = 13'd1882;
        6'd13: log_table = 13'd2015;
        6'd14: log_table = 13'd2145;
        6'd15: log_table = 13'd2272;
        6'd16: log_table = 13'd2396;
        6'd17: log_table = 13'd2518;
        6'd18: log_table = 13'd2637;
        6'd19: log_table = 13'd2754;
        6'd20: log_table = 13'd2869;
        6'd21: log_table = 13'd2982;
        6'd22: log_table = 13'd3092;
        6'd23: log_table = 13'd3200;
        6'd24: log_table = 13'd3307;
        6'd25: log_table = 13'd3412;
        6'd26: log_table = 13'd3514;
        6'd27: log_table = 13'd3615;
        6'd28: log_table = 13'd3715;
        6'd29: log_table = 13'd3812;
        6'd30: log_table = 13'd3908;
        6'd31: log_table = 13'd4003;
        default: log_table = 13'd4096;
      endcase
    end
  endfunction

  // LEADING ONE
  reg [ExpW-1:0] lead_d;
  integer bit_index;

  always @(*) begin
    lead_d = {ExpW{1'b0}};
    for (bit_index = 0; bit_index < LTM_Y_FIX_W; bit_index = bit_index + 1) begin
      if (log_y[bit_index]) begin
        lead_d = bit_index[ExpW-1:0];
      end
    end
  end

  reg [LTM_Y_FIX_W-1:0] log_y_s1;
  reg [ExpW-1:0] lead_s1;
  reg below_s1;

  always @(posedge clk) begin
    log_y_s1 <= log_y;
    lead_s1  <= lead_d;
    below_s1 <= (log_y < (1 << LTM_LOG_FRAC));
  end

  // NORMALIZE
  /* verilator lint_off UNUSEDSIGNAL */
  // The 13 low mantissa bits fall below the interpolation fraction and are dropped.
  wire [LTM_Y_FIX_W-1:0] mant_d;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SegW-1:0] seg_s2;
  reg [FracW-1:0] frac_s2;
  reg [ExpW-1:0] exp_s2;
  reg below_s2;

  assign mant_d = log_y_s1 << (ExpTop - lead_s1);

  always @(posedge clk) begin
    seg_s2   <= mant_d[MantW-1-:SegW];
    frac_s2  <= mant_d[MantW-SegW-1-:FracW];
    exp_s2   <= lead_s1 - LTM_LOG_FRAC[ExpW-1:0];
    below_s2 <= below_s1;
  end

  // TABLE
  // The rounding constants (8 and 2 in 1/4096 stop) and the integer part ride on the base entry.
  wire [TableW-1:0] entry_low;
  /* verilator lint_off UNUSEDSIGNAL */
  // Neighbouring entries differ by less than 256, so the step needs their low bits only.
  wire [TableW-1:0] entry_high;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BaseW-1:0] base_s3;
  reg [BaseW-1:0] base_fine_s3;
  reg [DiffW-1:0] diff_s3;
  reg [FracW-1:0] frac_s3;
  reg below_s3;

  assign entry_low  = log_table({1'b0, seg_s2});
  assign entry_high = log_table({1'b0, seg_s2} + 1'b1);

  always @(posedge clk) begin
    base_s3      <= {exp_s2, {FracW{1'b0}}} + {{(BaseW - TableW) {1'b0}}, entry_low} + 'd8;
    base_fine_s3 <= {exp_s2, {FracW{1'b0}}} + {{(BaseW - TableW) {1'b0}}, entry_low} + 'd2;
    diff_s3      <= entry_high[DiffW-1:0] - entry_low[DiffW-1:0];
    frac_s3      <= frac_s2;
    below_s3     <= below_s2;
  end

  // INTERPOLATE
  reg [BaseW-1:0] base_s4;
  reg [BaseW-1:0] base_fine_s4;
  reg [DiffW+FracW-1:0] step_s4;
  reg below_s4;

  always @(posedge clk) begin
    base_s4      <= base_s3;
    base_fine_s4 <= base_fine_s3;
    step_s4      <= diff_s3 * frac_s3;
    below_s4     <= below_s3;
  end

  // ROUND
  /* verilator lint_off UNUSEDSIGNAL */
  // The sums stay below 2^29, and their 16 or 14 low bits are rounded away.
  wire [SumW-1:0] sum_d;
  wire [SumW-1:0] sum_fine_d;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LTM_LOG_W-1:0] log_l_s5;
  reg [LTM_LOGF_W-1:0] log_lf_s5;

  assign sum_d = {base_s4, {FracW{1'b0}}} + {{(SumW - DiffW - FracW) {1'b0}}, step_s4};
  assign sum_fine_d = {base_fine_s4, {FracW{1'b0}}} + {{(SumW - DiffW - FracW) {1'b0}}, step_s4};

  always @(posedge clk) begin
    log_l_s5  <= below_s4 ? {LTM_LOG_W{1'b0}} : sum_d[2*FracW-LTM_LOG_FRAC+:LTM_LOG_W];
    log_lf_s5 <= below_s4 ? {LTM_LOGF_W{1'b0}} : sum_fine_d[2*FracW-LTM_LOGF_FRAC+:LTM_LOGF_W];
  end

  assign log_l  = log_l_s5;
  assign log_lf = log_lf_s5;

endmodule
